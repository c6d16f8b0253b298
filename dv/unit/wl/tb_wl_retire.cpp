// Unit testbench of bft_wl_retire: DIE_RETIRE checks against a direct computation of the rules
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>

#include "Vbft_wl_retire.h"
#include "verilated.h"

namespace {

constexpr unsigned kOk = 0, kBadArg = 2, kNoCapacity = 3, kBadState = 5, kBusy = 7;

struct Geom {
  unsigned dies, planes, blocks, pages;
};

// the rules of the register contract, computed directly
unsigned expect_status(const Geom &g, uint64_t mask, uint32_t die, uint32_t capacity, bool busy) {
  if (die >= g.dies) return kBadArg;
  if ((mask >> die) & 1) return kBadState;
  int left = int(g.dies) - 1 - __builtin_popcountll(mask);
  uint64_t units = uint64_t(left < 0 ? 0 : left) * g.planes * g.blocks * g.pages * 4;
  if (left < 2 || capacity > units) return kNoCapacity;
  return busy ? kBusy : kOk;
}

class Tb {
 public:
  explicit Tb(uint64_t seed) : rng(seed) {
    errors_before = Verilated::threadContextp()->errorCount();
    dut = std::make_unique<Vbft_wl_retire>();
    dut->chk_valid = 0;
    dut->commit_valid = 0;
    dut->load_valid = 0;
    dut->drain_busy = 0;
  }

  std::mt19937_64 rng;
  std::unique_ptr<Vbft_wl_retire> dut;
  std::string error;
  uint64_t cycle = 0;
  uint64_t errors_before = 0;
  uint64_t mask = 0;
  uint64_t checks = 0;
  uint64_t longest = 0;

  void tick() {
    dut->clk = 0;
    dut->eval();
    dut->clk = 1;
    dut->eval();
    cycle++;
  }

  void fail(const std::string &why) {
    if (error.empty()) error = "cycle " + std::to_string(cycle) + ": " + why;
  }

  void reset() {
    dut->rst_n = 0;
    for (int i = 0; i < 3; i++) tick();
    dut->rst_n = 1;
    mask = 0;
    if (dut->retired_mask != 0) fail("mask after reset");
  }

  void geom(const Geom &g, uint32_t capacity) {
    dut->reg_geom_dies = g.dies;
    dut->reg_geom_planes = g.planes;
    dut->reg_geom_blocks = g.blocks;
    dut->reg_geom_pages = g.pages;
    dut->reg_user_capacity = capacity;
  }

  unsigned check(uint32_t die) {
    dut->chk_valid = 1;
    dut->chk_die = die;
    tick();
    dut->chk_valid = 0;
    uint64_t start = cycle;
    while (!dut->chk_done && cycle - start < 200) tick();
    if (!dut->chk_done) fail("no answer");
    if (cycle - start > longest) longest = cycle - start;
    unsigned st = dut->chk_status;
    tick();
    if (dut->chk_done) fail("done longer than one cycle");
    checks++;
    return st;
  }

  void commit(uint32_t die) {
    dut->commit_valid = 1;
    dut->commit_die = die;
    tick();
    dut->commit_valid = 0;
    mask |= 1ull << die;
  }
};

bool run(uint64_t seed) {
  Tb tb(seed);
  tb.reset();
  const Geom geoms[] = {{8, 4, 128, 16}, {64, 4, 1024, 2304}, {3, 1, 7, 5}, {64, 4, 1024, 4094},
                        {2, 2, 16, 8}};
  for (const Geom &g : geoms) {
    for (int round = 0; round < 60 && tb.error.empty(); round++) {
      uint64_t raw = uint64_t(g.dies) * g.planes * g.blocks * g.pages * 4;
      uint32_t capacity = uint32_t(std::min<uint64_t>(raw * (tb.rng() % 100) / 100, 0x7FFFFFFF));
      if (tb.rng() % 4 == 0) capacity = uint32_t(std::min<uint64_t>(raw / g.dies * (tb.rng() % g.dies), 0x7FFFFFFF));
      tb.geom(g, capacity);
      bool busy = tb.rng() % 5 == 0;
      tb.dut->drain_busy = busy;
      uint32_t die = uint32_t(tb.rng() % (g.dies + 3));
      if (tb.rng() % 8 == 0) die = 0x80000000u + die;
      unsigned want = expect_status(g, tb.mask, die, capacity, busy);
      unsigned got = tb.check(die);
      if (got != want)
        tb.fail("die " + std::to_string(die) + " of " + std::to_string(g.dies) + ", mask " +
                std::to_string(tb.mask) + ", capacity " + std::to_string(capacity) + ": status " +
                std::to_string(got) + ", expected " + std::to_string(want));
      if (got == kOk && tb.rng() % 2) tb.commit(die);
      if (tb.dut->retired_mask != tb.mask) tb.fail("mask differs from the commits");
    }
    // a REPLAY load replaces the mask
    uint64_t loaded = tb.rng() & ((g.dies >= 64) ? ~0ull : ((1ull << g.dies) - 1)) & 0x5555555555555555ull;
    tb.dut->load_valid = 1;
    tb.dut->load_mask = loaded;
    tb.tick();
    tb.dut->load_valid = 0;
    tb.mask = loaded;
    if (tb.dut->retired_mask != loaded) tb.fail("mask after a load");
  }
  // reset clears the mask
  tb.commit(1);
  tb.reset();
  if (Verilated::threadContextp()->errorCount() != tb.errors_before) tb.fail("assertion failed");
  printf("RESULT wl/retire_checks %s %llu checks, longest %llu cycles %s\n", tb.error.empty() ? "PASS" : "FAIL",
         (unsigned long long)tb.checks, (unsigned long long)tb.longest, tb.error.c_str());
  return tb.error.empty();
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 11;
  for (int i = 1; i < argc; i++) {
    std::string a = argv[i];
    if (a.rfind("--seed=", 0) == 0) seed = std::stoull(a.substr(7));
  }
  bool ok = run(seed + 7);
  printf("wl_retire: 1 tests, %d failed\n", ok ? 0 : 1);
  return ok ? 0 : 1;
}
