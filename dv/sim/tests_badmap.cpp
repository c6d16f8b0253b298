// Top-level tests of grown bad blocks across a power cycle
#include <algorithm>
#include <array>
#include <map>
#include <set>

#include "bft_regs.h"
#include "testlib.h"
#include "workload.h"

namespace bft {

namespace {

using Block = std::array<unsigned, 3>;  // die, plane, block

std::string name(const Block& b) { return strf("d%u/p%u/b%u", b[0], b[1], b[2]); }

// Capacity limit and write-protect floor of the interface specification (Capacity rule, Spare and
// write-protect), for the bad blocks of the pool superblocks
struct Levels {
  uint64_t limit, floor;
};

Levels levels(const Geometry& g, unsigned dies, unsigned bad, unsigned mj_reclaim, unsigned high, unsigned reserve) {
  int64_t k = int64_t(dies) * g.planes;
  int64_t n = k * g.pages * 4;
  int64_t d = n - g.pages;
  int64_t gain = n / 16;
  int64_t pool = int64_t(g.blocks) - 1;
  int64_t u = (pool * k - int64_t(bad)) * g.pages * 4 - pool * g.pages;
  int64_t h = std::max<int64_t>({int64_t(high), int64_t(reserve) + 3, 5});
  int64_t held = 10 + int64_t(mj_reclaim) + h;
  int64_t p = pool - held;
  Levels out{0, 0};
  if (p <= 0) return out;
  int64_t limit = u - held * d - p * gain;
  int64_t floor = u - held * d - p * (gain / 4);
  out.limit = limit > 0 ? uint64_t(limit) : 0;
  out.floor = floor > 0 ? uint64_t(floor) : 0;
  return out;
}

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

// One random single-unit WRITE at a time up to qd until `units` were sent or stop() holds
void write_random(Env& e, uint64_t units, Rng& rng, const std::function<bool()>& stop = nullptr) {
  uint32_t size = uint32_t(e.ref.ns_size(1));
  uint64_t n = 0, last_units = e.host.stats.units_written, last_progress = e.cycle;
  while (n < units && !(stop && stop())) {
    if (e.host.pending() == 0 && e.host.in_flight() < e.host.qd) {
      e.host.write(1, uint32_t(rng.below(size)), 1);
      n++;
    }
    e.tick();
    if (e.host.stats.units_written != last_units) {
      last_units = e.host.stats.units_written;
      last_progress = e.cycle;
    }
    if (g_check.failed()) throw TestFail("check failed during random writes");
    require(e.cycle - last_progress < 3000000, "no WRITE completed for 3,000,000 cycles\n" + e.hang_report());
  }
}

// The bad-block count of every superblock in the table against the factory marks and the failures
// that the testbench injected, and CAP_LIMIT and CAP_FLOOR against the rule for their sum
void check_table(Env& e, const std::set<Block>& factory, const std::set<Block>& grown, const std::string& when) {
  std::map<unsigned, unsigned> want;
  for (auto& b : factory) want[b[2]]++;
  for (auto& b : grown) want[b[2]]++;
  std::string wrong;
  for (unsigned sb = 1; sb < e.geom.blocks; sb++) {
    Firmware::SbEntry x = e.fw.sb_entry(sb);
    unsigned w = want.count(sb) ? want[sb] : 0;
    if (x.bad != w) wrong += strf(" superblock %u has %u bad blocks, expected %u;", sb, x.bad, w);
  }
  require(wrong.empty(), when + ":" + wrong);

  // The pool count is published by a background pass
  e.run(1100);
  unsigned bad = unsigned(factory.size() + grown.size());
  Levels l = levels(e.geom, e.geom.dies, bad, BFT_REG_MJ_RECLAIM_RESET, kTightHigh, kTightReserve);
  uint32_t limit = reg(e, BFT_REG_CAP_LIMIT, "CAP_LIMIT"), floor = reg(e, BFT_REG_CAP_FLOOR, "CAP_FLOOR");
  uint32_t status = reg(e, BFT_REG_CAP_STATUS, "CAP_STATUS");
  g_check.note(strf("%s: %zu factory and %zu grown bad blocks, CAP_LIMIT %u CAP_FLOOR %u CAP_STATUS 0x%x (rule: %llu, "
                    "%llu)",
                    when.c_str(), factory.size(), grown.size(), limit, floor, status, (unsigned long long)l.limit,
                    (unsigned long long)l.floor));
  require(limit == l.limit && floor == l.floor,
          strf("%s: CAP_LIMIT %u and CAP_FLOOR %u; the capacity rule with %u bad blocks gives %llu and %llu",
               when.c_str(), limit, floor, bad, (unsigned long long)l.limit, (unsigned long long)l.floor));
  // the namespace was sized with room to spare, so neither level is crossed
  require(status == BFT_CAP_VALID, strf("%s: CAP_STATUS reads 0x%x, expected VALID alone", when.c_str(), status));
}

// Program and erase failures on several superblocks, some of them taken by a CHECKPOINT and the
// rest only in the journal, then a power cut. After REPLAY every grown bad block must be bad in the
// table again, the capacity levels must follow the rule, and no PROGRAM or ERASE may reach one of
// them while traffic and GC go on.
void t_badmap_replay(Env& e) {
  const unsigned kFactory = 2, kSnapFails = 4, kJournalFails = 3, kMargin = 1;
  small_pool(e, 4, 0, kFactory + kSnapFails + kJournalFails + kMargin);
  Rng rng(e.opt.seed), frng(e.opt.seed * 13 + 5);

  // Factory bad blocks on two pool superblocks, loaded over APB by the boot
  std::set<Block> factory;
  while (factory.size() < kFactory) {
    Block b = {unsigned(rng.below(e.geom.dies)), unsigned(rng.below(e.geom.planes)),
               1 + unsigned(rng.below(e.geom.blocks - 1))};
    factory.insert(b);
  }
  for (auto& b : factory) e.nand.mark_factory_bad(b[0], b[1], b[2]);
  boot(e);
  e.host.qd = 48;
  uint32_t size = uint32_t(e.ref.ns_size(1));
  fill_range(e, 0, size);

  // Failures, one per superblock, on host data programs and on any erase outside block 0
  std::set<Block> grown;
  std::set<unsigned> failed_sbs;
  bool armed = false, want_erase = false;
  auto pick = [&](const NandOp& op, unsigned& plane) {
    if (!armed || op.pua.block == 0 || failed_sbs.count(op.pua.block)) return false;
    std::vector<unsigned> planes;
    for (unsigned p = 0; p < 4; p++)
      if ((op.pmask >> p) & 1) planes.push_back(p);
    if (planes.empty()) return false;
    plane = planes[frng.below(planes.size())];
    grown.insert({op.die, plane, op.pua.block});
    failed_sbs.insert(op.pua.block);
    armed = false;
    return true;
  };
  e.faults.program_hook = [&](const NandOp& op, unsigned& plane) {
    if (want_erase) return false;
    for (auto& r : op.refs)
      if (r.first || e.ch[0]->is_gc_handle(r.second)) return false;
    if (!pick(op, plane)) return false;
    g_check.note(strf("PROGRAM_FAIL injected at %s plane %u", op.pua.str().c_str(), plane));
    return true;
  };
  e.faults.erase_hook = [&](const NandOp& op, unsigned& plane) {
    if (!want_erase || !pick(op, plane)) return false;
    g_check.note(strf("ERASE_FAIL injected at %s plane %u", op.pua.str().c_str(), plane));
    return true;
  };
  unsigned programs = 0, erases = 0;
  auto inject = [&](unsigned count, const std::string& phase) {
    for (unsigned i = 0; i < count; i++) {
      want_erase = (i % 2) == 1;
      armed = true;
      write_random(e, 12ull * size, rng, [&] { return !armed; });
      require(!armed, strf("%s: no %s took a failure in %llu writes", phase.c_str(),
                           want_erase ? "erase" : "host program", 12ull * size));
      (want_erase ? erases : programs)++;
      uint64_t t0 = e.cycle;
      while (counter(e, BFT_CNT_GROWN_BAD, "GROWN_BAD") < grown.size()) {
        require(e.cycle - t0 < 200000, strf("%s: GROWN_BAD stays below %zu for 200,000 cycles", phase.c_str(),
                                            grown.size()));
        e.run(256);
      }
    }
  };

  // The first failures go into the SBT snapshot of a CHECKPOINT
  inject(kSnapFails, "before the CHECKPOINT");
  e.drain(2000000);
  uint16_t s = e.fw.cfg_send(kCfgCheckpoint);
  uint64_t first = e.fw.cfg_wait(s, false, 1000000);
  uint64_t second = e.fw.cfg_wait(s, true, 3000000);
  require(Firmware::cfgc_status(first) == kCfgsOk && Firmware::cfgc_status(second) == kCfgsOk,
          strf("CHECKPOINT completed with statuses %u and %u", Firmware::cfgc_status(first),
               Firmware::cfgc_status(second)));
  std::set<Block> in_snapshot = grown;

  // The rest stay in the journal alone: no round may start before the cut
  bool err = false;
  e.fw.write(BFT_REG_CKPT_LENGTH, 0, &err);
  require(!err, "APB write of CKPT_LENGTH returns an error");
  uint64_t roots = e.roots_written;
  inject(kJournalFails, "after the CHECKPOINT");
  e.faults.program_hook = nullptr;
  e.faults.erase_hook = nullptr;
  write_random(e, size / 2, rng);
  auto f = e.host.flush();
  e.wait_done(f, 2000000);
  e.drain(2000000);
  require(e.roots_written == roots,
          strf("%llu roots were written after the CHECKPOINT, so the later failures are not in the journal alone",
               (unsigned long long)(e.roots_written - roots)));
  check_table(e, factory, grown, "before the cut");

  // Across a power cycle
  cut_recover(e, "grown bad blocks");
  check_table(e, factory, grown, "after REPLAY");

  // No PROGRAM or ERASE reaches a bad block, while traffic makes GC erase and refill the pool
  std::set<Block> bad = grown;
  bad.insert(factory.begin(), factory.end());
  std::string hit;
  unsigned touched = 0;
  std::set<unsigned> erased_failed;
  e.on_nand_op = [&](const NandOp& op, uint64_t) {
    if (op.kind != kNkProgram && op.kind != kNkErase) return;
    for (unsigned p = 0; p < 4; p++) {
      Block b = {op.die, p, op.pua.block};
      if (((op.pmask >> p) & 1) && bad.count(b) && hit.empty())
        hit = strf("%s to bad block %s at %s after REPLAY", op.kind == kNkErase ? "ERASE" : "PROGRAM",
                   name(b).c_str(), op.pua.str().c_str());
    }
    if (!failed_sbs.count(op.pua.block)) return;
    touched++;
    if (op.kind == kNkErase) erased_failed.insert(op.pua.block);
  };
  for (unsigned round = 0; round < 8 && erased_failed.size() < failed_sbs.size(); round++) write_random(e, size, rng);
  f = e.host.flush();
  e.wait_done(f, 2000000);
  e.drain(2000000);
  e.on_nand_op = nullptr;
  require(hit.empty(), hit);
  require(!erased_failed.empty(), "traffic after REPLAY erased none of the superblocks with grown bad blocks");
  check_table(e, factory, grown, "after traffic");
  printf("MEASURE badmap: %u program and %u erase failures on %zu superblocks, %zu in the CHECKPOINT and %zu in the "
         "journal alone, %zu factory bad blocks; after REPLAY %zu of those superblocks erased again and %u operations "
         "on them, none on a bad block\n",
         programs, erases, failed_sbs.size(), in_snapshot.size(), grown.size() - in_snapshot.size(), factory.size(),
         erased_failed.size(), touched);
  read_all(e);
  e.audit("end");
}

}  // namespace

const std::vector<TestDef>& badmap_tests() {
  static const std::vector<TestDef> tests = {
      {"badmap_replay",
       "program and erase failures, some checkpointed and some only journalled, across a power cycle: every grown "
       "bad block stays bad",
       t_badmap_replay},
  };
  return tests;
}

}  // namespace bft
