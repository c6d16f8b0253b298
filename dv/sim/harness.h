// Top-level testbench: bft_top with its device models, host, firmware and checks
#pragma once

#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <stdexcept>
#include <string>
#include <unordered_map>
#include <vector>

#include "bufmgr.h"
#include "common.h"
#include "ddr.h"
#include "nand.h"
#include "refmodel.h"

class Vbft_top;
class VerilatedContext;
class VerilatedFstC;

namespace bft {

struct TestFail : std::runtime_error {
  explicit TestFail(const std::string& s) : std::runtime_error(s) {}
};

// Thrown out of Env::tick at a scheduled power cut, wherever the testbench is
struct PowerCutNow {
  uint64_t cycle;
};

struct Options {
  std::string geom = "small";
  std::string workload;
  double fills = 0;
  uint64_t ops = 0;
  unsigned qd = 32;
  uint64_t seed = 1;
  std::vector<std::string> report;
  uint64_t reconfig_every = 0;
  uint64_t powercuts = 0;
  std::string test;
  bool list = false;
  uint64_t max_cycles = 1500000;
  unsigned ddr_latency = 40;
  unsigned backpressure = 0;
  bool trace = false;
  std::string trace_file = "build/sim/trace.fst";
  uint64_t ns_units = 0x18000;
  uint64_t user_capacity = 0x20000;
  unsigned group_timeout = 0;
  unsigned bad_blocks = 0;
  unsigned blocks = 0;  // override of the blocks per plane
  unsigned flush_every = 0;
  unsigned gc_policy = 0;        // WA runs: 0 greedy, 1 cost-benefit
  uint64_t cut_every = 60000;    // mean cycles between power cuts of --powercuts
  uint64_t run_cycles = 0;       // length of a --reconfig-every run without cuts
  unsigned boot_wait = 0;
  bool log_ports = false;  // cycles between s_cfg_ready and the first APB access
  bool audit = true;
  uint32_t boot_gc_tune = 0;     // GC_TUNE word sent after REPLAY and before NS_CREATE, 0 for none
  unsigned boot_gc_policy = 0;
  NandTiming timing;
};

// Capacity limit and write-protect floor of the interface specification (Capacity rule, Spare
// and write-protect) for a geometry, the dies in service, the bad blocks of the pool
// superblocks, MJ_RECLAIM and the GC_TUNE levels
struct Levels {
  uint64_t limit, floor;
};

Levels capacity_levels(const Geometry& g, unsigned dies_in_service, unsigned bad_blocks, unsigned mj_reclaim,
                       unsigned high, unsigned reserve);

uint64_t capacity_limit(const Geometry& g, unsigned dies_in_service, unsigned bad_blocks, unsigned mj_reclaim,
                        unsigned low, unsigned high, unsigned reserve);

// One host command and what the host learns about it
struct Cmd {
  unsigned opc = 0;
  unsigned ns = 1;
  uint32_t lba = 0;
  uint32_t count = 1;
  unsigned stream = 0;
  uint32_t buf = 0;
  bool auto_buf = true;
  int tag = -1;           // forced tag, or -1 for a free one
  int force_expect = -1;  // expected status when the model cannot know it (FATAL)
  int alt_expect = -1;    // a second allowed status, for a command that may see either epoch
  bool lenient = false;   // outcome unspecified: completions are taken unchecked

  // Filled by the host
  uint64_t id = 0;
  unsigned used_tag = 0;
  unsigned expect = kStOk;
  bool dup = false;
  uint64_t seq = 0;
  std::vector<uint64_t> tokens;  // WRITE data, or READ expectations
  std::vector<uint8_t> got;
  std::vector<uint64_t> seen;  // lenient READ: token per unit, 0 for ZERO, ~0 for MEDIA
  unsigned received = 0;
  unsigned outcomes[4] = {0, 0, 0, 0};
  unsigned releases = 0;
  uint64_t t_issue = 0, t_accept = 0, t_done = 0;
  bool accepted = false;
  bool done = false;
  unsigned status = 0;
  int chunk = -1;
  std::function<void(Cmd&)> on_done;
};
using CmdPtr = std::shared_ptr<Cmd>;

class Env;

class Host {
 public:
  explicit Host(Env& e);
  CmdPtr submit(const Cmd& c);
  CmdPtr write(unsigned ns, uint32_t lba, uint32_t n, unsigned stream = 0);
  CmdPtr read(unsigned ns, uint32_t lba, uint32_t n);
  CmdPtr trim(unsigned ns, uint32_t lba, uint32_t n);
  CmdPtr flush();

  void drive(bool& cmd_valid, uint32_t cmd_data[4], bool& cpl_ready);
  void edge(bool cmd_valid, bool cmd_ready, bool cpl_valid, bool cpl_ready, uint64_t cpl_data);
  void power_loss();

  bool idle() const { return pending_.empty() && inflight_.empty() && dups_.empty() && !presenting_; }
  size_t in_flight() const { return inflight_.size() + dups_.size(); }
  size_t pending() const { return pending_.size(); }
  size_t unreleased() const { return unreleased_; }
  std::string summary() const;

  unsigned qd = 32;
  unsigned cpl_backpressure = 0;
  bool enabled = false;        // I/O enabled by REPLAY
  bool probe_early = false;    // present commands before I/O is enabled
  bool replay_sent = false;
  uint64_t epoch_alt = 0;  // commands that took the epoch other than the model's first guess
  std::function<void(Cmd&)> on_flush_done;

  struct Stats {
    uint64_t cmds = 0, writes = 0, reads = 0, trims = 0, flushes = 0;
    uint64_t units_written = 0, units_read = 0, releases = 0;
    uint64_t outcome[4] = {0, 0, 0, 0};
    uint64_t first_accept = 0, last_accept = 0, accepted = 0;
    std::vector<uint32_t> latency;  // accept to done, per command
  } stats;

 private:
  struct WHandle {
    CmdPtr cmd;
    unsigned unit;
    bool released;
  };
  bool prepare(const CmdPtr& c);
  void accept(const CmdPtr& c);
  void complete(const CmdPtr& c);
  void on_done_record(uint64_t r);
  void on_unit_record(uint64_t r);
  void on_release_record(uint64_t r);
  void free_write_handles(const CmdPtr& c);

  Env& env_;
  Rng rng_;
  std::deque<CmdPtr> pending_;
  CmdPtr presenting_;
  uint32_t desc_[4] = {0, 0, 0, 0};
  std::unordered_map<unsigned, CmdPtr> inflight_;
  std::multimap<unsigned, CmdPtr> dups_;
  std::unordered_map<uint32_t, WHandle> whandles_;
  std::vector<int> free_wchunks_, free_rchunks_;
  size_t unreleased_ = 0;
  uint64_t next_id_ = 1;
  bool cpl_ready_ = false;
};

// One config operation as the firmware sent it
struct CfgOp {
  unsigned op = 0, ns = 0;
  uint32_t a0 = 0, a1 = 0, a2 = 0;
  uint16_t seq = 0;
  unsigned expect = 99;  // RefModel::kUnspecified
  int alt = -1, alt2 = -1;  // other allowed statuses (BUSY, NO_CAPACITY while an unmap is unreleased)
  bool check = true;     // fail on a status other than the expected one
  bool model = false;    // the reference model follows it
  bool accepted = false, done = false, second_done = false;
  uint64_t t_post = 0, t_accept = 0, t_done = 0;
  uint64_t completion = 0;
  uint64_t old_size = 0;  // namespace size in the model at acceptance
  unsigned status() const { return unsigned(completion >> 24) & 0xF; }
};
using CfgPtr = std::shared_ptr<CfgOp>;

class Firmware {
 public:
  explicit Firmware(Env& e) : env_(e) {}
  void drive(bool& psel, bool& penable, bool& pwrite, uint32_t& paddr, uint32_t& pwdata,
             bool& cfg_valid, uint32_t cfg_data[4]);
  void edge(bool pready, uint32_t prdata, bool pslverr, bool cfg_ready);
  void power_loss();

  uint32_t read(uint32_t addr, bool* err = nullptr);
  void write(uint32_t addr, uint32_t data, bool* err = nullptr);
  uint64_t counter(uint32_t offset);

  // Config queue: send one operation and wait for its completion
  uint16_t cfg_send(unsigned op, unsigned ns = 0, uint32_t a0 = 0, uint32_t a1 = 0,
                    uint32_t a2 = 0);
  // Queue an operation without waiting; poll_completions takes its completion
  CfgPtr cfg_post(unsigned op, unsigned ns = 0, uint32_t a0 = 0, uint32_t a1 = 0, uint32_t a2 = 0,
                  bool check = true);
  void poll_completions();
  bool cfg_idle() const { return cfg_queue_.empty() && live_ops.empty(); }
  std::vector<CfgPtr> live_ops;   // accepted, first completion not yet read
  std::vector<CfgPtr> cut_ops;    // accepted and not completed when power was cut
  std::vector<CfgPtr> done_ops;   // every completed operation of this run
  std::function<void(CfgOp&)> on_cfg_accept, on_cfg_done;
  std::function<void()> before_replay;  // runs once the registers are set, before REPLAY is sent
  bool cfg_check = true;          // default for cfg() and cfg_send()
  uint64_t gc_tune_arg0 = 0, gc_tune_arg1 = 0;  // last GC_TUNE that completed OK
  uint64_t unmaps_expected = 0;  // shrinks and deletes completed OK since reset
  std::vector<std::pair<unsigned, uint64_t>> unmapping;  // namespace, UNMAPS_DONE count that releases it
  void refresh_unmaps();
  bool unmap_pending(unsigned ns) const {
    for (auto& u : unmapping)
      if (u.first == ns) return true;
    return false;
  }
  bool unmaps_known = true;      // false once a cut leaves restarted unmaps uncounted
  uint64_t cfg_wait(uint16_t seq, bool second = false, uint64_t limit = 400000);
  uint64_t cfg(unsigned op, unsigned ns = 0, uint32_t a0 = 0, uint32_t a1 = 0, uint32_t a2 = 0);
  static unsigned cfgc_status(uint64_t c) { return (c >> 24) & 0xF; }

  void reset_apply(unsigned cycles);
  void bring_up(bool create_ns = true, bool recover = false);
  void ns_create(unsigned ns, uint64_t units, unsigned expect = kCfgsOk);
  void clean_all();
  struct SbEntry {
    uint32_t valid, state, unclean, erases, bad;
  };
  SbEntry sb_entry(unsigned sb);

  // Capacity limit of the levels of a GC_TUNE word, with the dies retired so far
  uint64_t limit_for(uint32_t tune) const;
  unsigned dies_retired = 0;

  uint32_t l2p_base = 0x0010000;  // bits 39:12
  uint32_t pad_handle = 0xBFFF0000u;
  uint32_t jrnl_base = 0x0600000;
  std::vector<uint64_t> completions;
  bool replay_done = false;
  bool verbose = true;
  uint32_t irq_mask = 0;

 private:
  Env& env_;
  bool apb_busy_ = false, apb_write_ = false, apb_done_ = false, apb_err_ = false;
  unsigned apb_phase_ = 0;
  uint32_t apb_addr_ = 0, apb_wdata_ = 0, apb_rdata_ = 0;
  void cfg_accepted(const CfgPtr& c);
  void cfg_completed(const CfgPtr& c, uint64_t completion);
  std::deque<CfgPtr> cfg_queue_;
  CfgPtr last_fired_;
  uint16_t seq_ = 1;
};

class Env {
 public:
  explicit Env(const Options& o);
  ~Env();

  void tick();
  void run(uint64_t n) {
    for (uint64_t i = 0; i < n; i++) tick();
  }
  void run_until(const std::function<bool()>& pred, uint64_t limit, const std::string& what);
  void wait_done(const CmdPtr& c, uint64_t limit = 400000);
  void drain(uint64_t limit = 600000);
  void set_reset(bool asserted) { rst_asserted_ = asserted; }
  bool in_reset() const { return rst_asserted_; }
  void power_cut();  // reset with every model losing what it would lose
  // Power cut at a later cycle, thrown as PowerCutNow from tick()
  void schedule_cut(uint64_t at) { cut_at_ = at; }
  uint64_t scheduled_cut() const { return cut_at_; }
  // After power_cut: REPLAY (cut again after replay_cut cycles if non-zero), find which configuration each
  // interrupted operation took, and check every LBA against the durability rule. Returns false when
  // REPLAY formatted the drive, which fails unless allow_format.
  bool recover(const std::string& label, bool allow_format, uint64_t replay_cut = 0, bool reset_released = false);
  bool recovery_check(const std::string& label);
  void learn_extents(const std::function<void(const std::string&)>& complain);
  uint64_t cuts = 0, recoveries = 0;
  uint64_t replay_cycles_last = 0;
  void set_backpressure(unsigned p);

  // Checks at quiescent points and after FLUSH
  bool audit(const std::string& label);
  bool durability_check(const std::string& label);
  // PAD_UNITS against the padding units the channel controllers took since the last reset or
  // COUNTER_CLEAR: the fault, or empty. A mismatch stands only after a quiet stretch of the NAND
  // ports; compared is false when none came within limit cycles.
  std::string pad_units_fault(uint64_t limit, bool& compared);
  uint64_t pad_units_base = 0;
  bool audit_pad_units = true;
  unsigned extent_of(unsigned ns, uint32_t lba_extent) const;

  std::string hang_report() const;

  Options opt;
  Geometry geom;
  uint64_t cycle = 0;
  Rng rng;
  Ddr ddr;
  BufferManager bufs;
  Nand nand;
  FaultPlan faults;
  std::vector<std::unique_ptr<ChannelCtrl>> ch;
  RefModel ref;
  Host host;
  Firmware fw;
  std::unique_ptr<Vbft_top> top;
  std::unique_ptr<VerilatedContext> ctx;
  VerilatedFstC* tfp = nullptr;

  // Port observations
  uint64_t last_read_header = 0;
  std::function<void(const NandOp&, uint64_t)> on_read_header;
  std::function<void()> on_tick;
  std::function<void(const NandOp&, uint64_t)> on_nand_op;
  bool cfg_ready_seen = false;
  bool irq_level = false;
  struct PortActivity {
    uint64_t cmd = 0, cpl = 0, cfg = 0, aw = 0, w = 0, ar = 0, r = 0, b = 0, nand = 0, nstat = 0;
    uint64_t nand_valid_cycles = 0, cpl_valid_cycles = 0;
  } activity;
  bool cmd_fired = false;
  uint64_t cmd_fire_cycle = 0;
  uint64_t audits = 0, durability_checks = 0;
  uint64_t roots_written = 0;
  uint32_t last_root_seq = 0;
  bool durability_enabled = true;
  bool durability_after_replay = false;  // resumes the check once REPLAY is verified
  std::map<std::pair<unsigned, unsigned>, unsigned> extent_map;  // learned (ns, extent) -> GMI extent
  uint64_t retired_dies = 0;  // dies that no map entry may name once their drain completed

 private:
  void check_reset_quiet();
  bool rst_asserted_ = true;
  uint64_t cut_at_ = 0;
  uint64_t rst_cycles_ = 0;
};

}  // namespace bft
