// Top-level tests of GC, commits under traffic and power-cut recovery, and the throughput and
// reconfiguration measurements
#include <algorithm>
#include <cstring>
#include <map>
#include <set>

#include "bft_regs.h"
#include "jformat.h"
#include "reconfig.h"
#include "testlib.h"
#include "workload.h"

namespace bft {

namespace {

void measure_line(const std::string& what, double value, const std::string& unit, const std::string& target) {
  printf("MEASURE %s = %.2f %s, target %s (make %s)\n", what.c_str(), value, unit.c_str(), target.c_str(),
         g_target.c_str());
}

void wait_cmds(Env& e, std::vector<CmdPtr>& cmds, uint64_t limit = 800000) {
  e.run_until(
      [&] {
        for (auto& c : cmds)
          if (!c->done) return false;
        return true;
      },
      limit, strf("%zu commands to complete", cmds.size()));
}

// Operation posted and waited for, with the model following it
unsigned cfg_now(Env& e, unsigned op, unsigned ns, uint32_t a0, uint32_t a1 = 0) {
  uint64_t c = e.fw.cfg(op, ns, a0, a1);
  return Firmware::cfgc_status(c);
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

// Random single-unit writes over the namespace until `units` are submitted, with a stall watchdog
void fill_random(Env& e, uint64_t units, Rng& rng, unsigned streams = 1, unsigned flush_pct = 0) {
  uint64_t n = 0, last_progress = e.cycle, last_units = e.host.stats.units_written;
  uint64_t size = e.ref.ns_size(1);
  while (n < units) {
    if (e.host.pending() == 0 && e.host.in_flight() < e.host.qd) {
      if (flush_pct && rng.percent(flush_pct)) {
        e.host.flush();
      } else {
        e.host.write(1, uint32_t(rng.below(size)), 1, unsigned(rng.below(streams)));
        n++;
      }
    }
    e.tick();
    if (!e.fw.live_ops.empty() && (e.cycle & 63) == 0) e.fw.poll_completions();
    if (e.host.stats.units_written != last_units) {
      last_units = e.host.stats.units_written;
      last_progress = e.cycle;
    }
    if (e.cycle - last_progress > 200000)
      throw TestFail(strf("host writes stalled for 200,000 cycles after %llu units (FREE_SBS %u, GC_VICTIMS %llu, "
                          "GC_RELOCATED %llu, GC_ERASES %llu, PACE_STALLS %llu)\n",
                          (unsigned long long)last_units, e.fw.read(BFT_REG_FREE_SBS),
                          (unsigned long long)e.fw.counter(BFT_CNT_GC_VICTIMS),
                          (unsigned long long)e.fw.counter(BFT_CNT_GC_RELOCATED),
                          (unsigned long long)e.fw.counter(BFT_CNT_GC_ERASES),
                          (unsigned long long)e.fw.counter(BFT_CNT_PACE_STALLS)) +
                     e.hang_report() + sbt_dump(e));
  }
}

// Random writes until GC has relocated a unit. At the tightest capacity the superblocks held out of
// the data pool start free, so GC starts only after about four fills of the namespace.
void fill_to_gc(Env& e, Rng& rng, unsigned streams = 1, unsigned flush_pct = 0) {
  uint64_t limit = 12 * e.ref.ns_size(1), n = 0;
  while (e.nand.stats.units_gc == 0) {
    require(n < limit, strf("GC relocated nothing in %llu random writes", (unsigned long long)n));
    fill_random(e, 128, rng, streams, flush_pct);
    n += 128;
  }
}

// Cut now and recover, with REPLAY itself cut after replay_cut cycles if non-zero
void cut_recover(Env& e, const std::string& label, uint64_t replay_cut = 0) {
  e.power_cut();
  for (;;) {
    try {
      e.recover(label, false, replay_cut);
      return;
    } catch (PowerCutNow&) {
      g_check.note(strf("%s: power cut inside REPLAY", label.c_str()));
      e.power_cut();
      replay_cut = 0;
    }
  }
}

// Runs body until it finishes or the scheduled cut fires; then cuts and recovers
void run_cut(Env& e, const std::string& label, const std::function<void()>& body) {
  try {
    body();
    if (e.scheduled_cut()) {
      e.run_until([&] { return false; }, e.scheduled_cut() - e.cycle + 2, "the scheduled power cut");
    }
  } catch (PowerCutNow&) {
  }
  cut_recover(e, label);
}

// 256 pages per block, so that a namespace of more than one extent (2^20 units) is legal under the
// capacity rule: 0x300000 units against a limit of 3,168,256 at the reset GC_TUNE
void wide_geometry(Env& e) {
  e.geom.pages = 256;
  e.nand.set_geometry(e.geom);
}

uint64_t token_lba_latest(Env& e, const Data& d, unsigned& ns, uint32_t& lba) {
  const TokenInfo* ti = d.kind == Data::kToken ? e.ref.token_info(d.token) : nullptr;
  if (!ti) return 0;
  ns = ti->ns;
  lba = ti->lba;
  return d.token;
}

// ---------------------------------------------------------------------------
// GC
// ---------------------------------------------------------------------------

// Overwrites and TRIMs of an LBA while GC copies it: after the relocation READ is sent, and after
// the relocation PROGRAM is sent but before it flips
void t_gc_race(Env& e) {
  small_pool(e);
  boot(e);
  Rng rng(e.opt.seed);
  e.host.qd = 64;
  unsigned after_read[2] = {0, 0}, after_program[2] = {0, 0};
  bool arm = false;
  e.on_nand_op = [&](const NandOp& op, uint64_t) {
    if (!arm) return;
    unsigned ns;
    uint32_t lba;
    if (gc_read(e, op)) {
      if (!token_lba_latest(e, e.nand.unit(op.pua), ns, lba) || rng.below(4)) return;
      bool trim = rng.percent(40);
      if (trim)
        e.host.trim(ns, lba, 1);
      else
        e.host.write(ns, lba, 1);
      after_read[trim]++;
    } else if (gc_program(e, op)) {
      for (size_t i = 0; i < op.data.size(); i++) {
        if (!token_lba_latest(e, op.data[i], ns, lba) || rng.below(8)) continue;
        bool trim = rng.percent(40);
        if (trim)
          e.host.trim(ns, lba, 1);
        else
          e.host.write(ns, lba, 1);
        after_program[trim]++;
      }
    }
  };
  fill_to_gc(e, rng);
  // Armed for two fills, and on until every race order has occurred twice
  arm = true;
  fill_random(e, 2 * e.ref.ns_size(1), rng);
  for (uint64_t n = 0; n < 10 * e.ref.ns_size(1); n += 256) {
    if (after_read[0] >= 2 && after_read[1] >= 2 && after_program[0] >= 2 && after_program[1] >= 2) break;
    fill_random(e, 256, rng);
  }
  arm = false;
  e.on_nand_op = nullptr;
  e.drain(2000000);
  g_check.note(strf("host commands racing relocations: after the READ %u writes and %u trims, after the PROGRAM %u "
                    "writes and %u trims",
                    after_read[0], after_read[1], after_program[0], after_program[1]));
  require(after_read[0] && after_read[1] && after_program[0] && after_program[1],
          "GC relocated too little for every race order to occur");
  e.audit("end");
}

// PROGRAM_FAIL mid-superblock with other dies busy; the superblock goes to priority GC and is erased
void t_gc_program_fail(Env& e) {
  small_pool(e);
  boot(e);
  Rng rng(e.opt.seed);
  e.host.qd = 64;
  int failed_sb = -1;
  bool erased = false;
  e.faults.program_hook = [&](const NandOp& op, unsigned& plane) {
    if (failed_sb >= 0 || op.pua.page < 2 || op.refs.empty() || op.refs[0].first) return false;
    unsigned busy = 0;
    for (auto& c : e.ch) busy += c->busy_dies();
    if (busy < 3) return false;
    failed_sb = int(op.pua.block);
    for (unsigned p = 0; p < 4; p++)
      if ((op.pmask >> p) & 1) plane = p;
    g_check.note(strf("PROGRAM_FAIL at %s with %u dies busy", op.pua.str().c_str(), busy));
    return true;
  };
  e.on_nand_op = [&](const NandOp& op, uint64_t) {
    if (op.kind == kNkErase && failed_sb >= 0 && int(op.pua.block) == failed_sb) erased = true;
  };
  fill_random(e, e.ref.ns_size(1) / 2, rng, 1, 1);
  require(failed_sb >= 0, "no program ran with enough dies busy to inject the failure");
  fill_to_gc(e, rng, 1, 1);
  fill_random(e, e.ref.ns_size(1), rng, 1, 1);
  e.drain(2000000);
  e.faults.program_hook = nullptr;
  e.on_nand_op = nullptr;
  require(erased, strf("superblock %d with a failed program was never erased by priority GC", failed_sb));
  e.audit("end");
}

// GC running while CHECKPOINT rounds and FLUSHes complete; durability after every FLUSH
void t_gc_checkpoint(Env& e) {
  small_pool(e);
  boot(e);
  Rng rng(e.opt.seed);
  e.host.qd = 48;
  std::vector<CfgPtr> rounds;
  uint64_t size = e.ref.ns_size(1);
  fill_to_gc(e, rng, 2, 2);
  for (int phase = 0; phase < 6; phase++) {
    rounds.push_back(e.fw.cfg_post(kCfgCheckpoint));
    fill_random(e, size / 3, rng, 2, 2);
    e.fw.poll_completions();
  }
  e.run_until(
      [&] {
        if ((e.cycle & 255) == 0) e.fw.poll_completions();
        for (auto& c : rounds)
          if (!c->done) return false;
        return true;
      },
      2000000, "CHECKPOINT completions");
  e.drain(2000000);
  require(e.nand.stats.erase_ops > 0, "GC erased nothing during the run");
  e.audit("end");
}

// GC_TUNE under traffic: watermarks and policy change while writes run; each commits within 50,000
void t_gc_tune_traffic(Env& e) {
  small_pool(e);
  boot(e);
  Rng rng(e.opt.seed);
  e.host.qd = 64;
  fill_to_gc(e, rng);
  // At the tightest capacity only levels with a high level of 5 are legal; one GC_TUNE above it
  // must be refused with the configuration unchanged
  for (int i = 0; i < 6; i++) {
    unsigned reserve = 1 + unsigned(rng.below(2));
    unsigned low = reserve + 1 + unsigned(rng.below(4 - reserve));
    unsigned high = low + 1 + unsigned(rng.below(5 - low));
    bool refused = i == 3;
    if (refused) {
      reserve = 3;
      low = 5;
      high = 7;
    }
    uint32_t epoch0 = e.fw.read(BFT_REG_CFG_EPOCH);
    CfgPtr c = e.fw.cfg_post(kCfgGcTune, 0, tune_word(low, high, reserve), i & 1);
    fill_random(e, e.ref.ns_size(1) / 3, rng);
    e.fw.poll_completions();
    unsigned want = refused ? kCfgsNoCapacity : kCfgsOk;
    require(c->done && c->status() == want, strf("GC_TUNE %d (low %u, high %u, reserve %u) completed with status %u "
                                                 "under traffic, expected %u",
                                                 i, low, high, reserve, c->done ? c->status() : 99u, want));
    if (refused) {
      require(e.fw.read(BFT_REG_CFG_EPOCH) == epoch0, "a GC_TUNE refused by the capacity rule advanced the epoch");
      continue;
    }
    require(c->t_done - c->t_accept <= 50000,
            strf("GC_TUNE took %llu cycles to commit", (unsigned long long)(c->t_done - c->t_accept)));
  }
  e.drain(2000000);
  e.audit("end");
}

// Free pool at reserve with no FLUSH and the group timeout off: only the pad on a pacing stop lets
// the victims empty (DR-01)
void t_dr01_pacing_stop(Env& e) {
  small_pool(e);
  e.opt.group_timeout = BFT_REG_GROUP_TIMEOUT_MASK;
  boot(e);
  for (unsigned s = 0; s < 4; s++) e.fw.cfg(kCfgStreamMap, 0, s, s);
  Rng rng(e.opt.seed);
  e.host.qd = 64;
  fill_to_gc(e, rng, 4);
  fill_random(e, 2 * e.ref.ns_size(1), rng, 4);
  // With the group timeout off, the last partial groups wait for a FLUSH once the writes stop
  auto f = e.host.flush();
  e.wait_done(f, 800000);
  e.drain(2000000);
  e.audit("end");
}

// A relocation held in flight while the host overwrites its victim: the victim must not be erased
// until the relocation resolves, and the stale CAS must fail after the superblock is reused (DR-05)
void t_dr05_held_relocation(Env& e) {
  small_pool(e);
  boot(e);
  Rng rng(e.opt.seed);
  e.host.qd = 64;
  int victim = -1;
  bool held = false, released = false, early_erase = false;
  uint64_t hold_until = 0;
  e.faults.delay_hook = [&](const NandOp& op) -> uint64_t {
    if (held || op.kind != kNkProgram || !gc_program(e, op)) return 0;
    // Every stream stripes over every die, so nothing that a stream places after this program can close
    // while it is held. The hold stays inside the 200,000-cycle progress limit of fill_random, as in dr18.
    held = true;
    hold_until = e.cycle + 150000;
    g_check.note(strf("relocation PROGRAM at %s held for 150,000 cycles", op.pua.str().c_str()));
    return 150000;
  };
  e.on_nand_op = [&](const NandOp& op, uint64_t now) {
    if (victim < 0 && gc_read(e, op)) victim = int(op.pua.block);
    if (op.kind == kNkErase && int(op.pua.block) == victim && held && now < hold_until) early_erase = true;
  };
  fill_to_gc(e, rng);
  require(held && victim >= 0, "GC never relocated a unit");
  // Overwrite everything still live in the victim
  std::vector<uint32_t> live;
  e.nand.for_each_unit([&](const Pua& p, const Data& d) {
    unsigned ns;
    uint32_t lba;
    if (int(p.block) == victim && token_lba_latest(e, d, ns, lba) && e.ref.latest(ns, lba) == d.token)
      live.push_back(lba);
  });
  for (uint32_t l : live) e.host.write(1, l, 1);
  fill_random(e, e.ref.ns_size(1) / 2, rng);
  e.run_until([&] { return e.cycle > hold_until; }, 400000, "the held relocation");
  released = true;
  e.drain(2000000);
  e.faults.delay_hook = nullptr;
  e.on_nand_op = nullptr;
  require(!early_erase, strf("victim superblock %d was erased while a relocation into it was still held", victim));
  (void)released;
  e.audit("end");
}

// Free superblocks at reserve + 1, two streams each admitted a 256-unit WRITE, no FLUSH (DR-17)
void t_dr17_reserve_streams(Env& e) {
  small_pool(e);
  boot(e);
  e.fw.cfg(kCfgStreamMap, 0, 0, 0);
  e.fw.cfg(kCfgStreamMap, 0, 1, 1);
  const unsigned reserve = kTightReserve;
  Rng rng(e.opt.seed);
  e.host.qd = 64;
  uint64_t t0 = e.cycle;
  while (e.fw.read(BFT_REG_FREE_SBS) > reserve + 1) {
    fill_random(e, 256, rng);
    require(e.cycle - t0 < 3000000, "the free pool never came down to reserve + 1");
  }
  auto a = e.host.write(1, 0x100, 256, 0);
  auto b = e.host.write(1, 0x2000, 256, 1);
  std::vector<CmdPtr> both = {a, b};
  wait_cmds(e, both, 1500000);
  e.drain(2000000);
  e.audit("end");
}

// PROGRAM_FAIL in a superblock whose group on another die is still in flight; GC must not erase the
// superblock before that group programs and flips (DR-18)
void t_dr18_fail_queued(Env& e) {
  small_pool(e);
  boot(e);
  Rng rng(e.opt.seed);
  e.host.qd = 64;
  int sb = -1;
  unsigned held_die = 99;
  bool failed = false;
  e.faults.delay_hook = [&](const NandOp& op) -> uint64_t {
    if (sb >= 0 || op.kind != kNkProgram || op.pua.page < 1 || op.refs.empty() || op.refs[0].first) return 0;
    sb = int(op.pua.block);
    held_die = op.die;
    g_check.note(strf("host PROGRAM at %s held for 150,000 cycles", op.pua.str().c_str()));
    return 150000;
  };
  e.faults.program_hook = [&](const NandOp& op, unsigned& plane) {
    if (failed || sb < 0 || int(op.pua.block) != sb || op.die == held_die || op.refs.empty() || op.refs[0].first)
      return false;
    failed = true;
    for (unsigned p = 0; p < 4; p++)
      if ((op.pmask >> p) & 1) plane = p;
    g_check.note(strf("PROGRAM_FAIL at %s while die %u holds a program of the same superblock",
                      op.pua.str().c_str(), held_die));
    return true;
  };
  e.host.flush();
  fill_random(e, e.ref.ns_size(1) * 3 / 2, rng, 1, 2);
  e.drain(2000000);
  e.faults.delay_hook = nullptr;
  e.faults.program_hook = nullptr;
  require(failed, "the failure was never injected next to the held program");
  e.audit("end");
}

// ---------------------------------------------------------------------------
// Config operations under traffic
// ---------------------------------------------------------------------------

// Every config operation in turn under mixed traffic aimed at the namespace edges
void t_reconfig_traffic(Env& e) {
  e.opt.user_capacity = reconfig_capacity(e.geom);
  boot(e);
  ReconfigPlan p;
  p.reconfig_every = 12000;
  p.cycles = 240000;
  p.checkpoints = false;
  ReconfigRun run(p);
  run.run(e);
  e.audit("end");
  run.report(e, "test-top");
  for (auto& f : commit_faults(e, 50000)) g_check.fail("reconfig", f);
}

// Shrink of namespace 1 with writes and reads of the removed range queued, then grow back: the
// regrown range reads ZERO
void t_shrink_inflight(Env& e) {
  boot(e);
  e.host.qd = 64;
  for (uint32_t l = 0x8000; l < 0x18000; l += 0x400) e.host.write(1, l, 16);
  auto f = e.host.flush();
  e.wait_done(f, 800000);
  Rng rng(e.opt.seed);
  CfgPtr c = e.fw.cfg_post(kCfgNsResize, 1, 0x8000);
  for (int i = 0; i < 300; i++) {
    uint32_t l = 0x7F00 + uint32_t(rng.below(0x10000));
    if (i % 3)
      e.host.read(1, l, 1);
    else
      e.host.write(1, l, 1);
  }
  e.run_until(
      [&] {
        if ((e.cycle & 63) == 0) e.fw.poll_completions();
        return c->done;
      },
      200000, "NS_RESIZE completion");
  require(c->status() == kCfgsOk, strf("NS_RESIZE shrink completed with status %u", c->status()));
  e.drain();
  e.host.read(1, 0x8000, 1);
  require(cfg_now(e, kCfgNsResize, 1, 0x18000) == kCfgsOk, "NS_RESIZE grow failed");
  for (uint32_t l = 0x8000; l < 0x18000; l += 0x1000) e.host.read(1, l, 32);
  e.drain();
  e.audit("end");
}

// Delete with reads and TRIMs of the namespace in flight; a new namespace of the same number reads ZERO
void t_delete_inflight(Env& e) {
  e.opt.user_capacity = 0x30000;
  boot(e);
  e.fw.ns_create(2, 0x10000);
  e.host.qd = 64;
  for (uint32_t l = 0; l < 0x10000; l += 0x200) e.host.write(2, l, 8);
  auto f = e.host.flush();
  e.wait_done(f, 800000);
  CfgPtr c = e.fw.cfg_post(kCfgNsDelete, 2);
  for (uint32_t l = 0; l < 0x10000; l += 0x400) {
    e.host.read(2, l, 8);
    e.host.trim(2, l + 8, 8);
  }
  e.run_until(
      [&] {
        if ((e.cycle & 63) == 0) e.fw.poll_completions();
        return c->done;
      },
      200000, "NS_DELETE completion");
  require(c->status() == kCfgsOk, strf("NS_DELETE completed with status %u", c->status()));
  e.drain();
  e.host.read(2, 0, 1);
  e.host.write(2, 0, 1);
  e.drain();
  // Until the unmap is released a create of the namespace answers BUSY
  uint64_t t0 = e.cycle;
  while ((e.fw.refresh_unmaps(), e.fw.unmap_pending(2))) {
    require(e.cycle - t0 < 600000, "the unmap of the deleted namespace was never released (UNMAPS_DONE)");
    e.run(2000);
  }
  e.fw.ns_create(2, 0x10000);
  for (uint32_t l = 0; l < 0x10000; l += 0x1000) e.host.read(2, l, 16);
  e.drain();
  e.audit("end");
}

// Several operations queued back to back without waiting
void t_cfg_back_to_back(Env& e) {
  e.opt.user_capacity = 0x30000;
  boot(e);
  uint32_t epoch0 = e.fw.read(BFT_REG_CFG_EPOCH);
  std::vector<CfgPtr> ops = {
      e.fw.cfg_post(kCfgStreamMap, 0, 2, 1),      e.fw.cfg_post(kCfgNsCreate, 2, 0x4000),
      e.fw.cfg_post(kCfgGcTune, 0, tune_word(8, 12, 4), 1), e.fw.cfg_post(kCfgNsCreate, 3, 0x2000),
      e.fw.cfg_post(kCfgNsResize, 1, 0x10000),    e.fw.cfg_post(kCfgStreamMap, 0, 5, 3)};
  e.host.qd = 32;
  Rng rng(e.opt.seed);
  e.run_until(
      [&] {
        if ((e.cycle & 63) == 0) e.fw.poll_completions();
        if (e.host.pending() == 0 && e.host.in_flight() < 8) e.host.write(1, uint32_t(rng.below(0x8000)), 1);
        for (auto& c : ops)
          if (!c->done) return false;
        return true;
      },
      400000, "six queued config operations");
  e.drain();
  for (auto& c : ops)
    require(c->status() == kCfgsOk, strf("%s sequence %u completed with status %u", op_label(c->op).c_str(), c->seq,
                                         c->status()));
  uint32_t epoch1 = e.fw.read(BFT_REG_CFG_EPOCH);
  require(uint8_t(epoch1 - epoch0) >= 4, strf("epoch moved from %u to %u over four namespace and tune commits",
                                               epoch0, epoch1));
  e.host.write(2, 0x3FFF, 1);
  e.host.write(3, 0x1FFF, 1);
  e.host.read(1, 0x10000, 1);
  e.drain();
  e.audit("end");
}

// More operations than the completion FIFO holds, with nothing read: s_cfg must hold the rest
void t_cfg_backpressure(Env& e) {
  boot(e);
  std::vector<CfgPtr> ops;
  for (unsigned i = 0; i < 24; i++) ops.push_back(e.fw.cfg_post(kCfgStreamMap, 0, i % 16, i % 4));
  e.run(150000);
  unsigned accepted = 0;
  for (auto& c : ops) accepted += c->accepted;
  uint32_t fifo = BFT_CFGC_COUNT(e.fw.read(BFT_REG_CFGC_STATUS));
  g_check.note(strf("with the completion FIFO unread: %u of 24 operations accepted, FIFO holds %u", accepted, fifo));
  require(fifo <= 16, strf("CFGC_STATUS reports %u entries in a 16-entry FIFO", fifo));
  require(accepted < 24, "every operation was accepted although the completion FIFO was full and unread");
  e.run_until(
      [&] {
        if ((e.cycle & 63) == 0) e.fw.poll_completions();
        for (auto& c : ops)
          if (!c->done) return false;
        return true;
      },
      200000, "every STREAM_MAP once the FIFO drains");
  for (auto& c : ops) require(c->status() == kCfgsOk, "a STREAM_MAP held by backpressure failed");
}

// Every config completion status, with the configuration unchanged by each error
void t_cfg_errors(Env& e) {
  boot(e);
  e.fw.cfg_check = false;
  uint32_t epoch0 = e.fw.read(BFT_REG_CFG_EPOCH);
  struct Case {
    unsigned op, ns;
    uint32_t a0, a1;
    int expect;  // -1: any error
    const char* what;
  };
  const Case cases[] = {
      {0, 0, 0, 0, -1, "operation 0"},
      {9, 0, 0, 0, kCfgsBadOp, "operation 9"},
      {0xFF, 0, 0, 0, kCfgsBadOp, "operation 255"},
      {kCfgNsCreate, 1, 0x100, 0, kCfgsBadArg, "NS_CREATE of an active namespace"},
      {kCfgNsCreate, 2, 0, 0, kCfgsBadArg, "NS_CREATE of size zero"},
      {kCfgNsCreate, 2, 0x40000, 0, kCfgsNoCapacity, "NS_CREATE past the user capacity"},
      {kCfgNsResize, 1, 0x40001, 0, kCfgsNoCapacity, "NS_RESIZE past the user capacity"},
      {kCfgNsResize, 4, 0x100, 0, kCfgsBadArg, "NS_RESIZE of an inactive namespace"},
      {kCfgNsResize, 1, 0, 0, kCfgsBadArg, "NS_RESIZE to size 0"},
      {kCfgNsDelete, 4, 0, 0, kCfgsBadArg, "NS_DELETE of an inactive namespace"},
      {kCfgGcTune, 0, tune_word(9, 5, 4), 0, kCfgsBadArg, "GC_TUNE with low above high"},
      {kCfgGcTune, 0, tune_word(5, 9, 5), 0, kCfgsBadArg, "GC_TUNE with reserve equal to low"},
      {kCfgGcTune, 0, tune_word(5, 9, 4), 2, kCfgsBadArg, "GC_TUNE with policy 2"},
      {kCfgGcTune, 0, tune_word(10, 48, 4), 0, kCfgsNoCapacity, "GC_TUNE whose high level breaks the capacity rule"},
      {kCfgStreamMap, 0, 16, 0, kCfgsBadArg, "STREAM_MAP of stream 16"},
      {kCfgStreamMap, 0, 1, 4, kCfgsBadArg, "STREAM_MAP to open superblock 4"},
      {kCfgReplay, 0, 0, 0, kCfgsBadState, "REPLAY with I/O enabled"},
  };
  for (auto& c : cases) {
    unsigned st = Firmware::cfgc_status(e.fw.cfg(c.op, c.ns, c.a0, c.a1));
    if (c.expect >= 0 && st != unsigned(c.expect))
      g_check.fail("cfg", strf("%s completed with status %u, expected %d", c.what, st, c.expect));
    if (c.expect < 0 && st == kCfgsOk) g_check.fail("cfg", strf("%s completed OK", c.what));
  }
  require(e.fw.read(BFT_REG_CFG_EPOCH) == epoch0, "a rejected operation advanced the epoch");
  e.fw.cfg_check = true;
  e.host.write(1, uint32_t(e.ref.ns_size(1) - 1), 1);
  e.host.read(1, uint32_t(e.ref.ns_size(1)), 1);
  e.host.read(2, 0, 1);
  e.drain();
  e.audit("end");
}

// Commits while reads keep every die busy, erases run and pacing holds writes (DR-07, DR-15)
void t_commit_busy(Env& e) {
  // Namespace 1 leaves room for the namespace 2 that the run creates. The pool sits at the GC
  // levels after the fill, so erases and pacing are active during the commits.
  uint64_t cap = small_pool(e);
  e.opt.ns_units = cap - 0x100;
  boot(e);
  const uint32_t hot = uint32_t(e.opt.ns_units) - 0x200;
  Rng rng(e.opt.seed);
  e.host.qd = 128;
  fill_random(e, e.ref.ns_size(1), rng);
  std::vector<CfgPtr> ops;
  const unsigned seq[] = {kCfgNsCreate, kCfgNsResize, kCfgGcTune, kCfgNsResize, kCfgNsDelete};
  for (unsigned op : seq) {
    CfgPtr c;
    if (op == kCfgNsCreate) c = e.fw.cfg_post(op, 2, 0x100);
    if (op == kCfgNsResize && ops.size() >= 2) {
      // A resize behind an unreleased shrink waits in the queue by design; that wait is not the commit
      uint64_t t0 = e.cycle;
      while ((e.fw.refresh_unmaps(), e.fw.unmap_pending(1))) {
        require(e.cycle - t0 < 600000, "the shrink of namespace 1 was never released (UNMAPS_DONE)");
        e.run(2000);
      }
    }
    if (op == kCfgNsResize) c = e.fw.cfg_post(op, 1, ops.size() < 2 ? hot : hot + 0x100);
    if (op == kCfgGcTune) c = e.fw.cfg_post(op, 0, tune_word(kTightLow, kTightHigh, kTightReserve), 1);
    if (op == kCfgNsDelete) c = e.fw.cfg_post(op, 2);
    ops.push_back(c);
    uint64_t t0 = e.cycle;
    while (!c->done) {
      if (e.host.pending() == 0 && e.host.in_flight() < e.host.qd) {
        uint32_t l = uint32_t(rng.below(hot));
        if (rng.percent(70))
          e.host.read(1, l, 1);
        else
          e.host.write(1, l, 1);
      }
      e.tick();
      if ((e.cycle & 63) == 0) e.fw.poll_completions();
      require(e.cycle - t0 < 200000, strf("%s never completed under traffic", op_label(op).c_str()));
    }
  }
  e.drain(2000000);
  for (auto& c : ops) {
    require(c->status() == kCfgsOk, strf("%s completed with status %u", op_label(c->op).c_str(), c->status()));
    g_check.note(strf("%s committed in %llu cycles", op_label(c->op).c_str(),
                      (unsigned long long)(c->t_done - c->t_accept)));
    require(c->t_done - c->t_accept <= 50000, strf("%s took %llu cycles, over 50,000", op_label(c->op).c_str(),
                                                   (unsigned long long)(c->t_done - c->t_accept)));
  }
  e.audit("end");
}

// No map-set record of the grown range comes before the grow's CONFIG record in the journal
void t_epoch_record_order(Env& e) {
  wide_geometry(e);
  e.opt.user_capacity = 0x300000;
  boot(e);
  e.fw.ns_create(2, 0x100000);
  e.host.write(2, 0xFFFF0, 8);
  CfgPtr c = e.fw.cfg_post(kCfgNsResize, 2, 0x180000);
  std::vector<CmdPtr> news;
  e.run_until(
      [&] {
        if ((e.cycle & 63) == 0) e.fw.poll_completions();
        if (e.host.pending() == 0 && e.host.in_flight() < 16) news.push_back(e.host.write(2, 0x100000 + uint32_t(news.size()), 1));
        return c->done;
      },
      200000, "NS_RESIZE completion");
  require(c->status() == kCfgsOk, strf("NS_RESIZE completed with status %u", c->status()));
  auto f = e.host.flush();
  e.wait_done(f, 800000);
  e.drain();
  unsigned ok = 0;
  for (auto& w : news) ok += w->status == kStOk;
  require(ok > 0, "no write to the grown range completed OK");

  // Journal of this power cycle in record order
  std::map<uint32_t, JournalUnit> units;
  e.nand.for_each_unit([&](const Pua&, const Data& d) {
    JournalUnit u;
    if (d.kind == Data::kBlob && d.life == e.nand.life && is_journal_unit(*d.blob) && parse_journal_unit(*d.blob, u))
      units[u.seq] = u;
  });
  unsigned grown_extent = e.extent_of(2, 1);
  if (grown_extent == ~0u) {
    e.audit("learn");
    grown_extent = e.extent_of(2, 1);
  }
  require(grown_extent != ~0u, "the grown extent of namespace 2 holds no data");
  int64_t idx = 0, config_at = -1, first_new = -1;
  for (auto& kv : units)
    for (uint64_t r : kv.second.records) {
      JournalRecord j = decode_record(r);
      if (!j.mapset && j.type == kRecConfig && ((r >> 54) & 0xF) == kCfgNsResize && ((r >> 41) & 0x1F) == 2 &&
          config_at < 0)
        config_at = idx;
      if (j.mapset && (j.gmi >> kExtentShift) == grown_extent && first_new < 0) first_new = idx;
      idx++;
    }
  require(config_at >= 0, "no CONFIG record of the NS_RESIZE in the journal");
  require(first_new >= 0, "no map-set record of the grown range in the journal");
  require(first_new > config_at, strf("a map-set record of the grown range is record %lld, before the CONFIG record at "
                                      "%lld",
                                      (long long)first_new, (long long)config_at));
  e.audit("end");
}

// ---------------------------------------------------------------------------
// Power cuts
// ---------------------------------------------------------------------------

void write_flush(Env& e, unsigned ns, uint32_t lba, uint32_t n, unsigned rounds, Rng& rng, uint32_t window) {
  for (unsigned r = 0; r < rounds; r++) {
    for (uint32_t i = 0; i < n; i++) e.host.write(ns, lba + uint32_t(rng.below(window)), 1);
    auto f = e.host.flush();
    e.wait_done(f, 800000);
  }
}

// Cut during NS_RESIZE with new-epoch writes and FLUSH in flight; after REPLAY, NS_CREATE reads ZERO (DR-12)
void t_dr12_resize_cut(Env& e) {
  wide_geometry(e);
  e.opt.user_capacity = 0x300000;
  boot(e);
  Rng rng(e.opt.seed);
  e.fw.ns_create(2, 0x100000);
  write_flush(e, 2, 0xF0000, 64, 1, rng, 0x10000);
  e.host.qd = 32;
  CfgPtr c = e.fw.cfg_post(kCfgNsResize, 2, 0x180000);
  e.run_until([&] { return c->accepted; }, 100000, "s_cfg to accept NS_RESIZE");
  e.schedule_cut(e.cycle + 500 + rng.below(30000));
  run_cut(e, "resize", [&] {
    for (;;) {
      if (e.host.pending() == 0 && e.host.in_flight() < 24) {
        if (rng.percent(10))
          e.host.flush();
        else
          e.host.write(2, 0x100000 + uint32_t(rng.below(0x1000)), 1);
      }
      e.tick();
      if ((e.cycle & 63) == 0) e.fw.poll_completions();
    }
  });
  e.fw.ns_create(3, 0x80000);
  for (uint32_t l = 0; l < 0x80000; l += 0x4000) e.host.read(3, l, 64);
  e.host.read(2, 0xFFFFF, 1);
  e.drain();
  e.audit("end");
}

// A checkpoint round of many map pages that begin with UNMAPPED entries, then journaled writes and a
// cut. Such pages read all ones in their first 32 bytes, so the walk must not take them for erased.
void t_replay_unmapped_run(Env& e) {
  const uint32_t kGroupUnits = 16 * 1024;
  const unsigned kGroups = 24;
  wide_geometry(e);
  e.opt.user_capacity = 0x300000;
  // One namespace that just holds the groups, since NS_CREATE and REPLAY fill each of its map pages
  e.opt.ns_units = kGroups * kGroupUnits;
  boot(e);
  e.fw.write(BFT_REG_CKPT_LENGTH, BFT_REG_CKPT_LENGTH_MASK);
  Rng rng(e.opt.seed);

  // one unit deep in the last page of each of 24 groups dirties 384 pages that all begin UNMAPPED
  for (unsigned g = 0; g < kGroups; g++) e.host.write(1, g * kGroupUnits + 15 * 1024 + 500, 1);
  e.wait_done(e.host.flush(), 800000);
  uint16_t s = e.fw.cfg_send(kCfgCheckpoint);
  require(Firmware::cfgc_status(e.fw.cfg_wait(s)) == kCfgsOk, "CHECKPOINT not OK");
  require(Firmware::cfgc_status(e.fw.cfg_wait(s, true, 3000000)) == kCfgsOk, "CHECKPOINT root not OK");
  uint64_t erased_before = e.nand.stats.erased_reads;

  // journaled writes after the round's map pages
  write_flush(e, 1, 0, 200, 3, rng, 0x8000);
  cut_recover(e, "after a round of UNMAPPED pages");
  uint64_t erased_reads = e.nand.stats.erased_reads - erased_before;
  printf("MEASURE replay_unmapped_run: %u groups, %llu ERASED reads in REPLAY, %llu cycles of REPLAY\n", kGroups,
         (unsigned long long)erased_reads, (unsigned long long)e.replay_cycles_last);
  require(erased_reads > 0, "REPLAY read no position with status ERASED");
  for (unsigned g = 0; g < kGroups; g++) e.host.read(1, g * kGroupUnits + 15 * 1024 + 500, 1);
  e.drain();
  e.audit("end");
}

// A cut inside REPLAY, then REPLAY again
void t_replay_cut(Env& e) {
  boot(e);
  Rng rng(e.opt.seed);
  write_flush(e, 1, 0, 200, 3, rng, 0x4000);
  for (int i = 0; i < 100; i++) e.host.write(1, uint32_t(rng.below(0x4000)), 1);
  e.run(3000);
  cut_recover(e, "first", 0);
  uint64_t full = e.replay_cycles_last;
  write_flush(e, 1, 0, 100, 2, rng, 0x4000);
  e.run(2000);
  cut_recover(e, "inside REPLAY", 100 + rng.below(std::max<uint64_t>(full, 1000)));
  e.audit("end");
}

// Second cut before the next checkpoint root: the root written by REPLAY must name the new journal (DR-16)
void t_dr16_second_cut(Env& e) {
  boot(e);
  e.fw.write(BFT_REG_CKPT_LENGTH, BFT_REG_CKPT_LENGTH_MASK);
  Rng rng(e.opt.seed);
  // Two cuts right after a format: the namespace created after it must survive both
  cut_recover(e, "after format");
  cut_recover(e, "after format, second");
  e.fw.write(BFT_REG_CKPT_LENGTH, BFT_REG_CKPT_LENGTH_MASK);
  write_flush(e, 1, 0, 200, 2, rng, 0x8000);
  cut_recover(e, "first");
  e.fw.write(BFT_REG_CKPT_LENGTH, BFT_REG_CKPT_LENGTH_MASK);
  write_flush(e, 1, 0, 200, 2, rng, 0x8000);
  cut_recover(e, "second");
  e.audit("end");
}

// A journal unit's program fails, FLUSH, cut, REPLAY (DR-06)
void t_dr06_journal_fail_cut(Env& e) {
  boot(e);
  unsigned fired = 0;
  e.faults.program_hook = [&](const NandOp& op, unsigned& plane) {
    if (fired) return false;
    for (auto& d : op.data) {
      if (d.kind != Data::kBlob || !is_journal_unit(*d.blob)) continue;
      fired++;
      for (unsigned p = 0; p < 4; p++)
        if ((op.pmask >> p) & 1) plane = p;
      return true;
    }
    return false;
  };
  Rng rng(e.opt.seed);
  write_flush(e, 1, 0, 60, 4, rng, 0x4000);
  e.faults.program_hook = nullptr;
  require(fired == 1, "no journal unit was programmed, so the failure was never injected");
  cut_recover(e, "after journal failure");
  e.audit("end");
}

// A root candidate fails, several rounds, a cut during a root erase; REPLAY keeps the namespaces (DR-14)
void t_dr14_root_fail(Env& e) {
  // Two pages per block, so a root block fills and must be erased within a few rounds
  e.geom.pages = 2;
  e.nand.set_geometry(e.geom);
  e.opt.ns_units = e.opt.user_capacity = 0x2000;
  boot(e);
  Rng rng(e.opt.seed);
  unsigned root_programs = 0;
  bool failed = false;
  e.faults.program_hook = [&](const NandOp& op, unsigned& plane) {
    if (op.pua.block != 0 || op.die >= 4) return false;
    if (++root_programs == 1 && !failed) {
      failed = true;
      plane = 0;
      g_check.note(strf("PROGRAM_FAIL on the root page at %s", op.pua.str().c_str()));
      return true;
    }
    return false;
  };
  // One cut only: every REPLAY closes with a round that may erase a root block itself
  bool cut_armed = true;
  e.on_nand_op = [&](const NandOp& op, uint64_t now) {
    if (op.kind == kNkErase && op.pua.block == 0 && cut_armed && !e.scheduled_cut()) {
      cut_armed = false;
      e.schedule_cut(now + 1 + rng.below(e.opt.timing.t_erase));
      g_check.note("power cut scheduled during a root block erase");
    }
  };
  run_cut(e, "root erase", [&] {
    for (int round = 0; round < 8 && !e.scheduled_cut(); round++) {
      write_flush(e, 1, 0, 32, 1, rng, 0x2000);
      uint16_t s = e.fw.cfg_send(kCfgCheckpoint);
      e.fw.cfg_wait(s);
      e.fw.cfg_wait(s, true, 3000000);
    }
    if (cut_armed) g_check.note("no root erase in 8 rounds; cutting at the end");
    cut_armed = false;
    e.schedule_cut(e.cycle + 1);
  });
  e.faults.program_hook = nullptr;
  e.on_nand_op = nullptr;
  require(failed, "no root page was programmed");
  e.audit("end");
}

// Cut shortly after a superblock opens, then random writes: no PROGRAM may hit a written page (DR-13)
void t_dr13_open_cut(Env& e) {
  boot(e);
  Rng rng(e.opt.seed);
  std::set<unsigned> seen_blocks;
  unsigned opened = 0;
  e.on_nand_op = [&](const NandOp& op, uint64_t now) {
    if (op.kind != kNkProgram || op.pua.block == 0) return;
    if (seen_blocks.insert(op.pua.block).second && ++opened == 3 && !e.scheduled_cut()) {
      e.schedule_cut(now + 1 + rng.below(3000));
      g_check.note(strf("power cut scheduled as superblock %u opens", op.pua.block));
    }
  };
  e.host.qd = 64;
  run_cut(e, "superblock open", [&] { fill_random(e, 200000, rng, 1, 1); });
  e.on_nand_op = nullptr;
  fill_random(e, 20000, rng);
  e.drain(2000000);
  e.audit("end");
}

// Overwrite after FLUSH, checkpoint, cut before the overwrite programs: the flushed token returns (DR-02)
void t_dr02_ckpt_copy(Env& e) {
  boot(e);
  auto w1 = e.host.write(1, 0x123, 1);
  auto f = e.host.flush();
  e.wait_done(f, 800000);
  uint64_t flushed = w1->tokens[0];
  e.fw.write(BFT_REG_GROUP_TIMEOUT, BFT_REG_GROUP_TIMEOUT_MASK);
  auto w2 = e.host.write(1, 0x123, 1);
  e.wait_done(w2);
  uint16_t s = e.fw.cfg_send(kCfgCheckpoint);
  e.fw.cfg_wait(s);
  e.fw.cfg_wait(s, true, 3000000);
  require(w2->releases == 0, "the overwrite was programmed before the cut; the case needs it buffered");
  cut_recover(e, "after checkpoint");
  require(e.ref.latest(1, 0x123) == flushed,
          strf("LBA 0x123 recovered as %016llx, the flushed token is %016llx",
               (unsigned long long)e.ref.latest(1, 0x123), (unsigned long long)flushed));
  e.host.read(1, 0x123, 1);
  e.drain();
  e.audit("end");
}

// Shrink inside one extent then grow: the regrown range reads ZERO, with and without a cut (DR-21)
void t_dr21_shrink_grow(Env& e) {
  wide_geometry(e);
  e.opt.user_capacity = 0x300000;
  boot(e);
  Rng rng(e.opt.seed);
  e.fw.ns_create(2, 0x20000);
  write_flush(e, 2, 0x10000, 128, 2, rng, 0x10000);
  require(cfg_now(e, kCfgNsResize, 2, 0x10000) == kCfgsOk, "NS_RESIZE shrink failed");
  require(cfg_now(e, kCfgNsResize, 2, 0x20000) == kCfgsOk, "NS_RESIZE grow failed");
  for (uint32_t l = 0x10000; l < 0x20000; l += 0x800) e.host.read(2, l, 64);
  e.drain();
  write_flush(e, 2, 0x10000, 128, 2, rng, 0x10000);
  require(cfg_now(e, kCfgNsResize, 2, 0x10000) == kCfgsOk, "NS_RESIZE shrink failed");
  cut_recover(e, "after shrink");
  require(cfg_now(e, kCfgNsResize, 2, 0x20000) == kCfgsOk, "NS_RESIZE grow after REPLAY failed");
  for (uint32_t l = 0x10000; l < 0x20000; l += 0x800) e.host.read(2, l, 64);
  e.drain();
  e.audit("end");
}

// Short random power-cut run with commits on a fixed seed
void t_powercut_rand(Env& e) {
  boot(e);
  ReconfigPlan p;
  p.reconfig_every = 30000;
  p.powercuts = 3;
  p.cut_every = 40000;
  ReconfigRun run(p);
  run.run(e);
  e.audit("end");
  run.report(e, "test-top");
}

// ---------------------------------------------------------------------------
// Capacity rule
// ---------------------------------------------------------------------------

// Configurations that break the capacity rule: REPLAY completes and IO_ENABLE reads 1, but
// HOST_ENABLE, CAP_STATUS.USER_OVER and the CAP_USER interrupt hold the host off, and NS_CREATE and
// the GC_TUNEs complete NO_CAPACITY with the epoch unchanged. These are the pools of 15 superblocks
// and the user capacities that the small-pool and namespace tests used before the rule.
void t_cap_refusal(Env& outer) {
  struct Case {
    unsigned blocks, pages;
    std::vector<uint32_t> capacities;
    std::vector<uint32_t> tunes;
    bool reopen;  // then a legal USER_CAPACITY opens s_cmd
  };
  const Case cases[] = {
      {16, 4, {0x1000, 0x800, 0xC00, 0x300000},
       {tune_word(5, 7, 3), tune_word(4, 5, 3), tune_word(10, 12, 3), tune_word(4, 5, 2)}, false},
      {16, 2, {0x600}, {tune_word(5, 7, 3), tune_word(4, 5, 2)}, false},
      {16, 16, {0x4000}, {tune_word(2, 3, 1), tune_word(8, 12, 3)}, false},
      {128, 16, {0x800000, 0x300000, 0x40000}, {tune_word(4, 5, 2)}, true},
  };
  for (const Case& k : cases) {
    Options o = outer.opt;
    o.blocks = k.blocks;
    o.user_capacity = k.capacities[0];
    Env e(o);
    e.geom.pages = k.pages;
    e.nand.set_geometry(e.geom);
    e.fw.cfg_check = false;
    e.fw.reset_apply(16);
    e.fw.bring_up(false);
    std::string where = strf("%u blocks, %u pages", k.blocks, k.pages);
    uint32_t io = reg(e, BFT_REG_IO_ENABLE, "IO_ENABLE");
    require(io == BFT_IO_ENABLE_IO, strf("%s, USER_CAPACITY 0x%x: IO_ENABLE reads 0x%x after REPLAY, expected I/O "
                                         "enabled and HOST_ENABLE clear",
                                         where.c_str(), k.capacities[0], io));
    uint32_t epoch0 = reg(e, BFT_REG_CFG_EPOCH, "CFG_EPOCH");
    Cmd probe;
    probe.opc = kOpcRead;
    probe.lenient = true;
    CmdPtr held = e.host.submit(probe);
    for (uint32_t cap : k.capacities) {
      uint64_t limit = e.fw.limit_for(tune_word(8, 12, 3));
      e.opt.user_capacity = cap;
      e.fw.write(BFT_REG_USER_CAPACITY, cap);
      e.run(600);
      uint32_t st = reg(e, BFT_REG_CAP_STATUS, "CAP_STATUS");
      uint32_t lim = reg(e, BFT_REG_CAP_LIMIT, "CAP_LIMIT");
      require((st & BFT_CAP_VALID) && (st & BFT_CAP_USER_OVER),
              strf("%s, USER_CAPACITY 0x%x above a limit of %llu: CAP_STATUS reads 0x%x", where.c_str(), cap,
                   (unsigned long long)limit, st));
      require(lim == limit, strf("%s: CAP_LIMIT reads %u, the capacity rule gives %llu", where.c_str(), lim,
                                 (unsigned long long)limit));
      require(reg(e, BFT_REG_IRQ_STATUS, "IRQ_STATUS") & BFT_IRQ_CAP_USER,
              strf("%s, USER_CAPACITY 0x%x: no CAP_USER interrupt", where.c_str(), cap));
      require(!(reg(e, BFT_REG_IO_ENABLE, "IO_ENABLE") & BFT_IO_ENABLE_HOST),
              strf("%s, USER_CAPACITY 0x%x: HOST_ENABLE is set", where.c_str(), cap));
      unsigned c = Firmware::cfgc_status(e.fw.cfg(kCfgNsCreate, 1, cap));
      require(c == kCfgsNoCapacity, strf("%s: NS_CREATE of 0x%x units with USER_CAPACITY 0x%x above the limit "
                                         "completed with status %u, expected NO_CAPACITY",
                                         where.c_str(), cap, cap, c));
      for (uint32_t t : k.tunes) {
        unsigned want = e.fw.limit_for(t) < cap ? kCfgsNoCapacity : kCfgsOk;
        unsigned g = Firmware::cfgc_status(e.fw.cfg(kCfgGcTune, 0, t, 0));
        require(g == want, strf("%s, USER_CAPACITY 0x%x: GC_TUNE 0x%06x completed with status %u, expected %u",
                                where.c_str(), cap, t, g, want));
        require(want == kCfgsNoCapacity, strf("%s: GC_TUNE 0x%06x would make USER_CAPACITY 0x%x legal", where.c_str(),
                                              t, cap));
      }
      require(!held->accepted, strf("%s, USER_CAPACITY 0x%x: s_cmd accepted a command", where.c_str(), cap));
    }
    require(reg(e, BFT_REG_CFG_EPOCH, "CFG_EPOCH") == epoch0,
            strf("%s: a refused operation advanced the epoch", where.c_str()));
    require(reg(e, BFT_REG_ACTIVE_UNITS, "ACTIVE_UNITS") == 0, strf("%s: ACTIVE_UNITS is not 0", where.c_str()));
    if (k.reopen) {
      // A legal value opens s_cmd; the READ held until then finds no namespace
      e.opt.user_capacity = 0x20000;
      e.fw.write(BFT_REG_USER_CAPACITY, 0x20000);
      e.run_until([&] { return held->done; }, 2000, "the held READ once USER_CAPACITY is legal");
      require(held->status == kStNsInactive, strf("the held READ completed with status %u", held->status));
      require(reg(e, BFT_REG_IO_ENABLE, "IO_ENABLE") == (BFT_IO_ENABLE_IO | BFT_IO_ENABLE_HOST),
              "HOST_ENABLE is clear with a legal USER_CAPACITY");
      e.fw.cfg_check = true;
      e.fw.ns_create(1, 0x20000);
      e.host.write(1, 0x1FFFF, 1);
      e.drain();
      e.audit("legal capacity");
    }
    g_check.note(strf("%s: every refusal as the capacity rule gives", where.c_str()));
  }
  g_check.set_cycle(&outer.cycle);
}

// ---------------------------------------------------------------------------
// Default geometry
// ---------------------------------------------------------------------------

// The default geometry of 64 dies, 4 planes, 1,024 blocks and 2,304 pages. WRITEs, READs, TRIMs and
// FLUSHes go to LBAs spread over a namespace of one extent. A namespace of the whole user capacity
// would need its 2^31 map entries filled with UNMAPPED before it commits, about 250 million cycles,
// so this test takes one extent.
void t_default_geometry(Env& e) {
  e.geom.dies = 64;
  e.geom.planes = 4;
  e.geom.blocks = 1024;
  e.geom.pages = 2304;
  e.nand.set_geometry(e.geom);
  e.opt.user_capacity = 0x100000;
  e.opt.ns_units = e.opt.user_capacity;
  boot(e);
  require(reg(e, BFT_REG_GEOM_PAGES, "GEOM_PAGES") == 2304, "GEOM_PAGES does not hold 2,304");
  Rng rng(e.opt.seed);
  e.host.qd = 64;
  const uint32_t size = uint32_t(e.ref.ns_size(1));

  // Spread over the range: both ends, every 1/64 of it and random LBAs
  std::vector<uint32_t> lbas = {0, 1, size - 1, size - 2, size / 2, 0x7FFFF, 0x80000};
  for (unsigned i = 0; i < 64; i++) lbas.push_back(uint32_t((uint64_t(size) * i) / 64 + rng.below(size / 64)));
  for (uint32_t l : lbas) e.host.write(1, std::min(l, size - 8), 8, unsigned(rng.below(4)));
  auto f = e.host.flush();
  e.wait_done(f, 2000000);
  for (uint32_t l : lbas) e.host.read(1, std::min(l, size - 8), 8);
  e.drain(2000000);
  for (unsigned i = 0; i < 16; i++) e.host.trim(1, lbas[rng.below(lbas.size())] & ~7u, 4);
  for (unsigned i = 0; i < 200; i++) {
    uint32_t l = uint32_t(rng.below(size - 4));
    if (rng.percent(50))
      e.host.write(1, l, 1 + uint32_t(rng.below(4)), unsigned(rng.below(4)));
    else
      e.host.read(1, l, 1 + uint32_t(rng.below(4)));
  }
  f = e.host.flush();
  e.wait_done(f, 2000000);
  for (uint32_t l : lbas) e.host.read(1, std::min(l, size - 8), 8);
  e.drain(2000000);

  // Widest fields: the positions that the map holds for the data written
  uint64_t base = uint64_t(e.fw.l2p_base) << 12;
  e.fw.clean_all();
  unsigned top_die = 0, top_page = 0, top_block = 0;
  for (uint32_t l : lbas)
    for (uint32_t i = 0; i < 8; i++) {
      uint32_t v = e.ddr.read32(base + 4ull * (std::min(l, size - 8) + i));
      if (v == kMapUnmapped || map_is_special(v)) continue;
      Pua p = Pua::decode(v);
      top_die = std::max(top_die, p.die);
      top_page = std::max(top_page, p.page);
      top_block = std::max(top_block, p.block);
    }
  g_check.note(strf("highest die %u, block %u and page %u in the map", top_die, top_block, top_page));
  e.audit("end");
}

// ---------------------------------------------------------------------------
// Measurements
// ---------------------------------------------------------------------------

// Throughput at 90% map-cache hits with a 220-cycle DDR. Reads go to offsets 0 to 31 of each
// segment and are never written, so they end as ZERO and NAND is not involved; writes go to offsets
// 32 to 63 of the same segments. At the default NAND times writes are bound by programs, so the
// make targets run these with short NAND times.
void throughput(Env& e, unsigned write_pct, uint64_t total, const std::string& what) {
  e.opt.ddr_latency = 220;
  e.ddr.set_latency(220);
  e.set_backpressure(0);
  e.opt.ns_units = e.opt.user_capacity;
  boot(e);
  e.host.qd = 256;
  Rng rng(e.opt.seed);
  const uint32_t hot_segments = 512;
  const uint32_t cold_base = hot_segments * 64;
  const uint32_t cold_segments = uint32_t((e.opt.ns_units - cold_base) / 64);
  for (uint32_t s = 0; s < hot_segments; s++) e.host.read(1, s * 64, 1);
  e.drain();
  uint64_t hits0 = e.fw.counter(BFT_CNT_MAP_HITS), miss0 = e.fw.counter(BFT_CNT_MAP_MISSES);
  uint64_t ar0 = e.ddr.stats.ar, rb0 = e.ddr.stats.rbeats;
  const uint64_t window_start = total / 6;
  uint64_t c_start = 0, issued = 0, acc_start = 0, base_acc = e.host.stats.accepted;
  while (issued < total) {
    if (e.host.pending() == 0 && e.host.in_flight() < e.host.qd) {
      bool write = rng.below(100) < write_pct;
      uint32_t seg = rng.percent(90) ? uint32_t(rng.below(hot_segments)) : hot_segments + uint32_t(rng.below(cold_segments));
      uint32_t l = seg * 64 + (write ? 32 : 0) + uint32_t(rng.below(32));
      if (write)
        e.host.write(1, l, 1, unsigned(rng.below(4)));
      else
        e.host.read(1, l, 1);
      issued++;
    }
    e.tick();
    if (!c_start && e.host.stats.accepted - base_acc >= window_start) {
      c_start = e.cycle;
      acc_start = e.host.stats.accepted;
    }
  }
  uint64_t c_end = e.cycle, acc_end = e.host.stats.accepted;
  uint64_t ar = e.ddr.stats.ar - ar0, rb = e.ddr.stats.rbeats - rb0;
  e.drain(2000000);
  uint64_t hits = e.fw.counter(BFT_CNT_MAP_HITS) - hits0, miss = e.fw.counter(BFT_CNT_MAP_MISSES) - miss0;
  double per = double(c_end - c_start) / double(acc_end - acc_start);
  measure_line(what, per, "cycles per command", "at most 4");
  measure_line(what + ", map-cache hit ratio", hits + miss ? 100.0 * double(hits) / double(hits + miss) : 0, "%",
               "about 90");
  measure_line(what + ", AXI read beats per cycle", double(rb) / double(c_end - c_start + 1), "beats", "none");
  (void)ar;
  require(per <= 4.0, strf("%.2f cycles per translated command (%s), target 4", per, what.c_str()));
}

void m_throughput_write(Env& e) { throughput(e, 100, 2500, "translated WRITE commands at 90% hits, 220-cycle DDR"); }
void m_throughput_mixed(Env& e) {
  throughput(e, 30, 6000, "translated mixed 70/30 commands at 90% hits, 220-cycle DDR");
}

// READ throughput while GC relocates: GC lookups must not allocate (DR-11). Namespace 1 fills the
// small pool and keeps GC busy with 10% of the commands; the READs go to a second namespace that is
// never written, 90% of them in 512 hot segments, so the map cache and not NAND sets the pace.
void m_throughput_gc(Env& e) {
  // 39 pool superblocks of 16 pages at the tightest GC_TUNE: a limit of 43,792 units, of which the
  // READ namespace takes 0x9000 (512 hot segments and 64 cold ones)
  small_pool(e, 16);
  e.opt.blocks = e.geom.blocks = 40;
  e.nand.set_geometry(e.geom);
  e.opt.user_capacity = capacity_limit(e.geom, e.geom.dies, 0, BFT_REG_MJ_RECLAIM_RESET, kTightLow, kTightHigh,
                                       kTightReserve);
  const uint32_t read_units = 0x9000;
  e.opt.ns_units = e.opt.user_capacity - read_units;
  e.opt.ddr_latency = 220;
  e.ddr.set_latency(220);
  boot(e);
  e.fw.ns_create(2, read_units);
  Rng rng(e.opt.seed);
  e.host.qd = 128;
  fill_random(e, e.ref.ns_size(1) * 3 / 2, rng);
  const uint32_t hot = 512, cold = read_units / 64 - hot;
  for (uint32_t s = 0; s < hot; s++) e.host.read(2, s * 64, 1);
  e.drain(2000000);
  uint64_t units_gc0 = e.nand.stats.units_gc, rb0 = e.ddr.stats.rbeats, t0 = e.cycle, a0 = e.host.stats.accepted;
  uint64_t hits0 = e.fw.counter(BFT_CNT_MAP_HITS), miss0 = e.fw.counter(BFT_CNT_MAP_MISSES);
  uint64_t issued = 0;
  e.host.qd = 256;
  while (issued < 6000) {
    if (e.host.pending() == 0 && e.host.in_flight() < e.host.qd) {
      if (rng.percent(10)) {
        e.host.write(1, uint32_t(rng.below(e.ref.ns_size(1))), 1);
      } else {
        uint32_t seg = rng.percent(90) ? uint32_t(rng.below(hot)) : hot + uint32_t(rng.below(cold));
        e.host.read(2, seg * 64 + uint32_t(rng.below(64)), 1);
      }
      issued++;
    }
    e.tick();
  }
  double per = double(e.cycle - t0) / double(e.host.stats.accepted - a0);
  double beats = double(e.ddr.stats.rbeats - rb0) / double(e.cycle - t0);
  uint64_t relocated = e.nand.stats.units_gc - units_gc0;
  e.drain(2000000);
  uint64_t hits = e.fw.counter(BFT_CNT_MAP_HITS) - hits0, miss = e.fw.counter(BFT_CNT_MAP_MISSES) - miss0;
  measure_line("translated commands while GC relocates (90% READs of a second namespace)", per,
               "cycles per command", "at most 4");
  measure_line("map-cache hit ratio in that window", hits + miss ? 100.0 * double(hits) / double(hits + miss) : 0,
               "%", "about 90");
  measure_line("AXI read beats per cycle while GC relocates", beats, "beats", "below 1");
  measure_line("units programmed from GC buffers in that window", double(relocated), "units", "above 0");
  measure_line("largest DDR reads outstanding over the run", double(e.ddr.stats.max_reads), "reads", "none");
  require(relocated > 0, "GC relocated nothing in the window");
  require(per <= 4.0, strf("%.2f cycles per command with GC active, target 4", per));
}

// p99.9 host latency during commits against the same traffic without reconfiguration, and the
// cycles of every commit
void m_reconfig(Env& e) {
  const uint64_t cycles = 400000;
  Options base_opt = e.opt;
  double base_p999 = 0;
  size_t base_n = 0;
  {
    Env b(base_opt);
    b.opt.user_capacity = reconfig_capacity(b.geom);
    boot(b);
    ReconfigPlan p;
    p.cycles = cycles;
    p.qd = 64;
    ReconfigRun run(p);
    run.run(b);
    std::vector<uint32_t> lat;
    for (auto& d : run.traffic.done) lat.push_back(d.latency);
    base_p999 = percentile(lat, 0.999);
    base_n = lat.size();
  }
  g_check.set_cycle(&e.cycle);
  e.opt.user_capacity = reconfig_capacity(e.geom);
  boot(e);
  ReconfigPlan p;
  p.cycles = cycles;
  p.qd = 64;
  p.reconfig_every = 25000;
  p.checkpoints = false;
  ReconfigRun run(p);
  run.run(e);
  std::vector<std::pair<uint64_t, uint64_t>> windows;
  uint64_t worst = 0;
  for (auto& c : e.fw.done_ops)
    if (c->op != kCfgReplay) {
      windows.push_back({c->t_accept, c->t_done});
      if (c->status() == kCfgsOk) worst = std::max(worst, c->t_done - c->t_accept);
    }
  std::vector<uint32_t> during;
  for (auto& d : run.traffic.done)
    for (auto& w : windows)
      if (d.accept >= w.first && d.accept <= w.second) {
        during.push_back(d.latency);
        break;
      }
  double p999 = percentile(during, 0.999);
  run.report(e, g_target);
  measure_line(strf("p99.9 host latency without reconfiguration (%zu commands)", base_n), base_p999, "cycles", "reference");
  measure_line(strf("p99.9 host latency of commands accepted during a commit (%zu commands)", during.size()), p999,
               "cycles", "reference + 4,096");
  measure_line("p99.9 rise during commits", p999 - base_p999, "cycles", "at most 4,096");
  measure_line("longest commit", double(worst), "cycles", "at most 50,000");
  for (auto& f : commit_faults(e, 50000)) g_check.fail("reconfig", f);
  require(!during.empty(), "no command was accepted during a commit");
  require(p999 - base_p999 <= 4096, strf("p99.9 rose by %.0f cycles during commits", p999 - base_p999));
  e.audit("end");
}

}  // namespace

const std::vector<TestDef>& more_tests() {
  static const std::vector<TestDef> tests = {
      {"gc_race", "host overwrites and TRIMs landing while GC copies the same LBA, both orders", t_gc_race},
      {"gc_program_fail", "PROGRAM_FAIL with other dies busy, then priority GC of the superblock", t_gc_program_fail},
      {"gc_checkpoint", "GC racing CHECKPOINT rounds and FLUSH", t_gc_checkpoint},
      {"gc_tune_traffic", "GC_TUNE under write traffic", t_gc_tune_traffic},
      {"dr01_pacing_stop", "pool at reserve, no FLUSH, no group timeout: the pacing stop pads", t_dr01_pacing_stop},
      {"dr05_held_relocation", "a held relocation keeps its victim from erase and reuse", t_dr05_held_relocation},
      {"dr17_reserve_streams", "two 256-unit WRITEs on two streams at reserve + 1", t_dr17_reserve_streams},
      {"dr18_fail_queued", "PROGRAM_FAIL next to a held program of the same superblock", t_dr18_fail_queued},
      {"reconfig_traffic", "every config operation in turn under traffic at the namespace edges", t_reconfig_traffic},
      {"shrink_inflight", "shrink with writes and reads of the removed range in flight, then grow", t_shrink_inflight},
      {"delete_inflight", "delete with reads and TRIMs in flight, then create again", t_delete_inflight},
      {"cfg_back_to_back", "six config operations queued without waiting", t_cfg_back_to_back},
      {"cfg_backpressure", "24 operations with the completion FIFO unread", t_cfg_backpressure},
      {"cfg_errors", "every config completion status, configuration unchanged", t_cfg_errors},
      {"commit_busy", "commits while reads, erases and pacing keep the dies busy", t_commit_busy},
      {"epoch_record_order", "no record of the grown range ahead of its CONFIG record", t_epoch_record_order},
      {"dr12_resize_cut", "cut during NS_RESIZE with new-epoch writes and FLUSH in flight", t_dr12_resize_cut},
      {"replay_cut", "a cut inside REPLAY", t_replay_cut},
      {"replay_unmapped_run", "journal units after a checkpoint round of UNMAPPED-leading map pages are replayed",
       t_replay_unmapped_run},
      {"dr16_second_cut", "a second cut before the next checkpoint root, and two cuts after a format", t_dr16_second_cut},
      {"dr06_journal_fail_cut", "journal program failure, FLUSH, cut, REPLAY", t_dr06_journal_fail_cut},
      {"dr14_root_fail", "root program failure, rounds, cut during a root erase", t_dr14_root_fail},
      {"dr13_open_cut", "cut as a superblock opens, then writes with no program error", t_dr13_open_cut},
      {"dr02_ckpt_copy", "overwrite after FLUSH, checkpoint, cut: the flushed token returns", t_dr02_ckpt_copy},
      {"dr21_shrink_grow", "grow after shrink reads ZERO, with and without a cut", t_dr21_shrink_grow},
      {"powercut_rand_1", "three random power cuts with commits under mixed traffic", t_powercut_rand},
      {"powercut_rand_2", "three random power cuts with commits under mixed traffic (second seed)", t_powercut_rand},
      {"cap_refusal", "configurations past the capacity rule: no host I/O, NS_CREATE and GC_TUNE refused",
       t_cap_refusal},
      {"default_geometry", "64 dies, 1,024 blocks, 2,304 pages: I/O over the whole range, widest fields",
       t_default_geometry},
      {"measure_throughput_write", "translated WRITEs per cycle at 90% hits", m_throughput_write},
      {"measure_throughput_mixed", "translated mixed 70/30 commands per cycle at 90% hits", m_throughput_mixed},
      {"measure_throughput_gc", "translated commands per cycle while GC relocates", m_throughput_gc},
      {"measure_reconfig", "p99.9 latency rise during commits and commit cycles", m_reconfig},
  };
  return tests;
}

}  // namespace bft
