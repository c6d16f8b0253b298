// Directed top-level tests for cover points that the other tests leave unhit
#include <algorithm>
#include <map>

#include "bft_regs.h"
#include "jformat.h"
#include "testlib.h"
#include "workload.h"

namespace bft {

namespace {

void reg_write(Env& e, uint32_t addr, uint32_t v, const char* name) {
  bool err = false;
  e.fw.write(addr, v, &err);
  require(!err, strf("APB write of %s (0x%03x) returns an error", name, addr));
}

// Superblock table through the debug window, for stall reports: sb:state/valid/erases
std::string sbt_dump(Env& e) {
  std::string s = "\n  superblocks (state/valid/erases):";
  for (unsigned sb = 1; sb < e.geom.blocks && sb < 64; sb++) {
    Firmware::SbEntry x = e.fw.sb_entry(sb);
    s += strf(" %u:%u/%u/%u", sb, x.state, x.valid, x.erases);
  }
  return s;
}

// Random single-unit writes over namespace 1, with config completions polled and a stall watchdog
void write_random(Env& e, uint64_t units, Rng& rng, uint32_t from = 0, uint32_t to = 0) {
  if (!to) to = uint32_t(e.ref.ns_size(1));
  uint64_t n = 0, last_units = e.host.stats.units_written, last_progress = e.cycle;
  while (n < units) {
    if (e.host.pending() == 0 && e.host.in_flight() < e.host.qd) {
      e.host.write(1, from + uint32_t(rng.below(to - from)), 1);
      n++;
    }
    e.tick();
    if (!e.fw.live_ops.empty() && (e.cycle & 63) == 0) e.fw.poll_completions();
    if (e.host.stats.units_written != last_units) {
      last_units = e.host.stats.units_written;
      last_progress = e.cycle;
    }
    if (e.cycle - last_progress > 200000)
      throw TestFail(strf("host writes stalled for 200,000 cycles after %llu units (FREE_SBS %u, GC_VICTIMS %llu, "
                          "GC_ERASES %llu)\n",
                          (unsigned long long)last_units, e.fw.read(BFT_REG_FREE_SBS),
                          (unsigned long long)e.fw.counter(BFT_CNT_GC_VICTIMS),
                          (unsigned long long)e.fw.counter(BFT_CNT_GC_ERASES)) +
                     e.hang_report() + sbt_dump(e));
  }
}

// Random writes until GC has relocated a unit, at most `fills` times the namespace
void write_until_gc(Env& e, Rng& rng, unsigned fills = 12) {
  uint64_t limit = fills * e.ref.ns_size(1), n = 0;
  while (e.nand.stats.units_gc == 0) {
    require(n < limit, strf("GC relocated nothing in %llu random writes", (unsigned long long)n));
    write_random(e, 128, rng);
    n += 128;
  }
}

uint64_t latest_of_unit(Env& e, const Data& d, unsigned& ns, uint32_t& lba) {
  const TokenInfo* ti = d.kind == Data::kToken ? e.ref.token_info(d.token) : nullptr;
  if (!ti) return 0;
  ns = ti->ns;
  lba = ti->lba;
  return e.ref.latest(ns, lba) == d.token ? d.token : 0;
}

// A block that holds host data, so a READ of it into DDR is a GC summary read
bool data_block(Env& e, const Pua& p) {
  const Nand::Block* b = e.nand.find_block(p.die, p.plane, p.block);
  if (!b) return false;
  for (unsigned pg = 0; pg < b->pages.size() && pg < b->next_page; pg++)
    for (unsigned u = 0; u < 4; u++)
      if (b->pages[pg][u].kind == Data::kToken) return true;
  return false;
}

// Drops every injected uncorrectable PUA of a block as it is erased, so its next life reads back
void clear_marks_on_erase(Env& e, const NandOp& op) {
  auto& marks = e.faults.uncorrectable_at;
  for (auto it = marks.begin(); it != marks.end();) {
    Pua p = Pua::decode(*it);
    if (p.die == op.die && p.block == op.pua.block && ((op.pmask >> p.plane) & 1))
      it = marks.erase(it);
    else
      ++it;
  }
}

// ---------------------------------------------------------------------------
// GC faults
// ---------------------------------------------------------------------------

// Relocation reads of live units and summary reads of data victims made uncorrectable. A relocated
// unit that cannot be read must read back as MEDIA (its entry is LOST) until the host writes it again;
// a victim whose summary cannot be read is scanned through the map instead.
void t_cov_gc_uncorrectable(Env& e) {
  const unsigned kParkBlock = 1000;
  small_pool(e);
  boot(e);
  Rng rng(e.opt.seed);
  e.host.qd = 64;
  struct Lost {
    unsigned ns;
    uint32_t lba;
    uint64_t token;
  };
  std::vector<Lost> lost;
  unsigned summaries = 0;
  bool arm = true;
  e.on_nand_op = [&](const NandOp& op, uint64_t) {
    if (op.kind == kNkErase) {
      clear_marks_on_erase(e, op);
      return;
    }
    if (!arm || op.kind != kNkRead || op.refs.empty()) return;
    if (gc_read(e, op)) {
      if (lost.size() >= 3) return;
      unsigned ns;
      uint32_t lba;
      uint64_t token = latest_of_unit(e, e.nand.unit(op.pua), ns, lba);
      if (!token) return;
      e.faults.uncorrectable_at.insert(op.pua.encode());
      // The testbench's erase check knows no LOST entry, so a copy of the lost token is parked on a
      // block past the geometry until the LBA is written again
      Pua park;
      park.block = kParkBlock;
      park.page = unsigned(lost.size()) / 4;
      park.unit = unsigned(lost.size()) % 4;
      e.nand.set_unit(park, Data::of_token(token));
      lost.push_back({ns, lba, token});
      g_check.note(strf("relocation READ of ns %u lba 0x%x at %s made uncorrectable", ns, lba, op.pua.str().c_str()));
    } else if (op.refs[0].first && summaries < 2 && data_block(e, op.pua)) {
      e.faults.uncorrectable_at.insert(op.pua.encode());
      summaries++;
      g_check.note(strf("summary READ at %s made uncorrectable", op.pua.str().c_str()));
    }
  };
  write_until_gc(e, rng);
  uint64_t limit = 8 * e.ref.ns_size(1);
  for (uint64_t n = 0; (lost.size() < 3 || summaries < 2) && n < limit; n += 256) write_random(e, 256, rng);
  arm = false;
  e.drain(2000000);
  require(!lost.empty(), "no relocation READ of a live unit was seen");
  require(summaries > 0, "no summary READ of a data victim was seen");

  // Entries that nothing overwrote since are LOST and read as MEDIA
  unsigned expect_lost = 0;
  for (auto& l : lost) {
    if (e.ref.latest(l.ns, l.lba) != l.token) continue;
    expect_lost++;
    Cmd c;
    c.opc = kOpcRead;
    c.ns = l.ns;
    c.lba = l.lba;
    c.count = 1;
    c.lenient = true;
    CmdPtr r = e.host.submit(c);
    e.wait_done(r);
    require(r->status == kStOk && r->seen.size() == 1 && r->seen[0] == ~0ull,
            strf("READ of ns %u lba 0x%x after its relocation READ failed: status %u, outcome %s, expected MEDIA",
                 l.ns, l.lba, r->status,
                 r->seen.empty() ? "none" : r->seen[0] == 0 ? "ZERO" : strf("token %016llx",
                                                                            (unsigned long long)r->seen[0]).c_str()));
    e.host.write(l.ns, l.lba, 1);
  }
  for (size_t i = 0; i < lost.size(); i++) {
    Pua park;
    park.block = kParkBlock;
    park.page = unsigned(i) / 4;
    park.unit = unsigned(i) % 4;
    e.nand.set_unit(park, Data::erased());
  }
  uint64_t gc_lost = e.fw.counter(BFT_CNT_GC_LOST);
  require(gc_lost >= expect_lost, strf("GC_LOST is %llu with %u entries lost", (unsigned long long)gc_lost, expect_lost));
  e.drain(2000000);
  e.on_nand_op = nullptr;
  e.faults.uncorrectable_at.clear();
  e.audit("end");
}

// Cost-benefit victims, and commits posted while the free pool is below GC_TUNE low
void t_cov_gc_cost_benefit(Env& e) {
  small_pool(e);
  boot(e);
  gc_tune(e, kTightLow, kTightHigh, kTightReserve, 1);
  Rng rng(e.opt.seed);
  e.host.qd = 64;
  write_until_gc(e, rng);
  std::vector<CfgPtr> posted;
  uint64_t limit = 6 * e.ref.ns_size(1);
  for (uint64_t n = 0; posted.size() < 4 && n < limit; n += 64) {
    write_random(e, 64, rng);
    bool idle = true;
    for (auto& c : posted) idle = idle && c->done;
    if (idle && e.fw.read(BFT_REG_FREE_SBS) < kTightLow)
      posted.push_back(e.fw.cfg_post(kCfgGcTune, 0, tune_word(kTightLow, kTightHigh, kTightReserve), 1));
  }
  require(!posted.empty(), "the free pool never went below GC_TUNE low");
  e.run_until(
      [&] {
        if ((e.cycle & 63) == 0) e.fw.poll_completions();
        for (auto& c : posted)
          if (!c->done) return false;
        return true;
      },
      400000, "GC_TUNE completions");
  for (auto& c : posted)
    require(c->status() == kCfgsOk && c->t_done - c->t_accept <= 50000,
            strf("GC_TUNE posted below low completed with status %u after %llu cycles", c->status(),
                 (unsigned long long)(c->t_done - c->t_accept)));
  write_random(e, e.ref.ns_size(1), rng);
  e.drain(2000000);
  read_all(e);
  e.audit("end");
}

// One erase failure, in the first erase after boot (a superblock being taken), on a pool with room
// for one grown bad block: the block is marked bad, the take goes on, and GC runs on the smaller pool
void t_cov_erase_fail(Env& e) {
  small_pool(e, 4, 0, 1);
  boot(e);
  Rng rng(e.opt.seed);
  e.host.qd = 64;
  bool arm = true;
  unsigned fired = 0;
  e.faults.erase_hook = [&](const NandOp& op, unsigned& plane) {
    if (!arm || fired || op.pua.block == 0) return false;
    for (unsigned p = 0; p < 4; p++)
      if ((op.pmask >> p) & 1) {
        plane = p;
        break;
      }
    fired++;
    g_check.note(strf("ERASE_FAIL injected at die %u block %u plane %u", op.die, op.pua.block, plane));
    return true;
  };
  write_until_gc(e, rng);
  for (uint64_t n = 0; !fired && n < 4 * e.ref.ns_size(1); n += 256) write_random(e, 256, rng);
  require(fired == 1, "no erase of a data superblock ran");
  arm = false;
  write_random(e, e.ref.ns_size(1), rng);
  e.drain(2000000);
  e.faults.erase_hook = nullptr;
  uint64_t fails = e.fw.counter(BFT_CNT_ERASE_FAILS);
  require(fails == 1, strf("ERASE_FAILS is %llu after one erase failure", (unsigned long long)fails));
  read_all(e);
  e.audit("end");
}

// The smallest GC buffer pool the register takes (32 handles), so GC relocates slowly, the pool
// comes down to the reserve with every host stream open, and pacing holds host writes there. Every
// write must still complete and read back.
void t_cov_pool_floor(Env& e) {
  small_pool(e);
  e.fw.before_replay = [&] { reg_write(e, BFT_REG_GC_BUF_COUNT, 32, "GC_BUF_COUNT"); };
  boot(e);
  e.fw.before_replay = nullptr;
  for (unsigned s = 0; s < 4; s++) e.fw.cfg(kCfgStreamMap, 0, s, s);
  Rng rng(e.opt.seed);
  e.host.qd = 64;
  write_until_gc(e, rng);
  unsigned floor_seen = 0;
  uint64_t stalls0 = e.fw.counter(BFT_CNT_PACE_STALLS);
  for (int burst = 0; burst < 64 && floor_seen < 4; burst++) {
    write_random(e, 128, rng);
    if (e.fw.read(BFT_REG_FREE_SBS) <= kTightReserve) floor_seen++;
  }
  uint64_t stalls = e.fw.counter(BFT_CNT_PACE_STALLS) - stalls0;
  g_check.note(strf("pool at the reserve in %u samples, %llu pacing stalls", floor_seen, (unsigned long long)stalls));
  require(floor_seen > 0, "the free pool never came down to the reserve with 32 GC buffer handles");
  e.drain(2000000);
  read_all(e);
  e.audit("end");
}

// Superblock 2 has planes 1 to 3 factory bad on every die, and the erase of plane 0 fails on every
// die when it is first taken, so it ends with no good block and is retired; the take goes on with
// the next superblock
void t_cov_sb_retired(Env& e) {
  const unsigned sb = 2;
  for (unsigned d = 0; d < e.geom.dies; d++)
    for (unsigned p = 1; p < 4; p++) e.nand.mark_factory_bad(d, p, sb);
  unsigned fired = 0;
  e.faults.erase_hook = [&](const NandOp& op, unsigned& plane) {
    if (op.pua.block != sb || !(op.pmask & 1)) return false;
    plane = 0;
    fired++;
    return true;
  };
  boot(e);
  e.host.qd = 64;
  for (uint32_t l = 0; l < 6144; l += 32) {
    while (e.host.pending() || e.host.in_flight() >= e.host.qd) e.tick();
    e.host.write(1, l, 32, (l >> 5) & 1);
  }
  auto f = e.host.flush();
  e.wait_done(f, 2000000);
  e.drain(2000000);
  e.faults.erase_hook = nullptr;
  require(fired == e.geom.dies, strf("%u erases of superblock %u failed, expected one per die", fired, sb));
  uint64_t retired = counter(e, BFT_CNT_SB_RETIRED, "SB_RETIRED");
  uint64_t grown = counter(e, BFT_CNT_GROWN_BAD, "GROWN_BAD");
  require(retired == 1 && grown == e.geom.dies,
          strf("SB_RETIRED %llu and GROWN_BAD %llu, expected 1 and %u", (unsigned long long)retired,
               (unsigned long long)grown, e.geom.dies));
  Firmware::SbEntry x = e.fw.sb_entry(sb);
  require(x.state == 5, strf("superblock %u is in state %u, expected RETIRED (5)", sb, x.state));
  for (uint32_t l = 0; l < 6144; l += 256) e.host.read(1, l, 256);
  e.drain(2000000);
  e.audit("end");
}

// ---------------------------------------------------------------------------
// Front end and port backpressure
// ---------------------------------------------------------------------------

// Ten large TRIMs of disjoint ranges sent back to back, more than the trim table holds, then reads
// and writes across their ranges
void t_cov_trim_table_full(Env& e) {
  boot(e);
  Rng rng(e.opt.seed);
  e.host.qd = 64;
  const uint32_t span = 8192;
  const unsigned trims = 10;
  require(uint64_t(span) * trims <= e.ref.ns_size(1), "namespace 1 too small for the TRIMs");
  for (unsigned i = 0; i < trims; i++)
    for (uint32_t l = i * span; l < i * span + 256; l += 32) e.host.write(1, l + uint32_t(rng.below(span - 512)), 32);
  auto f = e.host.flush();
  e.wait_done(f, 800000);
  e.drain();
  std::vector<CmdPtr> cmds;
  for (unsigned i = 0; i < trims; i++) cmds.push_back(e.host.trim(1, i * span, span));
  for (unsigned i = 0; i < trims; i++) {
    cmds.push_back(e.host.read(1, i * span + uint32_t(rng.below(span - 64)), 64));
    cmds.push_back(e.host.write(1, i * span + uint32_t(rng.below(span - 8)), 8));
  }
  e.run_until(
      [&] {
        for (auto& c : cmds)
          if (!c->done) return false;
        return true;
      },
      1500000, "the TRIMs and the commands behind them");
  e.drain(1500000);
  for (unsigned i = 0; i < trims; i++) e.host.read(1, i * span, 256);
  e.drain();
  uint64_t done = e.fw.counter(BFT_CNT_TRIMS_DONE);
  require(done >= trims, strf("TRIMS_DONE is %llu after %u TRIMs", (unsigned long long)done, trims));
  e.audit("end");
}

// 32 dies, four on each channel, and short NAND times: program statuses come back faster than the
// allocator walks them, so a channel's status skid fills and s_nstat_ready drops for it
void t_cov_nstat_backpressure(Env& e) {
  e.geom.dies = 32;
  e.geom.blocks = 64;
  e.nand.set_geometry(e.geom);
  boot(e);
  Rng rng(e.opt.seed);
  e.host.qd = 64;
  const uint32_t size = 0x10000;
  for (uint32_t l = 0; l < size; l += 32) {
    while (e.host.pending() || e.host.in_flight() >= e.host.qd) e.tick();
    e.host.write(1, l, 32, unsigned(rng.below(4)));
  }
  for (unsigned i = 0; i < 512; i++) {
    while (e.host.pending() || e.host.in_flight() >= e.host.qd) e.tick();
    uint32_t l = uint32_t(rng.below(size - 8));
    if (i & 1)
      e.host.write(1, l, 8, unsigned(rng.below(4)));
    else
      e.host.read(1, l, 8);
  }
  e.drain(2000000);
  for (uint32_t l = 0; l < size; l += 2048) e.host.read(1, l + uint32_t(rng.below(2048 - 64)), 64);
  e.drain(2000000);
  e.audit("end");
}

// ---------------------------------------------------------------------------
// Die queues and the map/journal stream
// ---------------------------------------------------------------------------

// URGENT_SUSPENDS 0 and a short SUSPEND_WAIT: reads behind an urgent map/journal program (a journal
// unit forced by FLUSH) must wait for it instead of suspending it. The first eight journal programs
// are held 20,000 cycles so that reads meet them on their die.
void t_cov_urgent_suspend(Env& e) {
  boot(e);
  reg_write(e, BFT_REG_URGENT_SUSPENDS, 0, "URGENT_SUSPENDS");
  reg_write(e, BFT_REG_SUSPEND_WAIT, 8, "SUSPEND_WAIT");
  Rng rng(e.opt.seed);
  e.host.qd = 32;
  const uint32_t size = 4096;
  fill_range(e, 0, size);
  e.drain();
  unsigned held = 0;
  e.faults.delay_hook = [&](const NandOp& op) -> uint64_t {
    if (held >= 8 || op.kind != kNkProgram) return 0;
    for (auto& d : op.data)
      if (d.kind == Data::kBlob && d.blob && is_journal_unit(*d.blob)) {
        held++;
        return 20000;
      }
    return 0;
  };
  uint64_t suspends0 = e.fw.counter(BFT_CNT_SUSPENDS);
  uint64_t issued = 0;
  while (issued < 500) {
    if (e.host.pending() == 0 && e.host.in_flight() < e.host.qd) {
      unsigned pick = unsigned(rng.below(100));
      if (pick < 6)
        e.host.flush();
      else if (pick < 30)
        e.host.write(1, size + uint32_t(rng.below(size)), 1);
      else
        e.host.read(1, uint32_t(rng.below(size)), 1);
      issued++;
    }
    e.tick();
  }
  e.drain();
  e.faults.delay_hook = nullptr;
  g_check.note(strf("%u journal programs held, %llu suspends", held,
                    (unsigned long long)(e.fw.counter(BFT_CNT_SUSPENDS) - suspends0)));
  require(held > 0, "no journal unit was programmed while reads ran");
  read_all(e, 2 * size);
  e.audit("end");
}

// A map/journal program fails, and then a program that holds recovery copies of that round fails too.
// Copies are recognised by a journal unit sequence that was already programmed once.
void t_cov_mj_copy_fail(Env& e) {
  boot(e);
  unsigned state = 0;
  std::map<uint32_t, unsigned> seen;
  e.faults.program_hook = [&](const NandOp& op, unsigned& plane) {
    if (state >= 2) return false;
    bool journal = false, copy = false;
    for (size_t i = 0; i < op.data.size(); i++) {
      if (op.data[i].kind != Data::kBlob || !op.data[i].blob || !is_journal_unit(*op.data[i].blob)) continue;
      JournalUnit u;
      if (!parse_journal_unit(*op.data[i].blob, u)) continue;
      journal = true;
      if (seen[u.seq]++) copy = true;
    }
    if (!journal) return false;
    if (state == 0 || copy) {
      for (unsigned p = 0; p < 4; p++)
        if ((op.pmask >> p) & 1) plane = p;
      g_check.note(strf("PROGRAM_FAIL injected on a %s map/journal group at %s", state ? "recovery copy" : "first",
                        op.pua.str().c_str()));
      state++;
      return true;
    }
    return false;
  };
  unsigned checks = 0;
  e.host.on_flush_done = [&](Cmd&) {
    e.durability_check(strf("flush %u", checks));
    checks++;
  };
  Rng rng(e.opt.seed);
  e.host.qd = 32;
  for (int round = 0; round < 24 && state < 2; round++) {
    for (int i = 0; i < 40; i++) e.host.write(1, uint32_t(rng.below(4096)), 4);
    auto f = e.host.flush();
    e.wait_done(f, 800000);
  }
  for (int round = 0; round < 4; round++) {
    for (int i = 0; i < 40; i++) e.host.write(1, uint32_t(rng.below(4096)), 4);
    auto f = e.host.flush();
    e.wait_done(f, 800000);
  }
  e.drain();
  e.faults.program_hook = nullptr;
  require(state == 2, state ? "no recovery copy was programmed after the first map/journal failure"
                            : "no journal unit was programmed, so no failure was injected");
  uint64_t fails = e.fw.counter(BFT_CNT_PROGRAM_FAILS);
  require(fails == 2, strf("PROGRAM_FAILS is %llu after two failed map/journal groups", (unsigned long long)fails));
  read_all(e, 4096 + 4);
  e.audit("end");
}

// ---------------------------------------------------------------------------
// Wear leveling
// ---------------------------------------------------------------------------

// A cold half written once and hot rewrites of the other half, with a low wear-leveling threshold.
// GC holds a wear-leveling victim back while it runs for space, so the hot writes come in bursts
// with idle gaps in which the pool recovers above GC_TUNE high. WL_MOVES must rise and every LBA
// still read back; the bound on the spread is checked elsewhere.
void t_cov_wl_move(Env& e) {
  small_pool(e, 2);
  boot(e);
  reg_write(e, BFT_REG_WL_CTRL, 2 | BFT_WL_CTRL_ENABLE, "WL_CTRL");
  reg_write(e, BFT_REG_WL_RATE, 4000, "WL_RATE");
  Rng rng(e.opt.seed);
  e.host.qd = 48;
  const uint32_t size = uint32_t(e.ref.ns_size(1)), cold = size / 2;
  fill_range(e, 0, cold);
  uint64_t moves = 0;
  for (uint64_t units = 0; moves == 0 && units < 24000; units += 1024) {
    write_random(e, 1024, rng, cold, size);
    e.drain(2000000);
    uint32_t spread = reg(e, BFT_REG_WL_SPREAD, "WL_SPREAD") & 0xFFFF;
    if (spread <= 2) continue;
    for (int wait = 0; wait < 40 && moves == 0; wait++) {
      e.run(2000);
      moves = counter(e, BFT_CNT_WL_MOVES, "WL_MOVES");
    }
  }
  require(moves > 0, "WL_MOVES stayed at zero through 24,000 hot units in bursts with a threshold of 2");
  write_random(e, 2048, rng, cold, size);
  e.drain(2000000);
  read_all(e);
  e.audit("end");
}

}  // namespace

const std::vector<TestDef>& cover_tests() {
  static const std::vector<TestDef> tests = {
      {"cov_gc_uncorrectable", "uncorrectable relocation and summary READs: LOST entries read as MEDIA",
       t_cov_gc_uncorrectable},
      {"cov_gc_cost_benefit", "cost-benefit GC, and GC_TUNE commits while the pool is below low",
       t_cov_gc_cost_benefit},
      {"cov_erase_fail", "an erase failure in a take, then GC on the smaller pool", t_cov_erase_fail},
      {"cov_sb_retired", "a superblock whose last good blocks fail their erase is retired", t_cov_sb_retired},
      {"cov_pool_floor", "relocation reads slowed until pacing holds host writes at the reserve, then recovery",
       t_cov_pool_floor},
      {"cov_trim_table_full", "ten large TRIMs back to back, then reads and writes across them",
       t_cov_trim_table_full},
      {"cov_nstat_backpressure", "32 dies and short NAND times: program statuses back up into s_nstat",
       t_cov_nstat_backpressure},
      {"cov_urgent_suspend", "URGENT_SUSPENDS 0: reads wait behind an urgent map/journal program",
       t_cov_urgent_suspend},
      {"cov_mj_copy_fail", "a map/journal program fails, then a group of its recovery copies", t_cov_mj_copy_fail},
      {"cov_wl_move", "hot and cold halves with a low threshold: WL_MOVES rises, data intact", t_cov_wl_move},
  };
  return tests;
}

}  // namespace bft
