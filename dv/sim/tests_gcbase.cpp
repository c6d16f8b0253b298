// Top-level tests of the GC buffer base, the port readies in reset and the flush generations
#include <algorithm>

#include "bft_regs.h"
#include "testlib.h"
#include "workload.h"

namespace bft {

namespace {

constexpr unsigned kResetCycles = 40;

void reg_write(Env& e, uint32_t addr, uint32_t v, const char* name) {
  bool err = false;
  e.fw.write(addr, v, &err);
  require(!err, strf("APB write of %s (0x%03x) returns an error", name, addr));
}

// Random traffic on namespace 1 for a number of cycles, commands of 1 to 8 units
void traffic_for(Env& e, uint64_t cycles, Rng& rng) {
  uint32_t size = uint32_t(e.ref.ns_size(1));
  uint64_t stop = e.cycle + cycles;
  while (e.cycle < stop) {
    if (e.host.pending() == 0 && e.host.in_flight() < e.host.qd) {
      uint32_t n = 1 + uint32_t(rng.below(8));
      uint32_t l = uint32_t(rng.below(size - n + 1));
      unsigned pick = unsigned(rng.below(100));
      if (pick < 55)
        e.host.write(1, l, n, unsigned(rng.below(4)));
      else if (pick < 95)
        e.host.read(1, l, n);
      else
        e.host.trim(1, l, n);
    }
    e.tick();
  }
}

// Holds reset for kResetCycles cycles from the next one, released from on_tick
struct ResetWindow {
  Env& e;
  unsigned cycles = 0;
  uint64_t released_at = 0;
  explicit ResetWindow(Env& env) : e(env) {
    e.on_tick = [this] {
      if (!e.in_reset()) return;
      if (++cycles == kResetCycles) {
        e.set_reset(false);
        released_at = e.cycle;
      }
    };
  }
  ~ResetWindow() { e.on_tick = nullptr; }
};

// ---------------------------------------------------------------------------
// GC_BUF_BASE written before REPLAY
// ---------------------------------------------------------------------------

void t_gc_buf_base(Env& e) {
  const uint32_t base = 0x900027B0u;
  const uint32_t count = BFT_REG_GC_BUF_COUNT_RESET;
  e.opt.blocks = 24;
  e.geom.blocks = 24;
  e.geom.pages = 4;
  e.nand.set_geometry(e.geom);
  uint64_t cap = capacity_limit(e.geom, e.geom.dies, 0, BFT_REG_MJ_RECLAIM_RESET, kTightLow, kTightHigh,
                                kTightReserve);
  e.opt.user_capacity = cap;
  e.opt.ns_units = cap;
  e.opt.boot_gc_tune = tune_word(kTightLow, kTightHigh, kTightReserve);
  e.fw.before_replay = [&] {
    reg_write(e, BFT_REG_GC_BUF_BASE, base, "GC_BUF_BASE");
    for (auto& c : e.ch) c->set_gc_pool(base, count);
  };

  // Every relocation READ ({GC_READ, 0, i}) fills buffer GC_BUF_BASE + i, i below GC_BUF_COUNT
  uint64_t reloc_reads = 0;
  e.on_nand_op = [&](const NandOp& op, uint64_t) {
    if (op.kind != kNkRead || (op.opid >> 13) != 3 || ((op.opid >> 12) & 1)) return;
    reloc_reads++;
    for (auto& r : op.refs) {
      uint32_t i = r.second - base;
      if (r.first || i >= count || i != (op.opid & 0xFFu))
        g_check.fail("gc", strf("relocation READ op %04x of %s fills %s 0x%08x, not GC_BUF_BASE 0x%08x + %u",
                                op.opid, op.pua.str().c_str(), r.first ? "DDR page" : "buffer", r.second, base,
                                op.opid & 0xFFu));
    }
  };

  boot(e);
  require(reg(e, BFT_REG_GC_BUF_BASE, "GC_BUF_BASE") == base, "GC_BUF_BASE does not read back");

  // Random 4-unit WRITEs until GC has programmed 512 relocated units
  Rng rng(e.opt.seed);
  uint32_t size = uint32_t(e.ref.ns_size(1));
  uint64_t last_units = 0, last_progress = e.cycle;
  while (e.nand.stats.units_gc < 512) {
    if (e.host.pending() == 0 && e.host.in_flight() < e.host.qd) e.host.write(1, uint32_t(rng.below(size - 3)), 4);
    e.tick();
    if (e.host.stats.units_written != last_units) {
      last_units = e.host.stats.units_written;
      last_progress = e.cycle;
    }
    if (e.cycle - last_progress > 200000)
      throw TestFail(strf("host writes stalled for 200,000 cycles, %llu GC units programmed\n",
                          (unsigned long long)e.nand.stats.units_gc) +
                     e.hang_report());
  }
  e.drain(2000000);
  g_check.note(strf("%llu relocation READs, %llu GC units programmed", (unsigned long long)reloc_reads,
                    (unsigned long long)e.nand.stats.units_gc));
  require(reloc_reads > 0, "no relocation READ was seen");
  read_all(e);
  e.audit("end");
  e.on_nand_op = nullptr;
}

// ---------------------------------------------------------------------------
// APB reads in reset
// ---------------------------------------------------------------------------

struct ResetReg {
  uint32_t addr;
  const char* name;
  uint32_t value;
};

const ResetReg kResetRegs[] = {
    {BFT_REG_ID, "ID", BFT_REG_ID_RESET},
    {BFT_REG_VERSION, "VERSION", BFT_REG_VERSION_RESET},
    {BFT_REG_GEOM_DIES, "GEOM_DIES", BFT_REG_GEOM_DIES_RESET},
    {BFT_REG_GEOM_PAGES, "GEOM_PAGES", BFT_REG_GEOM_PAGES_RESET},
    {BFT_REG_USER_CAPACITY, "USER_CAPACITY", BFT_REG_USER_CAPACITY_RESET},
    {BFT_REG_GROUP_TIMEOUT, "GROUP_TIMEOUT", BFT_REG_GROUP_TIMEOUT_RESET},
    {BFT_REG_GC_BUF_BASE, "GC_BUF_BASE", BFT_REG_GC_BUF_BASE_RESET},
    {BFT_REG_CAP_STATUS, "CAP_STATUS", 0},
    {BFT_REG_IRQ_MASK, "IRQ_MASK", BFT_REG_IRQ_MASK_RESET},
    {BFT_REG_WL_CTRL, "WL_CTRL", BFT_REG_WL_CTRL_RESET},
};
constexpr unsigned kResetRegCount = sizeof(kResetRegs) / sizeof(kResetRegs[0]);

// Ten reads from the second cycle of each 40-cycle reset. None may complete inside the reset (the
// harness fails any APB access that does), so the first is held over its end and must return the
// register's reset value. The first reset comes under traffic, and each later one starts its reads
// at the next register, so every register is once the one held over.
void t_reset_apb(Env& e) {
  boot(e);
  reg_write(e, BFT_REG_GROUP_TIMEOUT, 0x1234, "GROUP_TIMEOUT");
  reg_write(e, BFT_REG_WL_CTRL, 0x8, "WL_CTRL");
  Rng rng(e.opt.seed);
  e.host.qd = 48;
  traffic_for(e, 20000 + rng.below(20000), rng);

  for (unsigned round = 0; round < kResetRegCount; round++) {
    if (round == 0)
      e.power_cut();
    else
      e.set_reset(true);
    ResetWindow w(e);
    e.run(1);
    for (unsigned k = 0; k < kResetRegCount; k++) {
      const ResetReg& r = kResetRegs[(round + k) % kResetRegCount];
      bool held = k == 0;
      uint32_t v = reg(e, r.addr, r.name);
      require(!e.in_reset() && e.cycle > w.released_at,
              strf("reset %u: APB read of %s returned while rst_n was low", round, r.name));
      // A status register may move once the first capacity pass after reset has run
      bool ok = v == r.value || (!held && r.addr == BFT_REG_CAP_STATUS && (v & BFT_CAP_VALID));
      require(ok, strf("reset %u: %s read %s the reset returns 0x%08x, reset value 0x%08x", round, r.name,
                       held ? "held over" : "after", v, r.value));
      if (held)
        g_check.note(strf("reset %u: %s held over the reset, completed %llu cycles after it", round, r.name,
                          (unsigned long long)(e.cycle - w.released_at)));
    }
  }
}

// ---------------------------------------------------------------------------
// AXI response readies in reset
// ---------------------------------------------------------------------------

// A reset under traffic in which the DDR controller presents every RID and BID with RVALID and
// BVALID low. The harness and the top-level checker fail any cycle of reset with m_axi_rready or
// m_axi_bready high. Then an APB read and a host command wait in the first cycle after the reset.
void t_reset_axi(Env& e) {
  boot(e);
  Rng rng(e.opt.seed);
  e.host.qd = 48;
  traffic_for(e, 20000 + rng.below(20000), rng);
  g_check.note(strf("reset with %zu commands in flight", e.host.in_flight()));

  e.power_cut();
  unsigned rids = 0, bids = 0;
  {
    ResetWindow w(e);
    for (unsigned c = 0; e.in_reset(); c++) {
      e.ddr.idle_rid = c % 16;
      e.ddr.idle_bid = (c * 7 + 3) % 16;
      rids |= 1u << e.ddr.idle_rid;
      bids |= 1u << e.ddr.idle_bid;
      e.tick();
    }
  }
  e.ddr.idle_rid = 0;
  e.ddr.idle_bid = 0;
  require(rids == 0xFFFF && bids == 0xFFFF, "not every ID was presented during the reset");

  // first cycle after reset: a READ on s_cmd and an APB read
  e.host.probe_early = true;
  Cmd pr;
  pr.opc = kOpcRead;
  pr.ns = 1;
  pr.lba = 0;
  pr.count = 1;
  pr.lenient = true;
  auto probe = e.host.submit(pr);
  uint32_t id = reg(e, BFT_REG_ID, "ID");
  require(id == BFT_REG_ID_RESET, strf("ID reads 0x%08x in the first cycles after reset", id));
  require(reg(e, BFT_REG_IO_ENABLE, "IO_ENABLE") == 0, "IO_ENABLE set after reset before REPLAY");
  e.run(64);
  require(!probe->accepted, "s_cmd accepted a command after reset before REPLAY");
  e.host.probe_early = false;
}

// ---------------------------------------------------------------------------
// Flush generations with m_cpl held back
// ---------------------------------------------------------------------------

// QD 64 with a quarter of the commands FLUSHes, programs of 300 to 900 cycles and m_cpl_ready high
// on 20% to 80% of cycles, so DONEs of FLUSHes queue in the completion path while later FLUSHes
// take the generations they left. The command-order checker and the durability check after every
// FLUSH run throughout.
void t_flush_generations(Env& e) {
  require(e.opt.timing.t_prog <= 300, "run with --t-prog 300 or less");
  e.opt.ns_units = 8000;
  boot(e);
  Rng rng(e.opt.seed);
  Rng delay_rng(e.opt.seed * 31 + 7);
  uint64_t base_prog = e.opt.timing.t_prog;
  e.faults.delay_hook = [&](const NandOp& op) -> uint64_t {
    if (op.kind != kNkProgram) return 0;
    return 300 + delay_rng.below(601) - base_prog;
  };
  e.host.qd = 64;
  const uint32_t size = 8000;
  uint64_t issued = 0, next_change = 0;
  while (issued < 800) {
    if (e.cycle >= next_change) {
      e.host.cpl_backpressure = 20 + unsigned(rng.below(61));
      next_change = e.cycle + 500 + rng.below(2000);
    }
    if (e.host.pending() == 0 && e.host.in_flight() < e.host.qd) {
      unsigned pick = unsigned(rng.below(100));
      uint32_t n = 1 + uint32_t(rng.below(8));
      uint32_t l = uint32_t(rng.below(size - n + 1));
      if (pick < 25)
        e.host.flush();
      else if (pick < 55)
        e.host.read(1, l, n);
      else if (pick < 95)
        e.host.write(1, l, n, unsigned(rng.below(4)));
      else
        e.host.trim(1, l, n);
      issued++;
    }
    e.tick();
  }
  e.host.cpl_backpressure = 0;
  e.drain(2000000);
  g_check.note(strf("%llu FLUSHes, %llu durability checks", (unsigned long long)e.host.stats.flushes,
                    (unsigned long long)e.durability_checks));
  e.faults.delay_hook = nullptr;
  read_all(e);
  e.audit("end");
}

}  // namespace

const std::vector<TestDef>& gcbase_tests() {
  static const std::vector<TestDef> tests = {
      {"gcbase_gc_buf_base", "GC_BUF_BASE written before REPLAY: every relocation READ fills GC_BUF_BASE + i",
       t_gc_buf_base},
      {"gcbase_reset_apb", "APB reads in 40-cycle resets: none completes in reset, a held read returns the reset value",
       t_reset_apb},
      {"gcbase_reset_axi", "reset under traffic with every RID and BID presented: response readies low",
       t_reset_axi},
      {"gcbase_flush_generations", "QD 64 with 25% FLUSHes and m_cpl held back: flush generations and ordering",
       t_flush_generations},
  };
  return tests;
}

}  // namespace bft
