// Top-level tests of wear leveling, grown bad blocks and DIE_RETIRE
#include <algorithm>
#include <map>
#include <set>

#include "bft_regs.h"
#include "testlib.h"
#include "workload.h"

namespace bft {

namespace {

void reg_write(Env& e, uint32_t addr, uint32_t v, const char* name) {
  bool err = false;
  e.fw.write(addr, v, &err);
  require(!err, strf("APB write of %s (0x%03x) returns an error", name, addr));
}

uint64_t retired_mask(Env& e) {
  return uint64_t(reg(e, BFT_REG_RETIRED_LO, "RETIRED_LO")) |
         (uint64_t(reg(e, BFT_REG_RETIRED_HI, "RETIRED_HI")) << 32);
}

struct DrainStatus {
  bool busy, done;
  unsigned die, left;
};

DrainStatus drain_status(Env& e) {
  uint32_t v = reg(e, BFT_REG_DRAIN_STATUS, "DRAIN_STATUS");
  return {bool(v & 1), bool(v & 2), (v >> 8) & 0x3F, v >> 16};
}

bool host_read(Env& e, const NandOp& op) {
  return op.kind == kNkRead && !op.refs.empty() && !op.refs[0].first && !e.ch[0]->is_gc_handle(op.refs[0].second);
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

// Status of a DIE_RETIRE: NO_CAPACITY when fewer than two dies would be left, the user capacity
// exceeds the raw units of the dies left, or it breaks the capacity rule with the die retired
unsigned retire_expect(Env& e, unsigned die, uint64_t retired, bool drain_running) {
  if (die >= e.geom.dies) return kCfgsBadArg;
  if ((retired >> die) & 1) return kCfgsBadState;
  unsigned left = e.geom.dies - unsigned(__builtin_popcountll(retired)) - 1;
  uint64_t raw_left = uint64_t(left) * e.geom.planes * e.geom.blocks * e.geom.pages * 4;
  uint32_t tune = e.fw.gc_tune_arg0 ? uint32_t(e.fw.gc_tune_arg0) : tune_word(8, 12, 3);
  uint64_t limit = capacity_limit(e.geom, left, 0, BFT_REG_MJ_RECLAIM_RESET, tune & 0xFF, (tune >> 8) & 0xFF,
                                  (tune >> 16) & 0xFF);
  if (left < 2 || e.opt.user_capacity > raw_left || e.opt.user_capacity > limit) return kCfgsNoCapacity;
  return drain_running ? kCfgsBusy : kCfgsOk;
}

// One command of mixed traffic on namespace 1 when there is room: writes, reads, a few TRIMs and FLUSHes
void traffic_step(Env& e, Rng& rng, unsigned write_pct = 50) {
  if (e.host.pending() || e.host.in_flight() >= e.host.qd) return;
  uint64_t size = e.ref.ns_size(1);
  unsigned pick = unsigned(rng.below(100));
  uint32_t n = 1 + uint32_t(rng.below(8));
  uint32_t l = uint32_t(rng.below(size - n + 1));
  if (pick < 3)
    e.host.flush();
  else if (pick < 5)
    e.host.trim(1, l, n);
  else if (pick < 5 + write_pct)
    e.host.write(1, l, n, unsigned(rng.below(2)));
  else
    e.host.read(1, l, n);
}

// Traffic until pred holds, with the config completions polled and a host stall watchdog
void traffic_until(Env& e, Rng& rng, const std::function<bool()>& pred, uint64_t limit, const std::string& what,
                   unsigned write_pct = 50) {
  uint64_t t0 = e.cycle, last_units = e.host.stats.units_written + e.host.stats.units_read, last_move = e.cycle;
  while (!pred()) {
    traffic_step(e, rng, write_pct);
    e.tick();
    if ((e.cycle & 63) == 0) e.fw.poll_completions();
    uint64_t u = e.host.stats.units_written + e.host.stats.units_read;
    if (u != last_units) {
      last_units = u;
      last_move = e.cycle;
    }
    if (e.cycle - last_move > 300000)
      throw TestFail(strf("host traffic stalled for 300,000 cycles while waiting for %s (FREE_SBS %u)\n",
                          what.c_str(), e.fw.read(BFT_REG_FREE_SBS)) +
                     e.hang_report() + sbt_dump(e));
    if (e.cycle - t0 > limit)
      throw TestFail(strf("%s did not happen within %llu cycles of traffic", what.c_str(), (unsigned long long)limit));
  }
}

// NAND operations on a retired die after its drain completed: none may be a host read, program or erase
struct DieWatch {
  uint64_t mask = 0;
  uint64_t programs = 0, erases = 0, host_reads = 0;
  std::string first;
  void attach(Env& e) {
    e.on_nand_op = [this, &e](const NandOp& op, uint64_t now) {
      if (!((mask >> op.die) & 1)) return;
      bool bad = false;
      if (op.kind == kNkProgram) {
        programs++;
        bad = true;
      } else if (op.kind == kNkErase) {
        erases++;
        bad = true;
      } else if (host_read(e, op)) {
        host_reads++;
        bad = true;
      }
      if (bad && first.empty())
        first = strf("%s at %s, cycle %llu", op.kind == kNkProgram ? "PROGRAM" : op.kind == kNkErase ? "ERASE" : "host READ",
                     op.pua.str().c_str(), (unsigned long long)now);
    };
  }
  void check(const std::string& where) const {
    if (!first.empty())
      g_check.fail(where, strf("%llu programs, %llu erases and %llu host reads reached a retired die after its drain; "
                               "first: %s",
                               (unsigned long long)programs, (unsigned long long)erases,
                               (unsigned long long)host_reads, first.c_str()));
  }
};

// Post DIE_RETIRE with the contract's expected status
CfgPtr retire_post(Env& e, unsigned die, uint64_t retired, bool drain_running = false) {
  CfgPtr c = e.fw.cfg_post(kCfgDieRetire, 0, die, 0, 0, true);
  c->expect = retire_expect(e, die, retired, drain_running);
  g_check.note(strf("DIE_RETIRE die %u posted, expected status %u", die, c->expect));
  return c;
}

unsigned retire_now(Env& e, unsigned die, uint64_t retired) {
  CfgPtr c = retire_post(e, die, retired);
  e.run_until(
      [&] {
        if ((e.cycle & 63) == 0) e.fw.poll_completions();
        return c->done;
      },
      4000000, strf("DIE_RETIRE of die %u to complete", die));
  return c->status();
}

// After a completed drain of die: registers, interrupt, counter and the map
void check_drained(Env& e, unsigned die, uint64_t units_before) {
  uint64_t mask = retired_mask(e);
  require((mask >> die) & 1, strf("RETIRED mask 0x%016llx lacks die %u after its DIE_RETIRE completed",
                                  (unsigned long long)mask, die));
  DrainStatus d = drain_status(e);
  require(d.done && !d.busy && d.die == die && d.left == 0,
          strf("DRAIN_STATUS busy %d done %d die %u left %u after the drain of die %u completed", d.busy, d.done, d.die,
               d.left, die));
  uint32_t irq = reg(e, BFT_REG_IRQ_STATUS, "IRQ_STATUS");
  require(irq & BFT_IRQ_DRAIN_DONE, strf("IRQ_STATUS 0x%x lacks DRAIN_DONE after the drain completed", irq));
  uint64_t moved = counter(e, BFT_CNT_DRAIN_UNITS, "DRAIN_UNITS") - units_before;
  g_check.note(strf("drain of die %u moved %llu units", die, (unsigned long long)moved));
  e.retired_dies |= 1ull << die;
}

// Erase count of each superblock from the NAND model's own blocks: the highest over its good blocks.
// Superblock 0, superblocks with no good block and map/journal superblocks are left out, the last
// because they leave the pool only through REPLAY. A map/journal superblock is one whose programmed
// units are mostly taken from DDR; a data superblock takes only its summary units from there.
struct Wear {
  unsigned min = 0, max = 0, counted = 0, at_min = 0;
  int coldest = -1;
};

Wear nand_wear(Env& e) {
  std::vector<unsigned> from_ddr(e.geom.blocks, 0), programmed(e.geom.blocks, 0);
  e.nand.for_each_unit([&](const Pua& p, const Data& d) {
    if (d.kind == Data::kErased || d.kind == Data::kNone) return;
    programmed[p.block]++;
    if (d.kind == Data::kBlob) from_ddr[p.block]++;
  });
  Wear w;
  w.min = ~0u;
  for (unsigned sb = 1; sb < e.geom.blocks; sb++) {
    if (from_ddr[sb] * 2 > programmed[sb]) continue;
    bool any = false;
    unsigned erases = 0;
    for (unsigned d = 0; d < e.geom.dies; d++) {
      if ((e.retired_dies >> d) & 1) continue;
      for (unsigned p = 0; p < e.geom.planes; p++) {
        const Nand::Block* b = e.nand.find_block(d, p, sb);
        if (b && (b->factory_bad || b->grown_bad)) continue;
        any = true;
        erases = std::max(erases, b ? b->erases : 0u);
      }
    }
    if (!any) continue;
    w.counted++;
    if (erases < w.min) {
      w.min = erases;
      w.coldest = int(sb);
      w.at_min = 0;
    }
    if (erases == w.min) w.at_min++;
    w.max = std::max(w.max, erases);
  }
  if (!w.counted) w.min = 0;
  return w;
}

// ---------------------------------------------------------------------------
// Static wear leveling
// ---------------------------------------------------------------------------

// The spread bound of static wear leveling (wear-leveling unit description, Bound on the spread),
// checked once every sweep pass from the NAND model's erase counts. T is the WL_CTRL threshold, R
// WL_RATE, P the longest sweep pass (40 cycles a superblock), E the fewest cycles between two erases
// of one superblock so far, and n the most superblocks that shared the lowest count while the spread
// was above T. The spread must stay at most T + 2 + floor(((n + 1) (R + P) + P) / E), and the
// workload must keep n (R + P) at most E, or wear leveling cannot keep up.
class SpreadWatch {
 public:
  SpreadWatch(Env& e, unsigned threshold, unsigned rate)
      : e_(e), threshold_(threshold), rate_(rate), pass_(40 * e.geom.blocks), check_every_(8 * e.geom.blocks),
        erase_events_(e.geom.blocks, 0), last_erase_(e.geom.blocks, 0),
        die_erases_(e.geom.blocks, std::vector<unsigned>(e.geom.dies, 0)) {}
  ~SpreadWatch() { detach(); }

  void attach() {
    e_.on_nand_op = [this](const NandOp& op, uint64_t now) {
      if (op.kind == kNkErase || gc_read(e_, op) || gc_program(e_, op)) last_gc_ = now;
      if (op.kind != kNkErase || op.pua.block == 0 || op.pua.block >= e_.geom.blocks) return;
      unsigned sb = op.pua.block;
      // The first die of a superblock erase starts the event, while its content is still there
      if (++die_erases_[sb][op.die] <= erase_events_[sb]) return;
      erase_events_[sb]++;
      bool mapj = mapj_content(sb);
      if (erase_events_[sb] > 1 && !mapj) least_gap_ = std::min(least_gap_, now - last_erase_[sb]);
      last_erase_[sb] = now;
    };
    e_.on_tick = [this] {
      if (e_.cycle % check_every_ == 0) check();
    };
  }

  void detach() {
    e_.on_nand_op = nullptr;
    e_.on_tick = nullptr;
  }

  void check() {
    Wear w = nand_wear(e_);
    unsigned spread = w.max - w.min;
    passes_++;
    worst_ = std::max(worst_, spread);
    if (spread > threshold_) lowest_ = std::max(lowest_, w.at_min);
    unsigned limit = bound();
    if (spread > limit && !failed_) {
      failed_ = true;
      g_check.fail("wear", strf("erase counts span %u to %u (superblock %d coldest) at cycle %llu, above the bound "
                                "%u (threshold %u, WL_RATE %u, pass %u, least erase gap %llu, %u superblocks at "
                                "the lowest count), WL_MOVES %llu",
                                w.min, w.max, w.coldest, (unsigned long long)e_.cycle, limit, threshold_, rate_,
                                pass_, (unsigned long long)least_gap_, lowest_,
                                (unsigned long long)e_.fw.counter(BFT_CNT_WL_MOVES)));
    }
  }

  unsigned bound() const {
    if (least_gap_ == ~uint64_t(0)) return threshold_ + 2;
    uint64_t span = uint64_t(std::max(lowest_, 1u) + 1) * (rate_ + pass_) + pass_;
    return threshold_ + 2 + unsigned(span / least_gap_);
  }

  // The condition of the bound: one round of nominations fits between two erases of a superblock
  bool condition_holds() const {
    return least_gap_ == ~uint64_t(0) || uint64_t(std::max(lowest_, 1u)) * (rate_ + pass_) <= least_gap_;
  }

  // Last GC read or program, or erase, seen at the NAND ports
  uint64_t last_gc() const { return last_gc_; }

  std::string progress() const {
    Wear w = nand_wear(e_);
    return strf("erase counts %u to %u, bound %u, least erase gap %llu, %u at the lowest count", w.min, w.max,
                bound(), (unsigned long long)least_gap_, lowest_);
  }

  std::string summary() const {
    return strf("widest spread %u over %llu passes, bound %u (least erase gap %llu cycles, %u superblocks at the "
                "lowest count)",
                worst_, (unsigned long long)passes_, bound(), (unsigned long long)least_gap_, lowest_);
  }

 private:
  bool mapj_content(unsigned sb) const {
    unsigned programmed = 0, from_ddr = 0;
    for (unsigned d = 0; d < e_.geom.dies; d++)
      for (unsigned p = 0; p < e_.geom.planes; p++) {
        const Nand::Block* b = e_.nand.find_block(d, p, sb);
        if (!b) continue;
        for (unsigned pg = 0; pg < b->next_page && pg < b->pages.size(); pg++)
          for (auto& u : b->pages[pg]) {
            if (u.kind == Data::kErased || u.kind == Data::kNone) continue;
            programmed++;
            if (u.kind == Data::kBlob) from_ddr++;
          }
      }
    return from_ddr * 2 > programmed;
  }

  Env& e_;
  unsigned threshold_, rate_, pass_, check_every_;
  std::vector<unsigned> erase_events_;
  std::vector<uint64_t> last_erase_;
  std::vector<std::vector<unsigned>> die_erases_;
  uint64_t least_gap_ = ~uint64_t(0), passes_ = 0, last_gc_ = 0;
  unsigned lowest_ = 0, worst_ = 0;
  bool failed_ = false;
};

void wl_registers(Env& e, unsigned threshold, unsigned rate) {
  uint32_t ctrl = reg(e, BFT_REG_WL_CTRL, "WL_CTRL");
  require((ctrl & 0xFFFF) == 64 && ((ctrl >> 16) & 1), strf("WL_CTRL resets to 0x%08x, expected threshold 64 and "
                                                             "enable",
                                                             ctrl));
  uint32_t reset_rate = reg(e, BFT_REG_WL_RATE, "WL_RATE");
  require((reset_rate & 0xFFFFFF) == 262144, strf("WL_RATE resets to %u, expected 262,144", reset_rate));
  reg_write(e, BFT_REG_WL_CTRL, threshold | BFT_WL_CTRL_ENABLE, "WL_CTRL");
  reg_write(e, BFT_REG_WL_RATE, rate, "WL_RATE");
  require(reg(e, BFT_REG_WL_CTRL, "WL_CTRL") == (threshold | BFT_WL_CTRL_ENABLE), "WL_CTRL does not read back");
  require(reg(e, BFT_REG_WL_RATE, "WL_RATE") == rate, "WL_RATE does not read back");
}

// After a burst of hot writes the host rests until GC has brought the pool above the high
// watermark and then for WL_RATE more cycles, so that a wear-leveling victim is not held back by
// GC for space and the rate timer can run down. The bound assumes both. With gc_quiet the wait for
// the pool also ends once GC has gone 4,096 cycles without a NAND operation, because a pool left
// between the watermarks after a burst does not start GC and would only run out the 32,768 cycles.
void rest_after_burst(Env& e, unsigned rate, const SpreadWatch& watch, bool gc_quiet = false) {
  e.drain(2000000);
  uint64_t t0 = e.cycle;
  while (e.cycle - t0 < 32768 && (e.fw.read(BFT_REG_FREE_SBS) & BFT_REG_FREE_SBS_MASK) <= kTightHigh) {
    if (gc_quiet && e.cycle - watch.last_gc() >= 4096) break;
    e.run(256);
  }
  e.run(rate);
  g_check.note(strf("rest of %llu cycles after %llu host units: ", (unsigned long long)(e.cycle - t0),
                    (unsigned long long)e.host.stats.units_written) +
               watch.progress());
}

// A cold range written once and a hot range rewritten many times. Without wear leveling the cold
// superblocks stay at their first erase count while the hot ones climb; with it the spread of the
// NAND model's erase counts stays within the bound at every sweep pass.
// Two pages per block make superblocks of 256 units, so the hot ones climb fast.
void t_wl_static_skew(Env& e) {
  const unsigned kThreshold = 4, kRate = 1024, kBurst = 512;
  small_pool(e, 2);
  boot(e);
  wl_registers(e, kThreshold, kRate);
  SpreadWatch watch(e, kThreshold, kRate);
  watch.attach();

  Rng rng(e.opt.seed);
  e.host.qd = 48;
  const uint32_t size = uint32_t(e.ref.ns_size(1)), cold = size / 2;
  fill_range(e, 0, cold);

  // Hot rewrites until the hottest superblock has the erases that a run without wear leveling would
  // need to break the bound
  uint64_t units = 0, target = 24000, next_look = kBurst;
  uint64_t last_units = e.host.stats.units_written, last_move = e.cycle;
  bool hot_enough = false;
  while (units < target && !hot_enough) {
    if (!e.host.pending() && e.host.in_flight() < e.host.qd) {
      if (rng.percent(1))
        e.host.flush();
      else {
        e.host.write(1, cold + uint32_t(rng.below(size - cold)), 1);
        units++;
      }
    }
    e.tick();
    if (e.host.stats.units_written != last_units) {
      last_units = e.host.stats.units_written;
      last_move = e.cycle;
    }
    if (e.cycle - last_move > 300000)
      throw TestFail(strf("hot writes stalled for 300,000 cycles after %llu units (FREE_SBS %u, WL_MOVES %llu)\n",
                          (unsigned long long)units, e.fw.read(BFT_REG_FREE_SBS),
                          (unsigned long long)counter(e, BFT_CNT_WL_MOVES, "WL_MOVES")) +
                     e.hang_report() + sbt_dump(e));
    if (units >= next_look) {
      next_look += kBurst;
      rest_after_burst(e, kRate, watch, true);
      last_move = e.cycle;
      hot_enough = nand_wear(e).max >= watch.bound() + 2;
    }
  }
  e.drain(2000000);
  watch.check();
  watch.detach();
  Wear w = nand_wear(e);
  uint64_t moves = counter(e, BFT_CNT_WL_MOVES, "WL_MOVES");
  uint32_t reg_spread = reg(e, BFT_REG_WL_SPREAD, "WL_SPREAD") & 0xFFFF;
  printf("MEASURE wear: erase counts %u to %u over %u superblocks after %llu hot units, %s, WL_MOVES %llu, "
         "WL_SPREAD %u (threshold %u, WL_RATE %u)\n",
         w.min, w.max, w.counted, (unsigned long long)units, watch.summary().c_str(), (unsigned long long)moves,
         reg_spread, kThreshold, kRate);
  require(w.max >= watch.bound() + 2,
          strf("the hot superblocks reached only %u erases, too few to tell wear leveling from none", w.max));
  require(moves > 0, "WL_MOVES stayed at zero with the spread past the threshold");
  require(watch.condition_holds(), "the hot writes erased a superblock faster than wear leveling can name the "
                                   "coldest ones, so the bound does not apply: " + watch.summary());
  read_all(e);
  e.audit("end");
}

// One hot range rewritten in whole passes, many times over, beside cold data written once. The
// spread bound is checked at every sweep pass and the invariants are audited every few fills. The
// fills go on until the hottest superblock has the erases that a run without wear leveling would
// need to break the bound.
void t_wl_hot_fills(Env& e) {
  const unsigned kThreshold = 2, kRate = 1024, kMinFills = 16, kMaxFills = 240, kAuditEvery = 16;
  small_pool(e, 2);
  boot(e);
  wl_registers(e, kThreshold, kRate);
  SpreadWatch watch(e, kThreshold, kRate);
  watch.attach();

  Rng rng(e.opt.seed);
  e.host.qd = 32;
  const uint32_t size = uint32_t(e.ref.ns_size(1)), hot = size / 4;
  fill_range(e, 0, size);
  uint64_t moves0 = counter(e, BFT_CNT_WL_MOVES, "WL_MOVES");

  // Each fill writes every hot LBA once, in a fresh random order
  std::vector<uint32_t> order(hot);
  for (uint32_t l = 0; l < hot; l++) order[l] = l;
  unsigned fills = 0;
  while (fills < kMaxFills && (fills < kMinFills || nand_wear(e).max < watch.bound() + 2)) {
    fills++;
    for (uint32_t i = hot - 1; i > 0; i--) std::swap(order[i], order[rng.below(i + 1)]);
    uint64_t t0 = e.cycle;
    for (uint32_t l : order) {
      while (e.host.pending() || e.host.in_flight() >= e.host.qd) {
        e.tick();
        if (e.cycle - t0 > 300000)
          throw TestFail(strf("hot fill %u stalled for 300,000 cycles (FREE_SBS %u)\n", fills,
                              e.fw.read(BFT_REG_FREE_SBS)) +
                         e.hang_report() + sbt_dump(e));
      }
      e.host.write(1, l, 1);
    }
    auto f = e.host.flush();
    e.wait_done(f, 2000000);
    rest_after_burst(e, kRate, watch);
    if (fills % kAuditEvery == 0) {
      e.audit(strf("hot fill %u", fills));
      if (g_check.failed()) return;
    }
  }
  e.drain(2000000);
  watch.check();
  watch.detach();
  Wear w = nand_wear(e);
  uint64_t moves = counter(e, BFT_CNT_WL_MOVES, "WL_MOVES") - moves0;
  printf("MEASURE wear: %u fills of %u hot units beside %u cold, erase counts %u to %u over %u superblocks, %s, "
         "WL_MOVES %llu (threshold %u, WL_RATE %u)\n",
         fills, hot, size - hot, w.min, w.max, w.counted, watch.summary().c_str(), (unsigned long long)moves,
         kThreshold, kRate);
  require(w.max >= watch.bound() + 2,
          strf("the hot superblocks reached only %u erases in %u fills, too few to tell wear leveling from none",
               w.max, fills));
  require(moves > 0, "WL_MOVES stayed at zero while the hot range was rewritten");
  require(watch.condition_holds(), "the hot writes erased a superblock faster than wear leveling can name the "
                                   "coldest ones, so the bound does not apply: " + watch.summary());
  read_all(e);
  e.audit("end");
}

// ---------------------------------------------------------------------------
// Grown bad blocks
// ---------------------------------------------------------------------------

// Program and erase failures on random blocks under mixed traffic with GC, at most one per
// superblock and never on a root candidate. Every acknowledged write reads back, and GROWN_BAD
// equals the distinct blocks that failed.
void t_wl_grown_bad(Env& e) {
  // Room for every failure the run injects, so the grown bad blocks never take it below the rule
  small_pool(e, 4, 0, 10);
  boot(e);
  Rng rng(e.opt.seed), frng(e.opt.seed * 7 + 1);
  e.host.qd = 48;
  std::set<std::array<unsigned, 3>> failed;
  std::set<unsigned> failed_sbs;
  unsigned program_fails = 0, erase_fails = 0;
  const unsigned kPrograms = 6, kErases = 4;
  uint64_t grown0 = counter(e, BFT_CNT_GROWN_BAD, "GROWN_BAD");
  auto pick = [&](const NandOp& op, unsigned& plane) {
    if (op.pua.block == 0 || failed_sbs.count(op.pua.block)) return false;
    std::vector<unsigned> planes;
    for (unsigned p = 0; p < 4; p++)
      if ((op.pmask >> p) & 1) planes.push_back(p);
    if (planes.empty()) return false;
    plane = planes[frng.below(planes.size())];
    failed.insert({op.die, plane, op.pua.block});
    failed_sbs.insert(op.pua.block);
    return true;
  };
  e.faults.program_hook = [&](const NandOp& op, unsigned& plane) {
    if (program_fails >= kPrograms || !frng.percent(2) || !pick(op, plane)) return false;
    program_fails++;
    g_check.note(strf("PROGRAM_FAIL injected at %s plane %u", op.pua.str().c_str(), plane));
    return true;
  };
  e.faults.erase_hook = [&](const NandOp& op, unsigned& plane) {
    if (erase_fails >= kErases || !frng.percent(10) || !pick(op, plane)) return false;
    erase_fails++;
    g_check.note(strf("ERASE_FAIL injected at %s plane %u", op.pua.str().c_str(), plane));
    return true;
  };
  for (int phase = 0; phase < 6; phase++) {
    uint64_t target = e.host.stats.units_written + e.ref.ns_size(1) / 2;
    traffic_until(e, rng, [&] { return e.host.stats.units_written >= target; }, 6000000,
                  strf("phase %d of the failure run", phase), 70);
    e.audit(strf("phase %d", phase));
    if (g_check.failed()) return;
    uint64_t grown = counter(e, BFT_CNT_GROWN_BAD, "GROWN_BAD") - grown0;
    require(grown == failed.size(), strf("after phase %d GROWN_BAD counts %llu blocks, %zu distinct blocks failed",
                                         phase, (unsigned long long)grown, failed.size()));
  }
  e.faults.program_hook = nullptr;
  e.faults.erase_hook = nullptr;
  read_all(e);
  e.audit("end");
  uint64_t grown = counter(e, BFT_CNT_GROWN_BAD, "GROWN_BAD") - grown0;
  printf("MEASURE grown bad: %u program and %u erase failures injected on %zu blocks, GROWN_BAD %llu, SB_RETIRED %llu\n",
         program_fails, erase_fails, failed.size(), (unsigned long long)grown,
         (unsigned long long)counter(e, BFT_CNT_SB_RETIRED, "SB_RETIRED"));
  require(program_fails > 0 && erase_fails > 0,
          strf("only %u program and %u erase failures were injected", program_fails, erase_fails));
  require(grown == failed.size(), strf("GROWN_BAD counts %llu blocks, %zu distinct blocks failed",
                                       (unsigned long long)grown, failed.size()));
  require(e.fw.counter(BFT_CNT_PROGRAM_FAILS) == program_fails && e.fw.counter(BFT_CNT_ERASE_FAILS) == erase_fails,
          "PROGRAM_FAILS or ERASE_FAILS differs from the failures injected");
}

// ---------------------------------------------------------------------------
// DIE_RETIRE
// ---------------------------------------------------------------------------

// After a completed drain: the die is made unreadable, power is cut, and REPLAY must rebuild
// everything from the other dies, with every flushed write read back and no host read of the die
void dead_die_cycle(Env& e, unsigned die, DieWatch& watch, const std::string& label) {
  auto f = e.host.flush();
  e.wait_done(f, 2000000);
  e.drain(2000000);
  e.faults.unreadable_dies |= 1ull << die;
  uint64_t media0 = e.host.stats.outcome[kRuMedia];
  e.power_cut();
  e.recover(label, false);
  require(!g_check.failed(), "recovery check failed with the retired die unreadable");
  uint64_t mask = retired_mask(e);
  require((mask >> die) & 1, strf("RETIRED mask 0x%016llx lacks die %u after REPLAY", (unsigned long long)mask, die));
  read_all(e);
  require(e.host.stats.outcome[kRuMedia] == media0,
          strf("%llu READ units returned MEDIA after REPLAY with retired die %u unreadable",
               (unsigned long long)(e.host.stats.outcome[kRuMedia] - media0), die));
  Rng rng(e.opt.seed + 99);
  uint64_t target = e.host.stats.units_written + 2000;
  traffic_until(e, rng, [&] { return e.host.stats.units_written >= target; }, 3000000, "traffic after REPLAY");
  auto f2 = e.host.flush();
  e.wait_done(f2, 2000000);
  e.audit(label + " end");
  watch.check(label);
}

// DIE_RETIRE of die 5 under mixed traffic with GC; the die is then unreadable across a power cycle (DR-20)
void t_dr20_retire_io(Env& e) {
  const unsigned die = 5;
  small_pool(e, 4, 1);
  boot(e);
  Rng rng(e.opt.seed);
  e.host.qd = 48;
  fill_range(e, 0, uint32_t(e.ref.ns_size(1)));
  uint64_t units0 = counter(e, BFT_CNT_DRAIN_UNITS, "DRAIN_UNITS");
  // Map pages on the die: a checkpoint round before the retire
  uint16_t s = e.fw.cfg_send(kCfgCheckpoint);
  e.fw.cfg_wait(s, true, 3000000);
  CfgPtr c = retire_post(e, die, 0);
  traffic_until(e, rng, [&] { return c->done; }, 6000000, "the DIE_RETIRE completion");
  require(c->status() == kCfgsOk, strf("DIE_RETIRE of die %u completed with status %u", die, c->status()));
  g_check.note(strf("DIE_RETIRE took %llu cycles under traffic", (unsigned long long)(c->t_done - c->t_accept)));
  check_drained(e, die, units0);
  DieWatch watch;
  watch.mask = 1ull << die;
  watch.attach(e);
  uint64_t target = e.host.stats.units_written + 2000;
  traffic_until(e, rng, [&] { return e.host.stats.units_written >= target; }, 3000000, "traffic after the drain");
  e.audit("after the drain");
  dead_die_cycle(e, die, watch, "dead die");
}

// DIE_RETIRE of the die that holds the superblock GC is copying: it is drained twice over, and the
// victim's erase skips the retired die
void t_dr20_retire_victim(Env& e) {
  small_pool(e, 4, 1);
  boot(e);
  Rng rng(e.opt.seed);
  e.host.qd = 48;
  int victim = -1;
  unsigned die = 0;
  CfgPtr c;
  uint64_t units0 = counter(e, BFT_CNT_DRAIN_UNITS, "DRAIN_UNITS");
  e.on_nand_op = [&](const NandOp& op, uint64_t) {
    if (victim >= 0 || !gc_read(e, op) || op.die < 4) return;
    victim = int(op.pua.block);
    die = op.die;
    c = retire_post(e, die, 0);
    g_check.note(strf("GC reads victim superblock %d on die %u; DIE_RETIRE of that die posted", victim, die));
  };
  traffic_until(e, rng, [&] { return victim >= 0; }, 6000000, "a GC relocation read", 90);
  traffic_until(e, rng, [&] { return c->done; }, 6000000, "the DIE_RETIRE completion");
  e.on_nand_op = nullptr;
  require(c->status() == kCfgsOk, strf("DIE_RETIRE of die %u completed with status %u", die, c->status()));
  g_check.note(strf("DIE_RETIRE took %llu cycles under traffic", (unsigned long long)(c->t_done - c->t_accept)));
  check_drained(e, die, units0);
  DieWatch watch;
  watch.mask = 1ull << die;
  watch.attach(e);
  uint64_t target = e.host.stats.units_written + 3000;
  traffic_until(e, rng, [&] { return e.host.stats.units_written >= target; }, 4000000, "traffic after the drain", 90);
  e.drain(2000000);
  e.audit("end");
  watch.check("victim die");
  read_all(e);
}

// DIE_RETIRE of the root candidate die that holds the newest root; the die is then unreadable
// across a power cycle and REPLAY must find a valid root elsewhere
void t_dr20_retire_root(Env& e) {
  small_pool(e, 4, 1);
  boot(e);
  Rng rng(e.opt.seed);
  e.host.qd = 48;
  int root_die = -1;
  e.on_nand_op = [&](const NandOp& op, uint64_t) {
    if (op.kind == kNkProgram && op.pua.block == 0 && op.die < 4) root_die = int(op.die);
  };
  fill_range(e, 0, uint32_t(e.ref.ns_size(1)));
  uint16_t s = e.fw.cfg_send(kCfgCheckpoint);
  e.fw.cfg_wait(s, true, 3000000);
  require(root_die >= 0, "no root was programmed by the checkpoint round");
  e.on_nand_op = nullptr;
  unsigned die = unsigned(root_die);
  g_check.note(strf("newest root on die %u", die));
  uint64_t units0 = counter(e, BFT_CNT_DRAIN_UNITS, "DRAIN_UNITS");
  CfgPtr c = retire_post(e, die, 0);
  traffic_until(e, rng, [&] { return c->done; }, 6000000, "the DIE_RETIRE completion");
  require(c->status() == kCfgsOk, strf("DIE_RETIRE of die %u completed with status %u", die, c->status()));
  g_check.note(strf("DIE_RETIRE took %llu cycles under traffic", (unsigned long long)(c->t_done - c->t_accept)));
  check_drained(e, die, units0);
  DieWatch watch;
  watch.mask = 1ull << die;
  watch.attach(e);
  // A further round must place its root on the other candidates
  s = e.fw.cfg_send(kCfgCheckpoint);
  e.fw.cfg_wait(s, true, 3000000);
  dead_die_cycle(e, die, watch, "dead root die");
}

// Power cut while the drain runs. REPLAY must give the old configuration (die in service, a new
// DIE_RETIRE completes) or the new one (die retired and its drain finished), never data loss.
void t_dr20_retire_cut(Env& e) {
  const unsigned die = 6;
  small_pool(e, 4, 1);
  boot(e);
  Rng rng(e.opt.seed);
  e.host.qd = 48;
  fill_range(e, 0, uint32_t(e.ref.ns_size(1)));
  CfgPtr c = retire_post(e, die, 0);
  bool cut = false;
  // The status is read every 256 cycles or so. traffic_until polls the completions over APB at
  // every 64th cycle, which moves the cycle count on, so a test of cycle & 255 would never hold.
  uint64_t next_look = 0;
  try {
    traffic_until(
        e, rng,
        [&] {
          if (c->done) return true;
          if (!c->accepted || e.cycle < next_look) return false;
          next_look = e.cycle + 256;
          DrainStatus d = drain_status(e);
          if (d.busy && !e.scheduled_cut()) {
            e.schedule_cut(e.cycle + 1 + rng.below(40000));
            g_check.note(strf("drain of die %u busy with %u superblocks to go; power cut scheduled", die, d.left));
          }
          return false;
        },
        6000000, "a power cut during the drain");
  } catch (PowerCutNow&) {
    cut = true;
  }
  require(cut, c->done ? strf("the drain completed (status %u) before the cut fired", c->status())
                       : std::string("the drain never showed DRAIN_STATUS busy"));
  e.power_cut();
  e.recover("drain cut", false);
  uint64_t mask = retired_mask(e);
  bool took_new = (mask >> die) & 1;
  g_check.note(strf("after REPLAY die %u is %s", die, took_new ? "retired" : "in service"));
  if (took_new) {
    traffic_until(e, rng, [&] { return drain_status(e).done; }, 6000000, "the drain to finish after REPLAY");
    e.retired_dies |= 1ull << die;
  } else {
    uint64_t units0 = counter(e, BFT_CNT_DRAIN_UNITS, "DRAIN_UNITS");
    CfgPtr again = retire_post(e, die, 0);
    traffic_until(e, rng, [&] { return again->done; }, 6000000, "the second DIE_RETIRE completion");
    require(again->status() == kCfgsOk, strf("DIE_RETIRE after REPLAY completed with status %u", again->status()));
    g_check.note(strf("DIE_RETIRE took %llu cycles under traffic",
                      (unsigned long long)(again->t_done - again->t_accept)));
    check_drained(e, die, units0);
  }
  e.drain(2000000);
  e.audit("end");
  read_all(e);
}

// Every error status of DIE_RETIRE, with the configuration unchanged
void t_wl_retire_errors(Env& e) {
  // USER_CAPACITY at the limit of eight dies and namespace 1 at the limit of seven, so a retire is
  // refused by the capacity rule until USER_CAPACITY is lowered
  uint64_t seven = small_pool(e, 4, 1);
  uint64_t eight = small_pool(e, 4, 0);
  e.opt.ns_units = seven;
  e.opt.user_capacity = eight;
  auto expect = [&](const char* what, unsigned st, unsigned want) {
    if (st != want) g_check.fail("cfg", strf("%s completed with status %u, expected %u", what, st, want));
  };
  e.fw.before_replay = [&] {
    bool check = e.fw.cfg_check;
    e.fw.cfg_check = false;
    expect("DIE_RETIRE before REPLAY", Firmware::cfgc_status(e.fw.cfg(kCfgDieRetire, 0, 3)), kCfgsBadState);
    e.fw.cfg_check = check;
  };
  boot(e);
  e.fw.before_replay = nullptr;
  e.fw.cfg_check = false;
  uint32_t epoch0 = e.fw.read(BFT_REG_CFG_EPOCH);
  expect("DIE_RETIRE of die 8 of 8", Firmware::cfgc_status(e.fw.cfg(kCfgDieRetire, 0, 8)), kCfgsBadArg);
  expect("DIE_RETIRE of die 63", Firmware::cfgc_status(e.fw.cfg(kCfgDieRetire, 0, 63)), kCfgsBadArg);
  expect("DIE_RETIRE with the user capacity above the capacity limit of seven dies",
         Firmware::cfgc_status(e.fw.cfg(kCfgDieRetire, 0, 2)), kCfgsNoCapacity);
  require(e.fw.read(BFT_REG_CFG_EPOCH) == epoch0, "a refused DIE_RETIRE advanced the epoch");
  require(retired_mask(e) == 0, "a refused DIE_RETIRE set the RETIRED mask");

  // Room for one retire, then the die again, a second drain while one runs
  e.opt.user_capacity = seven;
  reg_write(e, BFT_REG_USER_CAPACITY, uint32_t(e.opt.user_capacity), "USER_CAPACITY");
  fill_range(e, 0, uint32_t(seven));
  CfgPtr first = retire_post(e, 6, 0);
  CfgPtr second = retire_post(e, 7, 0, true);
  e.run_until(
      [&] {
        if ((e.cycle & 63) == 0) e.fw.poll_completions();
        return first->done && second->done;
      },
      4000000, "two DIE_RETIREs to complete");
  expect("DIE_RETIRE of die 6", first->status(), kCfgsOk);
  g_check.note(strf("DIE_RETIRE took %llu cycles without host traffic",
                    (unsigned long long)(first->t_done - first->t_accept)));
  expect("DIE_RETIRE of die 7 while die 6 drains", second->status(), kCfgsBusy);
  expect("DIE_RETIRE of die 6 again", Firmware::cfgc_status(e.fw.cfg(kCfgDieRetire, 0, 6)), kCfgsBadState);
  uint64_t mask = retired_mask(e);
  require(mask == (1ull << 6), strf("RETIRED mask 0x%016llx, expected die 6 only", (unsigned long long)mask));
  e.retired_dies = mask;
  read_all(e);
  e.audit("end");
}

}  // namespace

const std::vector<TestDef>& wl_tests() {
  static const std::vector<TestDef> tests = {
      {"wl_static_skew", "hot and cold ranges: NAND erase-count spread within its bound at every pass, WL_MOVES rises",
       t_wl_static_skew},
      {"wl_hot_fills", "one hot range rewritten in up to 240 fills: spread bound at every pass, audits every 16 fills",
       t_wl_hot_fills},
      {"wl_grown_bad", "random program and erase failures under traffic: data intact, GROWN_BAD = failed blocks",
       t_wl_grown_bad},
      {"wl_retire_errors", "DIE_RETIRE BAD_STATE, BAD_ARG, NO_CAPACITY and BUSY, configuration unchanged",
       t_wl_retire_errors},
      {"dr20_retire_io", "DIE_RETIRE under traffic, then the die unreadable across a power cycle", t_dr20_retire_io},
      {"dr20_retire_victim", "DIE_RETIRE of the die that holds the current GC victim", t_dr20_retire_victim},
      {"dr20_retire_root", "DIE_RETIRE of the root die, then the die unreadable across a power cycle",
       t_dr20_retire_root},
      {"dr20_retire_cut", "power cut during the drain: old or new configuration, no loss", t_dr20_retire_cut},
  };
  return tests;
}

}  // namespace bft
