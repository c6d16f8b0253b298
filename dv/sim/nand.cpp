// NAND array and channel controller models
#include "nand.h"

#include <cstring>

namespace bft {

// ---------------------------------------------------------------------------
// NAND array
// ---------------------------------------------------------------------------

Nand::Block& Nand::block(unsigned die, unsigned plane, unsigned blk) {
  return blocks_[key(die, plane, blk)];
}

const Nand::Block* Nand::find_block(unsigned die, unsigned plane, unsigned blk) const {
  auto it = blocks_.find(key(die, plane, blk));
  return it == blocks_.end() ? nullptr : &it->second;
}

Data Nand::unit(const Pua& p) const {
  const Block* b = find_block(p.die, p.plane, p.block);
  if (!b || p.page >= b->pages.size()) return Data::erased();
  return b->pages[p.page][p.unit];
}

void Nand::count(const Data& d, int delta) {
  if (d.kind != Data::kToken) return;
  auto& c = copies_[d.token];
  c += delta;
  if (c == 0) copies_.erase(d.token);
}

void Nand::set_unit(const Pua& p, const Data& d) {
  Block& b = block(p.die, p.plane, p.block);
  if (b.pages.size() < geom_.pages) {
    b.pages.resize(geom_.pages);
    for (auto& pg : b.pages)
      for (auto& u : pg)
        if (u.kind == Data::kNone) u = Data::erased();
  }
  count(b.pages[p.page][p.unit], -1);
  b.pages[p.page][p.unit] = d;
  count(d, +1);
}

void Nand::erase(unsigned die, unsigned plane, unsigned blk) {
  Block& b = block(die, plane, blk);
  for (auto& pg : b.pages)
    for (auto& u : pg) {
      count(u, -1);
      u = Data::erased();
    }
  b.next_page = 0;
  b.stripped_from = -1;
  b.erases++;
  fences_.erase(key(die, plane, blk));
}

void Nand::fence_fault(const std::string& where, const std::string& what) {
  fence_fault_count++;
  if (!defer_fence_faults) {
    g_check.fail(where, what);
    return;
  }
  g_check.note("deferred failure: " + where + ": " + what);
  if (fence_faults.size() < 8) fence_faults.push_back(what);
}

bool Nand::is_bad(unsigned die, unsigned plane, unsigned blk) const {
  const Block* b = find_block(die, plane, blk);
  return b && (b->factory_bad || b->grown_bad);
}

std::vector<std::array<unsigned, 3>> Nand::factory_bad_list() const {
  std::vector<std::array<unsigned, 3>> out;
  for (auto& kv : blocks_)
    if (kv.second.factory_bad)
      out.push_back({kv.first >> 12, (kv.first >> 10) & 3, kv.first & 0x3FF});
  return out;
}

// ---------------------------------------------------------------------------
// Channel controller
// ---------------------------------------------------------------------------

ChannelCtrl::ChannelCtrl(unsigned channel, Nand& nand, BufferManager& bufs, Ddr& ddr,
                         const NandTiming& t, FaultPlan& faults, uint64_t seed)
    : channel_(channel), nand_(nand), bufs_(bufs), ddr_(ddr), t_(t), faults_(faults),
      rng_(seed * 131 + channel) {}

bool ChannelCtrl::idle() const {
  if (in_op_ || !stq_.empty()) return false;
  for (auto& d : dies_)
    if (d.main_busy || d.reads_outstanding || !d.queued.empty()) return false;
  return true;
}

unsigned ChannelCtrl::busy_dies() const {
  unsigned n = 0;
  for (auto& d : dies_)
    if (d.main_busy) n++;
  return n;
}

std::string ChannelCtrl::describe(uint64_t now) const {
  static const char* kinds[] = {"?", "READ", "PROGRAM", "ERASE", "SUSPEND", "RESUME"};
  std::string s = strf("channel %u: %zu statuses waiting for s_nstat_ready%s", channel_, stq_.size(),
                       in_op_ ? ", inside an operation's beats" : "");
  for (unsigned i = 0; i < 8; i++) {
    const Die& d = dies_[i];
    if (!d.main_busy && !d.reads_outstanding && d.queued.empty()) continue;
    const NandOp& m = d.main;
    s += strf("\n    die %u: %s op %04x at %s accepted %llu, %s%s, %u side operations, %zu queued", m.die,
              m.kind <= 5 ? kinds[m.kind] : "?", m.opid, m.pua.str().c_str(), (unsigned long long)m.accepted_at,
              d.main_running ? (d.suspended ? "suspended" : strf("running until %llu", (unsigned long long)m.done_at).c_str())
                             : "done, status not taken",
              d.window ? ", inside a SUSPEND window" : "", d.reads_outstanding, d.queued.size());
  }
  (void)now;
  return s;
}

void ChannelCtrl::drive(bool& nand_ready, bool& nstat_valid, uint32_t& nstat_data) {
  ready_ = !rng_.percent(backpressure_);
  nand_ready = ready_;
  if (!st_held_ && !stq_.empty() && !rng_.percent(backpressure_)) st_held_ = true;
  nstat_valid = st_held_;
  nstat_data = st_held_ ? stq_.front().word : 0;
}

void ChannelCtrl::status(const NandOp& op) {
  uint32_t w = (op.opid & 0xFFFF) | ((op.status & 0xF) << 16) | ((op.die & 0x3F) << 20) |
               ((op.fail_plane & 3) << 26);
  stq_.push_back({w, op.die, op.side, op});
}

void ChannelCtrl::do_read(NandOp& op) {
  const Geometry& g = nand_.geometry();
  Data d = nand_.unit(op.pua);
  // ERASED follows what the array holds, not what a read hook makes of the content
  bool erased = d.kind == Data::kErased;
  if (faults_.read_hook) faults_.read_hook(op, d);
  bool bad_addr = op.pua.die >= g.dies || op.pua.plane >= g.planes || op.pua.block >= g.blocks ||
                  op.pua.page >= g.pages;
  if (bad_addr) g_check.fail(strf("nand ch%u", channel_), "READ outside the geometry at " + op.pua.str());
  bool fail = d.kind == Data::kCorrupt || faults_.uncorrectable_at.count(op.pua.encode()) ||
              ((faults_.unreadable_dies >> op.pua.die) & 1) ||
              (faults_.uncorrectable_rate > 0 && rng_.chance(faults_.uncorrectable_rate));
  op.status = fail ? kNsUncorrectable : erased ? kNsErased : kNsOk;
  if (fail) nand_.stats.uncorrectable++;
  if (!fail && erased) nand_.stats.erased_reads++;
  nand_.stats.read_ops++;
  if (op.refs.empty()) return;
  bool to_ddr = op.refs[0].first;
  uint32_t ref = op.refs[0].second;
  if (to_ddr) {
    if (!fail) ddr_.write_unit(ref, *d.as_blob());
  } else {
    bufs_.put(ref, fail ? Data::media() : d);
    bufs_.read_from[ref] = op.pua.encode();
  }
}

void ChannelCtrl::do_program(NandOp& op) {
  // A DDR source that changed after its beat was taken is reported, with the later content
  for (size_t i = 0; i < op.refs.size() && i < op.data.size(); i++) {
    if (!op.refs[i].first) continue;
    BlobPtr now = ddr_.read_unit(op.refs[i].second);
    if (op.data[i].blob && *now != *op.data[i].blob) {
      ddr_changed++;
      if (log_ddr_changes)
        g_check.note(strf("nand ch%u: DDR unit 0x%08x changed between PROGRAM op %04x's beat and its end", channel_,
                          op.refs[i].second, op.opid));
      if (late_ddr_data) op.data[i] = Data::of_blob(now);
    }
  }
  unsigned idx = 0;
  unsigned fail_plane = 0;
  bool fail = false;
  if (faults_.program_hook && faults_.program_hook(op, fail_plane)) fail = true;
  if (!fail && faults_.program_fail_rate > 0 && rng_.chance(faults_.program_fail_rate)) {
    fail = true;
    for (unsigned p = 0; p < 4; p++)
      if ((op.pmask >> p) & 1) fail_plane = p;
  }
  for (unsigned p = 0; p < 4; p++) {
    if (!((op.pmask >> p) & 1)) continue;
    for (unsigned u = 0; u < 4; u++, idx++) {
      Pua a = op.pua;
      a.plane = p;
      a.unit = u;
      Data d = idx < op.data.size() ? op.data[idx] : Data::corrupt();
      if (fail && p == fail_plane) d = Data::corrupt();
      // all ones from a buffer that held an erased read, but programmed
      if (d.kind == Data::kErased) d = Data::of_blob(d.as_blob());
      d.life = nand_.life;
      nand_.set_unit(a, d);
    }
    if (fail && p == fail_plane) nand_.block(op.pua.die, p, op.pua.block).grown_bad = true;
  }
  if (fail) {
    for (unsigned p = 0; p < nand_.geometry().planes; p++) {
      if (p == fail_plane) continue;
      Nand::Block& b = nand_.block(op.pua.die, p, op.pua.block);
      if (b.stripped_from < 0) b.stripped_from = int(op.pua.page) + 1;
    }
  }
  op.status = fail ? kNsProgramFail : kNsOk;
  op.fail_plane = fail ? fail_plane : 0;
  if (fail) nand_.stats.program_fails++;
}

void ChannelCtrl::do_erase(NandOp& op) {
  unsigned fail_plane = 0;
  bool fail = false;
  if (faults_.erase_hook && faults_.erase_hook(op, fail_plane)) fail = true;
  if (!fail && faults_.erase_fail_rate > 0 && rng_.chance(faults_.erase_fail_rate)) {
    fail = true;
    for (unsigned p = 0; p < 4; p++)
      if ((op.pmask >> p) & 1) fail_plane = p;
  }
  for (unsigned p = 0; p < 4; p++) {
    if (!((op.pmask >> p) & 1)) continue;
    if (fail && p == fail_plane) {
      nand_.block(op.pua.die, p, op.pua.block).grown_bad = true;
      continue;
    }
    nand_.erase(op.pua.die, p, op.pua.block);
  }
  op.status = fail ? kNsEraseFail : kNsOk;
  op.fail_plane = fail ? fail_plane : 0;
  if (fail) nand_.stats.erase_fails++;
  nand_.stats.erase_ops++;
}

void ChannelCtrl::start(Die& d, NandOp& op, uint64_t now) {
  op.started = true;
  uint64_t units = op.refs.size();
  if (op.kind == kNkRead) {
    // A unit of the page already in the page register costs only the transfer
    bool hit = d.page_valid && d.page_block == op.pua.block && d.page_page == op.pua.page &&
               d.page_plane == op.pua.plane;
    if (hit) nand_.stats.register_hits++;
    d.page_valid = true;
    d.page_block = op.pua.block;
    d.page_page = op.pua.page;
    d.page_plane = op.pua.plane;
    uint64_t ready = now + (hit ? 0 : t_.t_read);
    uint64_t xfer = std::max(ready, bus_free_at_);
    bus_free_at_ = xfer + t_.t_xfer;
    op.done_at = bus_free_at_;
  } else if (op.kind == kNkProgram) {
    d.page_valid = false;
    uint64_t xfer = std::max(now, bus_free_at_);
    bus_free_at_ = xfer + t_.t_xfer * units;
    op.done_at = bus_free_at_ + t_.t_prog;
  } else {
    d.page_valid = false;
    op.done_at = now + t_.t_erase;
  }
  if (faults_.delay_hook) op.done_at += faults_.delay_hook(op);
}

void ChannelCtrl::finish(Die& d, NandOp& op, uint64_t now) {
  (void)d;
  if (op.kind == kNkRead) do_read(op);
  if (op.kind == kNkProgram) {
    do_program(op);
    auto it = nand_.programs_in_flight.find(op.pua.block);
    if (it != nand_.programs_in_flight.end() && --it->second == 0)
      nand_.programs_in_flight.erase(it);
    if (on_program_done) on_program_done(op, now);
  }
  if (op.kind == kNkErase) do_erase(op);
  status(op);
}

void ChannelCtrl::accept_op(NandOp& op, uint64_t now) {
  const Geometry& g = nand_.geometry();
  std::string where = strf("nand ch%u", channel_);
  if (log) {
    static const char* kinds[] = {"?", "READ", "PROGRAM", "ERASE", "SUSPEND", "RESUME"};
    std::string refs;
    for (auto& r : op.refs) refs += strf(" %s%08x", r.first ? "ddr:" : "h:", r.second);
    fprintf(stderr, "[%llu] nand ch%u %s op %04x %s mask %x%s\n", (unsigned long long)now, channel_,
            op.kind <= 5 ? kinds[op.kind] : "?", op.opid, op.pua.str().c_str(), op.pmask, refs.c_str());
  }
  op.accepted_at = now;
  op.serial = serial_++;
  if (op.die % 8 != channel_) g_check.fail(where, strf("operation for die %u on channel %u", op.die, channel_));
  if (op.die >= g.dies) g_check.fail(where, strf("operation for die %u past the geometry", op.die));
  Die& d = die_state(op.die);

  if (op.kind == kNkSuspend) {
    d.window = true;
    if (d.main_running && !d.suspended && op.die == d.main.die &&
        (d.main.kind == kNkProgram || d.main.kind == kNkErase)) {
      d.suspended = true;
      d.resume_pending = false;
      d.main.remaining = d.main.done_at > now ? d.main.done_at - now : 0;
      nand_.stats.suspends++;
    }
    return;
  }
  if (op.kind == kNkResume) {
    if (d.window && d.reads_outstanding)
      g_check.fail(where, strf("RESUME sent to die %u before the status of an operation sent after its SUSPEND",
                               op.die));
    d.window = false;
    if (d.suspended) d.resume_pending = true;
    return;
  }

  // Inside a SUSPEND window READs, and PROGRAMs while an ERASE is held, run one at a time
  bool ops_busy = d.main_busy || d.reads_outstanding;
  bool in_window = d.window || d.suspended;
  bool erase_held = d.main_busy && d.main.kind == kNkErase;
  bool side = false;
  if (op.kind == kNkRead && on_op) on_op(op, now);
  if (op.kind == kNkRead && (in_window || ops_busy)) {
    if (!in_window)
      g_check.fail(where, strf("READ op %04x sent to die %u with another operation outstanding and no SUSPEND",
                               op.opid, op.die));
    else if (d.reads_outstanding)
      g_check.fail(where, strf("READ op %04x sent to die %u inside a SUSPEND window before the previous "
                               "operation's status", op.opid, op.die));
    side = true;
  } else if (op.kind == kNkProgram && in_window && d.main_busy) {
    if (!erase_held)
      g_check.fail(where, strf("PROGRAM op %04x sent to die %u inside a SUSPEND window of a %s", op.opid, op.die,
                               d.main.kind == kNkProgram ? "PROGRAM" : "READ"));
    else if (d.reads_outstanding)
      g_check.fail(where, strf("PROGRAM op %04x sent to die %u inside a SUSPEND window before the previous "
                               "operation's status", op.opid, op.die));
    else if (op.pua.block == d.main.pua.block)
      g_check.fail(where, strf("PROGRAM op %04x sent to d%u/b%u while the ERASE of that block is suspended",
                               op.opid, op.die, op.pua.block));
    side = true;
  } else if (op.kind != kNkRead && ops_busy) {
    g_check.fail(where, strf("%s op %04x sent to die %u with another operation outstanding%s",
                             op.kind == kNkProgram ? "PROGRAM" : "ERASE", op.opid, op.die,
                             in_window ? " inside a SUSPEND window" : ""));
  }
  if (side && op.kind == kNkRead) {
    op.side = true;
    d.reads_outstanding++;
    d.reads.push_back(op);
    return;
  }

  if (op.kind == kNkProgram) {
    if (op.pmask == 0 || (op.pmask >> g.planes))
      g_check.fail(where, strf("PROGRAM plane mask %x", op.pmask));
    if (op.pua.block >= g.blocks || op.pua.page >= g.pages)
      g_check.fail(where, "PROGRAM outside the geometry at " + op.pua.str());
    if (op.pua.block == 0 && (op.die >= 4 || op.pmask != 1))
      g_check.fail(where, "PROGRAM to block 0 outside the root candidates: " + op.pua.str());
    for (unsigned p = 0; p < 4; p++) {
      if (!((op.pmask >> p) & 1)) continue;
      Nand::Block& b = nand_.block(op.die, p, op.pua.block);
      if (b.factory_bad) g_check.fail(where, strf("PROGRAM to factory bad block d%u/p%u/b%u", op.die, p, op.pua.block));
      // A PROGRAM whose header went out in the cycle the status was taken, or earlier, was sent before it
      const Nand::Fence* f = nand_.fence_of(op.die, p, op.pua.block);
      if (f && f->taken_at < op.header_at)
        nand_.fence_fault(where, strf("cycle %llu PROGRAM op %04x to d%u/b%u page %u mask %x includes plane %u, "
                                      "whose PROGRAM_FAIL at page %u (op %04x) the block took at cycle %llu",
                                      (unsigned long long)op.header_at, op.opid, op.die, op.pua.block, op.pua.page,
                                      op.pmask, p, f->page, f->opid, (unsigned long long)f->taken_at));
      if (op.pua.page < b.next_page)
        g_check.fail(where, strf("PROGRAM to written page d%u/p%u/b%u/pg%u (next %u)", op.die, p,
                                 op.pua.block, op.pua.page, b.next_page));
      else if (op.pua.page > b.next_page)
        g_check.fail(where, strf("PROGRAM out of order d%u/p%u/b%u/pg%u (next %u)", op.die, p,
                                 op.pua.block, op.pua.page, b.next_page));
      b.next_page = op.pua.page + 1;
    }
    nand_.programs_in_flight[op.pua.block]++;
    nand_.stats.program_ops++;
    for (size_t i = 0; i < op.refs.size(); i++) {
      nand_.stats.units_programmed++;
      if (op.refs[i].first)
        nand_.stats.units_from_ddr++;
      else
        nand_.stats.units_from_handle++;
      if (!op.refs[i].first && op.refs[i].second == pad_handle_) nand_.stats.units_pad++;
      if (!op.refs[i].first && is_gc_handle(op.refs[i].second)) nand_.stats.units_gc++;
      if (op.data[i].kind == Data::kBlob && journal_magic_) {
        uint32_t m;
        memcpy(&m, op.data[i].blob->data(), 4);
        if (m == journal_magic_) nand_.stats.units_journal++;
      }
    }
  }
  if (op.kind == kNkErase) {
    if (op.pmask == 0 || (op.pmask >> g.planes))
      g_check.fail(where, strf("ERASE plane mask %x", op.pmask));
    if (op.pua.block == 0 && (op.die >= 4 || op.pmask != 1))
      g_check.fail(where, "ERASE of block 0 outside the root candidates: " + op.pua.str());
    auto it = nand_.programs_in_flight.find(op.pua.block);
    if (it != nand_.programs_in_flight.end())
      g_check.fail(where, strf("ERASE of d%u/b%u while %u programs to superblock %u are in flight",
                               op.die, op.pua.block, it->second, op.pua.block));
    for (unsigned p = 0; p < 4; p++) {
      if (!((op.pmask >> p) & 1)) continue;
      if (nand_.find_block(op.die, p, op.pua.block) &&
          nand_.find_block(op.die, p, op.pua.block)->factory_bad)
        g_check.fail(where, strf("ERASE of factory bad block d%u/p%u/b%u", op.die, p, op.pua.block));
      if (on_erase) on_erase(op.die, p, op.pua.block);
    }
  }

  if (on_op && op.kind != kNkRead) on_op(op, now);
  if (side) {
    op.side = true;
    d.reads_outstanding++;
    d.reads.push_back(op);
    nand_.stats.suspended_programs++;
    return;
  }
  if (d.main_busy) {
    d.queued.push_back(op);
    return;
  }
  d.main_busy = true;
  d.main_running = true;
  d.suspended = false;
  d.resume_pending = false;
  d.main = op;
  start(d, d.main, now);
}

void ChannelCtrl::edge(bool nand_valid, uint64_t nand_data, bool nand_ready, bool nstat_valid,
                       bool nstat_ready, uint64_t now) {
  std::string where = strf("nand ch%u", channel_);

  // Status taken by the block
  if (nstat_valid && nstat_ready) {
    Status& s = stq_.front();
    if (log)
      fprintf(stderr, "[%llu] nand ch%u status %08x\n", (unsigned long long)now, channel_, s.word);
    Die& d = die_state(s.die);
    // Root candidates (block 0) are outside the fence rule, which covers data and map/journal blocks
    if (s.op.kind == kNkProgram && s.op.status == kNsProgramFail && s.op.pua.block != 0) {
      Nand::Fence f;
      f.taken_at = now;
      f.page = s.op.pua.page;
      f.opid = s.op.opid;
      nand_.fence(s.op.die, s.op.fail_plane, s.op.pua.block, f);
    }
    if (s.suspend_read) {
      if (d.reads_outstanding) d.reads_outstanding--;
    } else {
      d.main_busy = false;
    }
    stq_.pop_front();
    st_held_ = false;
  }

  // Command beats
  if (nand_valid && nand_ready) {
    unsigned kind = unsigned(nand_data >> 60) & 0xF;
    if (!in_op_) {
      NandOp op;
      op.kind = kind;
      op.pmask = unsigned(nand_data >> 56) & 0xF;
      op.opid = unsigned(nand_data >> 32) & 0xFFFF;
      op.pua = Pua::decode(uint32_t(nand_data));
      op.die = op.pua.die;
      op.header_at = now;
      switch (kind) {
        case kNkRead:
          beats_left_ = 1;
          break;
        case kNkProgram:
          beats_left_ = 4 * __builtin_popcount(op.pmask);
          break;
        case kNkErase:
        case kNkSuspend:
        case kNkResume:
          beats_left_ = 0;
          break;
        default:
          g_check.fail(where, strf("header beat of unknown kind %u: %016llx", kind,
                                   (unsigned long long)nand_data));
          beats_left_ = 0;
          op.kind = 0;
      }
      cur_ = op;
      if (kind == kNkRead && on_read_header) on_read_header(op, now);
      if (beats_left_ == 0) {
        if (op.kind) accept_op(cur_, now);
      } else {
        in_op_ = true;
      }
    } else {
      if (kind != kNkData)
        g_check.fail(where, strf("expected a data beat, got kind %u", kind));
      bool ddr = (nand_data >> 59) & 1;
      bool last = (nand_data >> 58) & 1;
      uint32_t ref = uint32_t(nand_data);
      beats_left_--;
      if (last != (beats_left_ == 0))
        g_check.fail(where, strf("data beat last flag %d with %u beats to go", last, beats_left_));
      cur_.refs.push_back({ddr, ref});
      if (cur_.kind == kNkProgram) {
        Data d;
        if (ddr) {
          if (ref >> 28)
            g_check.fail(where, strf("PROGRAM data beat names DDR unit 0x%08x, past the 40-bit DDR space", ref));
          d = Data::of_blob(ddr_.read_unit(ref));
        } else {
          d = bufs_.get(ref);
          if (d.kind != Data::kToken && d.kind != Data::kBlob) {
            g_check.fail(where, strf("PROGRAM source handle 0x%08x holds %s", ref, d.str().c_str()));
            d = Data::corrupt();
          }
        }
        cur_.data.push_back(d);
      }
      if (beats_left_ == 0) {
        in_op_ = false;
        accept_op(cur_, now);
      }
    }
  }

  // Operations in progress
  for (auto& d : dies_) {
    if (!d.main_busy && !d.queued.empty()) {
      d.main_busy = true;
      d.main_running = true;
      d.suspended = false;
      d.main = d.queued.front();
      d.queued.pop_front();
      start(d, d.main, now);
    }
    if (d.main_running && !d.suspended && d.main.done_at <= now) {
      d.main_running = false;
      finish(d, d.main, now);
    }
    if (!d.reads.empty()) {
      NandOp& r = d.reads.front();
      if (!r.started) start(d, r, now);
      if (r.done_at <= now) {
        NandOp done = r;
        d.reads.pop_front();
        finish(d, done, now);
      }
    }
    if (d.suspended && d.reads.empty() && d.resume_pending) {
      d.suspended = false;
      d.resume_pending = false;
      d.page_valid = false;
      d.main.done_at = now + d.main.remaining;
    }
  }
}

void ChannelCtrl::power_loss() {
  // Programs not yet acknowledged leave their pages unreadable
  for (auto& d : dies_) {
    for (auto& side : d.reads) {
      if (side.kind != kNkProgram) continue;
      for (unsigned p = 0; p < 4; p++) {
        if (!((side.pmask >> p) & 1)) continue;
        for (unsigned u = 0; u < 4; u++) {
          Pua a = side.pua;
          a.plane = p;
          a.unit = u;
          nand_.set_unit(a, Data::corrupt());
        }
      }
    }
    if (d.main_busy && d.main.kind == kNkProgram) {
      for (unsigned p = 0; p < 4; p++) {
        if (!((d.main.pmask >> p) & 1)) continue;
        for (unsigned u = 0; u < 4; u++) {
          Pua a = d.main.pua;
          a.plane = p;
          a.unit = u;
          nand_.set_unit(a, Data::corrupt());
        }
      }
    }
    if (d.main_busy && d.main.kind == kNkErase && d.main_running) {
      for (unsigned p = 0; p < 4; p++) {
        if (!((d.main.pmask >> p) & 1)) continue;
        Nand::Block& b = nand_.block(d.main.die, p, d.main.pua.block);
        for (unsigned pg = 0; pg < b.pages.size(); pg++)
          for (unsigned u = 0; u < 4; u++) {
            Pua a = d.main.pua;
            a.plane = p;
            a.page = pg;
            a.unit = u;
            nand_.set_unit(a, Data::corrupt());
          }
        b.next_page = nand_.geometry().pages;
      }
    }
    d = Die();
  }
  nand_.programs_in_flight.clear();
  nand_.clear_fences();
  stq_.clear();
  st_held_ = false;
  in_op_ = false;
}

}  // namespace bft
