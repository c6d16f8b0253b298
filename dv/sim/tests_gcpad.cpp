// Top-level tests of GC group padding at the capacity limit
#include <algorithm>

#include "bft_regs.h"
#include "testlib.h"
#include "workload.h"

namespace bft {

namespace {

constexpr unsigned kGcpadBlocks = 24;
constexpr uint64_t kStallLimit = 100000;

// 8 dies, 4 planes, 24 blocks of 4 pages, GC_TUNE low 4, high 5, reserve 2, and namespace 1 at the
// capacity limit
uint64_t limit_pool(Env& e) {
  e.opt.blocks = kGcpadBlocks;
  e.geom.blocks = kGcpadBlocks;
  e.geom.pages = 4;
  e.nand.set_geometry(e.geom);
  uint64_t cap = capacity_limit(e.geom, e.geom.dies, 0, BFT_REG_MJ_RECLAIM_RESET, kTightLow, kTightHigh,
                                kTightReserve);
  e.opt.user_capacity = cap;
  e.opt.ns_units = cap;
  e.opt.boot_gc_tune = tune_word(kTightLow, kTightHigh, kTightReserve);
  return cap;
}

void apb_write(Env& e, uint32_t addr, uint32_t v, const char* name) {
  bool err = false;
  e.fw.write(addr, v, &err);
  require(!err, strf("APB write of %s (0x%03x) returns an error", name, addr));
}

// Units of the PROGRAMs that carry GC buffer handles
struct GcPrograms {
  uint64_t programs = 0, gc_units = 0, pad_units = 0;
};

// Sequential fill in 16-unit WRITEs, then random traffic until `cycles` have passed: WRITEs of 1 to 4
// units 70%, READs of 1 to 4 units 25%, TRIMs of up to 8 units 3% and FLUSHes 2%, at a queue depth
// drawn from 16 to 128 every 512 commands. A run with no command completed for kStallLimit cycles
// fails, and every command must complete at the end.
void limit_traffic(Env& e, uint64_t cycles, const char* label) {
  uint64_t cap = limit_pool(e);
  boot(e);
  e.fw.before_replay = nullptr;
  uint32_t size = uint32_t(e.ref.ns_size(1));
  require(size == cap, strf("namespace 1 holds %u units, expected the capacity limit %llu", size,
                            (unsigned long long)cap));
  uint32_t limit = reg(e, BFT_REG_CAP_LIMIT, "CAP_LIMIT");
  require(limit == cap, strf("CAP_LIMIT reads %u, the capacity rule gives %llu", limit, (unsigned long long)cap));

  GcPrograms gp;
  e.on_nand_op = [&](const NandOp& op, uint64_t) {
    if (!gc_program(e, op)) return;
    gp.programs++;
    for (auto& r : op.refs) {
      if (r.first) continue;
      if (r.second == e.fw.pad_handle)
        gp.pad_units++;
      else if (e.ch[0]->is_gc_handle(r.second))
        gp.gc_units++;
    }
  };

  Rng rng(e.opt.seed);
  uint64_t completed = 0, last_done = 0, last_progress = e.cycle;
  auto count_done = [&](Cmd&) { completed++; };
  auto stalled = [&](const char* where) {
    return TestFail(strf("%s: no command completed for %llu cycles %s (FREE_SBS %u, PACE_STALLS %llu, GC_VICTIMS "
                         "%llu, GC_ERASES %llu, GC_RELOCATED %llu, LIVE_SLOTS %u; GC programs %llu with %llu GC "
                         "and %llu padding units)\n",
                         label, (unsigned long long)kStallLimit, where, e.fw.read(BFT_REG_FREE_SBS),
                         (unsigned long long)e.fw.counter(BFT_CNT_PACE_STALLS),
                         (unsigned long long)e.fw.counter(BFT_CNT_GC_VICTIMS),
                         (unsigned long long)e.fw.counter(BFT_CNT_GC_ERASES),
                         (unsigned long long)e.fw.counter(BFT_CNT_GC_RELOCATED), e.fw.read(BFT_REG_LIVE_SLOTS),
                         (unsigned long long)gp.programs, (unsigned long long)gp.gc_units,
                         (unsigned long long)gp.pad_units) +
                    e.hang_report() + summary_lib::sbt_dump(e));
  };
  auto watch = [&](const char* where) {
    e.tick();
    if (completed != last_done) {
      last_done = completed;
      last_progress = e.cycle;
    }
    if (e.cycle - last_progress > kStallLimit) throw stalled(where);
  };

  e.host.qd = 64;
  for (uint32_t l = 0; l < size; l += 16) {
    while (e.host.pending() || e.host.in_flight() >= e.host.qd) watch("in the fill");
    e.host.write(1, l, std::min<uint32_t>(16, size - l))->on_done = count_done;
  }
  uint64_t fill_end = e.cycle;

  uint64_t end = e.cycle + cycles, issued = 0;
  while (e.cycle < end) {
    if (e.host.pending() == 0 && e.host.in_flight() < e.host.qd) {
      if ((issued & 511) == 0) e.host.qd = 16 + unsigned(rng.below(113));
      unsigned pick = unsigned(rng.below(100));
      CmdPtr c;
      if (pick < 70) {
        uint32_t n = 1 + uint32_t(rng.below(4));
        c = e.host.write(1, uint32_t(rng.below(size - n + 1)), n, unsigned(rng.below(4)));
      } else if (pick < 95) {
        uint32_t n = 1 + uint32_t(rng.below(4));
        c = e.host.read(1, uint32_t(rng.below(size - n + 1)), n);
      } else if (pick < 98) {
        uint32_t n = 1 + uint32_t(rng.below(8));
        c = e.host.trim(1, uint32_t(rng.below(size - n + 1)), n);
      } else {
        c = e.host.flush();
      }
      c->on_done = count_done;
      issued++;
    }
    watch("in the random traffic");
  }
  uint64_t victims = e.fw.counter(BFT_CNT_GC_VICTIMS), erases = e.fw.counter(BFT_CNT_GC_ERASES);
  g_check.note(strf("%s: fill of %u units done at cycle %llu, then %llu commands in %llu cycles, GC_VICTIMS %llu, "
                    "GC_ERASES %llu, GC_RELOCATED %llu, PAD_UNITS %llu; GC programs %llu with %llu GC and %llu "
                    "padding units",
                    label, size, (unsigned long long)fill_end, (unsigned long long)issued,
                    (unsigned long long)cycles, (unsigned long long)victims, (unsigned long long)erases,
                    (unsigned long long)e.fw.counter(BFT_CNT_GC_RELOCATED),
                    (unsigned long long)e.fw.counter(BFT_CNT_PAD_UNITS), (unsigned long long)gp.programs,
                    (unsigned long long)gp.gc_units, (unsigned long long)gp.pad_units));
  require(erases > 0, strf("%s: GC erased nothing", label));
  e.drain(kStallLimit);
  e.on_nand_op = nullptr;
  read_all(e);
  e.audit("end");
}

// GC_BUF_COUNT at its reset value, GROUP_TIMEOUT drawn from 9 to 75 cycles, far below tR
void t_gcpad_timeout(Env& e) {
  Rng pick(e.opt.seed * 7 + 1);
  unsigned timeout = 9 + unsigned(pick.below(67));
  e.fw.before_replay = [&e, timeout] {
    apb_write(e, BFT_REG_GC_BUF_COUNT, 64, "GC_BUF_COUNT");
    apb_write(e, BFT_REG_GROUP_TIMEOUT, timeout, "GROUP_TIMEOUT");
  };
  g_check.note(strf("GC_BUF_COUNT 64, GROUP_TIMEOUT %u", timeout));
  limit_traffic(e, 200000, "GC_BUF_COUNT 64");
}

// The smallest GC buffer pool the register takes, with GROUP_TIMEOUT 4
void t_gcpad_bufs(Env& e) {
  e.fw.before_replay = [&e] {
    apb_write(e, BFT_REG_GC_BUF_COUNT, 32, "GC_BUF_COUNT");
    apb_write(e, BFT_REG_GROUP_TIMEOUT, 4, "GROUP_TIMEOUT");
  };
  limit_traffic(e, 200000, "GC_BUF_COUNT 32");
}

// GC_BUF_COUNT 32, 48 or 64 and GROUP_TIMEOUT 1, 4, 9, 40, 75 or its reset value, from the seed:
// seeds 0 to 17 cover every pair
void t_gcpad_levels(Env& e) {
  static const unsigned counts[] = {32, 48, 64};
  static const unsigned timeouts[] = {1, 4, 9, 40, 75, BFT_REG_GROUP_TIMEOUT_RESET};
  unsigned count = counts[(e.opt.seed / 6) % 3];
  unsigned timeout = timeouts[e.opt.seed % 6];
  e.fw.before_replay = [&e, count, timeout] {
    apb_write(e, BFT_REG_GC_BUF_COUNT, count, "GC_BUF_COUNT");
    apb_write(e, BFT_REG_GROUP_TIMEOUT, timeout, "GROUP_TIMEOUT");
  };
  std::string label = strf("GC_BUF_COUNT %u, GROUP_TIMEOUT %u", count, timeout);
  g_check.note(label);
  limit_traffic(e, 200000, label.c_str());
}

}  // namespace

const std::vector<TestDef>& gcpad_tests() {
  static const std::vector<TestDef> tests = {
      {"gcpad_timeout", "capacity limit, GROUP_TIMEOUT 9 to 75: GC groups are not padded on timeout or FLUSH",
       t_gcpad_timeout},
      {"gcpad_bufs", "capacity limit, GC_BUF_COUNT 32 and GROUP_TIMEOUT 4: relocation keeps up with the host",
       t_gcpad_bufs},
      {"gcpad_levels", "capacity limit, GC_BUF_COUNT 32 to 64 and GROUP_TIMEOUT 1 to reset from the seed",
       t_gcpad_levels},
  };
  return tests;
}

}  // namespace bft
