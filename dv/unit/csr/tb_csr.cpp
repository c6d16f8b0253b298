// Unit testbench of bft_csr, driven through the register header
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vbft_csr.h"
#include "Vbft_csr___024root.h"
#include "bft_regs.h"
#include "verilated.h"

namespace {

struct RegSpec {
  const char *name;
  uint32_t offset;
  uint32_t reset;
  uint32_t mask;  // writable bits, 0 for read-only
};

// every configuration register the header names
const RegSpec kConfigRegs[] = {
    {"GEOM_DIES", BFT_REG_GEOM_DIES, BFT_REG_GEOM_DIES_RESET, BFT_REG_GEOM_DIES_MASK},
    {"GEOM_PLANES", BFT_REG_GEOM_PLANES, BFT_REG_GEOM_PLANES_RESET, BFT_REG_GEOM_PLANES_MASK},
    {"GEOM_BLOCKS", BFT_REG_GEOM_BLOCKS, BFT_REG_GEOM_BLOCKS_RESET, BFT_REG_GEOM_BLOCKS_MASK},
    {"GEOM_PAGES", BFT_REG_GEOM_PAGES, BFT_REG_GEOM_PAGES_RESET, BFT_REG_GEOM_PAGES_MASK},
    {"L2P_BASE", BFT_REG_L2P_BASE, BFT_REG_L2P_BASE_RESET, BFT_DDR_BASE_MASK},
    {"P2L_BASE", BFT_REG_P2L_BASE, BFT_REG_P2L_BASE_RESET, BFT_DDR_BASE_MASK},
    {"JRNL_BASE", BFT_REG_JRNL_BASE, BFT_REG_JRNL_BASE_RESET, BFT_DDR_BASE_MASK},
    {"CKPT_BASE", BFT_REG_CKPT_BASE, BFT_REG_CKPT_BASE_RESET, BFT_DDR_BASE_MASK},
    {"GC_BUF_BASE", BFT_REG_GC_BUF_BASE, BFT_REG_GC_BUF_BASE_RESET, BFT_REG_GC_BUF_BASE_MASK},
    {"GC_BUF_COUNT", BFT_REG_GC_BUF_COUNT, BFT_REG_GC_BUF_COUNT_RESET,
     BFT_REG_GC_BUF_COUNT_MASK},
    {"PAD_HANDLE", BFT_REG_PAD_HANDLE, BFT_REG_PAD_HANDLE_RESET, BFT_REG_PAD_HANDLE_MASK},
    {"GROUP_TIMEOUT", BFT_REG_GROUP_TIMEOUT, BFT_REG_GROUP_TIMEOUT_RESET,
     BFT_REG_GROUP_TIMEOUT_MASK},
    {"SUSPEND_WAIT", BFT_REG_SUSPEND_WAIT, BFT_REG_SUSPEND_WAIT_RESET,
     BFT_REG_SUSPEND_WAIT_MASK},
    {"SUSPEND_LIMIT", BFT_REG_SUSPEND_LIMIT, BFT_REG_SUSPEND_LIMIT_RESET,
     BFT_REG_SUSPEND_LIMIT_MASK},
    {"STARVE_LIMIT", BFT_REG_STARVE_LIMIT, BFT_REG_STARVE_LIMIT_RESET,
     BFT_REG_STARVE_LIMIT_MASK},
    {"URGENT_SUSPENDS", BFT_REG_URGENT_SUSPENDS, BFT_REG_URGENT_SUSPENDS_RESET,
     BFT_REG_URGENT_SUSPENDS_MASK},
    {"HOST_SHARE", BFT_REG_HOST_SHARE, BFT_REG_HOST_SHARE_RESET, BFT_REG_HOST_SHARE_MASK},
    {"MAP_SHARE", BFT_REG_MAP_SHARE, BFT_REG_MAP_SHARE_RESET, BFT_REG_MAP_SHARE_MASK},
    {"CKPT_LENGTH", BFT_REG_CKPT_LENGTH, BFT_REG_CKPT_LENGTH_RESET, BFT_REG_CKPT_LENGTH_MASK},
    {"USER_CAPACITY", BFT_REG_USER_CAPACITY, BFT_REG_USER_CAPACITY_RESET,
     BFT_REG_USER_CAPACITY_MASK},
    {"BAD_LOAD", BFT_REG_BAD_LOAD, BFT_REG_BAD_LOAD_RESET, BFT_REG_BAD_LOAD_MASK},
    {"IRQ_MASK", BFT_REG_IRQ_MASK, BFT_REG_IRQ_MASK_RESET, BFT_IRQ_ALL},
    {"WL_CTRL", BFT_REG_WL_CTRL, BFT_REG_WL_CTRL_RESET, BFT_REG_WL_CTRL_MASK},
    {"WL_RATE", BFT_REG_WL_RATE, BFT_REG_WL_RATE_RESET, BFT_REG_WL_RATE_MASK},
    {"MJ_RECLAIM", BFT_REG_MJ_RECLAIM, BFT_REG_MJ_RECLAIM_RESET, BFT_REG_MJ_RECLAIM_MASK},
};

const RegSpec kReadOnlyRegs[] = {
    {"ID", BFT_REG_ID, BFT_REG_ID_RESET, 0},
    {"VERSION", BFT_REG_VERSION, BFT_REG_VERSION_RESET, 0},
    {"CONTROL", BFT_REG_CONTROL, BFT_REG_CONTROL_RESET, 0},
    {"IRQ_STATUS", BFT_REG_IRQ_STATUS, BFT_REG_IRQ_STATUS_RESET, 0},
    {"IRQ_RAW", BFT_REG_IRQ_RAW, 0, 0},
    {"DBG_SBT_CTRL", BFT_REG_DBG_SBT_CTRL, 0, 0},
    {"DBG_SBT_LO", BFT_REG_DBG_SBT_LO, 0, 0},
    {"DBG_SBT_HI", BFT_REG_DBG_SBT_HI, 0, 0},
    {"DBG_CLEAN", BFT_REG_DBG_CLEAN, 0, 0},
    {"CFGC_STATUS", BFT_REG_CFGC_STATUS, 0, 0},
    {"CFGC_DATA_LO", BFT_REG_CFGC_DATA_LO, 0, 0},
    {"CFGC_DATA_HI", BFT_REG_CFGC_DATA_HI, 0, 0},
};

const uint32_t kCounters[BFT_CNT_COUNT] = {
    BFT_CNT_CMD_READ,      BFT_CNT_CMD_WRITE,    BFT_CNT_CMD_TRIM,      BFT_CNT_CMD_FLUSH,
    BFT_CNT_UNITS_READ,    BFT_CNT_UNITS_WRITTEN, BFT_CNT_NAND_READS,   BFT_CNT_PROGRAMS,
    BFT_CNT_ERASES,        BFT_CNT_MAP_HITS,     BFT_CNT_MAP_MISSES,    BFT_CNT_ERRORS,
    BFT_CNT_DUP_TAGS,      BFT_CNT_PROGRAM_FAILS, BFT_CNT_ERASE_FAILS,  BFT_CNT_FLIPS_OK,
    BFT_CNT_FLIPS_DEAD,    BFT_CNT_PAD_UNITS,    BFT_CNT_JRNL_UNITS,    BFT_CNT_TRIMS_DONE,
    BFT_CNT_MAP_WRITEBACKS, BFT_CNT_SUSPENDS,    BFT_CNT_TRIM_SEGMENTS, BFT_CNT_JRNL_RECORDS,
    BFT_CNT_GC_VICTIMS,    BFT_CNT_GC_RELOCATED, BFT_CNT_GC_CAS_FAILS,  BFT_CNT_GC_LOST,
    BFT_CNT_PACE_STALLS,   BFT_CNT_GC_ERASES,    BFT_CNT_CFG_COMMITS,   BFT_CNT_UNMAPS_DONE};

// event source of each counter: port and bit, from the register map and the shared codes
enum Port { P_CMD, P_MAPC, P_WBUF, P_ALLOC, P_SBT, P_SCHED, P_JRNL, P_TRIM, P_GC, P_CFG, P_PORTS };
struct Source {
  Port port;
  int bit;
};
const Source kSources[BFT_CNT_COUNT] = {
    {P_CMD, 0},   {P_CMD, 1},   {P_CMD, 2},   {P_CMD, 3},   {P_CMD, 4},   {P_CMD, 5},
    {P_SCHED, 0}, {P_SCHED, 1}, {P_SCHED, 2}, {P_MAPC, 0},  {P_MAPC, 1},  {P_CMD, 6},
    {P_CMD, 7},   {P_ALLOC, 0}, {P_SBT, 0},   {P_WBUF, 0},  {P_WBUF, 1},  {P_ALLOC, 1},
    {P_JRNL, 0},  {P_TRIM, 1},  {P_MAPC, 2},  {P_SCHED, 3}, {P_TRIM, 0},  {P_JRNL, 1},
    {P_GC, 0},    {P_GC, 1},    {P_GC, 2},    {P_GC, 3},    {P_GC, 4},    {P_GC, 5},
    {P_CFG, 0},   {P_CFG, 1}};
const int kPortWidth[P_PORTS] = {8, 4, 2, 4, 4, 4, 4, 2, 6, 2};

class Tb {
 public:
  explicit Tb(uint64_t seed) : rng(seed) {
    errors_before = Verilated::threadContextp()->errorCount();
    dut = std::make_unique<Vbft_csr>();
    idle();
  }

  std::mt19937_64 rng;
  std::unique_ptr<Vbft_csr> dut;
  std::string error;
  uint64_t cycle = 0;
  uint64_t checks = 0;

  // event model
  uint64_t counts[BFT_CNT_COUNT] = {};
  uint32_t pulse_irq_seen = 0;
  double p_event = 0.0;
  uint32_t port_value[P_PORTS] = {};

  // debug window models
  uint64_t sbt_entries[1024];
  int sbt_state = 0;
  uint64_t sbt_due = 0;
  uint32_t sbt_sb = 0;
  int sbt_requests = 0;
  int clean_state = 0;
  uint64_t clean_due = 0;
  int clean_requests = 0;
  double p_map_ready = 0.5;
  double p_other_result = 0.3;
  int bad_pulses = 0;
  uint32_t bad_last = 0;

  // completion source
  std::deque<uint64_t> cfgc_source;
  std::deque<uint64_t> cfgc_accepted;

  bool ok() {
    if (error.empty() && Verilated::threadContextp()->errorCount() != errors_before)
      fail("assertion failed");
    return error.empty();
  }

  void fail(const std::string &why) {
    if (error.empty()) error = "cycle " + std::to_string(cycle) + ": " + why;
  }

  void expect(bool cond, const std::string &why) {
    checks++;
    if (!cond) fail(why);
  }

  void idle() {
    dut->s_apb_psel = 0;
    dut->s_apb_penable = 0;
    dut->s_apb_pwrite = 0;
    dut->s_apb_paddr = 0;
    dut->s_apb_pwdata = 0;
    dut->cfgc_valid = 0;
    dut->dbg_sbt_done = 0;
    dut->csr_map_ready = 0;
    dut->mres_valid = 0;
    dut->mapc_fatal = 0;
    dut->cmd_events = 0;
    dut->mapc_events = 0;
    dut->wbuf_events = 0;
    dut->alloc_events = 0;
    dut->sbt_events = 0;
    dut->sched_events = 0;
    dut->jrnl_events = 0;
    dut->trim_events = 0;
    dut->gc_events = 0;
    dut->cfg_events = 0;
    dut->wl_events = 0;
    dut->summary_write = 0;
    dut->wl_spread = 0;
    dut->drain_busy = 0;
    dut->drain_done_flag = 0;
    dut->drain_die = 0;
    dut->drain_left = 0;
    dut->retired_mask = 0;
    dut->cap_limit = 0;
    dut->cap_floor = 0;
    dut->cap_active = 0;
    dut->cap_status = 0;
    dut->cfg_host_enable = 0;
  }

  void reset(int cycles) {
    dut->rst_n = 0;
    idle();
    for (int i = 0; i < cycles; i++) {
      dut->clk = 0;
      dut->eval();
      dut->clk = 1;
      dut->eval();
      cycle++;
      expect(!dut->cfgc_ready || i == 0, "cfgc_ready during reset");
    }
    dut->rst_n = 1;
    for (uint64_t &c : counts) c = 0;
    pulse_irq_seen = 0;
    sbt_state = 0;
    clean_state = 0;
    cfgc_source.clear();
    cfgc_accepted.clear();
    cfgc_driving = false;
    event_pipe[0] = event_pipe[1] = 0;
  }

  // status inputs, held until changed
  void set_status(uint32_t live, uint32_t free_sbs, uint32_t epoch, bool io, uint32_t app,
                  uint32_t dur, uint32_t pos) {
    dut->wbuf_live_count = live;
    dut->sbt_free_count = free_sbs;
    dut->cfg_epoch = epoch;
    dut->cfg_io_enable = io;
    dut->jrnl_append_count = app;
    dut->jrnl_durable_count = dur;
    dut->mj_durable_pos = pos;
  }

  // one APB transfer: setup then access, read data sampled in the access phase
  uint32_t apb(bool write, uint32_t addr, uint32_t wdata, bool *slverr) {
    dut->s_apb_psel = 1;
    dut->s_apb_penable = 0;
    dut->s_apb_pwrite = write;
    dut->s_apb_paddr = addr & 0xFFF;
    dut->s_apb_pwdata = wdata;
    step();
    dut->s_apb_penable = 1;
    uint32_t data = 0;
    bool err = false;
    step([&]() {
      expect(dut->s_apb_pready, "pready low");
      data = dut->s_apb_prdata;
      err = dut->s_apb_pslverr;
    });
    dut->s_apb_psel = 0;
    dut->s_apb_penable = 0;
    if (slverr) *slverr = err;
    return data;
  }

  uint32_t rd(uint32_t addr) {
    bool err = false;
    uint32_t v = apb(false, addr, 0, &err);
    if (err) fail("pslverr on read of " + hex(addr));
    return v;
  }

  void wr(uint32_t addr, uint32_t data) {
    bool err = false;
    apb(true, addr, data, &err);
    if (err) fail("pslverr on write of " + hex(addr));
  }

  static std::string hex(uint32_t v) {
    char buf[16];
    snprintf(buf, sizeof buf, "0x%x", v);
    return buf;
  }

  template <typename F>
  void step(F sample) {
    drive();
    dut->clk = 0;
    dut->eval();
    sample();
    observe();
    dut->clk = 1;
    dut->eval();
    cycle++;
  }

  void step() {
    step([]() {});
  }

  void run(int n) {
    for (int i = 0; i < n; i++) step();
  }

  bool irq_level() {
    dut->clk = 0;
    dut->eval();
    return dut->irq;
  }

  // events counted only once they have reached the counters
  uint64_t event_pipe[2] = {0, 0};

 private:
  int errors_before = 0;
  bool cfgc_driving = false;

  bool coin(double p) { return std::uniform_real_distribution<double>(0, 1)(rng) < p; }

  void drive() {
    // event pulses
    uint32_t vec[P_PORTS] = {};
    uint64_t fired = 0;
    if (p_event > 0) {
      for (int p = 0; p < P_PORTS; p++) {
        for (int b = 0; b < kPortWidth[p]; b++) {
          if (coin(p_event)) vec[p] |= 1u << b;
        }
      }
    }
    for (int p = 0; p < P_PORTS; p++) vec[p] |= port_value[p];
    for (int c = 0; c < int(BFT_CNT_COUNT); c++) {
      if (vec[kSources[c].port] & (1u << kSources[c].bit)) fired |= 1ull << c;
    }
    dut->cmd_events = vec[P_CMD];
    dut->mapc_events = vec[P_MAPC];
    dut->wbuf_events = vec[P_WBUF];
    dut->alloc_events = vec[P_ALLOC];
    dut->sbt_events = vec[P_SBT];
    dut->sched_events = vec[P_SCHED];
    dut->jrnl_events = vec[P_JRNL];
    dut->trim_events = vec[P_TRIM];
    dut->gc_events = vec[P_GC];
    dut->cfg_events = vec[P_CFG];
    pending_fired = fired;
    uint32_t pulses = 0;
    if (vec[P_CMD] & (1u << 7)) pulses |= BFT_IRQ_DUP_TAG;
    if (vec[P_ALLOC] & 1u) pulses |= BFT_IRQ_PROGRAM_FAIL;
    if (vec[P_SBT] & 1u) pulses |= BFT_IRQ_ERASE_FAIL;
    if (vec[P_CMD] & (1u << 6)) pulses |= BFT_IRQ_CMD_ERROR;
    if (vec[P_JRNL] & (1u << 2)) pulses |= BFT_IRQ_CKPT_DONE;
    if (vec[P_JRNL] & (1u << 3)) pulses |= BFT_IRQ_REPLAY_DONE;
    if (vec[P_CFG] & 1u) pulses |= BFT_IRQ_CFG_COMMIT;
    if (vec[P_CFG] & 2u) pulses |= BFT_IRQ_UNMAP_DONE;
    pulse_irq_seen |= pulses;

    // superblock table responder
    dut->dbg_sbt_done = (sbt_state == 1 && cycle >= sbt_due);
    dut->dbg_sbt_data = sbt_entries[sbt_sb & 1023];

    // map cache: the request handshake and, later, the one CSR result
    dut->csr_map_ready = coin(p_map_ready);
    bool csr_result = (clean_state == 2 && cycle >= clean_due);
    bool other = !csr_result && coin(p_other_result);
    dut->mres_valid = csr_result || other;
    dut->mres_client = csr_result ? 5 : uint32_t(rng() % 5);
    dut->mres_op = csr_result ? 7 : uint32_t(rng() % 16);

    // completion source
    if (!cfgc_driving && !cfgc_source.empty() && coin(0.7)) cfgc_driving = true;
    dut->cfgc_valid = cfgc_driving;
    if (cfgc_driving) dut->cfgc_data = cfgc_source.front();
  }

  uint64_t pending_fired = 0;

  void observe() {
    // counters see an event two edges after its pulse
    for (int c = 0; c < int(BFT_CNT_COUNT); c++) {
      if (event_pipe[1] & (1ull << c)) counts[c]++;
    }
    event_pipe[1] = event_pipe[0];
    event_pipe[0] = pending_fired;
    if (dut->s_apb_psel && dut->s_apb_penable && dut->s_apb_pwrite &&
        dut->s_apb_paddr == BFT_REG_CONTROL && (dut->s_apb_pwdata & BFT_CONTROL_COUNTER_CLEAR)) {
      for (uint64_t &c : counts) c = 0;
      // the event registered in this cycle is lost with the clear
      event_pipe[1] = 0;
    }

    if (dut->dbg_sbt_valid) {
      if (sbt_state != 0) fail("superblock read while one is open");
      sbt_requests++;
      sbt_state = 1;
      sbt_sb = dut->dbg_sbt_sb;
      sbt_due = cycle + 8 + rng() % 20;
    } else if (sbt_state == 1 && dut->dbg_sbt_done) {
      sbt_state = 0;
    }

    if (dut->csr_map_valid && dut->csr_map_ready) {
      if (clean_state != 0) fail("second clean request");
      if (dut->csr_map_op != 7) fail("clean request with the wrong op");
      clean_requests++;
      clean_state = 2;
      clean_due = cycle + 10 + rng() % 40;
    } else if (clean_state == 2 && dut->mres_valid && dut->mres_client == 5) {
      clean_state = 0;
    }

    if (dut->bad_wr_valid) {
      bad_pulses++;
      bad_last = (dut->bad_wr_sb & 0x3FF) | (uint32_t(dut->bad_wr_index) << 16) |
                 (dut->bad_wr_bad ? 0x80000000u : 0u);
    }

    if (cfgc_driving && dut->cfgc_ready) {
      cfgc_accepted.push_back(cfgc_source.front());
      cfgc_source.pop_front();
      cfgc_driving = false;
    }
  }
};

struct Result {
  std::string name;
  bool pass;
};
std::vector<Result> results;

void report(const std::string &name, Tb &tb) {
  bool pass = tb.ok();
  std::string why = pass ? std::to_string(tb.checks) + " checks" : tb.error;
  results.push_back({name, pass});
  printf("RESULT csr/%s %s %s\n", name.c_str(), pass ? "PASS" : "FAIL", why.c_str());
  fflush(stdout);
}

// reset values of every register, read in the first cycles after reset
void test_reset_values(uint64_t seed) {
  Tb tb(seed);
  tb.set_status(0, 0, 0, false, 0, 0, 0);
  tb.reset(3);
  for (const RegSpec &r : kReadOnlyRegs) {
    uint32_t v = tb.rd(r.offset);
    tb.expect(v == r.reset, std::string("reset value of ") + r.name + " is " + Tb::hex(v));
  }
  for (const RegSpec &r : kConfigRegs) {
    uint32_t v = tb.rd(r.offset);
    tb.expect(v == r.reset, std::string("reset value of ") + r.name + " is " + Tb::hex(v));
  }
  for (uint32_t c : kCounters) {
    tb.expect(tb.rd(BFT_CNT_LO(c)) == 0 && tb.rd(BFT_CNT_HI(c)) == 0, "counter not zero");
  }
  tb.expect(tb.dut->irq == 0, "irq after reset");
  report("reset_values", tb);
}

// write and read back every writable register, its outputs, read-only bits and errors
void test_write_readback(uint64_t seed) {
  Tb tb(seed);
  tb.reset(2);
  std::set<uint32_t> mapped;
  for (const RegSpec &r : kConfigRegs) mapped.insert(r.offset);
  for (const RegSpec &r : kReadOnlyRegs) mapped.insert(r.offset);
  const uint32_t status_regs[] = {BFT_REG_CFG_EPOCH,    BFT_REG_IO_ENABLE,   BFT_REG_FREE_SBS,
                                  BFT_REG_LIVE_SLOTS,   BFT_REG_JRNL_APPEND, BFT_REG_JRNL_DURABLE,
                                  BFT_REG_MJ_DURABLE_POS, BFT_REG_DRAIN_STATUS, BFT_REG_RETIRED_LO,
                                  BFT_REG_RETIRED_HI,     BFT_REG_WL_SPREAD,   BFT_REG_CAP_LIMIT,
                                  BFT_REG_CAP_FLOOR,      BFT_REG_ACTIVE_UNITS, BFT_REG_CAP_STATUS};
  for (uint32_t a : status_regs) mapped.insert(a);
  for (uint32_t c : kCounters) {
    mapped.insert(BFT_CNT_LO(c));
    mapped.insert(BFT_CNT_HI(c));
  }
  for (uint32_t c = 0; c < BFT_CNT_WL_COUNT; c++) {
    mapped.insert(BFT_CNT_LO(BFT_CNT_WL_MOVES + 8 * c));
    mapped.insert(BFT_CNT_HI(BFT_CNT_WL_MOVES + 8 * c));
  }
  for (uint32_t c : {BFT_CNT_SUMMARY_SCANS, BFT_CNT_SUMMARY_WRITES}) {
    mapped.insert(BFT_CNT_LO(c));
    mapped.insert(BFT_CNT_HI(c));
  }

  for (int round = 0; round < 20; round++) {
    for (const RegSpec &r : kConfigRegs) {
      uint32_t v = uint32_t(tb.rng());
      if (r.offset == BFT_REG_GEOM_DIES) v = 1 + tb.rng() % 64;
      if (r.offset == BFT_REG_GEOM_PLANES) v = 1 + tb.rng() % 4;
      if (r.offset == BFT_REG_GEOM_BLOCKS) v = 1 + tb.rng() % 1024;
      if (r.offset == BFT_REG_GEOM_PAGES) v = 1 + tb.rng() % 4094;
      if (r.offset == BFT_REG_IRQ_MASK) v = 0;
      if (r.offset == BFT_REG_GC_BUF_COUNT) v = (v & 0xFFFF0000u) | (32 + tb.rng() % (0x10000 - 32));
      tb.wr(r.offset, v);
      uint32_t got = tb.rd(r.offset);
      tb.expect(got == (v & r.mask),
                std::string(r.name) + " read " + Tb::hex(got) + " after writing " + Tb::hex(v));
    }
    // outputs carry the register fields
    auto &d = *tb.dut;
    tb.expect(d.reg_geom_dies == tb.rd(BFT_REG_GEOM_DIES), "reg_geom_dies");
    tb.expect(d.reg_geom_planes == tb.rd(BFT_REG_GEOM_PLANES), "reg_geom_planes");
    tb.expect(d.reg_geom_blocks == tb.rd(BFT_REG_GEOM_BLOCKS), "reg_geom_blocks");
    tb.expect(d.reg_geom_pages == tb.rd(BFT_REG_GEOM_PAGES), "reg_geom_pages");
    tb.expect(d.reg_l2p_base == tb.rd(BFT_REG_L2P_BASE), "reg_l2p_base");
    tb.expect(d.reg_p2l_base == tb.rd(BFT_REG_P2L_BASE), "reg_p2l_base");
    tb.expect(d.reg_jrnl_base == tb.rd(BFT_REG_JRNL_BASE), "reg_jrnl_base");
    tb.expect(d.reg_ckpt_base == tb.rd(BFT_REG_CKPT_BASE), "reg_ckpt_base");
    tb.expect(d.reg_gc_buf_base == tb.rd(BFT_REG_GC_BUF_BASE), "reg_gc_buf_base");
    tb.expect(d.reg_gc_buf_count == tb.rd(BFT_REG_GC_BUF_COUNT), "reg_gc_buf_count");
    tb.expect(d.reg_pad_handle == tb.rd(BFT_REG_PAD_HANDLE), "reg_pad_handle");
    tb.expect(d.reg_group_timeout == tb.rd(BFT_REG_GROUP_TIMEOUT), "reg_group_timeout");
    tb.expect(d.reg_suspend_wait == tb.rd(BFT_REG_SUSPEND_WAIT), "reg_suspend_wait");
    tb.expect(d.reg_suspend_limit == tb.rd(BFT_REG_SUSPEND_LIMIT), "reg_suspend_limit");
    tb.expect(d.reg_starve_limit == tb.rd(BFT_REG_STARVE_LIMIT), "reg_starve_limit");
    tb.expect(d.reg_urgent_suspends == tb.rd(BFT_REG_URGENT_SUSPENDS), "reg_urgent_suspends");
    tb.expect(d.reg_host_share == tb.rd(BFT_REG_HOST_SHARE), "reg_host_share");
    tb.expect(d.reg_map_share == tb.rd(BFT_REG_MAP_SHARE), "reg_map_share");
    tb.expect(d.reg_ckpt_length == tb.rd(BFT_REG_CKPT_LENGTH), "reg_ckpt_length");
    tb.expect(d.reg_user_capacity == tb.rd(BFT_REG_USER_CAPACITY), "reg_user_capacity");
  }

  // geometry outside its range is refused and kept
  struct Bad {
    uint32_t addr, value;
  } bad[] = {{BFT_REG_GEOM_DIES, 0},     {BFT_REG_GEOM_DIES, 65},   {BFT_REG_GEOM_PLANES, 0},
             {BFT_REG_GEOM_PLANES, 5},   {BFT_REG_GEOM_BLOCKS, 0},  {BFT_REG_GEOM_BLOCKS, 1025},
             {BFT_REG_GEOM_PAGES, 0},    {BFT_REG_GEOM_PAGES, 4095}, {BFT_REG_GEOM_DIES, 0x100 + 8},
             {BFT_REG_GC_BUF_COUNT, 0},  {BFT_REG_GC_BUF_COUNT, 31}, {BFT_REG_GC_BUF_COUNT, 0x10000 + 4}};
  for (const Bad &b : bad) {
    uint32_t before = tb.rd(b.addr);
    bool err = false;
    tb.apb(true, b.addr, b.value, &err);
    tb.expect(err, "no pslverr for " + Tb::hex(b.value) + " at " + Tb::hex(b.addr));
    tb.expect(tb.rd(b.addr) == before, "register changed by a refused write at " + Tb::hex(b.addr));
  }
  tb.wr(BFT_REG_GC_BUF_COUNT, 32);
  tb.expect(tb.rd(BFT_REG_GC_BUF_COUNT) == 32, "GC_BUF_COUNT 32 not taken");

  // read-only registers ignore writes
  for (const RegSpec &r : kReadOnlyRegs) {
    if (r.offset == BFT_REG_IRQ_STATUS || r.offset == BFT_REG_DBG_SBT_CTRL ||
        r.offset == BFT_REG_DBG_CLEAN || r.offset == BFT_REG_CONTROL)
      continue;
    uint32_t before = tb.rd(r.offset);
    tb.wr(r.offset, 0xFFFFFFFFu);
    tb.expect(tb.rd(r.offset) == before, std::string("read-only ") + r.name + " changed");
  }
  tb.set_status(0x1ABC, 0x3FF, 0x5A, true, 0x12345678, 0x9ABCDEF0, 0x0F0F0F0F);
  tb.run(2);
  tb.expect(tb.rd(BFT_REG_LIVE_SLOTS) == 0x1ABC, "LIVE_SLOTS");
  tb.expect(tb.rd(BFT_REG_FREE_SBS) == 0x3FF, "FREE_SBS");
  tb.expect(tb.rd(BFT_REG_CFG_EPOCH) == 0x5A, "CFG_EPOCH");
  tb.expect(tb.rd(BFT_REG_IO_ENABLE) == BFT_IO_ENABLE_IO, "IO_ENABLE");
  tb.expect(tb.rd(BFT_REG_JRNL_APPEND) == 0x12345678, "JRNL_APPEND");
  tb.expect(tb.rd(BFT_REG_JRNL_DURABLE) == 0x9ABCDEF0u, "JRNL_DURABLE");
  tb.expect(tb.rd(BFT_REG_MJ_DURABLE_POS) == 0x0F0F0F0F, "MJ_DURABLE_POS");
  for (uint32_t a : status_regs) {
    uint32_t before = tb.rd(a);
    tb.wr(a, ~before);
    tb.expect(tb.rd(a) == before, "status register written");
  }

  // unmapped addresses answer with an error, mapped ones never do
  int unmapped = 0;
  for (uint32_t a = 0; a < 0x1000; a += 4) {
    bool err = false;
    tb.apb(false, a, 0, &err);
    bool is_mapped = mapped.count(a) || a == BFT_REG_MJ_DURABLE_POS;
    if (a == BFT_REG_CFGC_DATA_HI) is_mapped = true;
    tb.expect(err == !is_mapped, "pslverr " + std::to_string(err) + " at " + Tb::hex(a));
    if (!is_mapped) unmapped++;
    if (!is_mapped) {
      tb.apb(true, a, 0xFFFFFFFFu, &err);
      tb.expect(err, "no pslverr on write to unmapped " + Tb::hex(a));
    }
  }
  for (uint32_t a = 1; a < 0x200; a += 4) {
    bool err = false;
    tb.apb(false, a | 2, 0, &err);
    tb.expect(err, "no pslverr on unaligned " + Tb::hex(a | 2));
  }
  report("write_readback", tb);
}

// 64-bit counters: random pulses, LO latching HI, the carry into HI and clear
void test_counters(uint64_t seed) {
  Tb tb(seed);
  tb.reset(2);
  for (int round = 0; round < 10 && tb.ok(); round++) {
    tb.p_event = 0.3;
    tb.run(200 + tb.rng() % 500);
    tb.p_event = 0;
    tb.run(3);
    for (int c = 0; c < int(BFT_CNT_COUNT); c++) {
      uint32_t lo = tb.rd(BFT_CNT_LO(kCounters[c]));
      uint32_t hi = tb.rd(BFT_CNT_HI(kCounters[c]));
      uint64_t v = (uint64_t(hi) << 32) | lo;
      tb.expect(v == tb.counts[c], "counter " + Tb::hex(kCounters[c]) + " is " +
                                       std::to_string(v) + ", model " +
                                       std::to_string(tb.counts[c]));
    }
  }

  // carry into the high word: preload through the simulator, then count across it
  auto &cnt = tb.dut->rootp->bft_csr__DOT__counter_reg;
  for (int c = 0; c < int(BFT_CNT_COUNT); c++) {
    cnt[c] = 0xFFFFFF00ull + uint64_t(c);
    tb.counts[c] = 0xFFFFFF00ull + uint64_t(c);
  }
  tb.p_event = 0.9;
  tb.run(600);
  tb.p_event = 0;
  tb.run(3);
  for (int c = 0; c < int(BFT_CNT_COUNT); c++) {
    uint64_t want = tb.counts[c];
    uint32_t lo = tb.rd(BFT_CNT_LO(kCounters[c]));
    uint32_t hi = tb.rd(BFT_CNT_HI(kCounters[c]));
    tb.expect(((uint64_t(hi) << 32) | lo) == want, "counter across the carry " +
                                                       std::to_string(c));
    tb.expect(hi == 1, "carry into HI of counter " + std::to_string(c));
  }

  // HI returns the value latched by the LO read even when the carry comes between
  for (int c = 0; c < int(BFT_CNT_COUNT); c++) {
    cnt[c] = 0x1FFFFFFFEull;
    tb.counts[c] = 0x1FFFFFFFEull;
    uint32_t lo = tb.rd(BFT_CNT_LO(kCounters[c]));
    tb.port_value[kSources[c].port] = 1u << kSources[c].bit;
    tb.run(5);
    tb.port_value[kSources[c].port] = 0;
    tb.run(3);
    uint32_t hi = tb.rd(BFT_CNT_HI(kCounters[c]));
    tb.expect(lo == 0xFFFFFFFEu && hi == 1, "latched pair " + std::to_string(c));
    lo = tb.rd(BFT_CNT_LO(kCounters[c]));
    hi = tb.rd(BFT_CNT_HI(kCounters[c]));
    tb.expect(((uint64_t(hi) << 32) | lo) == tb.counts[c], "pair after the carry");
    tb.expect(hi == 2, "high word after the carry " + std::to_string(c));
  }

  // clear
  tb.wr(BFT_REG_CONTROL, BFT_CONTROL_COUNTER_CLEAR);
  tb.run(3);
  for (int c = 0; c < int(BFT_CNT_COUNT); c++) {
    tb.expect(tb.rd(BFT_CNT_LO(kCounters[c])) == 0 && tb.rd(BFT_CNT_HI(kCounters[c])) == 0,
              "counter after clear");
  }
  tb.expect((tb.rd(BFT_REG_CONTROL) & BFT_CONTROL_COUNTER_CLEAR) == 0, "clear bit reads 1");
  report("counters", tb);
}

// interrupt status, mask, raw, write-one-to-clear and level sources
void test_interrupts(uint64_t seed) {
  Tb tb(seed);
  tb.reset(2);
  struct PulseSrc {
    Port port;
    int bit;
    uint32_t irq;
  } pulses[] = {{P_CMD, 7, BFT_IRQ_DUP_TAG},      {P_ALLOC, 0, BFT_IRQ_PROGRAM_FAIL},
                {P_SBT, 0, BFT_IRQ_ERASE_FAIL},   {P_CMD, 6, BFT_IRQ_CMD_ERROR},
                {P_JRNL, 2, BFT_IRQ_CKPT_DONE},   {P_JRNL, 3, BFT_IRQ_REPLAY_DONE},
                {P_CFG, 0, BFT_IRQ_CFG_COMMIT},   {P_CFG, 1, BFT_IRQ_UNMAP_DONE}};
  for (const PulseSrc &p : pulses) {
    tb.wr(BFT_REG_IRQ_MASK, 0);
    tb.port_value[p.port] = 1u << p.bit;
    tb.step();
    tb.port_value[p.port] = 0;
    tb.run(2);
    tb.expect(tb.rd(BFT_REG_IRQ_STATUS) == p.irq, "status after pulse " + Tb::hex(p.irq));
    tb.expect(tb.rd(BFT_REG_IRQ_RAW) == 0, "raw after the pulse has gone");
    tb.expect(!tb.irq_level(), "irq with the source masked");
    tb.wr(BFT_REG_IRQ_MASK, p.irq);
    tb.expect(tb.irq_level(), "irq with the source unmasked");
    tb.wr(BFT_REG_IRQ_MASK, BFT_IRQ_ALL & ~p.irq);
    tb.expect(!tb.irq_level(), "irq with other sources unmasked");
    tb.wr(BFT_REG_IRQ_STATUS, p.irq);
    tb.expect(tb.rd(BFT_REG_IRQ_STATUS) == 0, "status after clear");
  }

  // fatal is a level and cannot be cleared
  tb.wr(BFT_REG_IRQ_MASK, BFT_IRQ_FATAL);
  tb.dut->mapc_fatal = 1;
  tb.run(1);
  tb.dut->mapc_fatal = 0;
  tb.run(2);
  tb.expect(tb.rd(BFT_REG_CONTROL) & BFT_CONTROL_FATAL, "fatal status");
  tb.expect(tb.rd(BFT_REG_IRQ_RAW) == BFT_IRQ_FATAL, "fatal raw");
  tb.wr(BFT_REG_IRQ_STATUS, BFT_IRQ_FATAL);
  tb.expect(tb.rd(BFT_REG_IRQ_STATUS) & BFT_IRQ_FATAL, "fatal cleared while present");
  tb.expect(tb.irq_level(), "fatal irq");

  // completion available is a level until the FIFO is empty
  tb.wr(BFT_REG_IRQ_MASK, BFT_IRQ_CFGC);
  tb.cfgc_source.push_back(0x1122334455667788ull);
  tb.run(6);
  tb.expect(tb.rd(BFT_REG_IRQ_STATUS) & BFT_IRQ_CFGC, "cfgc status");
  tb.expect(tb.irq_level(), "cfgc irq");
  tb.wr(BFT_REG_IRQ_STATUS, BFT_IRQ_CFGC);
  tb.expect(tb.rd(BFT_REG_IRQ_STATUS) & BFT_IRQ_CFGC, "cfgc cleared while not empty");
  tb.rd(BFT_REG_CFGC_DATA_LO);
  tb.rd(BFT_REG_CFGC_DATA_HI);
  tb.run(1);
  tb.wr(BFT_REG_IRQ_STATUS, BFT_IRQ_CFGC);
  tb.expect((tb.rd(BFT_REG_IRQ_STATUS) & BFT_IRQ_CFGC) == 0, "cfgc status after drain");
  tb.expect(!tb.irq_level(), "irq after drain");

  // random pulses against the sticky model
  tb.reset(2);
  tb.wr(BFT_REG_IRQ_MASK, BFT_IRQ_ALL);
  tb.pulse_irq_seen = 0;
  tb.p_event = 0.01;
  tb.run(300);
  tb.p_event = 0;
  tb.run(3);
  uint32_t st = tb.rd(BFT_REG_IRQ_STATUS);
  tb.expect(st == tb.pulse_irq_seen, "sticky status " + Tb::hex(st) + " model " +
                                         Tb::hex(tb.pulse_irq_seen));
  tb.expect(tb.irq_level() == (st != 0), "irq level");
  report("interrupts", tb);
}

// superblock table window against a table model
void test_debug_sbt(uint64_t seed) {
  Tb tb(seed);
  tb.reset(2);
  for (uint64_t &e : tb.sbt_entries) {
    e = (uint64_t(tb.rng() % 256) << 48) | (uint64_t(tb.rng() % 65536) << 32) |
        (uint64_t(tb.rng() % 2) << 24) | (uint64_t(tb.rng() % 16) << 20) | (tb.rng() % 0x100000);
  }
  for (int i = 0; i < 60 && tb.ok(); i++) {
    uint32_t sb = tb.rng() % 1024;
    tb.wr(BFT_REG_DBG_SBT_CTRL, sb);
    uint32_t ctrl = tb.rd(BFT_REG_DBG_SBT_CTRL);
    if (!(ctrl & BFT_DBG_SBT_DONE)) {
      tb.expect(ctrl & BFT_DBG_SBT_BUSY, "busy after start");
      tb.wr(BFT_REG_DBG_SBT_CTRL, (sb + 1) % 1024);
    }
    int polls = 0;
    while (!(ctrl & BFT_DBG_SBT_DONE) && polls++ < 100) ctrl = tb.rd(BFT_REG_DBG_SBT_CTRL);
    tb.expect(ctrl & BFT_DBG_SBT_DONE, "superblock read never done");
    tb.expect((ctrl & BFT_DBG_SBT_SB_MASK) == sb, "superblock number");
    uint32_t lo = tb.rd(BFT_REG_DBG_SBT_LO);
    uint32_t hi = tb.rd(BFT_REG_DBG_SBT_HI);
    uint64_t want = tb.sbt_entries[sb];
    tb.expect(BFT_SBT_VCOUNT(lo) == (want & 0xFFFFF), "valid count");
    tb.expect(BFT_SBT_STATE(lo) == ((want >> 20) & 15), "state");
    tb.expect(BFT_SBT_UNCLEAN(lo) == ((want >> 24) & 1), "unclean");
    tb.expect(BFT_SBT_ECOUNT(hi) == ((want >> 32) & 0xFFFF), "erase count");
    tb.expect(BFT_SBT_BADCOUNT(hi) == ((want >> 48) & 0xFF), "bad count");
  }
  tb.expect(tb.sbt_requests == 60, "one table read per start, got " +
                                       std::to_string(tb.sbt_requests));
  report("debug_sbt", tb);
}

// clean-all: one request per start, done only with its own result
void test_clean_all(uint64_t seed) {
  Tb tb(seed);
  tb.reset(2);
  for (int i = 0; i < 40 && tb.ok(); i++) {
    tb.p_map_ready = (i % 4 == 0) ? 0.05 : 0.6;
    tb.wr(BFT_REG_DBG_CLEAN, BFT_DBG_CLEAN_START);
    uint32_t st = tb.rd(BFT_REG_DBG_CLEAN);
    tb.expect(!(st & BFT_DBG_CLEAN_DONE) || tb.clean_state == 0, "done before the result");
    tb.wr(BFT_REG_DBG_CLEAN, BFT_DBG_CLEAN_START);
    int polls = 0;
    while (!(st & BFT_DBG_CLEAN_DONE) && polls++ < 200) {
      st = tb.rd(BFT_REG_DBG_CLEAN);
      if (st & BFT_DBG_CLEAN_DONE) tb.expect(tb.clean_state == 0, "done while result due");
    }
    tb.expect(st & BFT_DBG_CLEAN_DONE, "clean never done");
    tb.expect(!(st & BFT_DBG_CLEAN_BUSY), "busy with done");
  }
  tb.expect(tb.clean_requests == 40, "requests " + std::to_string(tb.clean_requests));
  report("clean_all", tb);
}

// completion FIFO: order, count, pop on the high word, backpressure at 16
void test_cfgc_fifo(uint64_t seed) {
  Tb tb(seed);
  tb.reset(2);
  std::deque<uint64_t> want;
  for (int round = 0; round < 8 && tb.ok(); round++) {
    int n = 1 + tb.rng() % 24;
    for (int i = 0; i < n; i++) tb.cfgc_source.push_back(tb.rng());
    tb.run(80);
    uint32_t count = BFT_CFGC_COUNT(tb.rd(BFT_REG_CFGC_STATUS));
    tb.expect(count == std::min<uint32_t>(uint32_t(tb.cfgc_accepted.size()), 16),
              "count " + std::to_string(count));
    tb.expect(tb.cfgc_accepted.size() <= BFT_CFGC_DEPTH, "accepted past the depth");
    while (!tb.cfgc_accepted.empty() || !tb.cfgc_source.empty()) {
      if (tb.cfgc_accepted.empty()) {
        tb.run(5);
        continue;
      }
      uint64_t w = tb.cfgc_accepted.front();
      tb.cfgc_accepted.pop_front();
      uint32_t lo = tb.rd(BFT_REG_CFGC_DATA_LO);
      uint32_t lo2 = tb.rd(BFT_REG_CFGC_DATA_LO);
      uint32_t hi = tb.rd(BFT_REG_CFGC_DATA_HI);
      tb.expect(lo == lo2, "LO read popped");
      tb.expect(((uint64_t(hi) << 32) | lo) == w, "completion data");
      if (!tb.ok()) break;
    }
    tb.run(3);
    tb.expect(BFT_CFGC_COUNT(tb.rd(BFT_REG_CFGC_STATUS)) == 0, "not empty");
    tb.expect(tb.rd(BFT_REG_CFGC_DATA_HI) == 0 && tb.rd(BFT_REG_CFGC_DATA_LO) == 0,
              "empty read not zero");
  }
  report("cfgc_fifo", tb);
}

// bad-block load pulses one update per write
void test_bad_load(uint64_t seed) {
  Tb tb(seed);
  tb.reset(2);
  for (int i = 0; i < 50; i++) {
    uint32_t sb = tb.rng() % 1024, die = tb.rng() % 64, plane = tb.rng() % 4;
    bool bad = tb.rng() & 1;
    uint32_t v = BFT_BAD_LOAD(sb, die, plane, bad);
    int before = tb.bad_pulses;
    tb.wr(BFT_REG_BAD_LOAD, v | 0x7F00FC00u);
    tb.run(1);
    tb.expect(tb.bad_pulses == before + 1, "one bad-block pulse per write");
    tb.expect(tb.bad_last == v, "bad-block fields " + Tb::hex(tb.bad_last));
  }
  tb.expect(BFT_BAD_LOAD(17, 5, 2, 1) == 0x80160011u, "header example");
  report("bad_load", tb);
}

// reset in the middle of traffic, then an access in the first cycle after it
void test_reset_mid_traffic(uint64_t seed) {
  Tb tb(seed);
  for (int round = 0; round < 5 && tb.ok(); round++) {
    tb.reset(1 + tb.rng() % 3);
    tb.p_event = 0.3;
    for (int i = 0; i < 10; i++) tb.cfgc_source.push_back(tb.rng());
    tb.wr(BFT_REG_GEOM_DIES, 8);
    tb.wr(BFT_REG_DBG_SBT_CTRL, 5);
    tb.wr(BFT_REG_DBG_CLEAN, BFT_DBG_CLEAN_START);
    tb.run(tb.rng() % 40);
    tb.p_event = 0;
    tb.reset(1 + tb.rng() % 3);
    tb.expect(tb.rd(BFT_REG_GEOM_DIES) == BFT_REG_GEOM_DIES_RESET, "geometry after reset");
    tb.expect(tb.rd(BFT_REG_CFGC_STATUS) == 0, "fifo after reset");
    tb.expect(tb.rd(BFT_REG_DBG_CLEAN) == 0, "clean state after reset");
    tb.expect(tb.rd(BFT_REG_IRQ_STATUS) == 0, "irq status after reset");
    for (uint32_t c : kCounters) tb.expect(tb.rd(BFT_CNT_LO(c)) == 0, "counter after reset");
  }
  report("reset_mid_traffic", tb);
}

// APB reads started inside a reset: none completes while rst_n is low, and the one held over
// the end of the reset completes after it with the register's reset value
void test_apb_reset(uint64_t seed) {
  Tb tb(seed);
  tb.reset(2);
  tb.wr(BFT_REG_GROUP_TIMEOUT, 77);
  tb.wr(BFT_REG_GC_BUF_BASE, 0x12345000);
  tb.wr(BFT_REG_GEOM_DIES, 8);
  const uint32_t regs[] = {BFT_REG_ID,          BFT_REG_VERSION,       BFT_REG_GEOM_DIES,
                           BFT_REG_GEOM_PLANES, BFT_REG_GEOM_BLOCKS,   BFT_REG_USER_CAPACITY,
                           BFT_REG_GROUP_TIMEOUT, BFT_REG_GC_BUF_BASE, BFT_REG_CAP_STATUS,
                           BFT_REG_IRQ_MASK,    BFT_REG_WL_CTRL};
  auto reset_value = [](uint32_t addr) {
    for (const RegSpec &r : kConfigRegs)
      if (r.offset == addr) return r.reset;
    for (const RegSpec &r : kReadOnlyRegs)
      if (r.offset == addr) return r.reset;
    return 0u;
  };
  auto &d = *tb.dut;
  for (int held_from = 1; held_from < 4 && tb.ok(); held_from++) {
    uint32_t addr = regs[(held_from * 5) % (sizeof regs / sizeof regs[0])];
    // a 40-cycle reset with a read started in cycle held_from and held, as APB requires
    d.rst_n = 0;
    tb.idle();
    int completed_in_reset = 0;
    for (int i = 0; i < 40; i++) {
      if (i == held_from) {
        d.s_apb_psel = 1;
        d.s_apb_paddr = addr;
      } else if (i > held_from) {
        d.s_apb_penable = 1;
      }
      d.clk = 0;
      d.eval();
      if (d.s_apb_pready) completed_in_reset++;
      d.clk = 1;
      d.eval();
    }
    tb.expect(completed_in_reset == 0, "pready high in reset");
    d.rst_n = 1;
    int wait = 0;
    uint32_t data = 0;
    bool done = false;
    while (!done && wait < 8) {
      d.clk = 0;
      d.eval();
      if (d.s_apb_pready) {
        done = true;
        data = d.s_apb_prdata;
        tb.expect(!d.s_apb_pslverr, "pslverr on the held read");
      }
      d.clk = 1;
      d.eval();
      wait++;
    }
    tb.idle();
    tb.expect(done, "held read never completed after reset");
    tb.expect(wait == 2, "held read took " + std::to_string(wait) + " cycles after reset");
    tb.expect(data == reset_value(addr),
              "held read of " + Tb::hex(addr) + " returned " + Tb::hex(data) + " after reset");
    // the other registers right after, each with its reset value
    for (uint32_t a : regs) {
      uint32_t v = tb.rd(a);
      tb.expect(v == reset_value(a), "read of " + Tb::hex(a) + " after reset is " + Tb::hex(v));
    }
    tb.wr(BFT_REG_GROUP_TIMEOUT, 77);
  }
  report("apb_reset", tb);
}

}  // namespace

// wear-leveling status, counters and the drain interrupt
void test_wear_leveling(uint64_t seed) {
  Tb tb(seed);
  tb.reset(2);
  tb.expect(tb.rd(BFT_REG_WL_CTRL) == (BFT_WL_CTRL_ENABLE | 64u), "WL_CTRL reset");
  tb.expect(tb.rd(BFT_REG_WL_RATE) == 262144u, "WL_RATE reset");
  tb.expect(tb.dut->reg_wl_threshold == 64 && tb.dut->reg_wl_enable == 1 &&
                tb.dut->reg_wl_rate == 262144,
            "wear-leveling outputs after reset");
  tb.wr(BFT_REG_WL_CTRL, 0x0000012Cu);
  tb.wr(BFT_REG_WL_RATE, 0xFF001234u);
  tb.expect(tb.dut->reg_wl_threshold == 300 && tb.dut->reg_wl_enable == 0 &&
                tb.dut->reg_wl_rate == 0x001234,
            "wear-leveling outputs after writes");

  tb.dut->wl_spread = 0xBEEF;
  tb.dut->drain_busy = 1;
  tb.dut->drain_done_flag = 0;
  tb.dut->drain_die = 37;
  tb.dut->drain_left = 0x1234;
  tb.dut->retired_mask = 0x8000002000000001ull;
  tb.run(1);
  tb.expect(tb.rd(BFT_REG_WL_SPREAD) == 0xBEEF, "WL_SPREAD");
  uint32_t st = tb.rd(BFT_REG_DRAIN_STATUS);
  tb.expect((st & BFT_DRAIN_BUSY) && !(st & BFT_DRAIN_DONE) && BFT_DRAIN_DIE(st) == 37 &&
                BFT_DRAIN_LEFT(st) == 0x1234 && (st & 0xFCu) == 0 && (st & 0xC000u) == 0,
            "DRAIN_STATUS " + Tb::hex(st));
  tb.expect(tb.rd(BFT_REG_RETIRED_LO) == 0x00000001u, "RETIRED_LO");
  tb.expect(tb.rd(BFT_REG_RETIRED_HI) == 0x80000020u, "RETIRED_HI");

  // every event bit feeds its own counter, and DRAIN_DONE the interrupt only
  const uint32_t counters[BFT_CNT_WL_COUNT] = {BFT_CNT_WL_MOVES, BFT_CNT_GROWN_BAD,
                                               BFT_CNT_DRAIN_UNITS, BFT_CNT_SB_RETIRED};
  uint64_t want[BFT_CNT_WL_COUNT] = {};
  std::mt19937_64 rng(seed);
  for (int i = 0; i < 400; i++) {
    uint32_t v = uint32_t(rng()) & 0xF;
    tb.dut->wl_events = v;
    tb.step();
    for (int c = 0; c < int(BFT_CNT_WL_COUNT); c++) want[c] += (v >> c) & 1;
  }
  tb.dut->wl_events = 0;
  tb.run(3);
  for (int c = 0; c < int(BFT_CNT_WL_COUNT); c++) {
    uint32_t lo = tb.rd(BFT_CNT_LO(counters[c]));
    uint32_t hi = tb.rd(BFT_CNT_HI(counters[c]));
    tb.expect(((uint64_t(hi) << 32) | lo) == want[c], "counter " + Tb::hex(counters[c]));
  }
  tb.expect(tb.rd(BFT_REG_IRQ_STATUS) == 0, "no interrupt from counted events");
  tb.wr(BFT_REG_IRQ_MASK, BFT_IRQ_DRAIN_DONE);
  tb.dut->wl_events = 1u << 4;
  tb.step();
  tb.dut->wl_events = 0;
  tb.run(2);
  tb.expect(tb.rd(BFT_REG_IRQ_STATUS) == BFT_IRQ_DRAIN_DONE, "DRAIN_DONE status");
  tb.expect(tb.irq_level(), "DRAIN_DONE irq");
  tb.wr(BFT_REG_IRQ_STATUS, BFT_IRQ_DRAIN_DONE);
  tb.expect(!tb.irq_level(), "DRAIN_DONE cleared");
  // summary scans come from the GC events, summary writes from their own pulse
  uint64_t scans = 0, writes = 0;
  for (int i = 0; i < 300; i++) {
    bool scan = rng() & 1, write = (rng() & 3) == 0;
    tb.port_value[P_GC] = scan ? (1u << 6) : 0;
    tb.dut->summary_write = write;
    tb.step();
    scans += scan;
    writes += write;
  }
  tb.port_value[P_GC] = 0;
  tb.dut->summary_write = 0;
  tb.run(3);
  uint32_t got_scans = tb.rd(BFT_CNT_LO(BFT_CNT_SUMMARY_SCANS));
  tb.expect(got_scans == scans, "SUMMARY_SCANS " + std::to_string(got_scans) + " want " + std::to_string(scans));
  tb.expect(tb.rd(BFT_CNT_LO(BFT_CNT_SUMMARY_WRITES)) == writes, "SUMMARY_WRITES");
  tb.expect(tb.rd(BFT_CNT_HI(BFT_CNT_SUMMARY_WRITES)) == 0, "SUMMARY_WRITES high word");
  for (int c = 0; c < int(BFT_CNT_WL_COUNT); c++)
    tb.expect(tb.rd(BFT_CNT_LO(counters[c])) == uint32_t(want[c]), "counter kept");
  tb.wr(BFT_REG_CONTROL, BFT_CONTROL_COUNTER_CLEAR);
  for (uint32_t c : counters) tb.expect(tb.rd(BFT_CNT_LO(c)) == 0, "counter clear");
  tb.expect(tb.rd(BFT_CNT_LO(BFT_CNT_SUMMARY_SCANS)) == 0, "SUMMARY_SCANS clear");
  tb.expect(tb.rd(BFT_CNT_LO(BFT_CNT_SUMMARY_WRITES)) == 0, "SUMMARY_WRITES clear");
  report("wear_leveling", tb);
}

// capacity registers, HOST_ENABLE and the three level interrupts of the capacity rule
void test_capacity(uint64_t seed) {
  Tb tb(seed);
  tb.reset(2);
  tb.dut->cap_limit = 198016;
  tb.dut->cap_floor = 208000;
  tb.dut->cap_active = 200000;
  tb.dut->cap_status = 0x2;
  tb.run(1);
  tb.expect(tb.rd(BFT_REG_CAP_LIMIT) == 198016, "CAP_LIMIT");
  tb.expect(tb.rd(BFT_REG_CAP_FLOOR) == 208000, "CAP_FLOOR");
  tb.expect(tb.rd(BFT_REG_ACTIVE_UNITS) == 0, "ACTIVE_UNITS before a whole pass");
  tb.dut->cap_status = BFT_CAP_VALID | BFT_CAP_SPARE_LOW;
  tb.set_status(0, 0, 0, true, 0, 0, 0);
  tb.run(1);
  tb.expect(tb.rd(BFT_REG_ACTIVE_UNITS) == 200000, "ACTIVE_UNITS");
  tb.expect(tb.rd(BFT_REG_CAP_STATUS) == (BFT_CAP_VALID | BFT_CAP_SPARE_LOW), "CAP_STATUS");
  tb.expect(tb.rd(BFT_REG_IO_ENABLE) == BFT_IO_ENABLE_IO, "IO_ENABLE without HOST_ENABLE");
  tb.dut->cfg_host_enable = 1;
  tb.run(1);
  tb.expect(tb.rd(BFT_REG_IO_ENABLE) == (BFT_IO_ENABLE_IO | BFT_IO_ENABLE_HOST), "IO_ENABLE");
  tb.wr(BFT_REG_IRQ_MASK, BFT_IRQ_SPARE_LOW);
  tb.run(2);
  tb.expect(tb.rd(BFT_REG_IRQ_RAW) == BFT_IRQ_SPARE_LOW, "IRQ_RAW with SPARE_LOW");
  tb.expect(tb.irq_level(), "SPARE_LOW irq");
  tb.wr(BFT_REG_IRQ_STATUS, BFT_IRQ_SPARE_LOW);
  tb.expect(tb.rd(BFT_REG_IRQ_STATUS) == BFT_IRQ_SPARE_LOW, "a level source clears while present");
  tb.dut->cap_status = BFT_CAP_VALID | BFT_CAP_USER_OVER | BFT_CAP_SPARE_LOW | BFT_CAP_WRITE_PROTECT;
  tb.run(2);
  tb.expect(tb.rd(BFT_REG_IRQ_STATUS) ==
                (BFT_IRQ_CAP_USER | BFT_IRQ_SPARE_LOW | BFT_IRQ_WRITE_PROTECT),
            "capacity interrupts");
  tb.dut->cap_status = BFT_CAP_VALID;
  tb.run(1);
  tb.wr(BFT_REG_IRQ_STATUS, BFT_IRQ_ALL);
  tb.expect(tb.rd(BFT_REG_IRQ_STATUS) == 0, "capacity interrupts cleared once gone");
  tb.expect(!tb.irq_level(), "irq after the clear");
  report("capacity", tb);
}

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  Verilated::threadContextp()->errorLimit(1000000);
  uint64_t seed = 11;
  std::string only;
  for (int i = 1; i < argc; i++) {
    std::string a = argv[i];
    if (a.rfind("--seed=", 0) == 0) seed = std::stoull(a.substr(7));
    if (a.rfind("+test=", 0) == 0) only = a.substr(6);
  }
  auto want = [&](const char *name) { return only.empty() || only == name; };
  if (want("reset_values")) test_reset_values(seed + 1);
  if (want("write_readback")) test_write_readback(seed + 2);
  if (want("counters")) test_counters(seed + 3);
  if (want("interrupts")) test_interrupts(seed + 4);
  if (want("debug_sbt")) test_debug_sbt(seed + 5);
  if (want("clean_all")) test_clean_all(seed + 6);
  if (want("cfgc_fifo")) test_cfgc_fifo(seed + 7);
  if (want("bad_load")) test_bad_load(seed + 8);
  if (want("reset_mid_traffic")) test_reset_mid_traffic(seed + 9);
  if (want("apb_reset")) test_apb_reset(seed + 12);
  if (want("wear_leveling")) test_wear_leveling(seed + 10);
  if (want("capacity")) test_capacity(seed + 11);
  int failed = 0;
  for (const Result &r : results) failed += r.pass ? 0 : 1;
  printf("csr: %zu tests, %d failed\n", results.size(), failed);
  return failed ? 1 : 0;
}
