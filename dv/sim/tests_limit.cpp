// Random stress at the capacity limit of small pools
#include <algorithm>
#include <deque>
#include <set>

#include "bft_regs.h"
#include "testlib.h"
#include "workload.h"

namespace bft {

namespace {

constexpr unsigned kPages = 4;
constexpr uint32_t kGcBufBase = 0x900027B0u;  // clear of the testbench's host, read and pad handles
// A command may wait for GC to free a superblock, and at the tightest levels for a few victims in a
// row, so the bound is generous. A stalled pool never completes it at all.
constexpr uint64_t kOpenBound = 300000;

void reg_write(Env& e, uint32_t addr, uint32_t v, const char* name) {
  bool err = false;
  e.fw.write(addr, v, &err);
  require(!err, strf("APB write of %s (0x%03x) returns an error", name, addr));
}

// Levels of the rule at the tightest GC_TUNE
Levels rule_levels(const Geometry& g, unsigned dies, unsigned bad) {
  return capacity_levels(g, dies, bad, BFT_REG_MJ_RECLAIM_RESET, kTightHigh, kTightReserve);
}

// Register settings of one run, from the seed unless given on the command line
struct Setup {
  unsigned blocks = 24;
  unsigned policy = 0;
  uint32_t gc_buf_base = BFT_REG_GC_BUF_BASE_RESET;
  unsigned gc_buf_count = 64;
  unsigned group_timeout = 0;  // 0 leaves the reset value
  uint64_t commands = 0;
  std::string str() const {
    return strf("%u blocks, %s, GC_BUF_BASE 0x%08x, GC_BUF_COUNT %u, GROUP_TIMEOUT %s", blocks,
                policy ? "cost-benefit" : "greedy", gc_buf_base, gc_buf_count,
                group_timeout ? strf("%u", group_timeout).c_str() : "reset");
  }
};

Setup pick_setup(Env& e, unsigned blocks, uint64_t commands) {
  Setup s;
  Rng r(e.opt.seed * 131 + 7);
  s.blocks = blocks;
  s.policy = unsigned(e.opt.seed & 1);
  s.gc_buf_base = (e.opt.seed >> 3) & 1 ? BFT_REG_GC_BUF_BASE_RESET : kGcBufBase;
  s.gc_buf_count = (e.opt.seed >> 1) & 1 ? BFT_REG_GC_BUF_COUNT_MIN : BFT_REG_GC_BUF_COUNT_RESET;
  s.group_timeout = (e.opt.seed >> 2) & 1 ? 4 + unsigned(r.below(72)) : 0;
  if (e.opt.group_timeout) s.group_timeout = e.opt.group_timeout;
  s.commands = e.opt.ops ? e.opt.ops : commands;
  return s;
}

uint32_t cap_status(Env& e) { return reg(e, BFT_REG_CAP_STATUS, "CAP_STATUS"); }

// Counters and levels for a stall report, with the PACE_STALLS rate over 1,000 cycles
std::string state(Env& e) {
  uint64_t stalls0 = counter(e, BFT_CNT_PACE_STALLS, "PACE_STALLS");
  uint64_t relocated0 = counter(e, BFT_CNT_GC_RELOCATED, "GC_RELOCATED");
  uint64_t t0 = e.cycle;
  e.run(1000);
  uint64_t stalls1 = counter(e, BFT_CNT_PACE_STALLS, "PACE_STALLS");
  uint64_t relocated1 = counter(e, BFT_CNT_GC_RELOCATED, "GC_RELOCATED");
  unsigned busy = 0;
  for (auto& c : e.ch) busy += c->busy_dies();
  uint32_t drain = reg(e, BFT_REG_DRAIN_STATUS, "DRAIN_STATUS");
  return strf("FREE_SBS %u, LIVE_SLOTS %u, busy dies %u, GC_VICTIMS %llu, GC_ERASES %llu, GC_RELOCATED %llu (+%llu "
              "over %llu cycles), PACE_STALLS %llu (+%llu over the same cycles), PAD_UNITS %llu, PROGRAM_FAILS %llu, "
              "GROWN_BAD %llu, SB_RETIRED %llu, DRAIN_UNITS %llu, DRAIN_STATUS 0x%08x, CAP_LIMIT %u, CAP_FLOOR %u, "
              "ACTIVE_UNITS %u, CAP_STATUS 0x%x",
              reg(e, BFT_REG_FREE_SBS, "FREE_SBS") & BFT_REG_FREE_SBS_MASK,
              reg(e, BFT_REG_LIVE_SLOTS, "LIVE_SLOTS") & BFT_REG_LIVE_SLOTS_MASK, busy,
              (unsigned long long)counter(e, BFT_CNT_GC_VICTIMS, "GC_VICTIMS"),
              (unsigned long long)counter(e, BFT_CNT_GC_ERASES, "GC_ERASES"), (unsigned long long)relocated1,
              (unsigned long long)(relocated1 - relocated0), (unsigned long long)(e.cycle - t0),
              (unsigned long long)stalls1, (unsigned long long)(stalls1 - stalls0),
              (unsigned long long)counter(e, BFT_CNT_PAD_UNITS, "PAD_UNITS"),
              (unsigned long long)counter(e, BFT_CNT_PROGRAM_FAILS, "PROGRAM_FAILS"),
              (unsigned long long)counter(e, BFT_CNT_GROWN_BAD, "GROWN_BAD"),
              (unsigned long long)counter(e, BFT_CNT_SB_RETIRED, "SB_RETIRED"),
              (unsigned long long)counter(e, BFT_CNT_DRAIN_UNITS, "DRAIN_UNITS"), drain,
              reg(e, BFT_REG_CAP_LIMIT, "CAP_LIMIT"), reg(e, BFT_REG_CAP_FLOOR, "CAP_FLOOR"),
              reg(e, BFT_REG_ACTIVE_UNITS, "ACTIVE_UNITS"), cap_status(e));
}

// Host traffic with a completion bound on every command
class Traffic {
 public:
  Traffic(Env& e, uint64_t seed) : e_(e), rng_(seed) {}

  // Sequential 16-unit WRITEs over the whole namespace, then a FLUSH
  void fill() {
    uint32_t size = uint32_t(e_.ref.ns_size(1));
    for (uint32_t l = 0; l < size; l += 16) {
      while (e_.host.pending() || e_.host.in_flight() >= e_.host.qd) step_idle();
      add(e_.host.write(1, l, std::min<uint32_t>(16, size - l), unsigned(rng_.below(16))));
    }
    add(e_.host.flush());
    settle("sequential fill");
  }

  // Mixed commands in phases of random queue depth and completion backpressure
  void mixed(uint64_t commands, const std::string& what, const std::function<void(unsigned)>& at_phase = nullptr,
             const std::function<bool()>& until = nullptr) {
    static const unsigned depths[] = {16, 32, 64, 128};
    uint64_t issued = 0;
    for (unsigned phase = 0; issued < commands && !(until && until()); phase++) {
      e_.host.qd = depths[rng_.below(4)];
      e_.host.cpl_backpressure = 20 + unsigned(rng_.below(61));
      if (at_phase) at_phase(phase);
      uint64_t end = std::min<uint64_t>(commands, issued + 400 + rng_.below(800));
      while (issued < end && !(until && until())) {
        if (!e_.host.pending() && e_.host.in_flight() < e_.host.qd) {
          one();
          issued++;
        }
        step_idle();
      }
    }
    settle(what);
  }

  // Every command completes and every handle is released, under the same bound
  void settle(const std::string& what) {
    while (!(e_.host.idle() && e_.host.unreleased() == 0)) step_idle();
    open_.clear();
    g_check.note(strf("%s settled at cycle %llu", what.c_str(), (unsigned long long)e_.cycle));
  }

  // One cycle, with the config completions taken and the open commands checked
  void step_idle() {
    e_.tick();
    // APB reads run cycles of their own, so the next poll and check are kept as cycles to reach
    if (e_.cycle >= next_poll_) {
      next_poll_ = e_.cycle + 64;
      if (!e_.fw.live_ops.empty()) e_.fw.poll_completions();
    }
    if (e_.cycle >= next_check_) {
      next_check_ = e_.cycle + 1024;
      check();
    }
    if (e_.host.idle() && e_.host.unreleased() && e_.cycle - last_release_check_ > kOpenBound) {
      last_release_check_ = e_.cycle;
      if (releases_seen_ == e_.host.stats.releases)
        throw TestFail(strf("%zu write handles unreleased with no RELEASE for %llu cycles and no command open (%s)\n",
                            e_.host.unreleased(), (unsigned long long)kOpenBound, state(e_).c_str()) +
                       e_.hang_report());
      releases_seen_ = e_.host.stats.releases;
    }
  }

  Rng& rng() { return rng_; }
  uint64_t longest = 0;

 private:
  void add(const CmdPtr& c) { open_.push_back(c); }

  void one() {
    uint32_t size = uint32_t(e_.ref.ns_size(1));
    unsigned pick = unsigned(rng_.below(100));
    if (pick < 2) {
      add(e_.host.flush());
    } else if (pick < 5) {
      uint32_t n = 1 + uint32_t(rng_.below(8));
      add(e_.host.trim(1, uint32_t(rng_.below(size - n + 1)), n));
    } else if (pick < 73) {
      uint32_t n = 1 + uint32_t(rng_.below(4));
      add(e_.host.write(1, uint32_t(rng_.below(size - n + 1)), n, unsigned(rng_.below(16))));
    } else {
      uint32_t n = 1 + uint32_t(rng_.below(8));
      add(e_.host.read(1, uint32_t(rng_.below(size - n + 1)), n));
    }
  }

  void check() {
    while (!open_.empty() && open_.front()->done) {
      longest = std::max(longest, open_.front()->t_done - open_.front()->t_issue);
      open_.pop_front();
    }
    CmdPtr oldest;
    unsigned still = 0;
    for (auto& c : open_) {
      if (c->done) {
        longest = std::max(longest, c->t_done - c->t_issue);
        continue;
      }
      still++;
      if (!oldest || c->t_issue < oldest->t_issue) oldest = c;
    }
    if (open_.size() > 4096) {
      std::deque<CmdPtr> keep;
      for (auto& c : open_)
        if (!c->done) keep.push_back(c);
      open_.swap(keep);
    }
    if (!oldest || e_.cycle - oldest->t_issue <= kOpenBound) return;
    static const char* names[] = {"?", "READ", "WRITE", "TRIM", "FLUSH"};
    throw TestFail(strf("%s lba 0x%x n %u issued at cycle %llu (%s) is still open at cycle %llu, with %u commands "
                        "open (%s)\n",
                        names[oldest->opc & 7], oldest->lba, oldest->count, (unsigned long long)oldest->t_issue,
                        oldest->accepted ? strf("accepted at %llu", (unsigned long long)oldest->t_accept).c_str()
                                         : "not accepted",
                        (unsigned long long)e_.cycle, still, state(e_).c_str()) +
                   e_.hang_report());
  }

  Env& e_;
  Rng rng_;
  std::deque<CmdPtr> open_;
  uint64_t last_release_check_ = 0, releases_seen_ = 0;
  uint64_t next_poll_ = 0, next_check_ = 0;
};

// PROGRAM_FAIL on one plane of a chosen PROGRAM, at most one per superblock
struct Faults {
  enum Kind { kNone, kHostData, kGcData };
  Env& e;
  Kind armed = kNone;
  uint64_t die_mask = ~0ull;  // dies a failure may go to
  std::set<unsigned> superblocks;
  std::vector<std::string> log;
  struct Failed {
    unsigned die, plane, block;
  };
  std::vector<Failed> failed;
  uint64_t on_failed = 0, empty_masks = 0;
  std::string first_on_failed, first_empty;

  explicit Faults(Env& env) : e(env) {
    e.faults.program_hook = [this](const NandOp& op, unsigned& plane) { return pick(op, plane); };
  }
  ~Faults() { e.faults.program_hook = nullptr; }

  bool pick(const NandOp& op, unsigned& plane) {
    if (armed == kNone || op.pua.block == 0 || op.pua.page == 0 || superblocks.count(op.pua.block)) return false;
    if (!((die_mask >> op.die) & 1) || !op.pmask) return false;
    bool host = false, gc = false;
    for (auto& r : op.refs) {
      if (r.first || r.second == e.fw.pad_handle) continue;
      if (e.ch[0]->is_gc_handle(r.second))
        gc = true;
      else
        host = true;
    }
    if (armed == kHostData ? !host || gc : !gc) return false;
    std::vector<unsigned> planes;
    for (unsigned p = 0; p < 4; p++)
      if ((op.pmask >> p) & 1) planes.push_back(p);
    plane = planes[e.rng.below(planes.size())];
    superblocks.insert(op.pua.block);
    failed.push_back({op.die, plane, op.pua.block});
    log.push_back(strf("%s PROGRAM at %s plane %u, cycle %llu", armed == kHostData ? "host data" : "GC",
                       op.pua.str().c_str(), plane, (unsigned long long)e.cycle));
    g_check.note("PROGRAM_FAIL injected on the " + log.back());
    armed = kNone;
    return true;
  }
  unsigned count() const { return unsigned(superblocks.size()); }

  // PROGRAMs seen at the ports after a failure: none to a failed block, none with an empty mask
  void see(const NandOp& op, uint64_t now) {
    if (op.kind != kNkProgram) return;
    if (!op.pmask) {
      if (!empty_masks++) first_empty = strf("%s, cycle %llu", op.pua.str().c_str(), (unsigned long long)now);
      return;
    }
    for (auto& b : failed)
      if (op.die == b.die && op.pua.block == b.block && ((op.pmask >> b.plane) & 1) && !on_failed++)
        first_on_failed = strf("page %u of d%u/p%u/b%u (plane mask 0x%x), cycle %llu", op.pua.page, b.die, b.plane,
                               b.block, op.pmask, (unsigned long long)now);
  }

  void expect_clean() const {
    summary_lib::expect(!on_failed, strf("%llu PROGRAMs went to a block after its PROGRAM_FAIL, first %s",
                                         (unsigned long long)on_failed, first_on_failed.c_str()));
    summary_lib::expect(!empty_masks, strf("%llu PROGRAMs with an empty plane mask, first at %s",
                                           (unsigned long long)empty_masks, first_empty.c_str()));
  }
};

// Counters and capacity levels once the injected failures are counted: the recount settles within
// about 800 cycles on these pools when the table is otherwise idle
void check_levels(Env& e, unsigned dies, unsigned bad, uint64_t active, const std::string& when) {
  Levels want = rule_levels(e.geom, dies, bad);
  uint64_t t0 = e.cycle;
  for (;;) {
    uint32_t limit = reg(e, BFT_REG_CAP_LIMIT, "CAP_LIMIT"), floor = reg(e, BFT_REG_CAP_FLOOR, "CAP_FLOOR");
    if ((limit == want.limit && floor == want.floor) || e.cycle - t0 > 20000) break;
    e.run(500);
  }
  e.run(600);
  uint64_t fails = counter(e, BFT_CNT_PROGRAM_FAILS, "PROGRAM_FAILS");
  uint64_t grown = counter(e, BFT_CNT_GROWN_BAD, "GROWN_BAD");
  uint64_t retired = counter(e, BFT_CNT_SB_RETIRED, "SB_RETIRED");
  uint32_t limit = reg(e, BFT_REG_CAP_LIMIT, "CAP_LIMIT"), floor = reg(e, BFT_REG_CAP_FLOOR, "CAP_FLOOR");
  uint32_t act = reg(e, BFT_REG_ACTIVE_UNITS, "ACTIVE_UNITS"), status = cap_status(e);
  uint32_t want_status = BFT_CAP_VALID | (active > want.limit ? BFT_CAP_SPARE_LOW : 0) |
                         (active > want.floor ? BFT_CAP_WRITE_PROTECT : 0);
  std::string seen = strf("PROGRAM_FAILS %llu, GROWN_BAD %llu, SB_RETIRED %llu, CAP_LIMIT %u, CAP_FLOOR %u, "
                          "ACTIVE_UNITS %u, CAP_STATUS 0x%x",
                          (unsigned long long)fails, (unsigned long long)grown, (unsigned long long)retired, limit,
                          floor, act, status);
  g_check.note(when + ": " + seen);
  summary_lib::expect(fails == bad && grown == bad && retired == 0 && limit == want.limit && floor == want.floor &&
              act == active && status == want_status,
          strf("%s: %s; expected %u, %u, 0, %llu, %llu, %llu and 0x%x by the capacity rule with %u dies and %u "
               "grown bad blocks",
               when.c_str(), seen.c_str(), bad, bad, (unsigned long long)want.limit, (unsigned long long)want.floor,
               (unsigned long long)active, want_status, dies, bad));
}

// Boot a pool of `blocks` blocks a plane and four pages at GC_TUNE low 4, high 5, reserve 2 with the
// run's registers, then USER_CAPACITY and namespace 1 at `capacity`, or at CAP_LIMIT as read when 0
uint64_t limit_boot(Env& e, const Setup& s, uint64_t capacity) {
  e.opt.blocks = s.blocks;
  e.geom.blocks = s.blocks;
  e.geom.pages = kPages;
  e.nand.set_geometry(e.geom);
  // The reset levels leave no data superblock on these pools, so only 0 is legal before GC_TUNE
  e.opt.user_capacity = 0;
  e.opt.group_timeout = s.group_timeout;
  e.opt.boot_gc_tune = tune_word(kTightLow, kTightHigh, kTightReserve);
  e.opt.boot_gc_policy = s.policy;
  e.fw.before_replay = [&] {
    bool err = false;
    e.fw.write(BFT_REG_GC_BUF_COUNT, BFT_REG_GC_BUF_COUNT_MIN - 1, &err);
    uint32_t v = reg(e, BFT_REG_GC_BUF_COUNT, "GC_BUF_COUNT");
    require(err && v == BFT_REG_GC_BUF_COUNT_RESET,
            strf("GC_BUF_COUNT write of %u: pslverr %d, reads %u after it, expected pslverr and %u",
                 BFT_REG_GC_BUF_COUNT_MIN - 1, err, v, BFT_REG_GC_BUF_COUNT_RESET));
    reg_write(e, BFT_REG_GC_BUF_BASE, s.gc_buf_base, "GC_BUF_BASE");
    reg_write(e, BFT_REG_GC_BUF_COUNT, s.gc_buf_count, "GC_BUF_COUNT");
    for (auto& c : e.ch) c->set_gc_pool(s.gc_buf_base, s.gc_buf_count);
  };
  e.fw.reset_apply(16);
  e.fw.bring_up(false);
  e.fw.before_replay = nullptr;

  // CAP_LIMIT follows the GC_TUNE commit within 512 cycles
  e.run(1024);
  uint64_t t0 = e.cycle;
  while (!(cap_status(e) & BFT_CAP_VALID)) {
    require(e.cycle - t0 < 20000, "CAP_STATUS.VALID stays clear after GC_TUNE");
    e.run(256);
  }
  uint32_t limit = reg(e, BFT_REG_CAP_LIMIT, "CAP_LIMIT");
  uint64_t rule = rule_levels(e.geom, e.geom.dies, 0).limit;
  require(limit == rule, strf("CAP_LIMIT reads %u at the tightest GC_TUNE, the capacity rule gives %llu", limit,
                              (unsigned long long)rule));
  uint64_t cap = capacity ? capacity : limit;
  reg_write(e, BFT_REG_USER_CAPACITY, uint32_t(cap), "USER_CAPACITY");
  e.opt.user_capacity = cap;
  e.opt.ns_units = cap;
  e.run(1024);
  uint32_t status = cap_status(e), io = reg(e, BFT_REG_IO_ENABLE, "IO_ENABLE");
  require(!(status & BFT_CAP_USER_OVER) && (io & 2),
          strf("USER_CAPACITY %llu with CAP_LIMIT %u: CAP_STATUS 0x%x, IO_ENABLE 0x%x", (unsigned long long)cap, limit,
               status, io));
  e.fw.ns_create(1, cap);
  printf("REPORT limit: %s, CAP_LIMIT %u, namespace %llu units (%s)\n", s.str().c_str(), limit,
         (unsigned long long)cap, g_target.c_str());
  return cap;
}

// Strict READ of the whole namespace and the audit, at a quiescent point
void verify(Env& e, Traffic& t, const std::string& label) {
  t.settle(label);
  uint32_t size = uint32_t(e.ref.ns_size(1));
  e.host.qd = 64;
  for (uint32_t l = 0; l < size; l += 32) {
    while (e.host.pending() || e.host.in_flight() >= e.host.qd) t.step_idle();
    e.host.read(1, l, std::min<uint32_t>(32, size - l));
  }
  t.settle(label + " reads");
  require(e.audit(label), "audit " + label + " failed");
}

void report_run(Env& e, Traffic& t, const Faults& f) {
  printf("REPORT limit: %llu cycles, longest command %llu cycles, %llu commands, %llu units written, %u "
         "PROGRAM_FAILs, GC_RELOCATED %llu, PAD_UNITS %llu (%s)\n",
         (unsigned long long)e.cycle, (unsigned long long)t.longest, (unsigned long long)e.host.stats.cmds,
         (unsigned long long)e.host.stats.units_written, f.count(),
         (unsigned long long)counter(e, BFT_CNT_GC_RELOCATED, "GC_RELOCATED"),
         (unsigned long long)counter(e, BFT_CNT_PAD_UNITS, "PAD_UNITS"), g_target.c_str());
}

// 8 dies x 4 planes x 24 blocks x 4 pages at CAP_LIMIT: sequential fill, then mixed traffic with a
// PROGRAM_FAIL on a host data program and one on a GC program
void t_limit_mix(Env& e) {
  Setup s = pick_setup(e, 24, 1800);
  uint64_t cap = limit_boot(e, s, 0);
  Traffic t(e, e.opt.seed * 17 + 3);
  Faults f(e);
  e.on_nand_op = [&](const NandOp& op, uint64_t now) { f.see(op, now); };
  e.host.qd = 64;
  e.host.cpl_backpressure = 20 + unsigned(t.rng().below(61));
  t.fill();
  t.mixed(s.commands / 2, "mixed traffic, first half", [&](unsigned phase) {
    if (phase == 1) f.armed = Faults::kHostData;
  });
  e.host.cpl_backpressure = 0;
  verify(e, t, "first half");
  check_levels(e, e.geom.dies, f.count(), cap, "after the first half");
  t.mixed(s.commands - s.commands / 2, "mixed traffic, second half", [&](unsigned phase) {
    if (phase == 0) f.armed = Faults::kGcData;
  });
  e.host.cpl_backpressure = 0;
  verify(e, t, "end");
  e.on_nand_op = nullptr;
  check_levels(e, e.geom.dies, f.count(), cap, "at the end");
  report_run(e, t, f);
  f.expect_clean();
  summary_lib::end_deferred();
  require(f.count() == 2, strf("%u PROGRAM_FAILs injected of 2 (no %s program was seen)", f.count(),
                               f.count() ? "GC" : "host data"));
}

// 8 dies x 4 planes x 32 blocks x 4 pages, USER_CAPACITY and the namespace at the limit computed with
// one die retired, and DIE_RETIRE of that die while a GC relocation read runs under mixed traffic.
// After the drain a PROGRAM_FAIL on a host data program.
void t_limit_retire(Env& e) {
  Setup s = pick_setup(e, 32, 1800);
  Geometry g = e.geom;
  g.blocks = s.blocks;
  g.pages = kPages;
  uint64_t cap = rule_levels(g, g.dies - 1, 0).limit;
  limit_boot(e, s, cap);
  Traffic t(e, e.opt.seed * 17 + 5);
  Faults f(e);
  unsigned die = unsigned(t.rng().below(e.geom.dies));
  e.host.qd = 64;
  e.host.cpl_backpressure = 20 + unsigned(t.rng().below(61));
  t.fill();

  // The DIE_RETIRE is posted from the NAND port as a relocation READ arrives
  CfgPtr retire;
  bool armed = false;
  uint64_t gc_reads = 0, after_drain = 0;
  std::string after_first;
  bool drained = false;
  e.on_nand_op = [&](const NandOp& op, uint64_t now) {
    f.see(op, now);
    if (gc_read(e, op)) gc_reads++;
    if (armed && !retire && gc_read(e, op) && gc_reads > 64) {
      retire = e.fw.cfg_post(kCfgDieRetire, 0, die, 0, 0, true);
      retire->expect = kCfgsOk;
      g_check.note(strf("DIE_RETIRE of die %u posted at cycle %llu, during the relocation READ at %s", die,
                        (unsigned long long)now, op.pua.str().c_str()));
    }
    bool host_read = op.kind == kNkRead && !op.refs.empty() && !op.refs[0].first && !e.ch[0]->is_gc_handle(op.refs[0].second);
    if (drained && op.die == die && (op.kind == kNkProgram || op.kind == kNkErase || host_read)) {
      after_drain++;
      if (after_first.empty())
        after_first = strf("%s at %s, cycle %llu", op.kind == kNkProgram ? "PROGRAM" : op.kind == kNkErase ? "ERASE" : "host READ",
                           op.pua.str().c_str(), (unsigned long long)now);
    }
  };
  t.mixed(s.commands / 3, "mixed traffic before DIE_RETIRE");
  armed = true;
  uint64_t drain0 = counter(e, BFT_CNT_DRAIN_UNITS, "DRAIN_UNITS");
  uint64_t t_arm = e.cycle;
  t.mixed(~0ull, "mixed traffic during the drain", nullptr, [&] {
    if (e.cycle - t_arm > 3000000)
      throw TestFail(strf("DIE_RETIRE of die %u %s within 3,000,000 cycles (%s)", die,
                          retire ? "did not complete" : "was not posted, no relocation READ was seen",
                          state(e).c_str()));
    return retire && retire->done;
  });
  drained = true;
  require(retire->status() == kCfgsOk, strf("DIE_RETIRE of die %u completed with status %u", die, retire->status()));
  uint32_t dstat = reg(e, BFT_REG_DRAIN_STATUS, "DRAIN_STATUS");
  uint64_t mask = uint64_t(reg(e, BFT_REG_RETIRED_LO, "RETIRED_LO")) |
                  (uint64_t(reg(e, BFT_REG_RETIRED_HI, "RETIRED_HI")) << 32);
  require(mask == (1ull << die) && (dstat & BFT_DRAIN_DONE) && !(dstat & BFT_DRAIN_BUSY) &&
              BFT_DRAIN_DIE(dstat) == die && BFT_DRAIN_LEFT(dstat) == 0,
          strf("after the DIE_RETIRE of die %u completed: RETIRED mask 0x%016llx, DRAIN_STATUS 0x%08x", die,
               (unsigned long long)mask, dstat));
  g_check.note(strf("drain of die %u moved %llu units", die,
                    (unsigned long long)(counter(e, BFT_CNT_DRAIN_UNITS, "DRAIN_UNITS") - drain0)));
  e.retired_dies |= 1ull << die;
  e.fw.dies_retired++;
  e.host.cpl_backpressure = 0;
  verify(e, t, "after the drain");
  check_levels(e, e.geom.dies - 1, 0, cap, "after the drain");

  f.die_mask = ~(1ull << die);
  t.mixed(s.commands - s.commands / 3, "mixed traffic after the drain", [&](unsigned phase) {
    if (phase == 0) f.armed = Faults::kHostData;
  });
  e.host.cpl_backpressure = 0;
  verify(e, t, "end");
  e.on_nand_op = nullptr;
  check_levels(e, e.geom.dies - 1, f.count(), cap, "at the end");
  report_run(e, t, f);
  summary_lib::expect(after_drain == 0, strf("%llu operations reached retired die %u after its drain, first %s",
                                             (unsigned long long)after_drain, die, after_first.c_str()));
  f.expect_clean();
  summary_lib::end_deferred();
  require(f.count() == 1, "no host data program took the PROGRAM_FAIL after the drain");
}

}  // namespace

const std::vector<TestDef>& limit_tests() {
  static const std::vector<TestDef> tests = {
      {"limit_mix", "24-block pool at CAP_LIMIT, tightest GC_TUNE, extreme registers, mixed traffic, PROGRAM_FAILs",
       t_limit_mix},
      {"limit_retire", "32-block pool at the limit with a die retired, DIE_RETIRE under mixed traffic during GC",
       t_limit_retire},
  };
  return tests;
}

}  // namespace bft
