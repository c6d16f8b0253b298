// Top-level tests of map/journal reclaim, GC going quiet and DIE_RETIRE across a cut
#include <algorithm>
#include <map>
#include <set>

#include "bft_regs.h"
#include "jformat.h"
#include "testlib.h"
#include "workload.h"

namespace bft {

namespace {

constexpr unsigned kStateMapj = 7;

unsigned free_sbs(Env& e) { return reg(e, BFT_REG_FREE_SBS, "FREE_SBS") & BFT_REG_FREE_SBS_MASK; }

uint64_t retired_mask(Env& e) {
  return uint64_t(reg(e, BFT_REG_RETIRED_LO, "RETIRED_LO")) |
         (uint64_t(reg(e, BFT_REG_RETIRED_HI, "RETIRED_HI")) << 32);
}

std::string sbt_dump(Env& e) {
  std::string s = "\n  superblocks (state/valid/erases):";
  for (unsigned sb = 1; sb < e.geom.blocks && sb < 64; sb++) {
    Firmware::SbEntry x = e.fw.sb_entry(sb);
    s += strf(" %u:%u/%u/%u", sb, x.state, x.valid, x.erases);
  }
  return s;
}

// Superblocks in state MAPJ, through the debug window
std::vector<unsigned> mapj_list(Env& e) {
  std::vector<unsigned> sbs;
  for (unsigned sb = 1; sb < e.geom.blocks; sb++)
    if (e.fw.sb_entry(sb).state == kStateMapj) sbs.push_back(sb);
  return sbs;
}

std::string list_str(const std::vector<unsigned>& v) {
  std::string s;
  for (unsigned x : v) s += strf("%s%u", s.empty() ? "" : " ", x);
  return s.empty() ? "none" : s;
}

// Closed map/journal superblocks above which a reclaim starts
unsigned reclaim_limit(Env& e) {
#ifdef BFT_REG_MJ_RECLAIM
  uint32_t v = reg(e, BFT_REG_MJ_RECLAIM, "MJ_RECLAIM");
#ifdef BFT_REG_MJ_RECLAIM_RESET
  require(v == BFT_REG_MJ_RECLAIM_RESET, strf("MJ_RECLAIM reads %u after boot, reset value %u", v,
                                               unsigned(BFT_REG_MJ_RECLAIM_RESET)));
#endif
#ifdef BFT_REG_MJ_RECLAIM_MASK
  v &= BFT_REG_MJ_RECLAIM_MASK;
#endif
  return v;
#else
  (void)e;
  return 2;
#endif
}

// A program of the map/journal stream: a unit taken from the journal ring or the checkpoint staging
// area in DDR. Summaries come from the P2L area below them, and block 0 holds only roots.
bool mj_program(Env& e, const NandOp& op) {
  if (op.kind != kNkProgram || op.pua.block == 0) return false;
  for (auto& r : op.refs)
    if (r.first && r.second >= e.fw.jrnl_base) return true;
  return false;
}

// Superblocks the map/journal stream programs, in the order it enters them. Groups of the old and the
// new superblock can reach the dies interleaved, so a return to either of the last two is no open.
struct MjWatch {
  std::vector<unsigned> order;
  int last_die = -1;
  uint64_t programs = 0;
  // Journal units by sequence, and the unit that carries the CONFIG record of a DIE_RETIRE
  std::map<uint32_t, Pua> journal;
  int retire_seq = -1;
  Pua retire_unit;
  void attach(Env& e) {
    e.on_nand_op = [this, &e](const NandOp& op, uint64_t) {
      if (!mj_program(e, op)) return;
      programs++;
      last_die = int(op.die);
      for (size_t i = 0; i < op.data.size(); i++) {
        const Data& d = op.data[i];
        JournalUnit u;
        if (d.kind != Data::kBlob || !is_journal_unit(*d.blob) || !parse_journal_unit(*d.blob, u)) continue;
        Pua p = op.pua;
        p.plane = unsigned(i / 4);
        p.unit = unsigned(i % 4);
        journal[u.seq] = p;
        for (uint64_t r : u.records)
          if (!(r >> 63) && ((r >> 58) & 0x1F) == kRecConfig && ((r >> 54) & 0xF) == kCfgDieRetire) {
            retire_seq = int(u.seq);
            retire_unit = p;
          }
      }
      size_t n = order.size();
      bool seen = (n >= 1 && order[n - 1] == op.pua.block) || (n >= 2 && order[n - 2] == op.pua.block);
      if (!seen) order.push_back(op.pua.block);
    };
  }
  unsigned closes() const { return order.empty() ? 0 : unsigned(order.size() - 1); }

  // Last journal unit after the one with the CONFIG record that sits on the retired die
  std::string after_retire_on(unsigned die) const {
    if (retire_seq < 0) return "";
    for (auto it = journal.upper_bound(uint32_t(retire_seq)); it != journal.end(); ++it)
      if (it->second.die == die)
        return strf("journal unit %u, after the CONFIG record's unit %d, was programmed at %s on the retired die "
                    "(allowed while the superblock open at the commit lasts)",
                    it->first, retire_seq, it->second.str().c_str());
    return "";
  }
};

// Checks the root completion of a CHECKPOINT and drops it from the completion list
void check_root(Env& e, const CfgPtr& c) {
  require(c->status() == kCfgsOk, strf("CHECKPOINT sequence %u completed with status %u", c->seq, c->status()));
  auto& list = e.fw.completions;
  for (size_t i = 0; i < list.size(); i++) {
    uint64_t r = list[i];
    if ((r & 0xFFFF) != c->seq || !((r >> 28) & 1)) continue;
    require(Firmware::cfgc_status(r) == kCfgsOk,
            strf("root completion of CHECKPOINT sequence %u has status %u", c->seq, Firmware::cfgc_status(r)));
    list.erase(list.begin() + long(i));
    return;
  }
}

// Random 1- to 4-unit writes over namespace 1 with a FLUSH in 1 of 30 commands
void write_step(Env& e, Rng& rng) {
  if (e.host.pending() || e.host.in_flight() >= e.host.qd) return;
  if (rng.below(30) == 0) {
    e.host.flush();
    return;
  }
  uint64_t size = e.ref.ns_size(1);
  uint32_t n = 1 + uint32_t(rng.below(4));
  e.host.write(1, uint32_t(rng.below(size - n + 1)), n, unsigned(rng.below(2)));
}

struct Stall {
  uint64_t last_units = 0, last_move = 0;
  void start(Env& e) {
    last_units = e.host.stats.units_written;
    last_move = e.cycle;
  }
  void check(Env& e, const char* what) {
    if (e.host.stats.units_written != last_units) {
      last_units = e.host.stats.units_written;
      last_move = e.cycle;
    }
    if (e.cycle - last_move > 300000)
      throw TestFail(strf("host writes stalled for 300,000 cycles during %s (FREE_SBS %u, GC_VICTIMS %llu)\n", what,
                          free_sbs(e), (unsigned long long)e.fw.counter(BFT_CNT_GC_VICTIMS)) +
                     e.hang_report() + sbt_dump(e));
  }
};

// CHECKPOINT rounds back to back under writes and FLUSHes, until at least `rounds` have written their
// root and the map/journal stream has closed `closes` superblocks
void rounds_under_traffic(Env& e, Rng& rng, MjWatch& mj, unsigned rounds, unsigned closes, uint64_t limit) {
  CfgPtr round;
  unsigned done = 0;
  uint64_t t0 = e.cycle;
  Stall stall;
  stall.start(e);
  while (done < rounds || mj.closes() < closes || round) {
    if (!round && (done < rounds || mj.closes() < closes)) round = e.fw.cfg_post(kCfgCheckpoint);
    bool writing = done < rounds || mj.closes() < closes;
    if (writing) write_step(e, rng);
    e.tick();
    if ((e.cycle & 255) == 0) {
      e.fw.poll_completions();
      if (round && round->done && round->second_done) {
        check_root(e, round);
        done++;
        round.reset();
      }
    }
    if (writing)
      stall.check(e, "the checkpoint rounds");
    else
      stall.start(e);
    if (e.cycle - t0 > limit)
      throw TestFail(strf("after %llu cycles of traffic only %u CHECKPOINT rounds wrote their root and the "
                          "map/journal stream closed %u superblocks (%u and %u wanted)",
                          (unsigned long long)limit, done, mj.closes(), rounds, closes) +
                     sbt_dump(e));
  }
  g_check.note(strf("%u rounds under traffic, map/journal stream closed %u superblocks (%s), %llu programs", done,
                    mj.closes(), list_str(mj.order).c_str(), (unsigned long long)mj.programs));
}

// Host stopped: every write acknowledged, FLUSHed and released
void stop_host(Env& e) {
  auto f = e.host.flush();
  try {
    e.wait_done(f, 2000000);
    e.drain(2000000);
  } catch (TestFail& x) {
    throw TestFail(strf("%s\n  at the host stop: FREE_SBS %u, MAPJ %s, GC_VICTIMS %llu, PACE_STALLS %llu", x.what(),
                        free_sbs(e), list_str(mapj_list(e)).c_str(),
                        (unsigned long long)e.fw.counter(BFT_CNT_GC_VICTIMS),
                        (unsigned long long)e.fw.counter(BFT_CNT_PACE_STALLS)) +
                   sbt_dump(e));
  }
}

// One CHECKPOINT round with the host stopped, with FREE_SBS sampled every 256 cycles
uint64_t quiet_round(Env& e, unsigned& free_min, uint64_t limit = 3000000) {
  CfgPtr c = e.fw.cfg_post(kCfgCheckpoint);
  uint64_t t0 = e.cycle;
  while (!(c->done && c->second_done)) {
    e.run(256);
    e.fw.poll_completions();
    free_min = std::min(free_min, free_sbs(e));
    if (c->done) require(c->status() == kCfgsOk, strf("CHECKPOINT completed with status %u", c->status()));
    if (e.cycle - t0 > limit)
      throw TestFail(strf("a CHECKPOINT round with the host stopped took more than %llu cycles",
                          (unsigned long long)limit) +
                     sbt_dump(e));
  }
  check_root(e, c);
  return e.cycle - t0;
}

// REPLAY after a cut, again if the cut lands inside it; recover() checks every LBA against the
// version at the last completed FLUSH
void cut_recover(Env& e, const std::string& label) {
  e.power_cut();
  for (;;) {
    try {
      e.recover(label, false);
      return;
    } catch (PowerCutNow&) {
      g_check.note(strf("%s: power cut inside REPLAY", label.c_str()));
      e.power_cut();
    }
  }
}

// ---------------------------------------------------------------------------
// Map/journal reclaim
// ---------------------------------------------------------------------------

// CHECKPOINT rounds under writes and FLUSHes until the map/journal stream has closed several
// superblocks, then rounds with the host stopped: the MAPJ superblocks must come down to the reclaim
// limit, oldest first, without the free pool ever running dry
void t_mj_reclaim_rounds(Env& e) {
  small_pool(e);
  boot(e);
  unsigned limit = reclaim_limit(e);
  Rng rng(e.opt.seed);
  e.host.qd = 32;
  MjWatch mj;
  mj.attach(e);
  // A few rounds close several superblocks; more go on only until some stand above the limit
  rounds_under_traffic(e, rng, mj, 4, 4, 9000000);
  for (int extra = 0; extra < 8 && mapj_list(e).size() <= limit; extra++)
    rounds_under_traffic(e, rng, mj, 1, 0, 9000000);
  std::vector<unsigned> busy = mapj_list(e);
  g_check.note(strf("MAPJ superblocks with the host running: %s (reclaim limit %u)", list_str(busy).c_str(), limit));
  stop_host(e);

  // Rounds with the host stopped
  unsigned free_min = free_sbs(e), rounds = 0;
  std::vector<unsigned> left = mapj_list(e);
  uint64_t longest = 0;
  while (rounds < 2 || (left.size() > limit && rounds < 10)) {
    longest = std::max(longest, quiet_round(e, free_min));
    rounds++;
    left = mapj_list(e);
    g_check.note(strf("round %u with the host stopped: MAPJ %s, FREE_SBS low point %u", rounds,
                      list_str(left).c_str(), free_min));
  }
  printf("MEASURE map/journal reclaim: %u superblocks closed under traffic, MAPJ %zu at the host stop and %zu after "
         "%u rounds (limit %u), FREE_SBS low point %u, longest round %llu cycles\n",
         mj.closes(), busy.size(), left.size(), rounds, limit, free_min, (unsigned long long)longest);
  require(free_min > 0, "the free pool reached zero during the rounds with the host stopped");
  require(left.size() <= limit,
          strf("after %u CHECKPOINT rounds with the host stopped %zu superblocks are still MAPJ (%s), reclaim limit "
               "%u; %u map/journal superblocks were closed under traffic",
               rounds, left.size(), list_str(left).c_str(), limit, mj.closes()) +
              sbt_dump(e));
  e.audit("end");
  read_all(e);
}

// As above, then power cuts at random points of the rounds that follow each host stop. Every flushed
// write must come back and the audit must pass after each REPLAY.
void t_mj_reclaim_cut(Env& e) {
  small_pool(e);
  boot(e);
  Rng rng(e.opt.seed);
  e.host.qd = 32;
  MjWatch mj;
  mj.attach(e);
  rounds_under_traffic(e, rng, mj, 10, 4, 9000000);
  stop_host(e);
  unsigned free_min = free_sbs(e);
  uint64_t span = quiet_round(e, free_min);
  g_check.note(strf("first round with the host stopped took %llu cycles, MAPJ %s", (unsigned long long)span,
                    list_str(mapj_list(e)).c_str()));

  const int kCuts = 4;
  for (int cut = 0; cut < kCuts; cut++) {
    std::string label = strf("cut %d", cut);
    // The MAPJ list is read over APB, which runs cycles, so it is read before the cut is set
    std::string mapj = list_str(mapj_list(e));
    uint64_t at = e.cycle + 1 + rng.below(3 * span);
    e.schedule_cut(at);
    g_check.note(strf("%s scheduled %llu cycles into the rounds, MAPJ %s", label.c_str(),
                      (unsigned long long)(at - e.cycle), mapj.c_str()));
    bool fired = false;
    try {
      for (int r = 0; r < 4; r++) quiet_round(e, free_min);
      e.run_until([] { return false; }, e.scheduled_cut() - e.cycle + 2, "the scheduled power cut");
    } catch (PowerCutNow&) {
      fired = true;
    }
    require(fired, strf("%s never fired", label.c_str()));
    cut_recover(e, label);
    e.audit(label);
    read_all(e);
    if (g_check.failed()) return;

    // Fresh journal and map pages before the next stop
    if (cut + 1 < kCuts) {
      rounds_under_traffic(e, rng, mj, 3, mj.closes() + 1, 6000000);
      stop_host(e);
    }
  }
  require(free_min > 0, "the free pool reached zero during the rounds with the host stopped");
  e.audit("end");
}

// ---------------------------------------------------------------------------
// GC goes quiet
// ---------------------------------------------------------------------------

// Random overwrites until GC runs and one fill more, then the host stops. NAND and GC must go
// quiet within kBound cycles: no NAND transfer and no new GC victim for kWindow cycles. A victim of
// 512 units relocates in about 50 program times, so the window covers several victims and at least
// four group timeouts (16,384 cycles, the longest a partial group can wait), and the bound allows
// the pool to climb from the reserve past the high level several times over.
void t_gc_idle_quiet(Env& e) {
  const uint64_t kWindow = std::max<uint64_t>(4 * 16384, 150 * e.opt.timing.t_prog), kBound = 10 * kWindow;
  const uint64_t kSample = 8192;
  small_pool(e);
  boot(e);
  const unsigned low = kTightLow, high = kTightHigh;
  Rng rng(e.opt.seed);
  e.host.qd = 64;

  struct Op {
    uint64_t cycle;
    std::string what;
  };
  std::vector<Op> recent;
  e.on_nand_op = [&](const NandOp& op, uint64_t now) {
    const char* kind = op.kind == kNkProgram ? "PROGRAM" : op.kind == kNkErase ? "ERASE" : "READ";
    if (recent.size() >= 8) recent.erase(recent.begin());
    recent.push_back({now, strf("%s %s", kind, op.pua.str().c_str())});
  };

  uint64_t size = e.ref.ns_size(1), written = 0;
  Stall stall;
  stall.start(e);
  // Until GC has relocated, then one more fill
  uint64_t goal = 2 * size;
  while (written < goal) {
    if (e.nand.stats.units_gc == 0) goal = written + size;
    if (!e.host.pending() && e.host.in_flight() < e.host.qd) {
      e.host.write(1, uint32_t(rng.below(size)), 1);
      written++;
    }
    e.tick();
    stall.check(e, "the two fills");
  }
  e.drain(2000000);
  uint64_t stop = e.cycle;
  uint64_t victims0 = counter(e, BFT_CNT_GC_VICTIMS, "GC_VICTIMS");
  g_check.note(strf("host stopped after %llu units, FREE_SBS %u, GC_VICTIMS %llu", (unsigned long long)written,
                    free_sbs(e), (unsigned long long)victims0));

  auto nand_ops = [&] { return e.activity.nand + e.nand.stats.program_ops + e.nand.stats.erase_ops + e.nand.stats.read_ops; };
  uint64_t ops = nand_ops(), victims = victims0, last_change = e.cycle;
  while (e.cycle - last_change < kWindow) {
    if (e.cycle - stop > kBound) {
      std::string tail;
      for (auto& o : recent) tail += strf("\n    cycle %llu %s", (unsigned long long)o.cycle, o.what.c_str());
      throw TestFail(strf("NAND and GC did not go quiet within %llu cycles of the host stop: last change in cycle "
                          "%llu, GC_VICTIMS rose by %llu, FREE_SBS %u (low %u, high %u); last NAND operations:",
                          (unsigned long long)kBound, (unsigned long long)(last_change - stop),
                          (unsigned long long)(victims - victims0), free_sbs(e), low, high) +
                     tail + sbt_dump(e));
    }
    e.run(kSample);
    uint64_t o = nand_ops(), v = counter(e, BFT_CNT_GC_VICTIMS, "GC_VICTIMS");
    if (o != ops || v != victims) {
      ops = o;
      victims = v;
      last_change = e.cycle;
    }
  }
  unsigned free_end = free_sbs(e);
  printf("MEASURE GC quiet: last NAND or victim change %llu cycles after the host stop (bound %llu), %llu victims "
         "after the stop, FREE_SBS %u (low %u, high %u)\n",
         (unsigned long long)(last_change - stop), (unsigned long long)kBound,
         (unsigned long long)(victims - victims0), free_end, low, high);
  e.on_nand_op = nullptr;
  e.audit("end");
}

// ---------------------------------------------------------------------------
// DR-19
// ---------------------------------------------------------------------------

// DIE_RETIRE of the die that holds the next map/journal position, so its config record and every
// later journal unit land on other dies; a FLUSH; a power cut before the drain ends. REPLAY must walk
// past the erased position on the retired die, keep every flushed write and keep the die retired.
void t_dr19_retire_walk_cut(Env& e) {
  small_pool(e, 4, 1);
  boot(e);
  Rng rng(e.opt.seed);
  e.host.qd = 32;
  MjWatch mj;
  mj.attach(e);
  uint64_t size = e.ref.ns_size(1);
  for (uint32_t l = 0; l < size; l += 16) {
    while (e.host.pending() || e.host.in_flight() >= e.host.qd) e.tick();
    e.host.write(1, l, 16);
  }
  stop_host(e);
  uint16_t s = e.fw.cfg_send(kCfgCheckpoint);
  e.fw.cfg_wait(s, true, 3000000);

  // A few flushed writes so that the last map/journal group is a padded journal unit
  for (int i = 0; i < 24; i++) e.host.write(1, uint32_t(rng.below(size)), 1);
  stop_host(e);
  e.run(40000);
  require(mj.last_die >= 0, "no map/journal program was seen");
  unsigned die = unsigned(mj.last_die + 1) % e.geom.dies;
  g_check.note(strf("last map/journal program on die %u, so the next position is on die %u", unsigned(mj.last_die),
                    die));

  CfgPtr c = e.fw.cfg_post(kCfgDieRetire, 0, die, 0, 0, true);
  c->expect = kCfgsOk;
  bool committed = false;
  e.run_until(
      [&] {
        if (e.cycle & 255) return false;
        e.fw.poll_completions();
        if (c->done) require(c->status() == kCfgsOk, strf("DIE_RETIRE of die %u completed with status %u", die,
                                                          c->status()));
        committed = (retired_mask(e) >> die) & 1;
        return committed;
      },
      1000000, strf("the DIE_RETIRE of die %u to commit (RETIRED mask)", die));
  uint64_t mj0 = mj.programs;
  size_t entered = mj.order.size();

  // Writes and FLUSHes in the new epoch until the map/journal stream has entered a superblock that
  // leaves the retired die out, one more FLUSH, then the cut
  bool moved = false;
  uint64_t t0 = e.cycle;
  for (;;) {
    for (int i = 0; i < 64; i++) {
      while (e.host.pending() || e.host.in_flight() >= e.host.qd) e.tick();
      e.host.write(1, uint32_t(rng.below(size - 4)), 4);
    }
    auto f = e.host.flush();
    e.wait_done(f, 2000000);
    if (moved) break;
    moved = mj.order.size() > entered;
    require(e.cycle - t0 < 4000000, "the map/journal stream entered no new superblock within 4,000,000 cycles");
  }
  bool drained = reg(e, BFT_REG_DRAIN_STATUS, "DRAIN_STATUS") & BFT_DRAIN_DONE;
  g_check.note(strf("%llu map/journal programs after the commit, stream in superblocks %s, drain %s at the cut",
                    (unsigned long long)(mj.programs - mj0), list_str(mj.order).c_str(),
                    drained ? "done" : "still running"));
  require(mj.retire_seq >= 0, "no programmed journal unit carries the CONFIG record of the DIE_RETIRE");
  g_check.note(strf("CONFIG record of the DIE_RETIRE in journal unit %d at %s", mj.retire_seq,
                    mj.retire_unit.str().c_str()));
  std::string later = mj.after_retire_on(die);
  if (!later.empty()) g_check.note(later);
  cut_recover(e, "retire walk");
  require(!g_check.failed(), "recovery check failed after the cut that followed the DIE_RETIRE commit");
  uint64_t mask = retired_mask(e);
  require((mask >> die) & 1,
          strf("RETIRED mask 0x%016llx lacks die %u after REPLAY", (unsigned long long)mask, die));
  read_all(e);

  // The drain resumes after REPLAY; the audit then forbids entries on the die
  e.run_until(
      [&] {
        if (e.cycle & 1023) return false;
        e.fw.poll_completions();
        return bool(reg(e, BFT_REG_DRAIN_STATUS, "DRAIN_STATUS") & BFT_DRAIN_DONE);
      },
      6000000, strf("the drain of die %u to finish after REPLAY", die));
  e.retired_dies |= 1ull << die;
  e.audit("end");
}

}  // namespace

const std::vector<TestDef>& mj_tests() {
  static const std::vector<TestDef> tests = {
      {"mj_reclaim_rounds", "map/journal superblocks come down to the reclaim limit in rounds after the host stops",
       t_mj_reclaim_rounds},
      {"mj_reclaim_cut", "power cuts during the reclaim rounds after the host stops: flushed writes kept",
       t_mj_reclaim_cut},
      {"gc_idle_quiet", "two fills with GC, then NAND and GC quiet within a bound after the host stops",
       t_gc_idle_quiet},
      {"dr19_retire_walk_cut", "DIE_RETIRE moves the next journal position, FLUSH, cut, REPLAY (DR-19)",
       t_dr19_retire_walk_cut},
  };
  return tests;
}

}  // namespace bft
