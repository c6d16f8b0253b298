// Top-level tests of priority GC with the pool above the watermarks
#include <algorithm>

#include "bft_regs.h"
#include "testlib.h"
#include "workload.h"

namespace bft {

namespace {

using summary_lib::write_random;

// Host programs of data only, no GC handle and no summary unit
bool host_data_program(Env& e, const NandOp& op) {
  if (op.kind != kNkProgram || op.refs.empty()) return false;
  bool data = false;
  for (auto& r : op.refs) {
    if (r.first || e.ch[0]->is_gc_handle(r.second)) return false;
    if (r.second != e.fw.pad_handle) data = true;
  }
  return data;
}

// 2 dies of 2 planes and a namespace of a quarter of the limit, so the pool stays far above the low
// watermark. One PROGRAM_FAIL on plane 0 of a host data superblock queues it for priority GC, and
// GC must empty and erase it once it has closed, although the pool never needs the room.
void t_gcprio_pool_full(Env& e) {
  constexpr uint64_t kBound = 100000;
  e.geom.dies = 2;
  e.geom.planes = 2;
  e.geom.blocks = 48;
  e.geom.pages = 16;
  e.opt.blocks = 48;
  e.nand.set_geometry(e.geom);
  uint64_t cap = capacity_limit(e.geom, e.geom.dies, 1, BFT_REG_MJ_RECLAIM_RESET, kTightLow, kTightHigh,
                                kTightReserve);
  e.opt.user_capacity = cap / 4;
  e.opt.ns_units = cap / 4;
  e.opt.boot_gc_tune = tune_word(kTightLow, kTightHigh, kTightReserve);
  boot(e);
  Rng rng(e.opt.seed);
  e.host.qd = 32;

  int failed_sb = -1;
  bool armed = false, erased = false;
  unsigned free_min = ~0u;
  e.faults.program_hook = [&](const NandOp& op, unsigned& plane) {
    if (!armed || failed_sb >= 0 || op.pua.page < 2 || op.pua.page > 11 || !(op.pmask & 1) ||
        !host_data_program(e, op))
      return false;
    failed_sb = int(op.pua.block);
    plane = 0;
    g_check.note(strf("PROGRAM_FAIL injected at %s mask %x", op.pua.str().c_str(), op.pmask));
    return true;
  };
  e.on_nand_op = [&](const NandOp& op, uint64_t) {
    if (op.kind == kNkErase && failed_sb >= 0 && int(op.pua.block) == failed_sb) erased = true;
  };
  auto pool = [&] {
    if ((e.cycle & 1023) == 0) free_min = std::min(free_min, e.fw.read(BFT_REG_FREE_SBS));
    return false;
  };

  write_random(e, 600, rng, 1, pool);
  uint64_t victims0 = counter(e, BFT_CNT_GC_VICTIMS, "GC_VICTIMS");
  armed = true;
  write_random(e, e.ref.ns_size(1), rng, 1, [&] { return pool() || failed_sb >= 0; });
  require(failed_sb >= 0, "no host data program took the failure");

  // Write on until the failed superblock has closed, then stop the host
  unsigned sb = unsigned(failed_sb);
  write_random(e, 4 * e.ref.ns_size(1), rng, 1, [&] {
    pool();
    return (e.cycle & 255) == 0 && e.fw.sb_entry(sb).state != 2;
  });
  uint64_t t0 = e.cycle;
  Firmware::SbEntry x = e.fw.sb_entry(sb);
  require(x.state != 2, strf("superblock %u is still OPEN after the writes", sb));
  g_check.note(strf("superblock %u closed with %u valid, FREE_SBS %u", sb, x.valid, e.fw.read(BFT_REG_FREE_SBS)));
  auto f = e.host.flush();

  // Nothing but priority GC moves the superblock once it is closed. Its count must reach zero
  // before the erase, seen as a VICTIM or ERASING row with no valid unit.
  bool emptied = false;
  uint64_t t_erase = 0;
  e.run_until(
      [&] {
        pool();
        if (!emptied && (e.cycle & 63) == 0) {
          Firmware::SbEntry y = e.fw.sb_entry(sb);
          emptied = y.valid == 0 && (y.state == 6 || y.state == 1);
        }
        if (erased && !t_erase) t_erase = e.cycle;
        return erased && f->done;
      },
      kBound,
      strf("priority GC to erase superblock %u (bound %llu cycles from its close, FREE_SBS %u, low watermark %u)",
           sb, (unsigned long long)kBound, e.fw.read(BFT_REG_FREE_SBS), kTightLow));
  uint64_t victims = counter(e, BFT_CNT_GC_VICTIMS, "GC_VICTIMS");
  require(victims > victims0, "GC_VICTIMS did not rise");
  require(emptied, strf("superblock %u was not seen empty before its erase", sb));
  e.faults.program_hook = nullptr;
  e.on_nand_op = nullptr;
  e.drain(600000);
  x = e.fw.sb_entry(sb);
  require(x.state != 6 && x.state != 3, strf("superblock %u is in state %u after its erase", sb, x.state));
  require(free_min > kTightHigh, strf("the pool fell to %u, not above the high watermark", free_min));
  printf("MEASURE gcprio: superblock %u erased %llu cycles after its close, GC_VICTIMS +%llu, FREE_SBS at least %u\n",
         sb, (unsigned long long)(t_erase - t0), (unsigned long long)(victims - victims0), free_min);
  read_all(e);
  e.audit("end");
}

}  // namespace

const std::vector<TestDef>& gcprio_tests() {
  static const std::vector<TestDef> tests = {
      {"gcprio_pool_full",
       "PROGRAM_FAIL on a 2-plane data superblock with the pool far above low: priority GC erases it",
       t_gcprio_pool_full},
  };
  return tests;
}

}  // namespace bft
