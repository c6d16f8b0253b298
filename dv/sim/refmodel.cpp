// Reference model and GC model
#include "refmodel.h"

#include <algorithm>

namespace bft {

void RefModel::reset() {
  for (auto& n : ns_) n = Ns();
  flushed_seq_ = seq_;
  if (tokens_.empty()) tokens_.push_back(TokenInfo());
}

void RefModel::ns_create(unsigned ns, uint64_t size) {
  ns_[ns] = Ns();
  gens_[ns]++;
  ns_[ns].active = true;
  ns_[ns].size = size;
}

uint64_t RefModel::new_token(unsigned ns, uint32_t lba) {
  TokenInfo t;
  t.gen = ns < 32 ? gens_[ns] : 0;
  t.ns = ns;
  t.lba = lba;
  tokens_.push_back(t);
  return kTokenTag | (tokens_.size() - 1);
}

const TokenInfo* RefModel::token_info(uint64_t token) const {
  if (!is_host_token(token)) return nullptr;
  uint64_t id = token & ~kTokenTagMask;
  if (id == 0 || id >= tokens_.size()) return nullptr;
  return &tokens_[id];
}

unsigned RefModel::status_in(unsigned opc, bool active, uint64_t size, uint32_t lba, uint32_t count) {
  if (opc < kOpcRead || opc > kOpcFlush) return kStBadOpcode;
  if (opc == kOpcFlush) return kStOk;
  if (!active) return kStNsInactive;
  if ((opc == kOpcRead || opc == kOpcWrite) && count > 256) return kStBadCount;
  if (uint64_t(lba) + count > size) return kStLbaRange;
  return kStOk;
}

unsigned RefModel::expect_status(unsigned opc, unsigned ns, uint32_t lba, uint32_t count) const {
  unsigned a, b;
  expect_pair(opc, ns, lba, count, a, b);
  return a == kStOk ? a : b;
}

void RefModel::expect_pair(unsigned opc, unsigned ns, uint32_t lba, uint32_t count, unsigned& before,
                           unsigned& after) const {
  if (ns >= 32 || opc == kOpcFlush || opc < kOpcRead || opc > kOpcFlush) {
    before = after = status_in(opc, ns < 32 && ns_[ns].active, ns < 32 ? ns_[ns].size : 0, lba, count);
    return;
  }
  const Ns& n = ns_[ns];
  if (!n.pend.op) {
    before = after = status_in(opc, n.active, n.size, lba, count);
    return;
  }
  before = status_in(opc, n.pend.old_active, n.pend.old_size, lba, count);
  after = status_in(opc, n.pend.new_active, n.pend.new_size, lba, count);
}

uint64_t RefModel::active_units() const {
  uint64_t s = 0;
  for (auto& n : ns_)
    if (n.pend.op ? n.pend.new_active : n.active) s += n.pend.op ? n.pend.new_size : n.size;
  return s;
}

unsigned RefModel::cfg_expect(unsigned op, unsigned ns, uint64_t arg, uint64_t capacity) const {
  if (ns >= 32) return kUnspecified;
  const Ns& n = ns_[ns];
  bool active = n.pend.op ? n.pend.new_active : n.active;
  uint64_t size = n.pend.op ? n.pend.new_size : n.size;
  switch (op) {
    case 1:  // NS_CREATE
      if (active || arg == 0) return 2;
      if (active_units() + arg > capacity) return 3;
      return 0;
    case 2:  // NS_RESIZE
      if (!active || arg == 0) return 2;
      if (active_units() - size + arg > capacity) return 3;
      return 0;
    case 3:  // NS_DELETE
      return active ? 0 : 2;
    default:
      return kUnspecified;
  }
}

void RefModel::drop_from(unsigned ns, uint64_t size) {
  auto& m = ns_[ns].lbas;
  for (auto it = m.begin(); it != m.end();)
    if (it->first >= size)
      it = m.erase(it);
    else
      ++it;
}

void RefModel::cfg_begin(unsigned op, unsigned ns, uint64_t arg) {
  Ns& n = ns_[ns];
  Pend p;
  p.op = op;
  p.old_active = n.active;
  p.old_size = n.size;
  p.new_active = op != 3;
  p.new_size = op == 3 ? 0 : arg;
  n.pend = p;
  // A create or grow widens the model's view at once, so new-epoch commands have a place
  if (op == 1) {
    gens_[ns]++;
    n.lbas.clear();
    n.active = true;
    n.size = arg;
  } else if (op == 2 && arg > n.size) {
    n.size = arg;
  }
}

void RefModel::cfg_end(unsigned ns, bool took_new) {
  Ns& n = ns_[ns];
  Pend p = n.pend;
  n.pend = Pend();
  if (!p.op) return;
  if (took_new) {
    n.active = p.new_active;
    n.size = p.new_size;
    if (!n.active) n.lbas.clear();
    drop_from(ns, n.size);
  } else {
    n.active = p.old_active;
    n.size = p.old_size;
    if (!n.active) n.lbas.clear();
    drop_from(ns, n.size);
  }
}

void RefModel::retract(unsigned ns, uint32_t lba, uint32_t count, uint64_t seq) {
  auto& m = ns_[ns].lbas;
  for (auto it = m.begin(); it != m.end();) {
    if (it->first >= lba && it->first - lba < count) {
      auto& v = it->second;
      for (size_t i = 0; i < v.size(); i++)
        if (v[i].seq == seq) {
          v.erase(v.begin() + long(i));
          break;
        }
      if (v.empty()) {
        it = m.erase(it);
        continue;
      }
    }
    ++it;
  }
}

void RefModel::rebase(unsigned ns, uint32_t lba, uint64_t token) {
  auto& v = ns_[ns].lbas[lba];
  v.clear();
  v.push_back({seq_ + 1, token});
}

void RefModel::finish_rebase() {
  seq_ += 1;
  flushed_seq_ = seq_;
}

uint64_t RefModel::accept_write(unsigned ns, uint32_t lba, const std::vector<uint64_t>& tokens) {
  uint64_t s = ++seq_;
  for (size_t i = 0; i < tokens.size(); i++) {
    ns_[ns].lbas[lba + uint32_t(i)].push_back({s, tokens[i]});
    tokens_[tokens[i] & ~kTokenTagMask].write_seq = s;
  }
  return s;
}

uint64_t RefModel::accept_trim(unsigned ns, uint32_t lba, uint32_t count) {
  uint64_t s = ++seq_;
  auto& m = ns_[ns].lbas;
  if (m.size() < count) {
    for (auto& kv : m)
      if (kv.first >= lba && kv.first - lba < count && kv.second.back().token)
        kv.second.push_back({s, 0});
  } else {
    for (uint32_t i = 0; i < count; i++) {
      auto it = m.find(lba + i);
      if (it != m.end() && it->second.back().token) it->second.push_back({s, 0});
    }
  }
  return s;
}

uint64_t RefModel::accept_read(unsigned ns, uint32_t lba, uint32_t count,
                               std::vector<uint64_t>& expect) {
  expect.resize(count);
  for (uint32_t i = 0; i < count; i++) expect[i] = latest(ns, lba + i);
  return ++seq_;
}

uint64_t RefModel::accept_flush() { return ++seq_; }

void RefModel::flush_done(uint64_t seq) { flushed_seq_ = std::max(flushed_seq_, seq); }

uint64_t RefModel::latest(unsigned ns, uint32_t lba) const {
  auto it = ns_[ns].lbas.find(lba);
  return it == ns_[ns].lbas.end() ? 0 : it->second.back().token;
}

uint64_t RefModel::at(unsigned ns, uint32_t lba, uint64_t seq) const {
  auto it = ns_[ns].lbas.find(lba);
  if (it == ns_[ns].lbas.end()) return 0;
  uint64_t t = 0;
  for (auto& v : it->second) {
    if (v.seq > seq) break;
    t = v.token;
  }
  return t;
}

bool RefModel::at_or_after(unsigned ns, uint32_t lba, uint64_t seq, uint64_t token) const {
  auto it = ns_[ns].lbas.find(lba);
  if (it == ns_[ns].lbas.end()) return token == 0;
  const auto& v = it->second;
  size_t first = 0;
  for (size_t i = 0; i < v.size(); i++)
    if (v[i].seq <= seq) first = i;
  bool before_any = v.empty() || v[0].seq > seq;
  if (before_any && token == 0) return true;
  for (size_t i = before_any ? 0 : first; i < v.size(); i++)
    if (v[i].token == token) return true;
  return false;
}

uint64_t RefModel::live_lbas() const {
  uint64_t n = 0;
  for (auto& s : ns_)
    for (auto& kv : s.lbas)
      if (kv.second.back().token) n++;
  return n;
}

// ---------------------------------------------------------------------------
// GC model
// ---------------------------------------------------------------------------

GcModel::GcModel(const GcModelConfig& c) : c_(c) {
  const Geometry& g = c_.geom;
  cap_.assign(g.blocks, 0);
  std::vector<std::vector<bool>> bad(g.blocks, std::vector<bool>(g.dies * 4, false));
  for (auto& b : c_.bad)
    if (b[2] < g.blocks) bad[b[2]][b[0] * 4 + b[1]] = true;
  for (unsigned sb = 1; sb < g.blocks; sb++) {
    unsigned good = 0;
    for (unsigned d = 0; d < g.dies; d++)
      for (unsigned p = 0; p < g.planes; p++)
        if (!bad[sb][d * 4 + p]) good++;
    cap_[sb] = good * g.pages * 4;
    if (cap_[sb]) free_.push_back(int(sb));
  }
  std::reverse(free_.begin(), free_.end());
  valid_.assign(g.blocks, 0);
  contents_.resize(g.blocks);
  closed_at_.assign(g.blocks, 0);
  l2p_sb_.assign(c_.ns_units, ~0u);
  l2p_idx_.assign(c_.ns_units, 0);
}

void GcModel::open_next(int& sb, unsigned& fill) {
  sb = free_.back();
  free_.pop_back();
  fill = 0;
  contents_[sb].assign(cap_[sb], ~0u);
  valid_[sb] = 0;
}

void GcModel::program(uint32_t lba, bool gc) {
  int& sb = gc ? gc_sb_ : host_sb_;
  unsigned& fill = gc ? gc_fill_ : host_fill_;
  if (sb < 0 || fill >= cap_[sb]) {
    if (sb >= 0) closed_at_[sb] = clock_;
    if (!gc) collect();
    open_next(sb, fill);
  }
  if (l2p_sb_[lba] != ~0u) {
    valid_[l2p_sb_[lba]]--;
    contents_[l2p_sb_[lba]][l2p_idx_[lba]] = ~0u;
  }
  contents_[sb][fill] = lba;
  l2p_sb_[lba] = uint32_t(sb);
  l2p_idx_[lba] = fill;
  valid_[sb]++;
  fill++;
  nand_units_++;
  clock_++;
}

void GcModel::collect() {
  while (free_.size() <= c_.reserve) {
    int victim = -1;
    double best = 0;
    for (unsigned sb = 1; sb < cap_.size(); sb++) {
      if (!cap_[sb] || int(sb) == host_sb_ || int(sb) == gc_sb_) continue;
      if (contents_[sb].empty()) continue;
      if (std::find(free_.begin(), free_.end(), int(sb)) != free_.end()) continue;
      double u = double(valid_[sb]) / cap_[sb];
      double score;
      if (c_.policy == 0)
        score = 1.0 - u;
      else
        score = (1.0 - u) * double(clock_ - closed_at_[sb] + 1) / (1.0 + u);
      if (victim < 0 || score > best) {
        victim = int(sb);
        best = score;
      }
    }
    if (victim < 0) return;
    victims_++;
    std::vector<uint32_t> live;
    for (uint32_t l : contents_[victim])
      if (l != ~0u) live.push_back(l);
    for (uint32_t l : live) {
      program(l, true);
      relocated_++;
    }
    contents_[victim].clear();
    valid_[victim] = 0;
    free_.insert(free_.begin(), victim);
  }
}

void GcModel::host_write(uint32_t lba) {
  host_units_++;
  program(lba, false);
  free_sum_ += free_.size();
}

}  // namespace bft
