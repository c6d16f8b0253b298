// Host front end: descriptors, tags, buffer handles and completion checks
#include <algorithm>

#include "harness.h"

namespace bft {

namespace {
constexpr uint32_t kWriteHandleBase = 0x01000000u;
constexpr uint32_t kReadHandleBase = 0x10000000u;
constexpr int kChunks = 16384;
constexpr unsigned kChunkUnits = 256;
const char* opc_name(unsigned o) {
  static const char* n[] = {"?", "READ", "WRITE", "TRIM", "FLUSH"};
  return o <= 4 ? n[o] : "BAD";
}
}  // namespace

Host::Host(Env& e) : env_(e), rng_(e.opt.seed * 7 + 3) {
  for (int i = kChunks - 1; i >= 0; i--) {
    free_wchunks_.push_back(i);
    free_rchunks_.push_back(i);
  }
}

CmdPtr Host::submit(const Cmd& c) {
  auto p = std::make_shared<Cmd>(c);
  p->id = next_id_++;
  p->t_issue = env_.cycle;
  pending_.push_back(p);
  return p;
}

CmdPtr Host::write(unsigned ns, uint32_t lba, uint32_t n, unsigned stream) {
  Cmd c;
  c.opc = kOpcWrite;
  c.ns = ns;
  c.lba = lba;
  c.count = n;
  c.stream = stream;
  return submit(c);
}

CmdPtr Host::read(unsigned ns, uint32_t lba, uint32_t n) {
  Cmd c;
  c.opc = kOpcRead;
  c.ns = ns;
  c.lba = lba;
  c.count = n;
  return submit(c);
}

CmdPtr Host::trim(unsigned ns, uint32_t lba, uint32_t n) {
  Cmd c;
  c.opc = kOpcTrim;
  c.ns = ns;
  c.lba = lba;
  c.count = n;
  return submit(c);
}

CmdPtr Host::flush() {
  Cmd c;
  c.opc = kOpcFlush;
  c.count = 1;
  return submit(c);
}

std::string Host::summary() const {
  std::string s = strf("host: %zu pending, %zu in flight, %zu duplicates, %zu handles unreleased",
                       pending_.size(), inflight_.size(), dups_.size(), unreleased_);
  unsigned shown = 0;
  for (auto& kv : inflight_) {
    if (shown++ == 8) break;
    const Cmd& c = *kv.second;
    s += strf("\n  tag %u %s ns %u lba 0x%x n %u accepted at %llu, %u of %u unit records", kv.first,
              opc_name(c.opc), c.ns, c.lba, c.count, (unsigned long long)c.t_accept, c.received,
              c.opc == kOpcRead ? c.count : 0);
  }
  return s;
}

// Take a tag and handles, and fill the write buffers
bool Host::prepare(const CmdPtr& c) {
  if (c->tag >= 0) {
    c->used_tag = unsigned(c->tag);
  } else {
    if (inflight_.size() >= 1024) return false;
    unsigned t;
    do {
      t = unsigned(rng_.below(1024));
    } while (inflight_.count(t));
    c->used_tag = t;
  }
  bool data = c->opc == kOpcWrite || c->opc == kOpcRead;
  if (data && c->auto_buf) {
    auto& pool = c->opc == kOpcWrite ? free_wchunks_ : free_rchunks_;
    if (pool.empty()) return false;
    c->chunk = pool.back();
    pool.pop_back();
    c->buf = (c->opc == kOpcWrite ? kWriteHandleBase : kReadHandleBase) + uint32_t(c->chunk) * kChunkUnits;
  }
  unsigned n = std::min<uint32_t>(c->count, 256);
  if (c->opc == kOpcWrite) {
    c->tokens.resize(n);
    for (unsigned i = 0; i < n; i++) {
      if (whandles_.count(c->buf + i))
        g_check.fail("host", strf("testbench reuses write handle 0x%08x before its RELEASE", c->buf + i));
      c->tokens[i] = env_.ref.new_token(c->ns, c->lba + i);
      env_.bufs.put(c->buf + i, Data::of_token(c->tokens[i]));
    }
  }
  if (c->opc == kOpcRead)
    for (unsigned i = 0; i < n; i++) env_.bufs.drop(c->buf + i);

  desc_[0] = c->buf;
  desc_[1] = c->lba;
  desc_[2] = ((c->count - 1) & 0xFFFF) | ((c->used_tag & 0x3FF) << 16) | ((c->ns & 0x1F) << 26);
  desc_[3] = (c->stream & 0xF) | ((c->opc & 0xF) << 4);
  return true;
}

void Host::drive(bool& cmd_valid, uint32_t cmd_data[4], bool& cpl_ready) {
  if (!presenting_ && !pending_.empty() && (enabled || probe_early) && in_flight() < qd) {
    if (prepare(pending_.front())) {
      presenting_ = pending_.front();
      pending_.pop_front();
    }
  }
  cmd_valid = presenting_ != nullptr;
  for (int i = 0; i < 4; i++) cmd_data[i] = presenting_ ? desc_[i] : 0;
  cpl_ready_ = !rng_.percent(cpl_backpressure);
  cpl_ready = cpl_ready_;
}

void Host::accept(const CmdPtr& c) {
  c->accepted = true;
  c->t_accept = env_.cycle;
  if (!enabled && !replay_sent)
    g_check.fail("host", strf("s_cmd accepted tag %u before REPLAY was sent", c->used_tag));
  stats.cmds++;
  if (!stats.accepted) stats.first_accept = env_.cycle;
  stats.accepted++;
  stats.last_accept = env_.cycle;

  if (inflight_.count(c->used_tag)) {
    c->dup = true;
    c->expect = kStDupTag;
    dups_.insert({c->used_tag, c});
    return;
  }
  if (c->force_expect >= 0) {
    c->expect = unsigned(c->force_expect);
  } else {
    // A command of a namespace with a pending commit may take either epoch; it is applied as if it
    // succeeded and retracted if the block answers with the other epoch's error
    unsigned before, after;
    env_.ref.expect_pair(c->opc, c->ns, c->lba, c->count, before, after);
    c->expect = before;
    if (before != after) {
      c->expect = after == kStOk ? after : before;
      c->alt_expect = int(after == kStOk ? before : after);
    }
  }
  inflight_[c->used_tag] = c;
  bool ok = c->expect == kStOk;
  switch (c->opc) {
    case kOpcWrite:
      stats.writes++;
      for (unsigned i = 0; i < c->tokens.size(); i++) {
        whandles_[c->buf + i] = {c, i, false};
        unreleased_++;
      }
      if (ok) {
        c->seq = env_.ref.accept_write(c->ns, c->lba, c->tokens);
        stats.units_written += c->count;
      }
      break;
    case kOpcRead:
      stats.reads++;
      if (ok) {
        c->seq = env_.ref.accept_read(c->ns, c->lba, c->count, c->tokens);
        c->got.assign(c->count, 0);
      }
      break;
    case kOpcTrim:
      stats.trims++;
      if (ok) c->seq = env_.ref.accept_trim(c->ns, c->lba, c->count);
      break;
    case kOpcFlush:
      stats.flushes++;
      c->seq = env_.ref.accept_flush();
      break;
    default:
      break;
  }
}

void Host::free_write_handles(const CmdPtr& c) {
  for (unsigned i = 0; i < c->tokens.size(); i++) {
    auto it = whandles_.find(c->buf + i);
    if (it == whandles_.end() || it->second.cmd != c) continue;
    if (!it->second.released) unreleased_--;
    env_.bufs.drop(c->buf + i);
    whandles_.erase(it);
  }
  if (c->chunk >= 0) {
    free_wchunks_.push_back(c->chunk);
    c->chunk = -1;
  }
}

void Host::complete(const CmdPtr& c) {
  c->done = true;
  c->t_done = env_.cycle;
  stats.latency.push_back(uint32_t(c->t_done - c->t_accept));
  if (c->opc == kOpcRead && c->chunk >= 0) {
    free_rchunks_.push_back(c->chunk);
    c->chunk = -1;
  }
  if (c->opc == kOpcWrite) {
    if (c->status != kStOk)
      free_write_handles(c);
    else if (c->releases == c->tokens.size())
      free_write_handles(c);
  }
  if (c->opc == kOpcFlush && c->status == kStOk) {
    env_.ref.flush_done(c->seq);
    if (on_flush_done) on_flush_done(*c);
  }
  if (c->on_done) c->on_done(*c);
}

void Host::on_done_record(uint64_t r) {
  unsigned status = (r >> 56) & 0xF;
  unsigned opc = (r >> 50) & 0xF;
  unsigned tag = (r >> 40) & 0x3FF;

  if (status == kStDupTag) {
    auto it = dups_.find(tag);
    if (it == dups_.end()) {
      g_check.fail("host", strf("DONE DUP_TAG for tag %u with no duplicate outstanding", tag));
      return;
    }
    CmdPtr c = it->second;
    dups_.erase(it);
    c->status = status;
    if (opc != (c->opc & 0xF))
      g_check.fail("host", strf("DUP_TAG DONE tag %u opcode %u, sent %u", tag, opc, c->opc));
    c->done = true;
    c->t_done = env_.cycle;
    if (c->chunk >= 0) {
      (c->opc == kOpcWrite ? free_wchunks_ : free_rchunks_).push_back(c->chunk);
      c->chunk = -1;
    }
    if (c->on_done) c->on_done(*c);
    return;
  }

  auto it = inflight_.find(tag);
  if (it == inflight_.end()) {
    g_check.fail("host", strf("DONE for tag %u, which is not in flight (record %016llx)", tag,
                              (unsigned long long)r));
    return;
  }
  CmdPtr c = it->second;
  if (c->lenient) {
    c->status = status;
    inflight_.erase(it);
    complete(c);
    return;
  }
  if (opc != (c->opc & 0xF))
    g_check.fail("host", strf("DONE tag %u opcode %u, command was %s", tag, opc, opc_name(c->opc)));
  if (c->alt_expect >= 0 && status == unsigned(c->alt_expect) && status != c->expect) {
    // The command took the other epoch
    if (c->expect == kStOk && c->received)
      g_check.fail("host", strf("READ tag %u got unit records and then DONE status %u", tag, status));
    if (c->expect == kStOk && (c->opc == kOpcWrite || c->opc == kOpcTrim) && c->seq) {
      env_.ref.retract(c->ns, c->lba, c->count, c->seq);
      if (c->opc == kOpcWrite) stats.units_written -= c->count;
    }
    c->expect = status;
    epoch_alt++;
  }
  if (status != c->expect)
    g_check.fail("host", strf("%s tag %u ns %u lba 0x%x n %u: DONE status %u, expected %u",
                              opc_name(c->opc), tag, c->ns, c->lba, c->count, status, c->expect));
  if (c->opc == kOpcRead && status == kStOk && c->expect == kStOk)
    g_check.fail("host", strf("READ tag %u got a DONE OK record; a READ ends with its unit records", tag));
  if (c->opc == kOpcRead && c->received)
    g_check.fail("host", strf("READ tag %u got a DONE after %u unit records", tag, c->received));
  if (c->opc == kOpcWrite && status != kStOk && c->releases)
    g_check.fail("host", strf("WRITE tag %u was rejected but %u of its handles were released", tag,
                              c->releases));
  c->status = status;
  inflight_.erase(it);
  complete(c);
}

void Host::on_unit_record(uint64_t r) {
  unsigned outcome = (r >> 56) & 0xF;
  bool last = (r >> 55) & 1;
  unsigned tag = (r >> 40) & 0x3FF;
  unsigned idx = (r >> 32) & 0xFF;
  uint32_t handle = uint32_t(r);
  auto it = inflight_.find(tag);
  if (it == inflight_.end() || it->second->opc != kOpcRead) {
    g_check.fail("host", strf("READ_UNIT for tag %u, which is not a READ in flight", tag));
    return;
  }
  CmdPtr c = it->second;
  if (c->lenient) {
    if (c->seen.size() < c->count) c->seen.assign(c->count, 0);
    if (idx < c->count) {
      Data d = env_.bufs.get(outcome == kRuHit ? handle : c->buf + idx);
      c->seen[idx] = outcome == kRuZero ? 0 : outcome == kRuMedia ? ~0ull : d.kind == Data::kToken ? d.token : ~1ull;
    }
    if (++c->received >= c->count || last) {
      inflight_.erase(it);
      complete(c);
    }
    return;
  }
  std::string what = strf("READ tag %u ns %u lba 0x%x unit %u", tag, c->ns, c->lba + idx, idx);
  if (c->expect != kStOk) {
    g_check.fail("host", what + strf(": unit record for a READ that should fail with status %u", c->expect));
    return;
  }
  if (idx >= c->count || c->got[idx]) {
    g_check.fail("host", what + ": unit index out of range or repeated");
    return;
  }
  c->got[idx] = 1;
  c->received++;
  if (outcome < 4) {
    c->outcomes[outcome]++;
    stats.outcome[outcome]++;
  }
  stats.units_read++;
  if (last != (c->received == c->count))
    g_check.fail("host", what + strf(": last flag %d on record %u of %u", last, c->received, c->count));

  uint64_t expect = c->tokens[idx];
  std::string exp = expect ? strf("token %016llx", (unsigned long long)expect) : std::string("ZERO");
  switch (outcome) {
    case kRuNand: {
      if (handle != c->buf + idx)
        g_check.fail("host", what + strf(": NAND record names handle 0x%08x, expected 0x%08x", handle, c->buf + idx));
      Data d = env_.bufs.get(c->buf + idx);
      if (!expect)
        g_check.fail("host", what + ": NAND outcome, expected ZERO; buffer holds " + d.str());
      else if (d.kind != Data::kToken || d.token != expect) {
        auto from = env_.bufs.read_from.find(c->buf + idx);
        std::string at = from == env_.bufs.read_from.end() ? std::string("no NAND read")
                                                            : "read from " + Pua::decode(from->second).str();
        g_check.fail("host", what + ": NAND data " + d.str() + " (" + at + "), expected " + exp);
      }
      break;
    }
    case kRuHit: {
      auto w = whandles_.find(handle);
      Data d = env_.bufs.get(handle);
      if (w == whandles_.end() || w->second.released)
        g_check.fail("host", what + strf(": HIT on handle 0x%08x, which is not an unreleased write buffer", handle));
      if (!expect)
        g_check.fail("host", what + ": HIT outcome, expected ZERO");
      else if (d.kind != Data::kToken || d.token != expect)
        g_check.fail("host", what + ": HIT buffer holds " + d.str() + ", expected " + exp);
      break;
    }
    case kRuZero:
      if (handle != c->buf + idx)
        g_check.fail("host", what + strf(": ZERO record names handle 0x%08x", handle));
      if (expect) g_check.fail("host", what + ": ZERO outcome, expected " + exp);
      break;
    case kRuMedia: {
      Data d = env_.bufs.get(c->buf + idx);
      if (d.kind != Data::kMedia)
        g_check.fail("host", what + ": MEDIA outcome with no uncorrectable read, expected " + exp);
      break;
    }
    default:
      g_check.fail("host", what + strf(": unknown outcome %u", outcome));
  }
  if (c->received == c->count) {
    inflight_.erase(it);
    c->status = kStOk;
    complete(c);
  }
}

void Host::on_release_record(uint64_t r) {
  uint32_t handle = uint32_t(r);
  stats.releases++;
  auto it = whandles_.find(handle);
  if (it == whandles_.end()) {
    g_check.fail("host", strf("RELEASE of handle 0x%08x, which no WRITE holds", handle));
    return;
  }
  if (it->second.released) {
    g_check.fail("host", strf("second RELEASE of handle 0x%08x", handle));
    return;
  }
  it->second.released = true;
  unreleased_--;
  CmdPtr c = it->second.cmd;
  c->releases++;
  env_.bufs.drop(handle);
  if (c->done && c->status == kStOk && c->releases == c->tokens.size()) free_write_handles(c);
}

void Host::edge(bool cmd_valid, bool cmd_ready, bool cpl_valid, bool cpl_ready, uint64_t cpl_data) {
  if (cmd_valid && cmd_ready && presenting_) {
    accept(presenting_);
    presenting_ = nullptr;
  }
  if (cpl_valid && cpl_ready) {
    switch ((cpl_data >> 60) & 0xF) {
      case kCplDone:
        on_done_record(cpl_data);
        break;
      case kCplUnit:
        on_unit_record(cpl_data);
        break;
      case kCplRelease:
        on_release_record(cpl_data);
        break;
      default:
        g_check.fail("host", strf("completion record of unknown type: %016llx", (unsigned long long)cpl_data));
    }
  }
}

void Host::power_loss() {
  // Commands in flight are abandoned without completion, as are their buffers
  for (auto& kv : inflight_)
    if (kv.second->chunk >= 0) {
      (kv.second->opc == kOpcWrite ? free_wchunks_ : free_rchunks_).push_back(kv.second->chunk);
      kv.second->chunk = -1;
    }
  for (auto& kv : whandles_) {
    CmdPtr c = kv.second.cmd;
    if (c->chunk >= 0) {
      free_wchunks_.push_back(c->chunk);
      c->chunk = -1;
    }
  }
  for (auto& kv : dups_)
    if (kv.second->chunk >= 0) {
      (kv.second->opc == kOpcWrite ? free_wchunks_ : free_rchunks_).push_back(kv.second->chunk);
      kv.second->chunk = -1;
    }
  inflight_.clear();
  dups_.clear();
  whandles_.clear();
  unreleased_ = 0;
  if (presenting_) {
    if (presenting_->chunk >= 0)
      (presenting_->opc == kOpcWrite ? free_wchunks_ : free_rchunks_).push_back(presenting_->chunk);
    presenting_ = nullptr;
  }
  pending_.clear();
  enabled = false;
  replay_sent = false;
}

}  // namespace bft
