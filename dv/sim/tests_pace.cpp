// Top-level tests of host write pacing: streams closed before they are full, and the stall counter
#include <algorithm>

#include "bft_regs.h"
#include "testlib.h"
#include "workload.h"

namespace bft {

namespace {

constexpr unsigned kPaceBlocks = 32;

// 8 dies, 4 planes, 32 blocks, 4 pages, GC_TUNE low 4, high 5, reserve 2, and USER_CAPACITY and
// namespace 1 at the limit with one die retired
uint64_t retire_pool(Env& e) {
  e.opt.blocks = kPaceBlocks;
  e.geom.blocks = kPaceBlocks;
  e.geom.pages = 4;
  e.nand.set_geometry(e.geom);
  uint64_t cap = capacity_limit(e.geom, e.geom.dies - 1, 0, BFT_REG_MJ_RECLAIM_RESET, kTightLow, kTightHigh,
                                kTightReserve);
  e.opt.user_capacity = cap;
  e.opt.ns_units = cap;
  e.opt.boot_gc_tune = tune_word(kTightLow, kTightHigh, kTightReserve);
  e.opt.boot_gc_policy = unsigned(e.opt.seed & 1);
  return cap;
}

struct Mix {
  uint64_t writes_sent = 0, writes_done = 0;
};

// One command when there is room: WRITE of 1 to 4 units 65 %, READ 30 %, TRIM 3 %, FLUSH 2 %
void mixed_step(Env& e, Rng& rng, Mix& mix) {
  if (e.host.pending() || e.host.in_flight() >= e.host.qd) return;
  uint64_t size = e.ref.ns_size(1);
  unsigned pick = unsigned(rng.below(100));
  if (pick < 65) {
    uint32_t n = 1 + uint32_t(rng.below(4));
    CmdPtr c = e.host.write(1, uint32_t(rng.below(size - n + 1)), n, unsigned(rng.below(4)));
    c->on_done = [&mix](Cmd&) { mix.writes_done++; };
    mix.writes_sent++;
  } else if (pick < 95) {
    uint32_t n = 1 + uint32_t(rng.below(4));
    e.host.read(1, uint32_t(rng.below(size - n + 1)), n);
  } else if (pick < 98) {
    uint32_t n = 1 + uint32_t(rng.below(8));
    e.host.trim(1, uint32_t(rng.below(size - n + 1)), n);
  } else {
    e.host.flush();
  }
}

// Mixed traffic at a queue depth drawn from 16 to 64 every 20,000 cycles, until pred holds. Reads
// keep completing when writes stop, so the watchdog looks at WRITE completions alone. While a drain
// runs at the limit pacing can hold the host for about 100,000 cycles, so it allows 300,000.
void mixed_until(Env& e, Rng& rng, Mix& mix, const std::function<bool()>& pred, uint64_t limit,
                 const std::string& what) {
  uint64_t t0 = e.cycle, last_move = e.cycle, last_done = mix.writes_done;
  while (!pred()) {
    if (e.cycle % 20000 == 0) e.host.qd = 16 + unsigned(rng.below(49));
    mixed_step(e, rng, mix);
    e.tick();
    if ((e.cycle & 63) == 0) e.fw.poll_completions();
    if (mix.writes_done != last_done || mix.writes_done == mix.writes_sent) {
      last_done = mix.writes_done;
      last_move = e.cycle;
    }
    if (e.cycle - last_move > 300000)
      throw TestFail(strf("no WRITE completed for 300,000 cycles while waiting for %s: %llu of %llu WRITEs done, "
                          "FREE_SBS %u, DRAIN_STATUS 0x%08x, PACE_STALLS %llu\n",
                          what.c_str(), (unsigned long long)mix.writes_done, (unsigned long long)mix.writes_sent,
                          e.fw.read(BFT_REG_FREE_SBS), e.fw.read(BFT_REG_DRAIN_STATUS),
                          (unsigned long long)e.fw.counter(BFT_CNT_PACE_STALLS)) +
                     e.hang_report());
    if (e.cycle - t0 > limit)
      throw TestFail(strf("%s did not happen within %llu cycles of traffic", what.c_str(), (unsigned long long)limit));
  }
}

// DIE_RETIRE of the die of a running GC relocation read, with the pool at the capacity limit computed
// with that die retired. The host and GC superblocks open at the commit are padded to their close, and
// the drain, GC and every WRITE must still go on.
void t_pace_retire_limit(Env& e) {
  retire_pool(e);
  boot(e);
  Rng rng(e.opt.seed);
  e.host.qd = 64;
  fill_range(e, 0, uint32_t(e.ref.ns_size(1)));
  Mix mix;
  CfgPtr c;
  unsigned die = 0;
  uint64_t units0 = counter(e, BFT_CNT_DRAIN_UNITS, "DRAIN_UNITS");
  uint64_t start = e.cycle + 10000 + rng.below(40000);
  e.on_nand_op = [&](const NandOp& op, uint64_t now) {
    if (c || now < start || !gc_read(e, op)) return;
    die = op.die;
    c = e.fw.cfg_post(kCfgDieRetire, 0, die, 0, 0, true);
    c->expect = kCfgsOk;
    g_check.note(strf("DIE_RETIRE of die %u posted at cycle %llu during a GC read of superblock %u", die,
                      (unsigned long long)now, op.pua.block));
  };
  mixed_until(e, rng, mix, [&] { return bool(c); }, 2000000, "a GC relocation read");
  mixed_until(e, rng, mix, [&] { return c->done; }, 3000000, "the DIE_RETIRE completion");
  e.on_nand_op = nullptr;
  require(c->status() == kCfgsOk, strf("DIE_RETIRE of die %u completed with status %u", die, c->status()));
  g_check.note(strf("DIE_RETIRE took %llu cycles, drain moved %llu units", (unsigned long long)(c->t_done - c->t_accept),
                    (unsigned long long)(counter(e, BFT_CNT_DRAIN_UNITS, "DRAIN_UNITS") - units0)));
  e.retired_dies |= 1ull << die;
  uint64_t target = mix.writes_sent + 300;
  mixed_until(e, rng, mix, [&] { return mix.writes_sent >= target; }, 2000000, "traffic after the drain");
  e.drain(1000000);
  require(mix.writes_done == mix.writes_sent, strf("%llu of %llu WRITEs completed", (unsigned long long)mix.writes_done,
                                                   (unsigned long long)mix.writes_sent));
  e.audit("end");
  read_all(e);
}

// A power cut with every host stream open at the capacity limit. REPLAY closes the superblocks that
// were open, and the traffic after it must bring the pool back with every WRITE completing.
void t_pace_replay_limit(Env& e) {
  small_pool(e);
  boot(e);
  Rng rng(e.opt.seed);
  e.host.qd = 64;
  fill_range(e, 0, uint32_t(e.ref.ns_size(1)));
  Mix before;
  uint64_t target = 1000 + rng.below(1000);
  mixed_until(e, rng, before, [&] { return before.writes_sent >= target; }, 1000000, "traffic before the cut");
  g_check.note(strf("cut at FREE_SBS %u", e.fw.read(BFT_REG_FREE_SBS)));
  summary_lib::cut_recover(e, "cut");
  Mix after;
  mixed_until(e, rng, after, [&] { return after.writes_sent >= 3000; }, 2000000, "traffic after the cut");
  e.drain(1000000);
  require(after.writes_done == after.writes_sent,
          strf("%llu of %llu WRITEs completed after the cut", (unsigned long long)after.writes_done,
               (unsigned long long)after.writes_sent));
  e.audit("end");
  read_all(e);
}

// PACE_STALLS counts only cycles in which a host unit waits for pacing: zero after reset and boot
// with nothing sent, unchanged while no WRITE is in flight even with the pool below the low level,
// and rising while WRITEs are held at the reserve, never by more than the cycles with a WRITE in flight
void t_pace_stall_count(Env& e) {
  small_pool(e);
  e.fw.reset_apply(16);
  e.run(2000);
  uint64_t at_reset = e.fw.counter(BFT_CNT_PACE_STALLS);
  require(at_reset == 0, strf("PACE_STALLS reads %llu after reset with nothing sent", (unsigned long long)at_reset));
  e.fw.bring_up();
  e.run(2000);
  uint64_t at_boot = e.fw.counter(BFT_CNT_PACE_STALLS);
  require(at_boot == 0, strf("PACE_STALLS reads %llu after boot with nothing sent", (unsigned long long)at_boot));

  Rng rng(e.opt.seed);
  e.host.qd = 64;
  fill_range(e, 0, uint32_t(e.ref.ns_size(1)));
  uint64_t write_cycles = 0, quiet_rise = 0, quiet_low = 0, writes_live = 0;
  e.on_tick = [&] {
    if (writes_live) write_cycles++;
  };
  uint64_t stalls0 = e.fw.counter(BFT_CNT_PACE_STALLS);
  for (int round = 0; round < 12; round++) {
    // 4-unit writes until 600 units are sent and done, then reads alone
    for (unsigned sent = 0; sent < 600; sent += 4) {
      while (e.host.pending() || e.host.in_flight() >= e.host.qd) e.tick();
      CmdPtr w = e.host.write(1, uint32_t(rng.below(e.ref.ns_size(1) - 4)), 4, unsigned(rng.below(4)));
      writes_live++;
      w->on_done = [&writes_live](Cmd&) { writes_live--; };
    }
    e.run_until([&] { return e.host.idle(); }, 1000000, "the WRITEs of a round");
    uint64_t before = e.fw.counter(BFT_CNT_PACE_STALLS);
    if (e.fw.read(BFT_REG_FREE_SBS) < kTightLow) quiet_low++;
    for (unsigned k = 0; k < 40; k++) {
      auto r = e.host.read(1, uint32_t(rng.below(e.ref.ns_size(1) - 4)), 4);
      e.wait_done(r, 200000);
      e.run(100);
    }
    quiet_rise += e.fw.counter(BFT_CNT_PACE_STALLS) - before;
  }
  e.on_tick = nullptr;
  uint64_t stalls = e.fw.counter(BFT_CNT_PACE_STALLS) - stalls0;
  g_check.note(strf("PACE_STALLS rose %llu in %llu cycles with a WRITE in flight; %llu with none, in %llu rounds "
                    "that began below the low level",
                    (unsigned long long)stalls, (unsigned long long)write_cycles, (unsigned long long)quiet_rise,
                    (unsigned long long)quiet_low));
  require(quiet_low > 0, "the pool never stood below the low level when the writes stopped");
  require(stalls > 0, "PACE_STALLS did not rise while pacing held WRITEs at the reserve");
  require(quiet_rise == 0, strf("PACE_STALLS rose by %llu while no WRITE was in flight", (unsigned long long)quiet_rise));
  require(stalls <= write_cycles, strf("PACE_STALLS rose by %llu, more than the %llu cycles with a WRITE in flight",
                                       (unsigned long long)stalls, (unsigned long long)write_cycles));
  e.drain(2000000);
  e.audit("end");
}

}  // namespace

const std::vector<TestDef>& pace_tests() {
  static const std::vector<TestDef> tests = {
      {"pace_retire_limit", "DIE_RETIRE during a GC read at the capacity limit: drain, GC and every WRITE go on",
       t_pace_retire_limit},
      {"pace_retire_gc_pad",
       "the same DIE_RETIRE at the limit, on a seed where the commit pads GC streams with relocations in flight",
       t_pace_retire_limit},
      {"pace_replay_limit", "power cuts with every host stream open at the capacity limit, traffic after REPLAY",
       t_pace_replay_limit},
      {"pace_stall_count", "PACE_STALLS zero after reset and while no WRITE waits, rising while WRITEs are held",
       t_pace_stall_count},
  };
  return tests;
}

}  // namespace bft
