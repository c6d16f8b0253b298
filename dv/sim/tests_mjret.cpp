// Top-level test of a retired die in the open map/journal superblock
#include <set>

#include "bft_regs.h"
#include "testlib.h"
#include "workload.h"

namespace bft {

namespace {

using namespace summary_lib;

// Writes, reads and flushes on namespace 1 until pred holds, with config completions polled
void mixed_until(Env& e, Rng& rng, const std::function<bool()>& pred, uint64_t limit, const std::string& what) {
  uint64_t t0 = e.cycle;
  uint32_t size = uint32_t(e.ref.ns_size(1));
  while (!pred()) {
    if (!e.host.pending() && e.host.in_flight() < e.host.qd) {
      uint32_t n = 1 + uint32_t(rng.below(8));
      uint32_t l = uint32_t(rng.below(size - n + 1));
      unsigned pick = unsigned(rng.below(100));
      if (pick < 4)
        e.host.flush();
      else if (pick < 60)
        e.host.write(1, l, n, unsigned(rng.below(2)));
      else
        e.host.read(1, l, n);
    }
    e.tick();
    if ((e.cycle & 63) == 0) e.fw.poll_completions();
    if (e.cycle - t0 > limit)
      throw TestFail(strf("%s did not happen within %llu cycles of traffic", what.c_str(), (unsigned long long)limit) +
                     e.hang_report() + sbt_dump(e));
  }
}

// DIE_RETIRE of a die that the open map/journal superblock uses, with writes and FLUSHes through the
// drain and after it. No PROGRAM may reach the die once the drain is done, and with the die unreadable
// every flushed write must come back after a cut and REPLAY.
void t_mj_retire_open(Env& e) {
  small_pool(e, 4, 1);
  boot(e);
  Watch w(e);
  Rng rng(e.opt.seed);
  e.host.qd = 32;

  // map/journal programs: DDR sources outside the P2L region
  int mj_block = -1;
  unsigned mj_die = 0, mj_page = 0;
  uint64_t watch_mask = 0, retire_die_mask = 0;
  unsigned mj_on_die_after = 0;
  std::string first_bad;
  w.extra = [&](const NandOp& op, uint64_t now) {
    if (op.kind == kNkProgram && !op.refs.empty() && op.refs[0].first && !w.summary_ref(op.refs[0])) {
      if (((retire_die_mask >> op.die) & 1) && int(op.pua.block) == mj_block) mj_on_die_after++;
      mj_block = int(op.pua.block);
      mj_die = op.die;
      mj_page = op.pua.page;
    }
    if (((watch_mask >> op.die) & 1) && first_bad.empty() && (op.kind == kNkProgram || op.kind == kNkErase))
      first_bad = strf("%s at %s, cycle %llu", op.kind == kNkProgram ? "PROGRAM" : "ERASE", op.pua.str().c_str(),
                       (unsigned long long)now);
  };

  // Traffic until the map/journal stream is on the first page of a superblock, so its later pages
  // still hold every die
  fill_range(e, 0, uint32_t(e.ref.ns_size(1) / 2));
  mixed_until(e, rng, [&] { return mj_block > 0 && mj_page == 0 && mj_die + 2 < e.geom.dies; }, 4000000,
              "a map/journal superblock on its first page");
  unsigned die = mj_die + 2;
  int open_block = mj_block;
  retire_die_mask = 1ull << die;
  g_check.note(strf("map/journal superblock %d open on page %u, die %u; retiring die %u", open_block, mj_page, mj_die,
                    die));

  CfgPtr c = e.fw.cfg_post(kCfgDieRetire, 0, die, 0, 0, true);
  c->expect = kCfgsOk;
  mixed_until(e, rng, [&] { return c->done; }, 6000000, "the DIE_RETIRE completion");
  require(c->status() == kCfgsOk, strf("DIE_RETIRE of die %u completed with status %u", die, c->status()));
  e.fw.dies_retired++;
  e.retired_dies |= 1ull << die;
  watch_mask = 1ull << die;

  // More writes and FLUSHes with the die retired
  write_random(e, 3000, rng);
  auto f = e.host.flush();
  e.wait_done(f, 2000000);
  e.drain(2000000);
  printf("MEASURE mj retire: die %u retired with map/journal superblock %d open, %u map/journal programs on it "
         "after the post\n",
         die, open_block, mj_on_die_after);

  // The commit follows the post within a fraction of a page of the stream, so at most the group that
  // was placed before it may program the die
  expect(mj_on_die_after <= 1, strf("%u map/journal groups of superblock %d programmed retired die %u after the "
                                    "DIE_RETIRE post",
                                    mj_on_die_after, open_block, die));

  e.faults.unreadable_dies |= 1ull << die;
  uint64_t faults0 = g_check.count();
  cut_recover(e, "retired die unreadable");
  require(g_check.count() == faults0, "recovery check failed with the retired die unreadable");
  read_all(e);
  e.audit("end");
  expect(first_bad.empty(), strf("the retired die was used after its drain: %s", first_bad.c_str()));
  end_deferred();
}

}  // namespace

const std::vector<TestDef>& mjret_tests() {
  static const std::vector<TestDef> tests = {
      {"mj_retire_open", "DIE_RETIRE of a die in the open map/journal superblock, then the die unreadable across a cut",
       t_mj_retire_open},
  };
  return tests;
}

}  // namespace bft
