// Register sweeps at the capacity limit of small pools
#include <algorithm>
#include <deque>

#include "bft_regs.h"
#include "testlib.h"
#include "workload.h"

namespace bft {

namespace {

// Progress bounds. Pacing may hold every open command while GC frees a superblock, and a drain at
// the limit can hold WRITEs for about 100,000 cycles, so the quiet bound sits above that.
constexpr uint64_t kQuietBound = 150000;
constexpr uint64_t kOpenBound = 400000;
constexpr unsigned kPhases = 3;
constexpr uint64_t kPhaseCommands = 250;

// Sweep values, 0 standing for the reset value
const unsigned kTimeouts[] = {1, 4, 9, 40, 75, 1285, 0};
const unsigned kBufCounts[] = {32, 33, 48, 64, 0};

struct Tune {
  unsigned low, high, reserve;
};

// GC_TUNE levels that share one h = max(high, reserve + 3, 5), and so one capacity limit. Each set
// starts from the legal minimum of its h.
struct TuneSet {
  unsigned h;
  std::vector<Tune> levels;
};

const std::vector<TuneSet>& tune_sets() {
  static const std::vector<TuneSet> sets = {
      {5, {{1, 2, 0}, {4, 5, 2}, {3, 5, 1}, {2, 3, 0}}},
      {8, {{1, 8, 0}, {6, 8, 4}, {6, 7, 5}, {7, 8, 3}}},
      {12, {{1, 12, 0}, {8, 12, 3}, {10, 11, 9}, {9, 12, 6}}},
  };
  return sets;
}

struct Shape {
  unsigned planes, blocks, pages;
  const char* name;
};

// The 1-plane pool has 8 pages, so that its superblock holds the 256 units that the GEOM_PAGES
// row of the register map asks for MAPJ superblocks to come to rest
const Shape kShape24 = {4, 24, 4, "8 dies x 4 planes x 24 blocks x 4 pages"};
const Shape kShape32 = {4, 32, 4, "8 dies x 4 planes x 32 blocks x 4 pages"};
const Shape kShapePlane1 = {1, 32, 8, "8 dies x 1 plane x 32 blocks x 8 pages"};

uint32_t word(const Tune& t) { return tune_word(t.low, t.high, t.reserve); }

std::string timeout_str(unsigned t) { return t ? strf("%u", t) : std::string("reset"); }

// One run of the sweep, picked from the seed s. GC_BUF_COUNT is entry s mod 5, the set of levels
// entry s / 5 (modulo the sets the pool allows) and the first GROUP_TIMEOUT entry s mod 7. Each phase
// steps the timeout by 3 places and the levels by one, and flips the policy.
struct Point {
  Shape shape;
  unsigned buf_count = 0;
  unsigned set = 0;
  unsigned timeout[kPhases];
  unsigned policy[kPhases];
  Tune tune[kPhases];
  unsigned retire_dies = 0;

  std::string phase_str(unsigned k) const {
    return strf("GROUP_TIMEOUT %s, GC_TUNE low %u high %u reserve %u %s", timeout_str(timeout[k]).c_str(), tune[k].low,
                tune[k].high, tune[k].reserve, policy[k] ? "cost-benefit" : "greedy");
  }
  std::string str() const {
    std::string s = strf("%s, GC_BUF_COUNT %s, h %u", shape.name, buf_count ? strf("%u", buf_count).c_str() : "reset",
                         tune_sets()[set].h);
    for (unsigned k = 0; k < kPhases; k++) s += strf("; phase %u: %s", k, phase_str(k).c_str());
    return s;
  }
};

Point pick_point(Env& e, const Shape& shape) {
  Point p;
  uint64_t s = e.opt.seed;
  p.shape = shape;
  p.buf_count = kBufCounts[s % 5];
  // h 12 leaves no data superblock on a pool of 23
  unsigned sets = shape.blocks > 24 ? 3 : 2;
  p.set = unsigned((s / 5) % sets);
  const TuneSet& ts = tune_sets()[p.set];
  for (unsigned k = 0; k < kPhases; k++) {
    p.timeout[k] = e.opt.group_timeout ? e.opt.group_timeout : kTimeouts[(s + 3 * k) % 7];
    p.policy[k] = unsigned((s / 2 + k) & 1);
    p.tune[k] = ts.levels[(s + k) % ts.levels.size()];
  }
  return p;
}

Levels rule(const Env& e, unsigned dies, unsigned h) {
  return capacity_levels(e.geom, dies, 0, BFT_REG_MJ_RECLAIM_RESET, h, 0);
}

// A write that the register map refuses: pslverr, and the register keeps its value
void expect_refused(Env& e, uint32_t addr, uint32_t v, const char* name) {
  bool err = false;
  uint32_t before = reg(e, addr, name);
  e.fw.write(addr, v, &err);
  uint32_t after = reg(e, addr, name);
  require(err && after == before, strf("write of %u to %s: pslverr %d, reads %u after it (%u before); the register "
                                       "map refuses it with pslverr and no change",
                                       v, name, err, after, before));
}

void expect_taken(Env& e, uint32_t addr, uint32_t v, const char* name) {
  bool err = false;
  e.fw.write(addr, v, &err);
  uint32_t after = reg(e, addr, name);
  require(!err && after == v, strf("write of %u to %s: pslverr %d, reads %u after it; the value is legal", v, name,
                                   err, after));
}

// Refusals of the register map for the geometry and GC_BUF_COUNT, each against the value it holds
void refuse_registers(Env& e) {
  expect_refused(e, BFT_REG_GC_BUF_COUNT, 0, "GC_BUF_COUNT");
  expect_refused(e, BFT_REG_GC_BUF_COUNT, 1, "GC_BUF_COUNT");
  expect_refused(e, BFT_REG_GC_BUF_COUNT, BFT_REG_GC_BUF_COUNT_MIN - 1, "GC_BUF_COUNT");
  expect_refused(e, BFT_REG_GEOM_DIES, 0, "GEOM_DIES");
  expect_refused(e, BFT_REG_GEOM_DIES, BFT_GEOM_DIES_MAX + 1, "GEOM_DIES");
  expect_refused(e, BFT_REG_GEOM_DIES, BFT_REG_GEOM_DIES_MASK, "GEOM_DIES");
  expect_refused(e, BFT_REG_GEOM_PLANES, 0, "GEOM_PLANES");
  expect_refused(e, BFT_REG_GEOM_PLANES, BFT_GEOM_PLANES_MAX + 1, "GEOM_PLANES");
  expect_refused(e, BFT_REG_GEOM_PLANES, BFT_REG_GEOM_PLANES_MASK, "GEOM_PLANES");
  expect_refused(e, BFT_REG_GEOM_BLOCKS, 0, "GEOM_BLOCKS");
  expect_refused(e, BFT_REG_GEOM_BLOCKS, BFT_GEOM_BLOCKS_MAX + 1, "GEOM_BLOCKS");
  expect_refused(e, BFT_REG_GEOM_BLOCKS, BFT_REG_GEOM_BLOCKS_MASK, "GEOM_BLOCKS");
  expect_refused(e, BFT_REG_GEOM_PAGES, 0, "GEOM_PAGES");
  expect_refused(e, BFT_REG_GEOM_PAGES, BFT_GEOM_PAGES_MAX + 1, "GEOM_PAGES");
}

// Random host traffic at the limit with a progress watchdog, the register point and the dump
class Sweep {
 public:
  Sweep(Env& e, const Point& p, uint64_t seed) : e_(e), p_(p), rng_(seed) {}
  ~Sweep() { e_.on_nand_op = nullptr; }

  // Boot at the first levels, then USER_CAPACITY and namespace 1 at the limit with retire_dies
  // dies retired, or at CAP_LIMIT as read
  uint64_t boot_at_limit(const std::function<void()>& before_replay = nullptr) {
    e_.opt.blocks = p_.shape.blocks;
    e_.geom.planes = p_.shape.planes;
    e_.geom.blocks = p_.shape.blocks;
    e_.geom.pages = p_.shape.pages;
    e_.nand.set_geometry(e_.geom);
    h_ = tune_sets()[p_.set].h;
    // A pool of 24 has no data superblock at the reset levels, so USER_CAPACITY waits for GC_TUNE
    e_.opt.user_capacity = 0;
    e_.opt.group_timeout = 0;
    e_.opt.boot_gc_tune = word(p_.tune[0]);
    e_.opt.boot_gc_policy = p_.policy[0];
    e_.fw.before_replay = [&] {
      if (p_.buf_count) {
        bool err = false;
        e_.fw.write(BFT_REG_GC_BUF_COUNT, p_.buf_count, &err);
        require(!err, strf("GC_BUF_COUNT write of %u answered with pslverr", p_.buf_count));
        for (auto& c : e_.ch) c->set_gc_pool(BFT_REG_GC_BUF_BASE_RESET, p_.buf_count);
      }
      refuse_registers(e_);
      if (before_replay) before_replay();
    };
    e_.fw.reset_apply(16);
    e_.fw.bring_up(false);
    e_.fw.before_replay = nullptr;

    uint64_t t0 = e_.cycle;
    e_.run(1024);
    while (!(reg(e_, BFT_REG_CAP_STATUS, "CAP_STATUS") & BFT_CAP_VALID)) {
      require(e_.cycle - t0 < 20000, "CAP_STATUS.VALID stays clear after the boot GC_TUNE");
      e_.run(256);
    }
    uint32_t limit = reg(e_, BFT_REG_CAP_LIMIT, "CAP_LIMIT");
    Levels want = rule(e_, e_.geom.dies, h_);
    require(limit == want.limit, strf("CAP_LIMIT reads %u at %s, the capacity rule gives %llu", limit,
                                      p_.phase_str(0).c_str(), (unsigned long long)want.limit));
    cap_ = p_.retire_dies ? rule(e_, e_.geom.dies - p_.retire_dies, h_).limit : limit;
    require(cap_ > 0, "the capacity rule leaves no user capacity at this point");
    bool err = false;
    e_.fw.write(BFT_REG_USER_CAPACITY, uint32_t(cap_), &err);
    require(!err, "USER_CAPACITY write answered with pslverr");
    e_.opt.user_capacity = cap_;
    e_.opt.ns_units = cap_;
    e_.run(1024);
    uint32_t status = reg(e_, BFT_REG_CAP_STATUS, "CAP_STATUS"), io = reg(e_, BFT_REG_IO_ENABLE, "IO_ENABLE");
    require(!(status & BFT_CAP_USER_OVER) && (io & BFT_IO_ENABLE_HOST),
            strf("USER_CAPACITY %llu with CAP_LIMIT %u: CAP_STATUS 0x%x, IO_ENABLE 0x%x", (unsigned long long)cap_,
                 limit, status, io));
    e_.fw.ns_create(1, cap_);
    printf("REPORT limsweep: %s, CAP_LIMIT %u, USER_CAPACITY and namespace %llu units (%s)\n", p_.str().c_str(), limit,
           (unsigned long long)cap_, g_target.c_str());

    e_.on_nand_op = [this](const NandOp& op, uint64_t now) { see(op, now); };
    e_.run(300);
    base_ = snapshot();
    return cap_;
  }

  // Sequential 16-unit WRITEs over the namespace, then a FLUSH
  void fill() {
    phase_ = "the sequential fill";
    e_.host.qd = 64;
    uint32_t size = uint32_t(cap_);
    for (uint32_t l = 0; l < size; l += 16) {
      while (e_.host.pending() || e_.host.in_flight() >= e_.host.qd) step();
      add(e_.host.write(1, l, std::min<uint32_t>(16, size - l), unsigned(rng_.below(16))));
    }
    add(e_.host.flush());
    settle();
  }

  // Phase k: its GROUP_TIMEOUT and GC_TUNE, at_start once, then `commands` random commands
  void phase(unsigned k, uint64_t commands, const std::function<void()>& at_start = nullptr) {
    check_levels_now();
    phase_ = strf("phase %u (%s)", k, p_.phase_str(k).c_str());
    g_check.note("starting " + phase_);
    bool err = false;
    e_.fw.write(BFT_REG_GROUP_TIMEOUT, p_.timeout[k] ? p_.timeout[k] : BFT_REG_GROUP_TIMEOUT_RESET, &err);
    require(!err, "GROUP_TIMEOUT write answered with pslverr");
    if (k > 0) tunes_.push_back(e_.fw.cfg_post(kCfgGcTune, 0, word(p_.tune[k]), p_.policy[k]));
    if (at_start) at_start();
    uint64_t issued = 0, next_qd = 0;
    if (k == 0) until_gc();
    while (issued < commands) {
      if (issued >= next_qd) {
        e_.host.qd = 16 + unsigned(rng_.below(113));
        e_.host.cpl_backpressure = unsigned(rng_.below(61));
        next_qd = issued + 128 + rng_.below(257);
      }
      if (!e_.host.pending() && e_.host.in_flight() < e_.host.qd) {
        one();
        issued++;
      }
      step();
    }
  }

  // Random 4-unit WRITEs at QD 128 until GC has taken a victim, so that every phase runs with GC at
  // work. WRITEs alone bring the pool down to the low level in the fewest cycles.
  void until_gc() {
    uint64_t t0 = e_.cycle, next = 0;
    unsigned qd = e_.host.qd;
    e_.host.qd = 128;
    uint32_t size = uint32_t(cap_);
    for (;;) {
      if (e_.cycle >= next) {
        next = e_.cycle + 2048;
        if (counter(e_, BFT_CNT_GC_VICTIMS, "GC_VICTIMS") > 0) break;
      }
      if (e_.cycle - t0 > 1000000) throw TestFail(dump("GC took no victim within 1,000,000 cycles of WRITEs"));
      if (!e_.host.pending() && e_.host.in_flight() < e_.host.qd)
        add(e_.host.write(1, uint32_t(rng_.below(size - 3)), 4, unsigned(rng_.below(16))));
      step();
    }
    e_.host.qd = qd;
    g_check.note(strf("GC took its first victim by cycle %llu", (unsigned long long)e_.cycle));
  }

  // Traffic until pred holds, at the last register point
  void more(const std::function<bool()>& pred, uint64_t bound, const std::string& what) {
    uint64_t t0 = e_.cycle;
    while (!pred()) {
      if (e_.cycle - t0 > bound) throw TestFail(dump(strf("%s did not happen within %llu cycles", what.c_str(),
                                                          (unsigned long long)bound)));
      if (!e_.host.pending() && e_.host.in_flight() < e_.host.qd) one();
      step();
    }
  }

  // Every command completes, every handle is released and every config operation completes
  void settle() {
    e_.host.cpl_backpressure = 0;
    uint64_t releases = e_.host.stats.releases, mark = e_.cycle;
    while (!(e_.host.idle() && e_.host.unreleased() == 0 && e_.fw.cfg_idle())) {
      step();
      if (e_.host.stats.releases != releases) {
        releases = e_.host.stats.releases;
        mark = e_.cycle;
      }
      if (e_.host.idle() && e_.cycle - mark > kQuietBound && e_.cycle - last_progress_ > kQuietBound)
        throw TestFail(dump(e_.host.unreleased()
                                ? strf("%zu write handles unreleased and no RELEASE for %llu cycles",
                                       e_.host.unreleased(), (unsigned long long)kQuietBound)
                                : strf("%zu config operations open for %llu cycles", e_.fw.live_ops.size(),
                                       (unsigned long long)kQuietBound)));
    }
    open_.clear();
    g_check.note(strf("%s settled at cycle %llu", phase_.c_str(), (unsigned long long)e_.cycle));
  }

  // The audit compares every map entry with the reference model's latest token, so it stands in for
  // a READ of the whole namespace
  void verify(const std::string& label) {
    settle();
    for (auto& t : tunes_)
      require(t->status() == t->expect, strf("GC_TUNE 0x%06x completed with status %u, expected %u", t->a0,
                                             t->status(), t->expect));
    // An audit attempt costs about 20,000 cycles and is repeated if GC moves anything meanwhile, so
    // we let the background work come to rest first
    uint64_t t0 = e_.cycle;
    while (e_.cycle - last_op_ < 4000 && e_.cycle - t0 < 30000) e_.run(500);
    require(e_.audit(label), "audit " + label + " failed");
  }

  // CAP_LIMIT, CAP_FLOOR, ACTIVE_UNITS and CAP_STATUS against the rule for the dies in service
  void check_levels(unsigned dies, const std::string& when) {
    Levels want = rule(e_, dies, h_);
    uint32_t limit = reg(e_, BFT_REG_CAP_LIMIT, "CAP_LIMIT"), floor = reg(e_, BFT_REG_CAP_FLOOR, "CAP_FLOOR");
    uint32_t active = reg(e_, BFT_REG_ACTIVE_UNITS, "ACTIVE_UNITS"), status = reg(e_, BFT_REG_CAP_STATUS, "CAP_STATUS");
    uint32_t io = reg(e_, BFT_REG_IO_ENABLE, "IO_ENABLE");
    uint32_t want_status = BFT_CAP_VALID | (cap_ > want.limit ? BFT_CAP_SPARE_LOW : 0u);
    require(limit == want.limit && floor == want.floor && active == cap_ && status == want_status &&
                (io & BFT_IO_ENABLE_HOST),
            strf("%s: CAP_LIMIT %u, CAP_FLOOR %u, ACTIVE_UNITS %u, CAP_STATUS 0x%x, IO_ENABLE 0x%x; the rule with %u "
                 "dies and h %u gives %llu, %llu, %llu, 0x%x and host enabled",
                 when.c_str(), limit, floor, active, status, io, dies, h_, (unsigned long long)want.limit,
                 (unsigned long long)want.floor, (unsigned long long)cap_, want_status));
  }

  // Event counters against the host's own counts and the commands seen at the NAND ports
  void check_counters() {
    struct Pair {
      const char* name;
      uint32_t off;
      uint64_t want;
    };
    const Host::Stats& s = e_.host.stats;
    const Pair exact[] = {
        {"CMD_READ", BFT_CNT_CMD_READ, s.reads},
        {"CMD_WRITE", BFT_CNT_CMD_WRITE, s.writes},
        {"CMD_TRIM", BFT_CNT_CMD_TRIM, s.trims},
        {"CMD_FLUSH", BFT_CNT_CMD_FLUSH, s.flushes},
        {"UNITS_WRITTEN", BFT_CNT_UNITS_WRITTEN, s.units_written},
        {"UNITS_READ", BFT_CNT_UNITS_READ, s.units_read},
        {"ERRORS", BFT_CNT_ERRORS, 0},
        {"DUP_TAGS", BFT_CNT_DUP_TAGS, 0},
        {"PROGRAM_FAILS", BFT_CNT_PROGRAM_FAILS, 0},
        {"ERASE_FAILS", BFT_CNT_ERASE_FAILS, 0},
        {"GC_LOST", BFT_CNT_GC_LOST, 0},
        {"GROWN_BAD", BFT_CNT_GROWN_BAD, 0},
        {"SB_RETIRED", BFT_CNT_SB_RETIRED, 0},
    };
    std::string bad;
    for (auto& x : exact) {
      uint64_t v = counter(e_, x.off, x.name);
      if (v != x.want) bad += strf(" %s %llu (expected %llu)", x.name, (unsigned long long)v, (unsigned long long)x.want);
    }

    // A counter trails its event by up to 16 cycles, and the ports see a PROGRAM after its data beats,
    // so each count is bracketed by the ports' counts 256 cycles either side of its read. SUSPEND is
    // left out, as the channel model reports no SUSPEND to the port hook.
    const std::pair<const char*, uint32_t> port[] = {
        {"NAND_READS", BFT_CNT_NAND_READS}, {"PROGRAMS", BFT_CNT_PROGRAMS}, {"ERASES", BFT_CNT_ERASES}};
    const unsigned kinds[] = {kNkRead, kNkProgram, kNkErase};
    uint64_t got[3], lo[3];
    uint64_t t0 = e_.cycle;
    for (unsigned i = 0; i < 3; i++) got[i] = counter(e_, port[i].second, port[i].first) - base_.port[i];
    uint64_t t1 = e_.cycle;
    e_.run(256);
    for (unsigned i = 0; i < 3; i++) {
      lo[i] = seen_before(kinds[i], t0 - 256) - seen_before(kinds[i], base_.t1 + 256);
      uint64_t hi = seen_before(kinds[i], t1 + 256) - seen_before(kinds[i], base_.t0 - 256);
      if (got[i] < lo[i] || got[i] > hi)
        bad += strf(" %s rose %llu, the ports saw %llu to %llu", port[i].first, (unsigned long long)got[i],
                    (unsigned long long)lo[i], (unsigned long long)hi);
    }

    uint64_t gc_erases = counter(e_, BFT_CNT_GC_ERASES, "GC_ERASES");
    uint64_t victims = counter(e_, BFT_CNT_GC_VICTIMS, "GC_VICTIMS");
    uint64_t relocated = counter(e_, BFT_CNT_GC_RELOCATED, "GC_RELOCATED");
    uint64_t cas_fails = counter(e_, BFT_CNT_GC_CAS_FAILS, "GC_CAS_FAILS");
    uint64_t erases = counter(e_, BFT_CNT_ERASES, "ERASES");
    if (gc_erases - base_.gc_erases == 0 || victims == 0) bad += " GC took no victim or erased none";
    if (gc_erases > erases) bad += strf(" GC_ERASES %llu above ERASES %llu", (unsigned long long)gc_erases,
                                        (unsigned long long)erases);
    if (cas_fails > relocated)
      bad += strf(" GC_CAS_FAILS %llu above GC_RELOCATED %llu", (unsigned long long)cas_fails,
                  (unsigned long long)relocated);

    uint64_t records0 = counter(e_, BFT_CNT_JRNL_RECORDS, "JRNL_RECORDS");
    uint32_t append = reg(e_, BFT_REG_JRNL_APPEND, "JRNL_APPEND"), durable = reg(e_, BFT_REG_JRNL_DURABLE, "JRNL_DURABLE");
    e_.run(32);
    uint64_t records1 = counter(e_, BFT_CNT_JRNL_RECORDS, "JRNL_RECORDS");
    if (append < uint32_t(records0) || append > uint32_t(records1) || durable > append)
      bad += strf(" JRNL_APPEND %u, JRNL_DURABLE %u, JRNL_RECORDS %llu then %llu", append, durable,
                  (unsigned long long)records0, (unsigned long long)records1);

    g_check.note(strf("counters: GC_VICTIMS %llu, GC_ERASES %llu, GC_RELOCATED %llu, GC_CAS_FAILS %llu, PROGRAMS +%llu, "
                      "ERASES +%llu, NAND_READS +%llu, PACE_STALLS %llu",
                      (unsigned long long)victims, (unsigned long long)gc_erases, (unsigned long long)relocated,
                      (unsigned long long)cas_fails, (unsigned long long)got[1], (unsigned long long)got[2],
                      (unsigned long long)got[0], (unsigned long long)counter(e_, BFT_CNT_PACE_STALLS, "PACE_STALLS")));
    require(bad.empty(), "counters disagree:" + bad);
  }

  void report() {
    printf("REPORT limsweep: %llu cycles, %llu commands, %llu units written, longest command %llu cycles, GC_VICTIMS "
           "%llu, GC_RELOCATED %llu, PAD_UNITS %llu, PACE_STALLS %llu (%s)\n",
           (unsigned long long)e_.cycle, (unsigned long long)e_.host.stats.cmds,
           (unsigned long long)e_.host.stats.units_written, (unsigned long long)longest_,
           (unsigned long long)counter(e_, BFT_CNT_GC_VICTIMS, "GC_VICTIMS"),
           (unsigned long long)counter(e_, BFT_CNT_GC_RELOCATED, "GC_RELOCATED"),
           (unsigned long long)counter(e_, BFT_CNT_PAD_UNITS, "PAD_UNITS"),
           (unsigned long long)counter(e_, BFT_CNT_PACE_STALLS, "PACE_STALLS"), g_target.c_str());
  }

  // The state of the pool and the open commands, for a failure
  std::string dump(const std::string& why) {
    uint64_t stalls0 = e_.fw.counter(BFT_CNT_PACE_STALLS), relocated0 = e_.fw.counter(BFT_CNT_GC_RELOCATED);
    uint64_t t0 = e_.cycle;
    e_.run(1000);
    uint64_t stalls1 = e_.fw.counter(BFT_CNT_PACE_STALLS), relocated1 = e_.fw.counter(BFT_CNT_GC_RELOCATED);
    unsigned busy = 0;
    for (auto& c : e_.ch) busy += c->busy_dies();
    std::string s = strf("%s at cycle %llu in %s, %s, namespace %llu units.\n  FREE_SBS %u, LIVE_SLOTS %u, busy dies "
                         "%u, PACE_STALLS %llu (+%llu in %llu cycles), GC_VICTIMS %llu, GC_ERASES %llu, GC_RELOCATED "
                         "%llu (+%llu), GC_CAS_FAILS %llu, PAD_UNITS %llu, DRAIN_STATUS 0x%08x, DRAIN_UNITS %llu, "
                         "RETIRED_LO 0x%08x, CAP_LIMIT %u, CAP_STATUS 0x%x, CFG_EPOCH %u, JRNL_APPEND %u, "
                         "JRNL_DURABLE %u, config operations open %zu",
                         why.c_str(), (unsigned long long)t0, phase_.c_str(), p_.shape.name, (unsigned long long)cap_,
                         e_.fw.read(BFT_REG_FREE_SBS) & BFT_REG_FREE_SBS_MASK,
                         e_.fw.read(BFT_REG_LIVE_SLOTS) & BFT_REG_LIVE_SLOTS_MASK, busy,
                         (unsigned long long)stalls1, (unsigned long long)(stalls1 - stalls0),
                         (unsigned long long)(e_.cycle - t0), (unsigned long long)e_.fw.counter(BFT_CNT_GC_VICTIMS),
                         (unsigned long long)e_.fw.counter(BFT_CNT_GC_ERASES), (unsigned long long)relocated1,
                         (unsigned long long)(relocated1 - relocated0),
                         (unsigned long long)e_.fw.counter(BFT_CNT_GC_CAS_FAILS),
                         (unsigned long long)e_.fw.counter(BFT_CNT_PAD_UNITS), e_.fw.read(BFT_REG_DRAIN_STATUS),
                         (unsigned long long)e_.fw.counter(BFT_CNT_DRAIN_UNITS), e_.fw.read(BFT_REG_RETIRED_LO),
                         e_.fw.read(BFT_REG_CAP_LIMIT), e_.fw.read(BFT_REG_CAP_STATUS), e_.fw.read(BFT_REG_CFG_EPOCH),
                         e_.fw.read(BFT_REG_JRNL_APPEND), e_.fw.read(BFT_REG_JRNL_DURABLE), e_.fw.live_ops.size());
    static const char* names[] = {"?", "READ", "WRITE", "TRIM", "FLUSH"};
    unsigned open = 0, shown = 0;
    std::string cmds;
    for (auto& c : open_) {
      if (c->done) continue;
      open++;
      if (shown++ < 8)
        cmds += strf(" %s lba 0x%x n %u issued %llu %s;", names[c->opc & 7], c->lba, c->count,
                     (unsigned long long)c->t_issue, c->accepted ? "accepted" : "not accepted");
    }
    s += strf("\n  %u commands open, oldest:%s\n", open, cmds.c_str());
    return s + e_.hang_report() + summary_lib::sbt_dump(e_);
  }

  void step() {
    e_.tick();
    if (completed_ != last_completed_ || issued_ == completed_) {
      last_completed_ = completed_;
      last_progress_ = e_.cycle;
    }
    if (e_.cycle - last_progress_ > kQuietBound)
      throw TestFail(dump(strf("no command completed for %llu cycles with %llu open", (unsigned long long)kQuietBound,
                               (unsigned long long)(issued_ - completed_))));
    if (e_.cycle >= next_poll_) {
      next_poll_ = e_.cycle + 64;
      if (!e_.fw.live_ops.empty()) e_.fw.poll_completions();
    }
    if (e_.cycle >= next_check_) {
      next_check_ = e_.cycle + 4096;
      oldest();
    }
  }

  uint64_t capacity() const { return cap_; }
  Rng& rng() { return rng_; }
  std::function<void(const NandOp&, uint64_t)> extra;

 private:
  struct Snapshot {
    uint64_t port[3];
    uint64_t gc_erases;
    uint64_t t0, t1;  // cycles around the reads
  };

  Snapshot snapshot() {
    Snapshot s;
    s.t0 = e_.cycle;
    s.port[0] = counter(e_, BFT_CNT_NAND_READS, "NAND_READS");
    s.port[1] = counter(e_, BFT_CNT_PROGRAMS, "PROGRAMS");
    s.port[2] = counter(e_, BFT_CNT_ERASES, "ERASES");
    s.gc_erases = counter(e_, BFT_CNT_GC_ERASES, "GC_ERASES");
    s.t1 = e_.cycle;
    return s;
  }

  void see(const NandOp& op, uint64_t now) {
    if (op.kind <= kNkErase) seen_[op.kind].push_back(now);
    last_op_ = now;
    if (extra) extra(op, now);
  }

  uint64_t seen_before(unsigned kind, uint64_t t) const {
    const std::vector<uint64_t>& v = seen_[kind];
    return uint64_t(std::upper_bound(v.begin(), v.end(), t) - v.begin());
  }

  void add(const CmdPtr& c) {
    issued_++;
    c->on_done = [this](Cmd& d) {
      completed_++;
      longest_ = std::max(longest_, d.t_done - d.t_issue);
    };
    open_.push_back(c);
  }

  void one() {
    uint32_t size = uint32_t(cap_);
    unsigned pick = unsigned(rng_.below(100));
    if (pick < 3) {
      add(e_.host.flush());
    } else if (pick < 8) {
      uint32_t n = 1 + uint32_t(rng_.below(16));
      add(e_.host.trim(1, uint32_t(rng_.below(size - n + 1)), n));
    } else if (pick < 72) {
      uint32_t n = 1 + uint32_t(rng_.below(4));
      add(e_.host.write(1, uint32_t(rng_.below(size - n + 1)), n, unsigned(rng_.below(16))));
    } else {
      uint32_t n = 1 + uint32_t(rng_.below(8));
      add(e_.host.read(1, uint32_t(rng_.below(size - n + 1)), n));
    }
  }

  void oldest() {
    while (!open_.empty() && open_.front()->done) open_.pop_front();
    if (open_.size() > 4096) {
      std::deque<CmdPtr> keep;
      for (auto& c : open_)
        if (!c->done) keep.push_back(c);
      open_.swap(keep);
    }
    for (auto& c : open_)
      if (!c->done && e_.cycle - c->t_issue > kOpenBound)
        throw TestFail(dump(strf("a command issued at cycle %llu is still open after %llu cycles",
                                 (unsigned long long)c->t_issue, (unsigned long long)kOpenBound)));
  }

  // After a GC_TUNE of the run has completed, the levels follow within 512 cycles
  void check_levels_now() {
    if (tunes_.empty() || !tunes_.back()->done || !levels_checked_dies) return;
    if (e_.cycle - tunes_.back()->t_done < 1024) e_.run(1024);
    check_levels(levels_checked_dies, "after " + phase_);
  }

 public:
  // Dies in service for the checks at the phase boundaries, 0 while a DIE_RETIRE is on its way
  unsigned levels_checked_dies = 8;

 private:
  Env& e_;
  Point p_;
  Rng rng_;
  unsigned h_ = 5;
  uint64_t cap_ = 0;
  std::string phase_ = "boot";
  std::deque<CmdPtr> open_;
  std::vector<CfgPtr> tunes_;
  uint64_t issued_ = 0, completed_ = 0, last_completed_ = 0, last_progress_ = 0, longest_ = 0;
  uint64_t next_poll_ = 0, next_check_ = 0;
  std::vector<uint64_t> seen_[kNkErase + 1];
  uint64_t last_op_ = 0;
  Snapshot base_{};
};

uint64_t phase_commands(Env& e) { return e.opt.ops ? e.opt.ops / kPhases : kPhaseCommands; }

// Sequential fill and the phases of random traffic at the limit, sweeping the register point
void sweep(Env& e, const Shape& shape, unsigned timeout = 0) {
  Point p = pick_point(e, shape);
  if (timeout)
    for (unsigned k = 0; k < kPhases; k++) p.timeout[k] = timeout;
  Sweep s(e, p, e.opt.seed * 29 + 11);
  s.boot_at_limit();
  s.fill();
  for (unsigned k = 0; k < kPhases; k++)
    s.phase(k, phase_commands(e), [&] {
      // A refused GC_BUF_COUNT or geometry write while GC runs changes nothing
      if (k == 2) {
        expect_refused(e, BFT_REG_GC_BUF_COUNT, BFT_REG_GC_BUF_COUNT_MIN - 1, "GC_BUF_COUNT");
        expect_refused(e, BFT_REG_GEOM_PLANES, 0, "GEOM_PLANES");
        expect_refused(e, BFT_REG_GEOM_PAGES, BFT_GEOM_PAGES_MAX + 1, "GEOM_PAGES");
      }
    });
  s.verify("end");
  s.check_levels(e.geom.dies, "at the end");
  s.check_counters();
  s.report();
}

void t_limsweep_24(Env& e) { sweep(e, kShape24); }
void t_limsweep_32(Env& e) { sweep(e, kShape32); }
void t_limsweep_plane1(Env& e) { sweep(e, kShapePlane1); }

// GROUP_TIMEOUT 1 in every phase
void t_limsweep_timeout_min(Env& e) { sweep(e, kShape24, 1); }

// USER_CAPACITY and the namespace at the limit computed with one die retired, and DIE_RETIRE of a
// random die on one of the first 200 GC relocation READs, so the drain runs under the later phases
void t_limsweep_retire(Env& e) {
  Point p = pick_point(e, e.opt.seed % 2 ? kShape32 : kShape24);
  p.retire_dies = 1;
  Sweep s(e, p, e.opt.seed * 29 + 13);
  s.boot_at_limit();
  unsigned die = unsigned(s.rng().below(e.geom.dies));
  uint64_t after_reads = 1 + s.rng().below(200);
  s.fill();

  CfgPtr retire;
  bool armed = false;
  uint64_t gc_reads = 0;
  s.extra = [&](const NandOp& op, uint64_t now) {
    if (!armed || retire || !gc_read(e, op) || ++gc_reads < after_reads) return;
    retire = e.fw.cfg_post(kCfgDieRetire, 0, die, 0, 0, true);
    retire->expect = kCfgsOk;
    g_check.note(strf("DIE_RETIRE of die %u posted at cycle %llu, on GC relocation READ %llu at %s", die,
                      (unsigned long long)now, (unsigned long long)gc_reads, op.pua.str().c_str()));
  };
  uint64_t drain0 = counter(e, BFT_CNT_DRAIN_UNITS, "DRAIN_UNITS");
  for (unsigned k = 0; k < kPhases; k++) {
    s.phase(k, phase_commands(e), [&] {
      if (k == 0) {
        armed = true;
        s.levels_checked_dies = 0;
      }
    });
    if (retire && retire->done && !s.levels_checked_dies) {
      e.retired_dies |= 1ull << die;
      e.fw.dies_retired++;
      s.levels_checked_dies = e.geom.dies - 1;
    }
  }
  s.more([&] { return retire && retire->done; }, 1500000, "the DIE_RETIRE completion");
  require(retire->status() == kCfgsOk, strf("DIE_RETIRE of die %u completed with status %u", die, retire->status()));
  if (!s.levels_checked_dies) {
    e.retired_dies |= 1ull << die;
    e.fw.dies_retired++;
    s.levels_checked_dies = e.geom.dies - 1;
  }
  uint32_t drain = reg(e, BFT_REG_DRAIN_STATUS, "DRAIN_STATUS");
  uint32_t mask_lo = reg(e, BFT_REG_RETIRED_LO, "RETIRED_LO"), mask_hi = reg(e, BFT_REG_RETIRED_HI, "RETIRED_HI");
  uint64_t moved = counter(e, BFT_CNT_DRAIN_UNITS, "DRAIN_UNITS") - drain0;
  require(mask_lo == (1u << die) && mask_hi == 0 && (drain & BFT_DRAIN_DONE) && !(drain & BFT_DRAIN_BUSY) &&
              BFT_DRAIN_DIE(drain) == die && BFT_DRAIN_LEFT(drain) == 0 && moved > 0,
          strf("after the DIE_RETIRE of die %u: RETIRED 0x%08x%08x, DRAIN_STATUS 0x%08x, DRAIN_UNITS +%llu", die,
               mask_hi, mask_lo, drain, (unsigned long long)moved));
  g_check.note(strf("DIE_RETIRE of die %u took %llu cycles, the drain moved %llu units", die,
                    (unsigned long long)(retire->t_done - retire->t_accept), (unsigned long long)moved));
  s.verify("end");
  s.check_levels(e.geom.dies - 1, "at the end");
  s.check_counters();
  s.report();
}

// Every refusal of the register map, and the config refusals of GC_TUNE and DIE_RETIRE at the limit,
// each leaving the state as it was, around two phases of traffic
void t_limsweep_refuse(Env& e) {
  Point p = pick_point(e, kShape24);
  Sweep s(e, p, e.opt.seed * 29 + 17);
  s.boot_at_limit([&] {
    // Legal edges are taken, then the run's values come back
    uint32_t count = reg(e, BFT_REG_GC_BUF_COUNT, "GC_BUF_COUNT");
    expect_taken(e, BFT_REG_GC_BUF_COUNT, BFT_REG_GC_BUF_COUNT_MIN, "GC_BUF_COUNT");
    expect_taken(e, BFT_REG_GC_BUF_COUNT, BFT_REG_GC_BUF_COUNT_MASK, "GC_BUF_COUNT");
    expect_refused(e, BFT_REG_GC_BUF_COUNT, 16, "GC_BUF_COUNT");
    expect_taken(e, BFT_REG_GC_BUF_COUNT, count, "GC_BUF_COUNT");
    const std::pair<uint32_t, const char*> geom[] = {{BFT_REG_GEOM_DIES, "GEOM_DIES"},
                                                     {BFT_REG_GEOM_PLANES, "GEOM_PLANES"},
                                                     {BFT_REG_GEOM_BLOCKS, "GEOM_BLOCKS"},
                                                     {BFT_REG_GEOM_PAGES, "GEOM_PAGES"}};
    const uint32_t max[] = {BFT_GEOM_DIES_MAX, BFT_GEOM_PLANES_MAX, BFT_GEOM_BLOCKS_MAX, BFT_GEOM_PAGES_MAX};
    for (unsigned i = 0; i < 4; i++) {
      uint32_t v = reg(e, geom[i].first, geom[i].second);
      expect_taken(e, geom[i].first, max[i], geom[i].second);
      expect_refused(e, geom[i].first, max[i] + 1, geom[i].second);
      expect_taken(e, geom[i].first, 1, geom[i].second);
      expect_refused(e, geom[i].first, 0, geom[i].second);
      expect_taken(e, geom[i].first, v, geom[i].second);
    }
    // Addresses the map does not list
    const uint32_t holes[] = {0x00C, 0x03C, 0x074, 0x07C, 0x08C, 0x23C, 0x30C, 0x314, 0x40C, 0x530, 0x600, 0xFFC};
    for (uint32_t a : holes) {
      bool rerr = false, werr = false;
      e.fw.read(a, &rerr);
      e.fw.write(a, 0xFFFFFFFFu, &werr);
      require(rerr && werr, strf("access to unlisted address 0x%03x: read pslverr %d, write pslverr %d", a, rerr,
                                 werr));
    }
  });
  s.fill();
  s.phase(0, phase_commands(e));

  // Config refusals while GC runs: each completes with its error and leaves the epoch and levels
  uint32_t epoch = reg(e, BFT_REG_CFG_EPOCH, "CFG_EPOCH") & BFT_REG_CFG_EPOCH_MASK;
  const Tune& t = p.tune[0];
  struct Refusal {
    unsigned op;
    uint32_t a0, a1;
    unsigned want;
    const char* what;
  };
  unsigned h = tune_sets()[p.set].h;
  const Refusal refusals[] = {
      {kCfgGcTune, tune_word(t.high, t.high, t.reserve), 0, kCfgsBadArg, "GC_TUNE with low equal to high"},
      {kCfgGcTune, tune_word(t.low, t.high, t.low), 0, kCfgsBadArg, "GC_TUNE with reserve equal to low"},
      {kCfgGcTune, tune_word(t.low, t.high, t.reserve), 2, kCfgsBadArg, "GC_TUNE with policy 2"},
      {kCfgGcTune, tune_word(h, h + 1, 0), 0, kCfgsNoCapacity, "GC_TUNE one level above the limit's h"},
      {kCfgGcTune, tune_word(h - 1, h, h - 2), 1, kCfgsNoCapacity, "GC_TUNE whose reserve raises h by one"},
      {kCfgDieRetire, e.geom.dies, 0, kCfgsBadArg, "DIE_RETIRE of a die past GEOM_DIES"},
      {kCfgDieRetire, unsigned(s.rng().below(e.geom.dies)), 0, kCfgsNoCapacity,
       "DIE_RETIRE with USER_CAPACITY at the limit of every die"},
  };
  std::vector<std::pair<CfgPtr, const Refusal*>> posted;
  for (auto& r : refusals) {
    CfgPtr c = e.fw.cfg_post(r.op, 0, r.a0, r.a1, 0, false);
    posted.push_back({c, &r});
  }
  s.phase(1, phase_commands(e), nullptr);
  s.settle();
  std::string bad;
  for (auto& pr : posted)
    if (pr.first->status() != pr.second->want)
      bad += strf(" %s completed %u, expected %u;", pr.second->what, pr.first->status(), pr.second->want);
  require(bad.empty(), "config refusals:" + bad);
  uint32_t retired = reg(e, BFT_REG_RETIRED_LO, "RETIRED_LO") | reg(e, BFT_REG_RETIRED_HI, "RETIRED_HI");
  require(retired == 0, strf("a refused DIE_RETIRE left the retired mask 0x%08x", retired));
  uint32_t epoch_now = reg(e, BFT_REG_CFG_EPOCH, "CFG_EPOCH") & BFT_REG_CFG_EPOCH_MASK;
  require(epoch_now == ((epoch + 1) & BFT_REG_CFG_EPOCH_MASK),
          strf("CFG_EPOCH %u after one GC_TUNE and seven refused operations, %u before them", epoch_now, epoch));
  s.verify("end");
  s.check_levels(e.geom.dies, "at the end");
  s.check_counters();
  s.report();
}

}  // namespace

const std::vector<TestDef>& limsweep_tests() {
  static const std::vector<TestDef> tests = {
      {"limsweep_24", "24-block pool at CAP_LIMIT, GROUP_TIMEOUT, GC_BUF_COUNT, GC_TUNE and policy from the seed",
       t_limsweep_24},
      {"limsweep_32", "32-block pool at CAP_LIMIT, the same sweep with the reset levels' h among the sets",
       t_limsweep_32},
      {"limsweep_plane1", "1-plane dies at CAP_LIMIT, the same sweep", t_limsweep_plane1},
      {"limsweep_timeout_min", "24-block pool at CAP_LIMIT, GROUP_TIMEOUT 1 throughout, the rest from the seed",
       t_limsweep_timeout_min},
      {"limsweep_retire", "limit computed with a die retired, DIE_RETIRE on a random GC read, register sweep",
       t_limsweep_retire},
      {"limsweep_refuse", "pslverr refusals of GC_BUF_COUNT and geometry, GC_TUNE and DIE_RETIRE refusals at the limit",
       t_limsweep_refuse},
  };
  return tests;
}

}  // namespace bft
