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
  ns_[ns].active = true;
  ns_[ns].size = size;
}

uint64_t RefModel::new_token(unsigned ns, uint32_t lba) {
  TokenInfo t;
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

unsigned RefModel::expect_status(unsigned opc, unsigned ns, uint32_t lba, uint32_t count) const {
  if (opc < kOpcRead || opc > kOpcFlush) return kStBadOpcode;
  if (opc == kOpcFlush) return kStOk;
  if (!ns_active(ns)) return kStNsInactive;
  if ((opc == kOpcRead || opc == kOpcWrite) && count > 256) return kStBadCount;
  if (uint64_t(lba) + count > ns_[ns].size) return kStLbaRange;
  return kStOk;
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
}

}  // namespace bft
