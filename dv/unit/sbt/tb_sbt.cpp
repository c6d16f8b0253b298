// Unit testbench of bft_sbt: count updates, free pool, erases, bad maps and records against a model
#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vbft_sbt.h"
#include "verilated.h"

namespace {

constexpr int kSbs = 1024;
// states, record types and status codes of the specification
constexpr unsigned kFree = 0, kErasing = 1, kOpen = 2, kClosed = 3, kReserved = 4, kRetired = 5,
                   kVictim = 6, kMapj = 7;
constexpr unsigned kRtSbErase = 4, kRtBadBlock = 5;
constexpr unsigned kNsOk = 0, kNsEraseFail = 2;
constexpr unsigned kOicErase = 2;
// wcnt_op and take_class codes
constexpr unsigned kInc = 0, kDec = 1, kFlip = 2, kLand = 3, kMiss = 4;
constexpr unsigned kHost = 0, kGc = 1, kMj = 2;
// valid-count width of the build (BFT_VCOUNT_W)
#ifndef SBT_COUNT_BITS
#define SBT_COUNT_BITS 20
#endif
constexpr int64_t kCountMax = (int64_t(1) << SBT_COUNT_BITS) - 1;
// testbench build: close time every 256 cycles, age classes from 8, 32 and 128 ticks
constexpr uint64_t kTick = 256;
constexpr uint64_t kAgeBound[3] = {8 * kTick, 32 * kTick, 128 * kTick};

int g_argc = 0;
char** g_argv = nullptr;
// +tbseed+N moves every test's stimulus seed; the default 0 is the committed run
uint64_t g_seed_offset = 0;
VerilatedContext* g_ctx = nullptr;
std::string g_fail;
int g_failed_tests = 0;

void fail(const std::string& why) {
  if (g_fail.empty()) g_fail = why;
}

std::string strf(const char* fmt, ...) __attribute__((format(printf, 1, 2)));
std::string strf(const char* fmt, ...) {
  char buf[512];
  va_list ap;
  va_start(ap, fmt);
  vsnprintf(buf, sizeof buf, fmt, ap);
  va_end(ap);
  return buf;
}

struct Geometry {
  unsigned dies = 8;
  unsigned planes = 4;
  unsigned blocks = 64;
  unsigned pages = 16;
};

// Victim-index buckets as the specification defines them: W is the smallest power of two,
// at least 8, with 128 W at least the nominal capacity; counts below W fall in eighths of W,
// then one class per W up to class 127
struct Buckets {
  uint64_t w = 8;
  explicit Buckets(const Geometry& g) {
    uint64_t cap = uint64_t(g.dies) * g.planes * g.pages * 4;
    while (128 * w < cap) w *= 2;
  }
  unsigned count_class(int64_t c) const {
    if (uint64_t(c) < w) return unsigned(c / int64_t(w / 8));
    uint64_t k = uint64_t(c) / w;
    return k >= 120 ? 127 : unsigned(7 + k);
  }
  // rank of a bucket, lower is chosen first
  static double cb_score(unsigned v, unsigned a) {
    static const double age_rep[4] = {8, 48, 384, 3072};
    double mid = v < 8 ? (v + 0.5) / 8.0 : v == 127 ? 120.5 : v - 7 + 0.5;
    double u = std::min(mid / 96.0, 1.0);
    return age_rep[a] * (1.0 - u) / (1.0 + u);
  }
  static bool better(bool cb, unsigned v1, unsigned a1, unsigned v2, unsigned a2) {
    if (cb) {
      double s1 = cb_score(v1, a1), s2 = cb_score(v2, a2);
      if (s1 != s2) return s1 > s2;
    }
    if (v1 != v2) return v1 < v2;
    return a1 > a2;
  }
};

// Reference model of the table, written from the unit's specification
struct Model {
  Geometry g;
  bool formatted = false;
  std::vector<int64_t> vcount = std::vector<int64_t>(kSbs, 0);
  std::vector<int64_t> pend = std::vector<int64_t>(kSbs, 0);
  std::vector<unsigned> state = std::vector<unsigned>(kSbs, kReserved);
  std::vector<bool> unclean = std::vector<bool>(kSbs, false);
  std::vector<unsigned> ecount = std::vector<unsigned>(kSbs, 0);
  std::vector<bool> sum_ok = std::vector<bool>(kSbs, false);
  std::vector<uint32_t> sum_pua = std::vector<uint32_t>(kSbs, 0);
  std::vector<uint64_t> close_at = std::vector<uint64_t>(kSbs, 0);
  std::vector<std::vector<bool>> bad = std::vector<std::vector<bool>>(kSbs, std::vector<bool>(256));
  std::set<unsigned> free;
  uint64_t erases = 0;

  void format() {
    formatted = true;
    free.clear();
    erases = 0;
    for (unsigned sb = 0; sb < kSbs; sb++) {
      vcount[sb] = 0;
      pend[sb] = 0;
      ecount[sb] = 0;
      sum_ok[sb] = false;
      sum_pua[sb] = 0;
      bool in = sb != 0 && sb < g.blocks;
      state[sb] = in ? kFree : kReserved;
      unclean[sb] = in;
      if (in) free.insert(sb);
    }
  }

  unsigned good_mask(unsigned sb, unsigned die) const {
    unsigned m = 0;
    for (unsigned p = 0; p < g.planes; p++)
      if (!bad[sb][die * 4 + p]) m |= 1u << p;
    return m;
  }

  unsigned bad_count(unsigned sb) const {
    unsigned n = 0;
    for (bool b : bad[sb]) n += b;
    return n > 255 ? 255 : n;
  }

  // count bits 19:0 at 19:0 and 21:20 at 26:25
  uint64_t debug_word(unsigned sb) const {
    return (uint64_t(vcount[sb]) & 0xFFFFF) | ((uint64_t(vcount[sb]) >> 20 & 3) << 25) |
           (uint64_t(state[sb]) << 20) |
           (uint64_t(unclean[sb]) << 24) | (uint64_t(ecount[sb]) << 32) |
           (uint64_t(bad_count(sb)) << 48);
  }

  bool indexed(unsigned sb) const { return state[sb] == kClosed && pend[sb] == 0; }

  // age class at a cycle, and whether the sweep may not have caught up with it
  unsigned age_class(unsigned sb, uint64_t now) const {
    uint64_t age = now - close_at[sb];
    unsigned a = 0;
    for (int i = 0; i < 3; i++)
      if (age >= kAgeBound[i]) a = i + 1;
    return a;
  }
  bool age_unsure(unsigned sb, uint64_t now) const {
    uint64_t age = now - close_at[sb];
    for (int i = 0; i < 3; i++)
      if (age + 3 * kTick > kAgeBound[i] && age < kAgeBound[i] + 2 * g.blocks * 8 + 4 * kTick)
        return true;
    return false;
  }

  // the victim the index must choose: -1 none; sets unsure when an age is near a bound
  int choose(bool cb, uint64_t now, bool& unsure) const {
    Buckets bk(g);
    int best = -1;
    unsigned bv = 0, ba = 0;
    unsure = false;
    for (unsigned sb = 0; sb < g.blocks; sb++) {
      if (!indexed(sb)) continue;
      if (age_unsure(sb, now)) unsure = true;
      unsigned v = bk.count_class(vcount[sb]), a = age_class(sb, now);
      if (best < 0 || Buckets::better(cb, v, a, bv, ba)) {
        best = int(sb);
        bv = v;
        ba = a;
      }
    }
    return best;
  }
};

struct Erase {
  unsigned die, block, pmask;
  uint16_t opid;
  uint64_t done_at;
  unsigned status = kNsOk;
  unsigned plane = 0;
};

struct VicRsp {
  bool none;
  unsigned sb, count;
  bool cold, sum_ok;
  uint32_t sum_pua;
  uint64_t at;
  // the model's view in the answer cycle, before the updates taken in that cycle
  int want = -1;
  bool unsure = false;
  int64_t model_count = 0;
};

class Env {
 public:
  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vbft_sbt> top;
  Model m;
  uint64_t cycle = 0;
  uint64_t since_reset = 0;
  std::mt19937_64 rng;
  bool in_reset = false;
  int reset_cycles = 0;

  // count ports: wcnt carries an op, tcnt and gcnt decrement, rcnt adds
  struct Cnt {
    unsigned sb;
    unsigned op;
    unsigned amount = 0;
  };
  std::deque<Cnt> wq, tq, gq, rq;
  std::vector<int64_t> pending_dec = std::vector<int64_t>(kSbs, 0);
  uint64_t count_updates = 0;
  // erase responder
  std::vector<Erase> ers_log;
  std::deque<Erase> ers_running;
  int ers_stall = 0;
  int est_delay = 0;
  int srec_stall = 0;
  std::function<unsigned(const Erase&, unsigned&)> erase_fault;
  bool est_held = false;
  Erase est_cur;
  // records
  std::vector<uint64_t> records;
  // pool
  bool take_on = false;
  bool take_cold = false;
  unsigned take_class = kHost;
  unsigned floor_host = 0, floor_gc = 0;
  std::vector<unsigned> got;
  // badmark port
  std::deque<std::pair<unsigned, unsigned>> markq;
  // one-cycle pulses
  bool close_now = false;
  unsigned close_sb = 0;
  bool close_sum_ok = false;
  bool close_mj = false;
  uint32_t close_sum_pua = 0;
  // releases of map/journal superblocks, valid held until ready
  std::deque<unsigned> mjrelq;
  unsigned mjrel_taken = 0;
  bool fmt_now = false;
  bool fmt_done_seen = false;
  bool dbg_now = false;
  unsigned dbg_sb = 0;
  bool dbg_done = false;
  uint64_t dbg_data = 0;
  bool badrd_now = false;
  unsigned badrd_sb = 0;
  bool badrd_out = false;
  std::vector<bool> badrd_map;
  bool badwr_now = false;
  unsigned badwr_sb = 0, badwr_index = 0;
  bool badwr_bad = false;
  bool gprio_now = false;
  unsigned gprio_sb = 0;
  unsigned events[4] = {};
  // victim requests and answers
  bool vic_on = false;
  bool vic_policy = false, vic_prio = false;
  // least gain asked of an ordinary victim, 0 for none
  uint32_t vic_gain = 0;
  bool vic_policy_cur = false;
  uint64_t vic_accepted_at = 0;
  std::vector<VicRsp> vic_rsps;
  uint64_t vic_lat_max = 0, vic_lat_min = ~0ull;
  std::vector<unsigned> vzeros;
  // GC erase
  bool gce_on = false;
  unsigned gce_sb = 0;
  // recovery loads
  struct Load {
    unsigned sb, state, ecount;
    bool unclean, sum_ok;
    uint32_t sum_pua;
  };
  std::deque<Load> ldq;
  // bad-map reads of the GC
  bool gbad_on = false;
  unsigned gbad_sb = 0;
  bool gbad_answered = false;
  bool gbad_gap = false;
  std::vector<bool> gbad_map;
  // bft_jrnl's ports: summary sets, entry reads and bad-map reads
  bool sset_on = false, sset_answered = false, sset_ok = false, sset_want_ok = false;
  unsigned sset_sb = 0, sset_ecount = 0;
  uint32_t sset_pua = 0;
  uint64_t sset_taken_at = 0, sset_lat = 0;
  bool jsnap_on = false, jsnap_gap = false, jsnap_answered = false;
  unsigned jsnap_sb = 0;
  uint64_t jsnap_word = 0;
  uint32_t jsnap_sum = 0;
  bool jbad_on = false, jbad_gap = false, jbad_answered = false;
  unsigned jbad_sb = 0;
  std::vector<bool> jbad_map;
  // REPLAY loads of bad-map rows and walk marks, and checkpoint row reads
  std::deque<std::pair<unsigned, std::vector<bool>>> bldq;
  std::deque<std::pair<unsigned, unsigned>> rmarkq;
  bool bsnap_on = false;
  unsigned bsnap_sb = 0;
  bool bsnap_answered = false;
  bool bsnap_gap = false;
  std::vector<bool> bsnap_map;
  // snapshot requester: holds valid until done, then stays low 1 to 3 cycles
  std::deque<unsigned> snap_list;
  bool snap_valid = false;
  unsigned snap_sb = 0;
  int snap_gap = 0;
  uint64_t snap_since = 0;
  uint64_t snap_max_wait = 0;
  std::vector<std::pair<unsigned, uint64_t>> snap_answers;
  std::vector<uint32_t> snap_sums;
  uint64_t dbg_since = 0;
  uint64_t dbg_max_wait = 0;
  std::vector<char> answer_order;

  Env(const Geometry& g, uint64_t seed) : rng(seed + g_seed_offset * 1000003) {
    ctx.reset(new VerilatedContext);
    ctx->commandArgs(g_argc, g_argv);
    ctx->fatalOnError(false);
    ctx->errorLimit(1000000000);
    g_ctx = ctx.get();
    top.reset(new Vbft_sbt{g_ctx});
    m.g = g;
    top->reg_geom_dies = g.dies;
    top->reg_geom_planes = g.planes;
    top->reg_geom_blocks = g.blocks;
    top->reg_geom_pages = g.pages;
    reset(6);
  }

  bool pct(int n) { return n > 0 && int(rng() % 100) < n; }

  void reset(int n) {
    in_reset = true;
    reset_cycles = 0;
    top->rst_n = 0;
    for (int i = 0; i < n; i++) step();
    top->rst_n = 1;
    in_reset = false;
    since_reset = 0;
  }

  // cycle count of the close-time prescaler, which starts with the reset
  uint64_t now() const { return since_reset; }

  void step() {
    // drive
    bool wv = !wq.empty() && !in_reset, tv = !tq.empty() && !in_reset;
    bool gv = !gq.empty() && !in_reset, rv = !rq.empty() && !in_reset;
    top->wcnt_valid = wv;
    top->wcnt_sb = wv ? wq.front().sb : 0;
    top->wcnt_op = wv ? wq.front().op : 0;
    top->tcnt_valid = tv;
    top->tcnt_sb = tv ? tq.front().sb : 0;
    top->gcnt_valid = gv;
    top->gcnt_sb = gv ? gq.front().sb : 0;
    top->rcnt_valid = rv;
    top->rcnt_sb = rv ? rq.front().sb : 0;
    top->rcnt_add = rv ? rq.front().amount : 0;
    top->take_valid = take_on && !in_reset;
    top->take_cold = take_cold;
    top->take_class = take_class;
    top->floor_host = floor_host;
    top->floor_gc = floor_gc;
    top->close_valid = close_now;
    top->close_sb = close_sb;
    top->close_sum_ok = close_sum_ok;
    top->close_mj = close_mj;
    top->close_sum_pua = close_sum_pua;
    top->badrd_valid = badrd_now;
    top->badrd_sb = badrd_sb;
    top->badmark_valid = !markq.empty() && !in_reset;
    top->badmark_sb = markq.empty() ? 0 : markq.front().first;
    top->badmark_index = markq.empty() ? 0 : markq.front().second;
    top->bad_wr_valid = badwr_now;
    top->bad_wr_sb = badwr_sb;
    top->bad_wr_index = badwr_index;
    top->bad_wr_bad = badwr_bad;
    top->ers_ready = !in_reset && !pct(ers_stall);
    if (!est_held && !ers_running.empty() && ers_running.front().done_at <= cycle && !pct(est_delay)) {
      est_held = true;
      est_cur = ers_running.front();
      ers_running.pop_front();
    }
    top->est_valid = est_held;
    top->est_opid = est_held ? est_cur.opid : 0;
    top->est_status = est_held ? est_cur.status : 0;
    top->est_die = est_held ? est_cur.die : 0;
    top->est_plane = est_held ? est_cur.plane : 0;
    top->srec_ready = !pct(srec_stall);
    top->fmt_start = fmt_now;
    top->dbg_sbt_valid = dbg_now;
    top->dbg_sbt_sb = dbg_sb;
    top->vic_req_valid = vic_on && !in_reset;
    top->vic_req_policy = vic_policy;
    top->vic_req_prio = vic_prio;
    top->vic_req_named = 0;
    top->vic_req_sb = 0;
    top->vic_req_gain = vic_gain;
    top->retired_mask = 0;
    top->vrel_valid = 0;
    top->vrel_sb = 0;
    bool mv = !mjrelq.empty() && !in_reset;
    top->mjrel_valid = mv;
    top->mjrel_sb = mv ? mjrelq.front() : unsigned(rng() % kSbs);
    top->mjrel_dead = 0;
    top->gce_valid = gce_on && !in_reset;
    top->gce_sb = gce_sb;
    top->gprio_valid = gprio_now;
    top->gprio_sb = gprio_sb;
    bool lv = !ldq.empty() && !in_reset;
    top->sld_valid = lv;
    if (lv) {
      const Load& l = ldq.front();
      top->sld_sb = l.sb;
      top->sld_state = l.state;
      top->sld_ecount = l.ecount;
      top->sld_unclean = l.unclean;
      top->sld_sum_ok = l.sum_ok;
      top->sld_sum_pua = l.sum_pua;
    }
    // the requester keeps gbad_valid low for a cycle after each answer
    top->gbad_valid = gbad_on && !in_reset && !gbad_gap;
    gbad_gap = false;
    top->gbad_sb = gbad_sb;
    top->sset_valid = sset_on && !in_reset;
    top->sset_sb = sset_sb;
    top->sset_pua = sset_pua;
    top->sset_ecount = sset_ecount;
    top->jsnap_valid = jsnap_on && !in_reset && !jsnap_gap;
    jsnap_gap = false;
    top->jsnap_sb = jsnap_sb;
    top->jbad_valid = jbad_on && !in_reset && !jbad_gap;
    jbad_gap = false;
    top->jbad_sb = jbad_sb;
    top->bld_valid = !bldq.empty() && !in_reset;
    top->bld_sb = bldq.empty() ? 0 : bldq.front().first;
    for (int w = 0; w < 8; w++) {
      uint32_t v = 0;
      for (int i = 0; i < 32 && !bldq.empty(); i++) v |= uint32_t(bldq.front().second[32 * w + i]) << i;
      top->bld_map[w] = v;
    }
    top->rmark_valid = !rmarkq.empty() && !in_reset;
    top->rmark_sb = rmarkq.empty() ? 0 : rmarkq.front().first;
    top->rmark_index = rmarkq.empty() ? 0 : rmarkq.front().second;
    top->bsnap_valid = bsnap_on && !in_reset && !bsnap_gap;
    bsnap_gap = false;
    top->bsnap_sb = bsnap_sb;
    if (dbg_now) dbg_since = cycle;
    if (!snap_valid && !in_reset && snap_gap == 0 && !snap_list.empty()) {
      snap_valid = true;
      snap_sb = snap_list.front();
      snap_list.pop_front();
      snap_since = cycle;
    }
    if (snap_gap > 0) snap_gap--;
    top->ssnap_valid = snap_valid && !in_reset;
    top->ssnap_sb = snap_valid ? snap_sb : unsigned(rng() % kSbs);
    top->retired_mask = retired;
    top->clk = 0;
    top->eval();

    // observe
    if (in_reset && (top->wcnt_ready || top->tcnt_ready || top->take_ready || top->badmark_ready ||
                     top->est_ready || top->vic_req_ready || top->gce_ready || top->sld_ready ||
                     top->rcnt_ready || top->gcnt_ready))
      fail("ready during reset");
    if (in_reset && reset_cycles > 0 &&
        (top->ers_valid || top->srec_valid || top->got_valid || top->vic_rsp_valid ||
         top->vzero_valid || top->gbad_done))
      fail("valid output during reset");
    if (in_reset) reset_cycles++;
    bool wf = wv && top->wcnt_ready, tf = tv && top->tcnt_ready;
    bool gf = gv && top->gcnt_ready, rf = rv && top->rcnt_ready;
    bool lf = lv && top->sld_ready;
    bool mjrel_f = mv && top->mjrel_ready;
    bool take_f = top->take_valid && top->take_ready;
    bool got_f = top->got_valid;
    unsigned got_sb = top->got_sb;
    bool ers_f = top->ers_valid && top->ers_ready;
    Erase e{top->ers_die, top->ers_block, top->ers_pmask, uint16_t(top->ers_opid), 0};
    bool est_f = top->est_valid && top->est_ready;
    bool rec_f = top->srec_valid && top->srec_ready;
    uint64_t rec = top->srec_data;
    bool mark_f = top->badmark_valid && top->badmark_ready;
    bool bld_f = top->bld_valid && top->bld_ready;
    bool rmark_f = top->rmark_valid && top->rmark_ready;
    bool bsnap_d = top->bsnap_done;
    std::vector<bool> bsmap;
    if (bsnap_d) {
      bsmap.assign(256, false);
      for (int i = 0; i < 256; i++) bsmap[i] = (top->bsnap_map[i / 32] >> (i % 32)) & 1;
    }
    bool fmt_done = top->fmt_done;
    bool dbg_d = top->dbg_sbt_done;
    uint64_t dbg_w = top->dbg_sbt_data;
    bool snap_d = top->ssnap_done;
    uint64_t snap_w = top->ssnap_data;
    bool vic_f = top->vic_req_valid && top->vic_req_ready;
    bool rsp = top->vic_rsp_valid;
    VicRsp r{bool(top->vic_rsp_none), top->vic_rsp_sb, top->vic_rsp_count, bool(top->vic_rsp_cold),
             bool(top->vic_rsp_sum_ok), top->vic_rsp_sum_pua, cycle};
    if (rsp && !in_reset) {
      r.want = m.choose(vic_policy_cur, now(), r.unsure);
      r.model_count = r.none ? 0 : m.vcount[r.sb];
    }
    bool vz = top->vzero_valid;
    unsigned vz_sb = top->vzero_sb;
    bool gce_f = top->gce_valid && top->gce_ready;
    bool sset_f = top->sset_valid && top->sset_ready;
    bool sset_d = top->sset_done_valid;
    bool sset_d_ok = top->sset_done_ok;
    bool jsnap_d = top->jsnap_done;
    bool jbad_d = top->jbad_done;
    std::vector<bool> jmap;
    if (jbad_d) {
      jmap.assign(256, false);
      for (int i = 0; i < 256; i++) jmap[i] = (top->jbad_map[i / 32] >> (i % 32)) & 1;
    }
    bool gbad_d = top->gbad_done;
    std::vector<bool> gmap;
    if (gbad_d) {
      gmap.assign(256, false);
      for (int i = 0; i < 256; i++) gmap[i] = (top->gbad_map[i / 32] >> (i % 32)) & 1;
    }
    if (badrd_out) {
      badrd_map.assign(256, false);
      for (int i = 0; i < 256; i++) badrd_map[i] = (top->badrd_map[i / 32] >> (i % 32)) & 1;
    }
    unsigned ev = top->sbt_events;

    top->clk = 1;
    top->eval();
    ctx->timeInc(1);
    cycle++;
    since_reset++;
    badrd_out = badrd_now && !in_reset;
    close_now = fmt_now = dbg_now = badrd_now = badwr_now = gprio_now = false;
    if (in_reset) return;

    for (int i = 0; i < 4; i++)
      if (ev >> i & 1) events[i]++;
    if (wf) {
      apply(wq.front());
      wq.pop_front();
    }
    if (tf) {
      apply({tq.front().sb, kDec});
      tq.pop_front();
    }
    if (gf) {
      apply({gq.front().sb, kDec});
      gq.pop_front();
    }
    if (rf) {
      apply({rq.front().sb, 100, rq.front().amount});
      rq.pop_front();
    }
    if (lf) {
      load(ldq.front());
      ldq.pop_front();
    }
    if (mjrel_f) {
      // a release makes the map/journal superblock an ordinary closed one, summary cleared
      unsigned sb = mjrelq.front();
      mjrelq.pop_front();
      m.state[sb] = kClosed;
      m.sum_ok[sb] = false;
      m.sum_pua[sb] = 0;
      m.close_at[sb] = now() / kTick * kTick;
      mjrel_taken++;
    }
    if (take_f) take_on = false;
    if (got_f) on_got(got_sb);
    if (ers_f) on_erase(e);
    if (est_f) est_held = false;
    if (rec_f) records.push_back(rec);
    if (mark_f) {
      auto mk = markq.front();
      markq.pop_front();
      m.bad[mk.first][mk.second] = true;
      expect_rec.push_back(bad_rec(mk.first, mk.second));
    }
    if (bld_f) {
      auto& row = bldq.front();
      for (int i = 0; i < 256; i++)
        if (row.second[i]) m.bad[row.first][i] = true;
      bldq.pop_front();
    }
    if (rmark_f) {
      m.bad[rmarkq.front().first][rmarkq.front().second] = true;
      rmarkq.pop_front();
    }
    if (bsnap_d) {
      if (!bsnap_on) fail("bsnap answer without a request");
      bsnap_on = false;
      bsnap_gap = true;
      bsnap_answered = true;
      bsnap_map = bsmap;
    }
    if (vic_f) {
      vic_on = false;
      vic_accepted_at = cycle;
      vic_policy_cur = vic_policy;
    }
    if (rsp) {
      vic_rsps.push_back(r);
      uint64_t lat = cycle - vic_accepted_at;
      vic_lat_max = std::max(vic_lat_max, lat);
      vic_lat_min = std::min(vic_lat_min, lat);
    }
    if (vz) vzeros.push_back(vz_sb);
    if (gce_f) {
      gce_on = false;
      if (m.state[gce_sb] != kVictim || m.vcount[gce_sb] != 0)
        fail(strf("GC erase of superblock %u, which is not an empty victim", gce_sb));
      m.state[gce_sb] = kErasing;
    }
    if (sset_f) {
      // applied only to a CLOSED or VICTIM row of the erase count given
      sset_on = false;
      sset_taken_at = cycle;
      unsigned st = m.state[sset_sb];
      sset_want_ok = (st == kClosed || st == kVictim) && m.ecount[sset_sb] == sset_ecount;
      if (sset_want_ok) {
        m.sum_ok[sset_sb] = true;
        m.sum_pua[sset_sb] = sset_pua;
      }
    }
    if (sset_d) {
      if (sset_answered) fail("summary set answered twice");
      sset_answered = true;
      sset_ok = sset_d_ok;
      sset_lat = cycle - sset_taken_at;
    }
    if (jsnap_d) {
      if (!jsnap_on) fail("entry read answer without a request");
      jsnap_on = false;
      jsnap_gap = true;
      jsnap_answered = true;
      jsnap_word = top->ssnap_data;
      jsnap_sum = top->ssnap_sum;
    }
    if (jbad_d) {
      if (!jbad_on) fail("jbad answer without a request");
      jbad_on = false;
      jbad_gap = true;
      jbad_answered = true;
      jbad_map = jmap;
    }
    if (gbad_d) {
      if (!gbad_on) fail("gbad answer without a request");
      gbad_on = false;
      gbad_gap = true;
      gbad_answered = true;
      gbad_map = gmap;
    }
    if (fmt_done) fmt_done_seen = true;
    if (dbg_d) {
      dbg_done = true;
      dbg_data = dbg_w;
      dbg_max_wait = std::max(dbg_max_wait, cycle - dbg_since);
      answer_order.push_back('d');
    }
    if (snap_d) {
      if (!snap_valid) {
        fail("snapshot answer without a request");
      } else {
        snap_answers.push_back({snap_sb, snap_w});
        snap_sums.push_back(top->ssnap_sum);
        snap_max_wait = std::max(snap_max_wait, cycle - snap_since);
        snap_valid = false;
        snap_gap = 1 + int(rng() % 3);
        answer_order.push_back('s');
      }
    }
  }

  std::deque<uint64_t> expect_rec;
  std::vector<unsigned> expect_vzero;
  static uint64_t bad_rec(unsigned sb, unsigned index) {
    return (uint64_t(kRtBadBlock) << 58) | (uint64_t(index) << 10) | sb;
  }
  static uint64_t erase_rec(unsigned sb, unsigned ec) {
    return (uint64_t(kRtSbErase) << 58) | (uint64_t(ec) << 10) | sb;
  }

  // op 100 is a recovery add
  void apply(const Cnt& c) {
    unsigned sb = c.sb;
    count_updates++;
    switch (c.op) {
      case kDec:
        pending_dec[sb]--;
        if (m.vcount[sb] == 0) fail(strf("test decremented superblock %u below zero", sb));
        m.vcount[sb]--;
        if (m.vcount[sb] == 0 && m.state[sb] == kVictim) expect_vzero.push_back(sb);
        break;
      case kFlip:
        m.pend[sb]++;
        break;
      case kLand:
        m.vcount[sb]++;
        m.pend[sb]--;
        break;
      case kMiss:
        m.pend[sb]--;
        break;
      case 100:
        m.vcount[sb] = std::min<int64_t>(m.vcount[sb] + c.amount, kCountMax);
        break;
      default:
        m.vcount[sb]++;
    }
  }

  void load(const Load& l) {
    m.state[l.sb] = l.state;
    m.ecount[l.sb] = l.ecount;
    m.unclean[l.sb] = l.unclean;
    m.sum_ok[l.sb] = l.sum_ok;
    m.sum_pua[l.sb] = l.sum_pua;
    m.vcount[l.sb] = 0;
    m.pend[l.sb] = 0;
    m.close_at[l.sb] = now();
    if (l.state == kFree) m.free.insert(l.sb);
    else m.free.erase(l.sb);
  }

  void close(unsigned sb, bool ok = false, uint32_t pua = 0, bool mj = false) {
    close_now = true;
    close_sb = sb;
    close_sum_ok = ok;
    close_sum_pua = pua;
    close_mj = mj;
    m.state[sb] = mj ? kMapj : kClosed;
    m.sum_ok[sb] = ok;
    m.sum_pua[sb] = pua;
    // the close time is the prescaler's count at the close, in whole ticks
    m.close_at[sb] = now() / kTick * kTick;
    step();
    // bft_alloc closes each of its eight superblocks once per fill, never in a burst
    run(2);
  }

  // erases the model expects, per superblock being erased
  std::map<unsigned, std::map<unsigned, unsigned>> erase_expect;
  std::map<unsigned, unsigned> erase_good;
  // dies in the retired mask, never erased
  uint64_t retired = 0;

  void on_erase(Erase e) {
    unsigned sb = e.block;
    bool gc = (e.opid >> 10) & 1;
    if (e.opid != ((kOicErase << 13) | (unsigned(gc) << 10) | sb))
      fail(strf("erase op id %04x for superblock %u", e.opid, sb));
    if (!erase_expect.count(sb)) {
      if (gc) {
        if (m.state[sb] != kErasing) fail(strf("GC erase of superblock %u, which is not erasing", sb));
      } else {
        // a take: the superblock must be free and unclean in the model
        if (!m.free.count(sb)) fail(strf("erase of superblock %u, which is not free", sb));
        if (!m.unclean[sb]) fail(strf("erase of clean superblock %u", sb));
      }
      auto& ex = erase_expect[sb];
      erase_good[sb] = 0;
      for (unsigned d = 0; d < m.g.dies; d++) {
        unsigned mask = m.good_mask(sb, d);
        if (mask && !((retired >> d) & 1)) ex[d] = mask;
      }
    }
    auto& ex = erase_expect[sb];
    auto it = ex.find(e.die);
    if (it == ex.end()) {
      fail(strf("unexpected erase of superblock %u die %u", sb, e.die));
    } else {
      if (it->second != e.pmask)
        fail(strf("erase of %u die %u with planes %x, expected %x", sb, e.die, e.pmask, it->second));
      ex.erase(it);
    }
    e.done_at = cycle + 20 + rng() % 40;
    unsigned plane = 0;
    e.status = erase_fault ? erase_fault(e, plane) : kNsOk;
    e.plane = plane;
    erase_good[sb] += __builtin_popcount(e.pmask);
    if (e.status == kNsEraseFail) {
      m.bad[sb][e.die * 4 + plane] = true;
      erase_good[sb]--;
      expect_rec.push_back(bad_rec(sb, e.die * 4 + plane));
    }
    ers_log.push_back(e);
    ers_running.push_back(e);
  }

  void on_got(unsigned sb) {
    got.push_back(sb);
    if (!m.free.count(sb)) fail(strf("got superblock %u, which is not free", sb));
    if (sb == 0) fail("superblock 0 handed out");
    if (m.unclean[sb]) {
      if (!erase_expect.count(sb)) fail(strf("unclean superblock %u handed out without an erase", sb));
      else if (!erase_expect[sb].empty())
        fail(strf("superblock %u handed out before every good die was erased", sb));
      m.ecount[sb]++;
      m.erases++;
      m.unclean[sb] = false;
      expect_rec.push_back(erase_rec(sb, m.ecount[sb]));
    }
    erase_expect.erase(sb);
    m.state[sb] = kOpen;
    m.free.erase(sb);
  }

  // the GC erase of sb has ended: free with one more erase, or retired
  void gc_erase_done(unsigned sb) {
    if (!erase_expect[sb].empty()) fail(strf("GC erase of %u ended before every good die", sb));
    bool retire = erase_good[sb] == 0;
    erase_expect.erase(sb);
    m.unclean[sb] = false;
    if (retire) {
      m.state[sb] = kRetired;
      return;
    }
    m.ecount[sb]++;
    m.erases++;
    m.vcount[sb] = 0;
    m.pend[sb] = 0;
    m.state[sb] = kFree;
    m.free.insert(sb);
    expect_rec.push_back(erase_rec(sb, m.ecount[sb]));
  }

  void run(int n) {
    for (int i = 0; i < n; i++) step();
  }

  bool wait(std::function<bool()> f, int limit) {
    for (int i = 0; i < limit; i++) {
      if (f()) return true;
      step();
    }
    return f();
  }

  // ask for a victim and check the answer against the model
  int exact_checks = 0, loose_checks = 0;
  VicRsp victim(bool cb, bool prio = false, int expect_prio = -1) {
    vic_on = true;
    vic_policy = cb;
    vic_prio = prio;
    size_t before = vic_rsps.size();
    if (!wait([&] { return vic_rsps.size() > before; }, 2000)) {
      fail("victim request never answered");
      return VicRsp{true, 0, 0, false, false, 0, 0};
    }
    VicRsp r = vic_rsps.back();
    // -2: a priority request against an unknown queue, checked only for being a candidate
    bool unsure = r.unsure || expect_prio == -2;
    int want = expect_prio >= 0 ? expect_prio : r.want;
    if (want < 0 && expect_prio != -2) {
      if (!r.none) fail(strf("victim %u chosen from an empty index", r.sb));
      return r;
    }
    if (r.none && expect_prio == -2 && want < 0) return r;
    if (r.none) {
      fail(strf("no victim, expected %d", want));
      return r;
    }
    if (!m.indexed(r.sb)) fail(strf("victim %u was not a closed superblock without pending flips", r.sb));
    if (unsure && expect_prio < 0) {
      loose_checks++;
    } else {
      exact_checks++;
      if (int(r.sb) != want) {
        fail(strf("%s victim %u (count %lld), expected %d (count %lld)", cb ? "cost-benefit" : "greedy",
                  r.sb, (long long)r.model_count, want, (long long)m.vcount[want]));
      }
      if (r.cold != (m.age_class(r.sb, now()) >= 2)) fail(strf("victim %u cold flag %d", r.sb, r.cold));
    }
    if (r.count != r.model_count)
      fail(strf("victim %u count %u, model %lld", r.sb, r.count, (long long)r.model_count));
    if (r.sum_ok != m.sum_ok[r.sb] || r.sum_pua != m.sum_pua[r.sb])
      fail(strf("victim %u summary %d %08x, model %d %08x", r.sb, r.sum_ok, r.sum_pua, bool(m.sum_ok[r.sb]),
                m.sum_pua[r.sb]));
    m.state[r.sb] = kVictim;
    if (m.vcount[r.sb] == 0) expect_vzero.push_back(r.sb);
    // vzero of a victim chosen at zero follows the answer
    run(2);
    return r;
  }

  void gc_erase(unsigned sb) {
    gce_on = true;
    gce_sb = sb;
    if (!wait([&] { return !gce_on; }, 200)) fail(strf("GC erase of %u not accepted", sb));
    run(3);
    if (!wait([&] { return top->gce_ready && ers_running.empty() && !est_held; }, 50000))
      fail(strf("GC erase of %u never finished", sb));
    run(4);
    gc_erase_done(sb);
  }

  uint64_t debug_read(unsigned sb) {
    dbg_now = true;
    dbg_sb = sb;
    dbg_done = false;
    if (!wait([&] { return dbg_done; }, 200)) {
      fail(strf("debug read of %u never finished", sb));
      return 0;
    }
    return dbg_data;
  }

  std::vector<bool> bad_read(unsigned sb) {
    badrd_now = true;
    badrd_sb = sb;
    step();
    step();
    return badrd_map;
  }

  void factory_bad(unsigned sb, unsigned index, bool bad) {
    badwr_now = true;
    badwr_sb = sb;
    badwr_index = index;
    badwr_bad = bad;
    m.bad[sb][index] = bad;
    step();
    step();
  }

  void format() {
    fmt_now = true;
    fmt_done_seen = false;
    if (!wait([&] { return fmt_done_seen; }, 100)) fail("format never finished");
    m.format();
  }

  void drain_counts() {
    wait([&] { return wq.empty() && tq.empty() && gq.empty() && rq.empty() && ldq.empty(); }, 100000);
    run(8);
  }

  // Compare every superblock of the geometry through the debug port
  void audit(const char* where, bool check_bad = true) {
    for (unsigned sb = 0; sb < m.g.blocks && g_fail.empty(); sb++) {
      uint64_t w = debug_read(sb);
      uint64_t want = m.debug_word(sb);
      uint64_t mask = check_bad ? 0x00FFFFFF07FFFFFFull : 0x0000FFFF07FFFFFFull;
      if ((w & mask) != (want & mask))
        fail(strf("%s: superblock %u debug word %016llx, expected %016llx", where, sb,
                  (unsigned long long)w, (unsigned long long)want));
    }
    if (top->sbt_free_count != m.free.size())
      fail(strf("%s: free count %u, model %zu", where, top->sbt_free_count, m.free.size()));
  }

  void check_records(const char* where) {
    if (records.size() != expect_rec.size()) {
      fail(strf("%s: %zu records, expected %zu", where, records.size(), expect_rec.size()));
      return;
    }
    for (size_t i = 0; i < records.size(); i++)
      if (records[i] != expect_rec[i])
        fail(strf("%s: record %zu is %016llx, expected %016llx", where, i,
                  (unsigned long long)records[i], (unsigned long long)expect_rec[i]));
  }

  // Pool counts of the model: retired superblocks of the pool range, and bad blocks of the
  // others on dies in service and planes of the geometry
  void pool_expect(uint32_t& bad, uint32_t& ret) const {
    bad = 0;
    ret = 0;
    for (unsigned sb = 1; sb < m.g.blocks; sb++) {
      if (m.state[sb] == kRetired) {
        ret++;
        continue;
      }
      for (unsigned d = 0; d < m.g.dies; d++) {
        if ((retired >> d) & 1) continue;
        for (unsigned p = 0; p < m.g.planes; p++) bad += m.bad[sb][d * 4 + p];
      }
    }
  }

  // Both counts must settle within two passes of the last change
  uint64_t check_pool(const char* where) {
    uint32_t bad, ret;
    pool_expect(bad, ret);
    uint64_t limit = 2 * (m.g.blocks + 8), waited = 0;
    while (waited <= limit && (top->pool_bad_blocks != bad || top->pool_retired != ret)) {
      step();
      waited++;
    }
    if (top->pool_bad_blocks != bad || top->pool_retired != ret)
      fail(strf("%s: pool counts %u bad %u retired, expected %u and %u", where,
                unsigned(top->pool_bad_blocks), unsigned(top->pool_retired), bad, ret));
    return waited;
  }

  void check_vzero(const char* where) {
    std::vector<unsigned> a = vzeros, b = expect_vzero;
    std::sort(a.begin(), a.end());
    std::sort(b.begin(), b.end());
    if (a != b) fail(strf("%s: %zu vzero pulses, expected %zu", where, a.size(), b.size()));
  }
};

void report(const char* name, const std::string& extra = "") {
  if (g_ctx->errorCount() > 0) fail(strf("%d assertion failures", g_ctx->errorCount()));
  if (g_fail.empty()) {
    printf("RESULT sbt/%s PASS%s%s\n", name, extra.empty() ? "" : " ", extra.c_str());
  } else {
    printf("RESULT sbt/%s FAIL %s\n", name, g_fail.c_str());
    g_failed_tests++;
  }
  fflush(stdout);
  g_fail.clear();
}

void test_before_format() {
  Geometry g;
  Env e(g, 1);
  e.run(3);
  if (e.top->take_ready) fail("take_ready before the first format");
  if (e.top->sbt_free_count != 0) fail("free superblocks before the first format");
  // an update waits, held, until the first format
  e.wq.push_back({3, false});
  e.run(20);
  if (e.wq.empty()) fail("count update accepted before the first format");
  uint64_t w = e.debug_read(5);
  if (((w >> 20) & 0xF) != kReserved) fail(strf("state %llu before format", (unsigned long long)((w >> 20) & 0xF)));
  e.fmt_now = true;
  e.fmt_done_seen = false;
  if (!e.wait([&] { return e.fmt_done_seen; }, 100)) fail("format never finished");
  e.m.format();
  e.wait([&] { return e.wq.empty(); }, 20);
  e.m.vcount[3] = 1;
  e.run(4);
  if (e.top->sbt_free_count != g.blocks - 1)
    fail(strf("free count %u after format, expected %u", e.top->sbt_free_count, g.blocks - 1));
  e.audit("after format");
  report("before_format");
}

void test_counts() {
  Geometry g;
  g.blocks = 128;
  Env e(g, 7);
  e.format();
  const unsigned hot[3] = {5, 6, 77};
  uint64_t n = 0;
  for (int i = 0; i < 60000; i++) {
    for (int port = 0; port < 2; port++) {
      auto& q = port ? e.tq : e.wq;
      if (q.size() > 2 || e.pct(10)) continue;
      unsigned sb = e.pct(70) ? hot[e.rng() % 3] : 1 + unsigned(e.rng() % (g.blocks - 1));
      bool dec = port == 1 || e.pct(40);
      // a decrement only where the model holds a count not already claimed
      if (dec && e.m.vcount[sb] - e.pending_dec[sb] <= 0) {
        if (port == 1) continue;
        dec = false;
      }
      if (dec) e.pending_dec[sb]++;
      q.push_back({sb, dec});
      n++;
    }
    if (i % 9000 == 4000) {
      e.close_now = true;
      e.close_sb = hot[i % 3];
      e.m.state[hot[i % 3]] = kClosed;
      e.m.close_at[hot[i % 3]] = e.now() / kTick * kTick;
    }
    e.step();
  }
  e.wait([&] { return e.wq.empty() && e.tq.empty(); }, 100);
  e.run(5);
  e.audit("counts");
  // the closed hot superblocks went through the index with every update
  for (int i = 0; i < 3 && g_fail.empty(); i++) e.victim(i == 1);
  uint64_t w = e.debug_read(hot[0]);
  if ((w >> 20 & 0xF) == kClosed && e.m.state[hot[0]] != kClosed) fail("close state wrong");
  report("counts", strf("(%llu updates)", (unsigned long long)n));
}

void test_pool() {
  Geometry g;
  g.blocks = 24;
  g.dies = 6;
  g.planes = 3;
  Env e(g, 3);
  // factory bad blocks, loaded before format; superblock 9 has none left in the geometry
  for (unsigned d = 0; d < g.dies; d++)
    for (unsigned p = 0; p < g.planes; p++) e.factory_bad(9, d * 4 + p, true);
  e.factory_bad(4, 2 * 4 + 1, true);
  e.factory_bad(4, 3 * 4 + 0, true);
  e.factory_bad(4, 3 * 4 + 1, true);
  e.factory_bad(4, 3 * 4 + 2, true);
  e.factory_bad(12, 5, true);
  e.factory_bad(12, 5, false);
  e.format();
  e.ers_stall = 30;
  e.est_delay = 30;
  e.srec_stall = 30;
  unsigned takes = 0;
  // take until the pool is exhausted
  while (e.top->sbt_free_count != 0 && g_fail.empty()) {
    e.take_on = true;
    e.take_cold = takes % 3 == 2;
    size_t before = e.got.size();
    if (!e.wait([&] { return e.got.size() > before; }, 20000)) {
      fail("take did not finish");
      break;
    }
    takes++;
  }
  if (std::find(e.got.begin(), e.got.end(), 9u) != e.got.end()) fail("superblock with no good block handed out");
  // superblock 9 is skipped: retired
  e.m.state[9] = kRetired;
  e.m.unclean[9] = false;
  e.m.free.erase(9);
  e.run(3);
  if (e.top->take_ready) fail("take_ready with the pool exhausted");
  if (e.got.size() != g.blocks - 2) fail(strf("%zu superblocks handed out, expected %u", e.got.size(), g.blocks - 2));
  e.run(50);
  e.audit("pool");
  e.check_pool("pool");
  e.check_records("pool");
  report("pool", strf("(%zu superblocks, %zu erases)", e.got.size(), e.ers_log.size()));
}

void test_erase_fail() {
  Geometry g;
  g.blocks = 16;
  g.dies = 8;
  g.planes = 4;
  Env e(g, 5);
  e.format();
  // every erase of superblock 1 fails on its top plane, one of superblock 2 on plane 2
  e.erase_fault = [&](const Erase& x, unsigned& plane) -> unsigned {
    if (x.block == 1) {
      plane = 31 - __builtin_clz(x.pmask);
      return kNsEraseFail;
    }
    if (x.block == 2 && x.die == 5) {
      plane = 2;
      return kNsEraseFail;
    }
    return kNsOk;
  };
  e.est_delay = 20;
  e.take_on = true;
  if (!e.wait([&] { return !e.got.empty(); }, 20000)) fail("first take did not finish");
  e.take_on = true;
  if (!e.wait([&] { return e.got.size() > 1; }, 20000)) fail("second take did not finish");
  std::vector<bool> map2 = e.bad_read(2);
  if (map2.size() != 256 || !map2[5 * 4 + 2]) fail("erase failure not in the bad map");
  std::vector<bool> map1 = e.bad_read(1);
  for (unsigned d = 0; d < g.dies; d++)
    if (map1.size() != 256 || !map1[d * 4 + 3]) fail("erase failure of superblock 1 not in its bad map");
  e.run(20);
  e.audit("erase_fail");
  e.check_pool("erase_fail");
  e.check_records("erase_fail");
  unsigned fails = e.events[0];
  if (fails != g.dies + 1) fail(strf("%u ERASE_FAIL events, expected %u", fails, g.dies + 1));
  report("erase_fail", strf("(%u erase failures)", fails));
}

void test_retire_on_fail() {
  Geometry g;
  g.blocks = 8;
  g.dies = 2;
  g.planes = 1;
  Env e(g, 9);
  e.format();
  // superblock 1 loses both of its blocks: it is retired and the take moves to superblock 2
  e.erase_fault = [&](const Erase& x, unsigned& plane) -> unsigned {
    plane = 0;
    return x.block == 1 ? kNsEraseFail : kNsOk;
  };
  e.take_on = true;
  if (!e.wait([&] { return !e.got.empty(); }, 20000)) fail("take did not finish");
  if (!e.got.empty() && e.got[0] == 1) fail("superblock without good blocks handed out");
  e.m.state[1] = kRetired;
  e.m.unclean[1] = false;
  e.m.free.erase(1);
  e.run(20);
  e.audit("retire");
  e.check_pool("retire");
  e.check_records("retire");
  report("retire_on_fail");
}

void test_badmark() {
  Geometry g;
  Env e(g, 13);
  e.format();
  e.srec_stall = 40;
  for (int i = 0; i < 40; i++) {
    unsigned sb = 1 + unsigned(e.rng() % (g.blocks - 1));
    unsigned idx = unsigned(e.rng() % (g.dies * 4));
    e.markq.push_back({sb, idx});
    // a read of the same row right after the mark is taken sees the mark
    size_t before = e.markq.size();
    e.wait([&] { return e.markq.size() < before; }, 200);
    std::vector<bool> row = e.bad_read(sb);
    if (row.size() != 256 || !row[idx]) fail(strf("mark %u/%u not visible on the next read", sb, idx));
  }
  e.run(200);
  e.audit("badmark");
  e.check_pool("badmark");
  e.check_records("badmark");
  if (e.events[3] != 40) fail(strf("%u BAD_MARK events, expected 40", e.events[3]));
  report("badmark");
}

void test_reset() {
  Geometry g;
  g.blocks = 32;
  Env e(g, 21);
  e.format();
  for (int round = 0; round < 3; round++) {
    for (int i = 0; i < 500 + int(e.rng() % 500); i++) {
      if (e.wq.size() < 2) e.wq.push_back({1 + unsigned(e.rng() % 31), false});
      if (i == 100) e.take_on = true;
      e.step();
    }
    // reset in mid-traffic: the table and the free pool are gone until the next format
    e.wq.clear();
    e.tq.clear();
    e.take_on = false;
    e.ers_running.clear();
    e.est_held = false;
    e.reset(2 + int(e.rng() % 4));
    Model fresh;
    fresh.g = g;
    e.m = fresh;
    e.erase_expect.clear();
    e.vic_rsps.clear();
    e.vzeros.clear();
    e.expect_vzero.clear();
    e.records.clear();
    e.expect_rec.clear();
    std::fill(e.pending_dec.begin(), e.pending_dec.end(), 0);
    // a factory mark in the first cycle after reset is kept
    e.factory_bad(7, 6, true);
    if (e.top->sbt_free_count != 0) fail("free superblocks after reset");
    e.format();
    std::vector<bool> row = e.bad_read(7);
    if (row.size() != 256 || !row[6]) fail("factory mark in the first cycle after reset lost");
    e.audit("after reset");
    e.check_pool("after reset");
  }
  report("reset_midtraffic");
}

// Snapshot reads share the entry-read sequence with the debug port
void test_snapshot_port() {
  Geometry g;
  g.blocks = 64;
  Env e(g, 17);
  e.format();
  const unsigned hot[3] = {5, 6, 7};
  auto is_hot = [&](unsigned sb) { return sb == 5 || sb == 6 || sb == 7; };
  const uint64_t mask = 0x00FFFFFF07FFFFFFull;
  // count traffic on three superblocks while both ports read
  for (int pass = 0; pass < 3; pass++)
    for (unsigned sb = 0; sb < g.blocks; sb++) e.snap_list.push_back(sb);
  size_t want_snaps = e.snap_list.size();
  int dbg_reads = 0;
  for (int i = 0; i < 300 && g_fail.empty(); i++) {
    if (e.wq.size() < 2) {
      unsigned sb = hot[e.rng() % 3];
      bool dec = e.m.vcount[sb] - e.pending_dec[sb] > 0 && e.pct(40);
      if (dec) e.pending_dec[sb]++;
      e.wq.push_back({sb, dec});
    }
    unsigned sb = unsigned(e.rng() % g.blocks);
    uint64_t w = e.debug_read(sb);
    dbg_reads++;
    uint64_t m = is_hot(sb) ? (mask & ~0xFFFFFull) : mask;
    if ((w & m) != (e.m.debug_word(sb) & m))
      fail(strf("debug word of %u is %016llx, expected %016llx", sb, (unsigned long long)w,
                (unsigned long long)e.m.debug_word(sb)));
  }
  e.wait([&] { return e.snap_list.empty() && !e.snap_valid; }, 100000);
  e.wait([&] { return e.wq.empty(); }, 100);
  if (e.snap_answers.size() != want_snaps)
    fail(strf("%zu snapshot answers, expected %zu", e.snap_answers.size(), want_snaps));
  for (auto& a : e.snap_answers) {
    uint64_t m = is_hot(a.first) ? (mask & ~0xFFFFFull) : mask;
    if ((a.second & m) != (e.m.debug_word(a.first) & m))
      fail(strf("snapshot word of %u is %016llx, expected %016llx", a.first,
                (unsigned long long)a.second, (unsigned long long)e.m.debug_word(a.first)));
  }

  // quiet table: both ports saturated, every answer exact and the ports alternate
  e.run(10);
  e.snap_answers.clear();
  e.answer_order.clear();
  e.snap_max_wait = e.dbg_max_wait = 0;
  for (int pass = 0; pass < 2; pass++)
    for (unsigned sb = 0; sb < g.blocks; sb++) e.snap_list.push_back(sb);
  want_snaps = e.snap_list.size();
  e.run(2);
  for (unsigned sb = 0; sb < g.blocks && g_fail.empty(); sb++) {
    uint64_t w = e.debug_read(sb);
    if ((w & mask) != (e.m.debug_word(sb) & mask))
      fail(strf("quiet debug word of %u is %016llx, expected %016llx", sb, (unsigned long long)w,
                (unsigned long long)e.m.debug_word(sb)));
  }
  e.wait([&] { return e.snap_list.empty() && !e.snap_valid; }, 100000);
  if (e.snap_answers.size() != want_snaps)
    fail(strf("%zu quiet snapshot answers, expected %zu", e.snap_answers.size(), want_snaps));
  for (auto& a : e.snap_answers)
    if ((a.second & mask) != (e.m.debug_word(a.first) & mask))
      fail(strf("quiet snapshot word of %u is %016llx, expected %016llx", a.first,
                (unsigned long long)a.second, (unsigned long long)e.m.debug_word(a.first)));
  // while both wait, a port never gets two answers in a row
  for (size_t i = 1; i + 1 < e.answer_order.size() && i < 2 * g.blocks - 2; i++)
    if (e.answer_order[i] == 'd' && e.answer_order[i - 1] == 'd')
      fail(strf("debug port answered twice in a row at answer %zu", i));
  if (e.dbg_max_wait > 30) fail(strf("debug read waited %llu cycles", (unsigned long long)e.dbg_max_wait));
  if (e.snap_max_wait > 30)
    fail(strf("snapshot read waited %llu cycles", (unsigned long long)e.snap_max_wait));
  report("snapshot_port", strf("(%d debug reads with traffic, saturated waits: debug %llu, snapshot %llu cycles)",
                               dbg_reads, (unsigned long long)e.dbg_max_wait,
                               (unsigned long long)e.snap_max_wait));
}


// Load superblocks 1..n-1 as OPEN through the recovery port and give them counts
void open_with_counts(Env& e, unsigned n, std::function<unsigned(unsigned)> count) {
  for (unsigned sb = 1; sb < n; sb++) {
    e.ldq.push_back({sb, kOpen, 0, false, false, 0});
    unsigned c = count(sb);
    if (c) e.rq.push_back({sb, 100, c});
  }
  e.drain_counts();
}

void test_victim_greedy() {
  Geometry g;
  Env e(g, 31);
  e.format();
  // counts with ties, equal counts and values inside the fine classes near empty
  const unsigned fixed[] = {0, 1, 2, 3, 3, 5, 15, 16, 17, 31, 32, 100, 100, 100, 2047, 1500};
  open_with_counts(e, 48, [&](unsigned sb) {
    if (sb <= 16) return fixed[sb - 1];
    return unsigned(e.rng() % 2048);
  });
  // close in a scrambled order, each with a summary
  std::vector<unsigned> order;
  for (unsigned sb = 1; sb < 48; sb++) order.push_back(sb);
  std::shuffle(order.begin(), order.end(), e.rng);
  for (unsigned sb : order) e.close(sb, sb % 3 != 0, 0x10000000u + sb * 77);
  e.run(20);
  unsigned chosen = 0;
  while (g_fail.empty()) {
    VicRsp r = e.victim(false);
    if (r.none) break;
    chosen++;
  }
  e.run(10);
  e.audit("victim_greedy");
  e.check_vzero("victim_greedy");
  report("victim_greedy", strf("(%u victims, %d exact, latency %llu to %llu cycles)", chosen, e.exact_checks,
                               (unsigned long long)e.vic_lat_min, (unsigned long long)e.vic_lat_max));
}

// Gain check: the best bucket's lowest count must leave the asked gain of the nominal capacity
// (2,048 here, classes of 16 above 16 and class 127 from 1,920), or the answer is none and
// nothing changes
void test_victim_gain() {
  Geometry g;
  Env e(g, 53);
  e.format();
  const unsigned counts[] = {2000, 1990, 1950};
  open_with_counts(e, 4, [&](unsigned sb) { return counts[sb - 1]; });
  for (unsigned sb = 1; sb < 4; sb++) e.close(sb, true, 0x20000000u + sb);
  e.run(20);
  auto refused = [&](bool cb, const char* what) {
    e.vic_on = true;
    e.vic_policy = cb;
    e.vic_prio = false;
    size_t before = e.vic_rsps.size();
    if (!e.wait([&] { return e.vic_rsps.size() > before; }, 2000)) fail(strf("%s: never answered", what));
    else if (!e.vic_rsps.back().none) fail(strf("%s: victim %u chosen", what, e.vic_rsps.back().sb));
  };
  unsigned refusals = 0, chosen = 0;
  // class 127 starts at 1,920: a gain of 129 refuses it, 128 does not
  e.vic_gain = 129;
  refused(false, "greedy, gain 129");
  refused(true, "cost-benefit, gain 129");
  refusals += 2;
  e.vic_gain = 128;
  VicRsp r = e.victim(false);
  if (!r.none) chosen++;
  // a superblock at 1,800 (class 119, from 1,792) passes a gain of 256 and fails 257
  e.ldq.push_back({10, kOpen, 0, false, false, 0});
  e.rq.push_back({10, 100, 1800});
  e.drain_counts();
  e.close(10, true, 0x20000010u);
  e.run(20);
  e.vic_gain = 257;
  refused(false, "greedy, gain 257");
  refusals++;
  e.vic_gain = 256;
  r = e.victim(false);
  if (!r.none) chosen++;
  if (!r.none && r.sb != 10) fail(strf("victim %u, expected 10", r.sb));
  // no gain asked: the rest are chosen
  e.vic_gain = 0;
  while (g_fail.empty()) {
    r = e.victim(false);
    if (r.none) break;
    chosen++;
  }
  e.run(10);
  e.audit("victim_gain");
  e.check_vzero("victim_gain");
  report("victim_gain", strf("(%u refusals, %u victims)", refusals, chosen));
}

void test_victim_cost_benefit() {
  Geometry g;
  Env e(g, 37);
  e.format();
  open_with_counts(e, 60, [&](unsigned) { return unsigned(e.rng() % 2048); });
  // three age groups: old (class 3), middle (class 2) and young (class 0)
  for (unsigned sb = 1; sb < 20; sb++) e.close(sb);
  e.run(int(kAgeBound[2] - kAgeBound[1] + 4000));
  for (unsigned sb = 20; sb < 40; sb++) e.close(sb);
  e.run(int(kAgeBound[1] + 3000));
  for (unsigned sb = 40; sb < 60; sb++) e.close(sb);
  e.run(50);
  unsigned chosen = 0, cold = 0;
  while (g_fail.empty()) {
    // mostly cost-benefit, with greedy choices between
    VicRsp r = e.victim(chosen % 4 != 3);
    if (r.none) break;
    chosen++;
    cold += r.cold;
  }
  e.audit("victim_cost_benefit");
  if (e.exact_checks < 50) fail(strf("only %d exact checks", e.exact_checks));
  report("victim_cost_benefit", strf("(%u victims, %u cold, %d exact)", chosen, cold, e.exact_checks));
}

// Count updates keep flowing on every port while victims are chosen
void test_victim_moving() {
  Geometry g;
  Env e(g, 41);
  e.format();
  open_with_counts(e, 64, [&](unsigned) { return 40 + unsigned(e.rng() % 200); });
  for (unsigned sb = 1; sb < 64; sb++) e.close(sb);
  unsigned chosen = 0;
  for (int round = 0; round < 40 && g_fail.empty(); round++) {
    // fill the ports with updates of closed superblocks, then ask with them in flight
    for (int i = 0; i < 6; i++) {
      unsigned sb = 1 + unsigned(e.rng() % 63);
      if (e.m.state[sb] != kClosed) continue;
      bool dec = e.m.vcount[sb] - e.pending_dec[sb] > 0 && e.pct(70);
      if (dec) e.pending_dec[sb]++;
      auto& q = dec && e.pct(50) ? (e.pct(50) ? e.tq : e.gq) : e.wq;
      q.push_back({sb, dec ? kDec : kInc});
    }
    e.run(int(e.rng() % 4));
    VicRsp r = e.victim(round % 2);
    if (!r.none) chosen++;
    e.drain_counts();
  }
  e.audit("victim_moving");
  e.check_vzero("victim_moving");
  report("victim_moving", strf("(%u victims, %llu updates, %d exact, latency %llu to %llu cycles)", chosen,
                               (unsigned long long)e.count_updates, e.exact_checks,
                               (unsigned long long)e.vic_lat_min, (unsigned long long)e.vic_lat_max));
}

// A closed superblock with flips pending is no candidate until the last one lands or misses
void test_pending_flips() {
  Geometry g;
  Env e(g, 43);
  e.format();
  open_with_counts(e, 8, [&](unsigned sb) { return sb * 10; });
  // 1 and 2 have flips in flight when they close
  for (int i = 0; i < 3; i++) e.wq.push_back({1, kFlip});
  e.wq.push_back({2, kFlip});
  e.drain_counts();
  e.close(1);
  e.close(2);
  e.run(10);
  VicRsp r = e.victim(false);
  if (!r.none) fail(strf("superblock %u chosen with flips pending", r.sb));
  e.close(5);
  e.run(10);
  r = e.victim(false);
  if (r.none || r.sb != 5) fail("superblock 5 not chosen beside superblocks with pending flips");
  // land two and miss one: superblock 1 enters the index with two more units
  e.wq.push_back({1, kLand});
  e.wq.push_back({1, kMiss});
  e.drain_counts();
  r = e.victim(false);
  if (!r.none) fail("superblock 1 chosen with one flip pending");
  e.wq.push_back({1, kLand});
  e.wq.push_back({2, kMiss});
  e.drain_counts();
  r = e.victim(false);
  if (r.none || r.sb != 1) fail("superblock 1 not chosen after its last flip");
  r = e.victim(false);
  if (r.none || r.sb != 2) fail("superblock 2 not chosen after its last flip");
  e.audit("pending_flips");
  report("pending_flips");
}

// Priority victims from gprio: in order, once each, an open one goes back to the queue
void test_priority() {
  Geometry g;
  Env e(g, 47);
  e.format();
  open_with_counts(e, 20, [&](unsigned sb) { return 100 + sb; });
  for (unsigned sb = 1; sb < 16; sb++) e.close(sb);
  auto prio = [&](unsigned sb) {
    e.gprio_now = true;
    e.gprio_sb = sb;
    e.step();
  };
  prio(12);
  prio(17);  // still open
  prio(12);  // duplicate
  prio(9);
  prio(0);  // reserved: dropped when its turn comes
  e.run(5);
  // without prio the index order holds
  VicRsp r = e.victim(false);
  if (r.sb != 1) fail(strf("plain request chose %u, expected 1", r.sb));
  r = e.victim(false, true, 12);
  r = e.victim(false, true);  // 17 is open: back in the queue, the index answers
  r = e.victim(false, true, 9);
  // superblock 0 is dropped and the index answers
  r = e.victim(false, true);
  e.close(17);
  e.run(10);
  r = e.victim(false, true, 17);
  r = e.victim(false, true);
  if (r.none || r.sb == 12 || r.sb == 9) fail("a priority victim came back twice");
  e.audit("priority");
  report("priority");
}

// A gain above the capacity (2,048 here) passes no ordinary victim, so a priority request with it
// takes only queued superblocks. The whole capacity still passes an empty superblock. prio_wait is
// high while a superblock waits in the queue.
void test_priority_only() {
  Geometry g;
  Env e(g, 59);
  e.format();
  open_with_counts(e, 8, [&](unsigned sb) { return sb == 1 ? 0u : 10u * sb; });
  for (unsigned sb = 1; sb < 7; sb++) e.close(sb, true, 0x20000000u + sb);
  e.run(20);
  if (e.top->prio_wait) fail("prio_wait high with an empty queue");
  auto refused = [&](const char* what) {
    e.vic_on = true;
    e.vic_policy = false;
    e.vic_prio = true;
    size_t before = e.vic_rsps.size();
    if (!e.wait([&] { return e.vic_rsps.size() > before; }, 2000)) fail(strf("%s: never answered", what));
    else if (!e.vic_rsps.back().none) fail(strf("%s: victim %u chosen", what, e.vic_rsps.back().sb));
  };
  e.vic_gain = 0x3FFFFF;
  refused("gain above the capacity, empty queue");
  auto prio = [&](unsigned sb) {
    e.gprio_now = true;
    e.gprio_sb = sb;
    e.step();
  };
  prio(4);
  prio(7);  // still open
  e.run(3);
  if (!e.top->prio_wait) fail("prio_wait low with two queued superblocks");
  e.victim(false, true, 4);
  if (!e.top->prio_wait) fail("prio_wait low with superblock 7 queued");
  refused("gain above the capacity, queue head open");
  e.close(7, true, 0x20000007u);
  e.run(10);
  e.victim(false, true, 7);
  e.run(3);
  if (e.top->prio_wait) fail("prio_wait high after the queue emptied");
  refused("gain above the capacity, queue emptied");
  e.vic_gain = 2049;
  refused("gain 2,049, empty superblock");
  e.vic_gain = 2048;
  e.victim(false, true, 1);
  e.run(10);
  e.audit("priority_only");
  e.check_vzero("priority_only");
  report("priority_only");
}

// GC erase of emptied victims, with failures, a retirement and the return to the pool
void test_gc_erase() {
  Geometry g;
  g.blocks = 24;
  g.dies = 6;
  g.planes = 3;
  Env e(g, 53);
  e.format();
  // take eight superblocks the ordinary way, so each has been erased once
  for (int i = 0; i < 8; i++) {
    e.take_on = true;
    size_t before = e.got.size();
    if (!e.wait([&] { return e.got.size() > before; }, 20000)) fail("take did not finish");
  }
  std::vector<unsigned> sbs = e.got;
  for (unsigned sb : sbs) e.rq.push_back({sb, 100, 3});
  e.drain_counts();
  for (unsigned sb : sbs) e.close(sb, true, sb * 4);
  e.run(10);
  // victim 0: erase failure on die 4 plane 1; victim 1: every block fails; victim 2: clean
  unsigned v[3];
  for (int i = 0; i < 3; i++) {
    VicRsp r = e.victim(false);
    v[i] = r.sb;
    // counts fall to zero on the trim and GC ports
    for (int k = 0; k < 3; k++) {
      (k == 1 ? e.gq : e.tq).push_back({r.sb, kDec});
      e.pending_dec[r.sb]++;
    }
  }
  e.drain_counts();
  e.check_vzero("vzero");
  e.erase_fault = [&](const Erase& x, unsigned& plane) -> unsigned {
    bool gc = (x.opid >> 10) & 1;
    if (gc && x.block == v[0] && x.die == 4) {
      plane = 1;
      return kNsEraseFail;
    }
    if (gc && x.block == v[1]) {
      plane = 31 - __builtin_clz(x.pmask);
      return kNsEraseFail;
    }
    return kNsOk;
  };
  e.ers_stall = 20;
  e.est_delay = 20;
  e.srec_stall = 20;
  unsigned freed0 = e.events[1];
  // victim 1 loses a plane on every die per erase; erase it until nothing is left
  e.gc_erase(v[0]);
  if (g.planes > 0) {
    e.gc_erase(v[1]);
    // one plane fewer each time: a second victim pass is not possible, so retire it directly
  }
  e.gc_erase(v[2]);
  std::vector<bool> map0 = e.bad_read(v[0]);
  if (map0.size() != 256 || !map0[4 * 4 + 1]) fail("GC erase failure not in the bad map");
  e.run(20);
  unsigned freed = e.events[1] - freed0;
  e.audit("gc_erase");
  e.check_records("gc_erase");
  // freed superblocks are clean: a take hands one out without an erase
  size_t erases = e.ers_log.size();
  e.take_on = true;
  e.take_cold = true;
  size_t before = e.got.size();
  if (!e.wait([&] { return e.got.size() > before; }, 20000)) fail("take after GC erase did not finish");
  report("gc_erase", strf("(%u freed, %zu erases, %u ERASE_DONE)", freed, erases, e.events[2]));
}

// retired dies: neither the erase of a take nor a GC erase touches them, and a superblock whose
// only good blocks lie on a retired die is retired by its erase
void test_retired_dies() {
  Geometry g;
  g.blocks = 20;
  g.dies = 6;
  g.planes = 3;
  Env e(g, 71);
  for (unsigned d = 0; d < g.dies; d++)
    for (unsigned p = 0; p < g.planes; p++)
      if (d != 2) e.factory_bad(7, d * 4 + p, true);
  e.format();
  e.retired = (1ull << 2) | (1ull << 5);
  e.ers_stall = 10;
  e.est_delay = 10;
  while (e.top->sbt_free_count != 0 && g_fail.empty()) {
    e.take_on = true;
    size_t before = e.got.size();
    if (!e.wait([&] { return e.got.size() > before; }, 20000)) fail("take did not finish");
  }
  if (std::find(e.got.begin(), e.got.end(), 7u) != e.got.end())
    fail("superblock with good blocks on a retired die only handed out");
  e.m.state[7] = kRetired;
  e.m.unclean[7] = false;
  e.m.free.erase(7);
  std::vector<unsigned> sbs = e.got;
  for (unsigned sb : sbs) e.rq.push_back({sb, 50, 2});
  e.drain_counts();
  for (unsigned sb : sbs) e.close(sb, true, sb * 4);
  e.run(10);
  unsigned v[2];
  for (int i = 0; i < 2; i++) {
    VicRsp r = e.victim(false);
    v[i] = r.sb;
    for (int k = 0; k < 2; k++) {
      (k == 1 ? e.gq : e.tq).push_back({r.sb, kDec});
      e.pending_dec[r.sb]++;
    }
  }
  e.drain_counts();
  e.check_vzero("retired vzero");
  e.gc_erase(v[0]);
  e.gc_erase(v[1]);
  e.run(20);
  unsigned on_retired = 0;
  for (const auto& x : e.ers_log)
    if ((e.retired >> x.die) & 1) on_retired++;
  if (on_retired) fail(strf("%u erases on a retired die", on_retired));
  e.audit("retired_dies");
  e.check_pool("retired_dies");
  e.check_records("retired_dies");
  report("retired_dies", strf("(%zu erases, none on dies 2 and 5)", e.ers_log.size()));
}

// a superblock loses every block in a GC erase and is retired
void test_gc_retire() {
  Geometry g;
  g.blocks = 8;
  g.dies = 2;
  g.planes = 1;
  Env e(g, 59);
  e.format();
  open_with_counts(e, 4, [&](unsigned) { return 0; });
  e.close(2);
  e.run(10);
  VicRsp r = e.victim(true);
  if (r.none || r.sb != 2) fail("empty superblock 2 not chosen");
  e.check_vzero("gc_retire");
  e.erase_fault = [&](const Erase&, unsigned& plane) -> unsigned {
    plane = 0;
    return kNsEraseFail;
  };
  unsigned freed0 = e.events[1];
  e.gc_erase(2);
  if (e.events[1] != freed0) fail("retired superblock returned to the pool");
  e.run(10);
  e.audit("gc_retire");
  e.check_records("gc_retire");
  report("gc_retire");
}

// A take of a clean superblock finishes while a GC erase waits on its statuses
void test_take_beside_gc_erase() {
  Geometry g;
  g.blocks = 16;
  Env e(g, 61);
  e.format();
  e.take_on = true;
  e.wait([&] { return !e.got.empty(); }, 20000);
  unsigned sb = e.got[0];
  e.close(sb);
  e.run(10);
  e.victim(false);
  e.check_vzero("vzero");
  // a clean superblock in the pool: load one back as FREE and clean
  e.ldq.push_back({5, kFree, 3, false, false, 0});
  e.m.free.erase(5);
  e.drain_counts();
  e.gce_on = true;
  e.gce_sb = sb;
  e.wait([&] { return !e.gce_on; }, 200);
  e.run(5);
  // slow statuses: the GC erase is still running when the take ends
  e.est_delay = 95;
  e.take_cold = true;
  e.take_on = true;
  uint64_t start = e.cycle;
  size_t before = e.got.size();
  e.wait([&] { return e.got.size() > before; }, 20000);
  uint64_t take_cycles = e.cycle - start;
  bool gce_busy = !e.top->gce_ready;
  if (!gce_busy) fail("GC erase ended before the take; no overlap tested");
  e.est_delay = 0;
  e.wait([&] { return e.top->gce_ready && e.ers_running.empty() && !e.est_held; }, 50000);
  e.run(5);
  e.gc_erase_done(sb);
  e.audit("take_beside_gc_erase");
  e.check_records("take_beside_gc_erase");
  report("take_beside_gc_erase", strf("(take of superblock %u in %llu cycles during the GC erase)", e.got.back(),
                                      (unsigned long long)take_cycles));
}

// Pool floors by take class
void test_floors() {
  Geometry g;
  g.blocks = 12;
  Env e(g, 67);
  e.format();
  unsigned free0 = e.top->sbt_free_count;
  e.floor_host = free0 - 2;
  e.floor_gc = free0 - 4;
  // take_ready is looked at before valid rises, so no request is ever withdrawn
  auto try_take = [&](unsigned cls) {
    e.take_class = cls;
    e.run(2);
    if (!e.top->take_ready) return false;
    e.take_on = true;
    size_t before = e.got.size();
    return e.wait([&] { return e.got.size() > before; }, 3000);
  };
  int host = 0, gc = 0, mj = 0;
  while (try_take(kHost)) host++;
  while (try_take(kGc)) gc++;
  while (try_take(kMj)) mj++;
  if (host != 2 || gc != 2 || mj != int(free0) - 4)
    fail(strf("takes host %d gc %d map/journal %d, expected 2, 2 and %u", host, gc, mj, free0 - 4));
  if (e.top->sbt_free_count != 0) fail("map/journal takes left the pool non-empty");
  e.audit("floors");
  report("floors", strf("(host %d, GC %d, map/journal %d)", host, gc, mj));
}

// Recovery loads and count additions
void test_sld_rcnt() {
  Geometry g;
  g.blocks = 40;
  Env e(g, 71);
  e.format();
  const unsigned states[] = {kFree, kOpen, kClosed, kRetired, kReserved};
  for (unsigned sb = 1; sb < 40; sb++) {
    unsigned st = states[e.rng() % 5];
    e.ldq.push_back({sb, st, unsigned(e.rng() % 50), st == kFree, e.pct(50), uint32_t(e.rng())});
  }
  // a second load of some rows, one of them free twice
  e.ldq.push_back({3, kFree, 7, true, false, 0});
  e.ldq.push_back({3, kFree, 9, true, false, 0});
  e.ldq.push_back({4, kOpen, 1, false, false, 0});
  e.drain_counts();
  for (int i = 0; i < 200; i++) {
    unsigned sb = 1 + unsigned(e.rng() % 39);
    e.rq.push_back({sb, 100, unsigned(e.rng() % 5000)});
  }
  e.rq.push_back({6, 100, unsigned(kCountMax)});
  e.rq.push_back({6, 100, unsigned(kCountMax)});
  e.drain_counts();
  e.audit("sld_rcnt");
  // the snapshot port gives each loaded summary address, UNMAPPED without one
  e.snap_answers.clear();
  e.snap_sums.clear();
  for (unsigned sb = 0; sb < 40; sb++) e.snap_list.push_back(sb);
  e.wait([&] { return e.snap_list.empty() && !e.snap_valid; }, 20000);
  if (e.snap_sums.size() != 40) fail(strf("%zu snapshot answers, expected 40", e.snap_sums.size()));
  for (size_t i = 0; i < e.snap_sums.size() && i < e.snap_answers.size(); i++) {
    unsigned sb = e.snap_answers[i].first;
    uint32_t want = e.m.sum_ok[sb] ? e.m.sum_pua[sb] : 0xFFFFFFFFu;
    if (e.snap_sums[i] != want)
      fail(strf("summary address of %u is %08x, expected %08x", sb, e.snap_sums[i], want));
  }
  // the loaded closed superblocks are candidates, with their summaries
  unsigned chosen = 0;
  while (g_fail.empty()) {
    VicRsp r = e.victim(false);
    if (r.none) break;
    chosen++;
  }
  e.audit("sld_rcnt victims");
  e.check_pool("sld_rcnt");
  report("sld_rcnt", strf("(%u closed superblocks loaded and chosen)", chosen));
}

// Free-pool order by erase count: superblocks loaded free with spread erase counts; once a sweep
// pass has refiled them, host takes come from the lowest class against the mean (below it, at it,
// one above, further above) and cold takes from the highest
void test_wear_order() {
  Geometry g;
  g.blocks = 24;
  Env e(g, 79);
  e.format();
  uint64_t sum = 0;
  for (unsigned sb = 1; sb < g.blocks; sb++) {
    unsigned ec = unsigned(e.rng() % 13);
    sum += ec;
    e.ldq.push_back({sb, kFree, ec, false, false, 0});
  }
  e.drain_counts();
  unsigned mean = unsigned(sum / (g.blocks - 1));
  auto wear_class = [&](unsigned ec) { return ec < mean ? 0u : ec == mean ? 1u : ec == mean + 1 ? 2u : 3u; };
  // two whole sweep passes, so every loaded superblock has been refiled against the final mean
  e.run(int(2 * 8 * g.blocks + 64));
  unsigned host = 0, cold = 0;
  while (!e.m.free.empty() && g_fail.empty()) {
    bool want_cold = (host + cold) % 3 == 2;
    unsigned lo = 3, hi = 0;
    for (unsigned sb : e.m.free) {
      lo = std::min(lo, wear_class(e.m.ecount[sb]));
      hi = std::max(hi, wear_class(e.m.ecount[sb]));
    }
    e.take_class = want_cold ? kGc : kHost;
    e.take_cold = want_cold;
    e.take_on = true;
    size_t before = e.got.size();
    if (!e.wait([&] { return e.got.size() > before; }, 3000)) {
      fail("take never answered");
      break;
    }
    unsigned sb = e.got.back(), c = wear_class(e.m.ecount[sb]);
    if (c != (want_cold ? hi : lo))
      fail(strf("%s take got superblock %u with %u erases (class %u), classes %u to %u free, mean %u",
                want_cold ? "cold" : "host", sb, e.m.ecount[sb], c, lo, hi, mean));
    (want_cold ? cold : host)++;
  }
  e.take_cold = false;
  e.audit("wear_order");
  report("wear_order", strf("(%u host and %u cold takes, mean %u)", host, cold, mean));
}

// bft_gc's bad-map read port
void test_gbad() {
  Geometry g;
  Env e(g, 73);
  // first cycle after reset: a factory mark and a read
  e.badwr_now = true;
  e.badwr_sb = 9;
  e.badwr_index = 13;
  e.badwr_bad = true;
  e.m.bad[9][13] = true;
  e.gbad_on = true;
  e.gbad_sb = 9;
  e.gbad_answered = false;
  e.wait([&] { return e.gbad_answered; }, 100);
  if (!e.gbad_answered) fail("gbad read never answered");
  e.format();
  for (int i = 0; i < 30 && g_fail.empty(); i++) {
    unsigned sb = 1 + unsigned(e.rng() % 63), idx = unsigned(e.rng() % 32);
    e.markq.push_back({sb, idx});
    e.gbad_on = true;
    e.gbad_sb = sb;
    e.gbad_answered = false;
    e.badrd_now = e.pct(50);
    e.badrd_sb = unsigned(e.rng() % 64);
    if (!e.wait([&] { return e.gbad_answered && e.markq.empty(); }, 200)) fail("gbad read never answered");
    // the request stays low at least a cycle after each answer
    e.run(1 + int(e.rng() % 3));
    // the mark may land after the answer; read again once it is in
    e.gbad_on = true;
    e.gbad_answered = false;
    e.wait([&] { return e.gbad_answered; }, 200);
    for (int b = 0; b < 256; b++)
      if (e.gbad_map.size() != 256 || e.gbad_map[b] != e.m.bad[sb][b])
        fail(strf("gbad map of %u wrong at bit %d", sb, b));
  }
  report("gbad");
}

// Summary sets of bft_jrnl against rows of several states and of the right and the wrong erase
// count, each followed by an entry read and a bad-map read on bft_jrnl's own ports
void test_summary_set() {
  Geometry g;
  g.blocks = 40;
  Env e(g, 77);
  e.format();
  const unsigned states[] = {kFree, kOpen, kClosed, kClosed, kRetired};
  for (unsigned sb = 1; sb < 40; sb++) {
    unsigned st = states[e.rng() % 5];
    e.ldq.push_back({sb, st, unsigned(e.rng() % 50), st == kFree, e.pct(50), uint32_t(e.rng())});
  }
  e.drain_counts();
  const uint64_t mask = 0x00FFFFFF07FFFFFFull;
  unsigned applied = 0, refused = 0;
  uint64_t lat_max = 0;
  for (int i = 0; i < 120 && g_fail.empty(); i++) {
    unsigned sb = 1 + unsigned(e.rng() % 39);
    e.sset_on = true;
    e.sset_sb = sb;
    e.sset_pua = uint32_t(e.rng());
    e.sset_ecount = e.m.ecount[sb] + (e.pct(30) ? 1 : 0);
    e.sset_answered = false;
    if (!e.wait([&] { return e.sset_answered; }, 200)) fail("summary set never answered");
    if (e.sset_ok != e.sset_want_ok)
      fail(strf("summary set of %u (state %u) answered %d, expected %d", sb, e.m.state[sb], e.sset_ok,
                e.sset_want_ok));
    (e.sset_ok ? applied : refused)++;
    lat_max = std::max(lat_max, e.sset_lat);
    e.jsnap_on = true;
    e.jsnap_sb = sb;
    e.jsnap_answered = false;
    if (!e.wait([&] { return e.jsnap_answered; }, 200)) fail("entry read never answered");
    uint32_t want = e.m.sum_ok[sb] ? e.m.sum_pua[sb] : 0xFFFFFFFFu;
    if (e.jsnap_sum != want) fail(strf("summary address of %u is %08x, expected %08x", sb, e.jsnap_sum, want));
    if ((e.jsnap_word & mask) != (e.m.debug_word(sb) & mask))
      fail(strf("entry word of %u is %016llx, expected %016llx", sb, (unsigned long long)e.jsnap_word,
                (unsigned long long)e.m.debug_word(sb)));
    e.jbad_on = true;
    e.jbad_sb = sb;
    e.jbad_answered = false;
    if (!e.wait([&] { return e.jbad_answered; }, 200)) fail("jbad read never answered");
    for (int b = 0; b < 256; b++)
      if (e.jbad_map.size() != 256 || e.jbad_map[b] != e.m.bad[sb][b]) {
        fail(strf("jbad map of %u wrong at bit %d", sb, b));
        break;
      }
  }
  if (!applied || !refused) fail(strf("summary sets applied %u, refused %u: both must occur", applied, refused));
  e.audit("summary_set");
  report("summary_set", strf("(%u applied, %u refused, answer %llu cycles after the handshake)", applied, refused,
                             (unsigned long long)lat_max));
}

// Reset with a selection and a GC erase in flight, then requests from the first cycle after
// REPLAY's bad-map loads: factory marks first, then whole rows ORed in and single marks with no
// record, beside badrd reads; every row read back on bsnap and counted in the debug word and the pool
void test_bad_load() {
  Geometry g;
  g.blocks = 48;
  g.dies = 6;
  g.planes = 3;
  Env e(g, 89);
  for (int i = 0; i < 40; i++) e.factory_bad(1 + unsigned(e.rng() % 47), unsigned(e.rng() % 24), true);
  e.format();
  size_t records = e.records.size();
  uint64_t marks0 = e.events[3];
  for (int i = 0; i < 30; i++) {
    std::vector<bool> row(256, false);
    for (int k = 0; k < 1 + int(e.rng() % 4); k++) row[e.rng() % 256] = true;
    e.bldq.push_back({1 + unsigned(e.rng() % 47), row});
  }
  for (int i = 0; i < 30; i++) e.rmarkq.push_back({1 + unsigned(e.rng() % 47), unsigned(e.rng() % 256)});
  for (int i = 0; i < 200 && !(e.bldq.empty() && e.rmarkq.empty()); i++) {
    e.badrd_now = e.pct(40);
    e.badrd_sb = unsigned(e.rng() % 48);
    e.step();
  }
  if (!e.wait([&] { return e.bldq.empty() && e.rmarkq.empty(); }, 2000)) fail("bld or rmark never taken");
  e.run(4);
  if (e.records.size() != records) fail("a REPLAY load wrote a record");
  if (e.events[3] != marks0) fail("a REPLAY load counted a BAD_MARK event");
  for (unsigned sb = 0; sb < g.blocks && g_fail.empty(); sb++) {
    e.bsnap_on = true;
    e.bsnap_sb = sb;
    e.bsnap_answered = false;
    if (!e.wait([&] { return e.bsnap_answered; }, 200)) fail(strf("bsnap read of %u never answered", sb));
    for (int b = 0; b < 256; b++)
      if (e.bsnap_map.size() != 256 || e.bsnap_map[b] != e.m.bad[sb][b])
        fail(strf("bsnap map of %u wrong at bit %d", sb, b));
    e.run(1 + int(e.rng() % 3));
    uint64_t w = e.debug_read(sb);
    if (((w >> 48) & 0xFF) != e.m.bad_count(sb))
      fail(strf("debug bad-block count of %u is %u, expected %u", sb, unsigned((w >> 48) & 0xFF),
                e.m.bad_count(sb)));
  }
  e.check_pool("bad_load");
  report("bad_load");
}

void test_reset_victims() {
  Geometry g;
  g.blocks = 32;
  Env e(g, 79);
  for (int round = 0; round < 3 && g_fail.empty(); round++) {
    e.format();
    open_with_counts(e, 20, [&](unsigned) { return unsigned(e.rng() % 100); });
    for (unsigned sb = 1; sb < 20; sb++) e.close(sb);
    VicRsp r = e.victim(false);
    while (e.m.vcount[r.sb] > e.pending_dec[r.sb]) {
      e.tq.push_back({r.sb, kDec});
      e.pending_dec[r.sb]++;
    }
    e.drain_counts();
    e.gce_on = true;
    e.gce_sb = r.sb;
    e.wait([&] { return !e.gce_on; }, 200);
    // more selections and count traffic, cut at a random cycle
    e.vic_on = true;
    e.vic_policy = true;
    for (int i = 0; i < 5; i++) e.wq.push_back({1 + unsigned(e.rng() % 19), kInc});
    e.run(int(e.rng() % 40));
    e.wq.clear();
    e.vic_on = false;
    e.gce_on = false;
    e.ers_running.clear();
    e.est_held = false;
    e.reset(2 + int(e.rng() % 4));
    Model fresh;
    fresh.g = g;
    e.m = fresh;
    e.erase_expect.clear();
    e.records.clear();
    e.expect_rec.clear();
    e.vzeros.clear();
    e.expect_vzero.clear();
    std::fill(e.pending_dec.begin(), e.pending_dec.end(), 0);
    // a victim request from the first cycle after reset waits for the format and finds none
    e.vic_on = true;
    e.vic_policy = false;
    e.run(10);
    if (!e.vic_on) fail("victim request taken before the format");
    size_t before = e.vic_rsps.size();
    e.fmt_now = true;
    e.fmt_done_seen = false;
    e.wait([&] { return e.fmt_done_seen; }, 100);
    e.m.format();
    e.wait([&] { return e.vic_rsps.size() > before; }, 200);
    if (e.vic_rsps.size() == before || !e.vic_rsps.back().none) fail("first request after reset not answered none");
    e.audit("after reset");
    e.check_records("after reset");
    e.check_vzero("after reset");
    e.m.formatted = false;
    e.reset(3);
    e.m = fresh;
    e.vic_rsps.clear();
  }
  report("reset_victims");
}


// Bursts of decrements that walk closed superblocks down through the fine classes
void test_index_burst() {
  Geometry g;
  Env e(g, 83);
  e.format();
  open_with_counts(e, 12, [&](unsigned sb) { return 150 + sb; });
  for (unsigned sb = 1; sb < 12; sb++) e.close(sb);
  e.run(10);
  // one superblock at a time on tcnt, then two interleaved on wcnt and gcnt
  uint64_t start = e.cycle;
  unsigned n = 0;
  for (int i = 0; i < 140; i++, n++) {
    e.tq.push_back({3, kDec});
    e.pending_dec[3]++;
  }
  for (int i = 0; i < 120; i++, n += 2) {
    e.wq.push_back({5, kDec});
    e.gq.push_back({7, kDec});
    e.pending_dec[5]++;
    e.pending_dec[7]++;
  }
  e.drain_counts();
  uint64_t cycles = e.cycle - start - 8;
  unsigned chosen = 0;
  while (g_fail.empty()) {
    VicRsp r = e.victim(chosen % 2);
    if (r.none) break;
    chosen++;
  }
  e.audit("index_burst");
  report("index_burst", strf("(%u updates in %llu cycles, %u victims, %d exact)", n,
                             (unsigned long long)cycles, chosen, e.exact_checks));
}


// Every port at once: takes, flips, closes, counts, victims, GC erases and priority pulses
void test_mixed() {
  Geometry g;
  g.blocks = 48;
  g.dies = 4;
  Env e(g, 89);
  e.format();
  e.ers_stall = 10;
  e.est_delay = 10;
  e.srec_stall = 10;
  e.erase_fault = [&](const Erase& x, unsigned& plane) -> unsigned {
    plane = 31 - __builtin_clz(x.pmask);
    return (x.opid >> 10 & 1) && (x.block + x.die) % 7 == 0 ? kNsEraseFail : kNsOk;
  };
  std::vector<int64_t> pend_queued(kSbs, 0);
  unsigned victims = 0, erased = 0, takes = 0;
  for (int round = 0; round < 400 && g_fail.empty(); round++) {
    // a take now and then while the pool has superblocks
    if (!e.take_on && e.pct(30) && e.m.free.size() > 4) {
      e.take_on = true;
      e.take_cold = e.pct(30);
      takes++;
    }
    std::vector<unsigned> open, closed, victim;
    for (unsigned sb = 1; sb < g.blocks; sb++) {
      if (e.m.state[sb] == kOpen) open.push_back(sb);
      if (e.m.state[sb] == kClosed) closed.push_back(sb);
      if (e.m.state[sb] == kVictim) victim.push_back(sb);
    }
    // writes into open superblocks: flips sent, then landed or missed
    for (int i = 0; i < 4 && !open.empty(); i++) {
      unsigned sb = open[e.rng() % open.size()];
      if (pend_queued[sb] > 0 && e.pct(60)) {
        e.wq.push_back({sb, e.pct(80) ? kLand : kMiss});
        pend_queued[sb]--;
      } else {
        e.wq.push_back({sb, kFlip});
        pend_queued[sb]++;
      }
    }
    // overwrites and trims of older data
    for (int i = 0; i < 3; i++) {
      std::vector<unsigned>& from = e.pct(50) ? closed : victim;
      if (from.empty()) continue;
      unsigned sb = from[e.rng() % from.size()];
      if (e.m.vcount[sb] - e.pending_dec[sb] <= 0) continue;
      e.pending_dec[sb]++;
      (e.pct(50) ? e.tq : e.pct(50) ? e.gq : e.wq).push_back({sb, kDec});
    }
    // an open superblock closes, its last flips still landing afterwards
    if (!open.empty() && e.pct(15)) {
      unsigned sb = open[e.rng() % open.size()];
      // every flip of the superblock reaches the table before its close
      e.wait([&] { return e.wq.empty(); }, 1000);
      e.close(sb, e.pct(80), uint32_t(e.rng()));
      while (pend_queued[sb] > 0) {
        e.wq.push_back({sb, kLand});
        pend_queued[sb]--;
      }
    }
    if (e.pct(5) && !closed.empty()) {
      e.gprio_now = true;
      e.gprio_sb = closed[e.rng() % closed.size()];
    }
    e.run(1 + int(e.rng() % 6));
    if (e.pct(20)) {
      bool prio = e.pct(20);
      VicRsp r = e.victim(e.pct(50), prio, prio ? -2 : -1);
      if (!r.none) victims++;
    }
    // an emptied victim with nothing queued for it is erased
    for (unsigned sb : victim) {
      if (e.m.vcount[sb] != 0 || e.pending_dec[sb] != 0 || !e.pct(50)) continue;
      e.gc_erase(sb);
      erased++;
      break;
    }
  }
  // a take request is never withdrawn: wait for it and its superblock
  e.wait([&] { return !e.take_on; }, 50000);
  e.drain_counts();
  e.wait([&] { return !e.top->got_valid && e.top->take_ready; }, 50000);
  e.run(50);
  e.audit("mixed");
  std::sort(e.records.begin(), e.records.end());
  std::sort(e.expect_rec.begin(), e.expect_rec.end());
  e.check_records("mixed");
  e.check_vzero("mixed");
  report("mixed", strf("(%u takes, %u victims, %u GC erases, %llu updates, %d exact)", takes, victims, erased,
                       (unsigned long long)e.count_updates, e.exact_checks));
}

}  // namespace

// Map/journal superblocks close as MAPJ, stay out of the victim index, and a release
// turns them into closed superblocks with no count that GC takes and erases
void test_mj_release() {
  Geometry g;
  g.blocks = 24;
  Env e(g, 71);
  e.format();
  std::vector<unsigned> sbs;
  for (int i = 0; i < 6; i++) {
    e.take_on = true;
    e.take_class = kMj;
    size_t before = e.got.size();
    if (!e.wait([&] { return e.got.size() > before; }, 20000)) fail("take did not finish");
  }
  sbs = e.got;
  // two data superblocks with counts, closed normally
  std::vector<unsigned> data;
  for (int i = 0; i < 2; i++) {
    e.take_on = true;
    e.take_class = kHost;
    size_t before = e.got.size();
    if (!e.wait([&] { return e.got.size() > before; }, 20000)) fail("take did not finish");
    data.push_back(e.got.back());
  }
  for (unsigned sb : data) e.rq.push_back({sb, 100, 40});
  e.drain_counts();
  for (unsigned sb : sbs) e.close(sb, true, 0x100 + sb, true);
  for (unsigned sb : data) e.close(sb, true, 0x200 + sb);
  e.run(20);
  e.audit("mj_release closed");
  // only the data superblocks are victims while the map/journal ones are MAPJ
  for (int i = 0; i < 2 && g_fail.empty(); i++) {
    VicRsp r = e.victim(false);
    if (r.none || std::find(data.begin(), data.end(), r.sb) == data.end())
      fail(strf("victim %u with MAPJ superblocks only", r.sb));
  }
  VicRsp none = e.victim(false);
  if (!none.none) fail(strf("victim %u chosen from MAPJ superblocks", none.sb));
  // release four of them, two back to back, beside count traffic on the data superblocks
  for (int k = 0; k < 4; k++) e.mjrelq.push_back(sbs[k]);
  for (int k = 0; k < 20; k++) e.wq.push_back({data[k & 1], kDec});
  for (unsigned sb : data) e.pending_dec[sb] += 10;
  if (!e.wait([&] { return e.mjrelq.empty(); }, 2000)) fail("release not taken");
  e.drain_counts();
  e.audit("mj_release released");
  // the released ones are chosen with a count of zero, the others stay MAPJ
  std::set<unsigned> chosen;
  for (int k = 0; k < 4 && g_fail.empty(); k++) {
    VicRsp r = e.victim(false);
    if (r.none || r.count != 0) fail(strf("released superblock not chosen at zero (%u)", r.sb));
    chosen.insert(r.sb);
  }
  for (int k = 0; k < 4; k++)
    if (!chosen.count(sbs[k])) fail(strf("released superblock %u not chosen", sbs[k]));
  VicRsp left = e.victim(false);
  if (!left.none) fail(strf("victim %u after every released superblock", left.sb));
  e.run(10);
  e.check_vzero("mj_release");
  unsigned freed0 = e.events[1];
  for (int k = 0; k < 4; k++) e.gc_erase(sbs[k]);
  e.run(20);
  e.audit("mj_release erased");
  e.check_records("mj_release");
  report("mj_release", strf("(%u released, %u freed)", e.mjrel_taken, e.events[1] - freed0));
}


// Pool counts for the capacity rule: factory marks set and cleared, marks outside the
// geometry, grown marks, a retired die, superblocks loaded RETIRED, and a format
void test_pool_counts() {
  Geometry g;
  g.blocks = 40;
  g.dies = 6;
  g.planes = 3;
  Env e(g, 83);
  for (int i = 0; i < 120; i++) {
    unsigned sb = unsigned(e.rng() % 48);
    unsigned idx = unsigned(e.rng() % 32);
    e.factory_bad(sb, idx, !e.pct(20));
  }
  // plane 3, dies past the geometry and superblock 0 never count
  e.factory_bad(5, 2 * 4 + 3, true);
  e.factory_bad(5, 7 * 4 + 1, true);
  e.factory_bad(0, 4, true);
  e.format();
  uint64_t worst = e.check_pool("factory");
  for (int i = 0; i < 30; i++) {
    unsigned sb = 1 + unsigned(e.rng() % (g.blocks - 1));
    e.markq.push_back({sb, unsigned(e.rng() % (g.dies * 4))});
  }
  e.wait([&] { return e.markq.empty(); }, 2000);
  e.run(4);
  worst = std::max(worst, e.check_pool("grown"));
  e.retired = 1ull << 4;
  e.run(1);
  worst = std::max(worst, e.check_pool("die retired"));
  for (unsigned sb : {3u, 11u, 12u, 39u}) e.ldq.push_back({sb, kRetired, 5, false, false, 0});
  e.drain_counts();
  worst = std::max(worst, e.check_pool("loaded retired"));
  e.ldq.push_back({11, kClosed, 5, false, false, 0});
  e.drain_counts();
  worst = std::max(worst, e.check_pool("loaded back"));
  e.format();
  worst = std::max(worst, e.check_pool("format"));
  e.run(50);
  report("pool_counts", strf("(settled within %llu cycles)", (unsigned long long)worst));
}

int main(int argc, char** argv) {
  g_argc = argc;
  g_argv = argv;
  for (int i = 1; i < argc; i++)
    if (!strncmp(argv[i], "+tbseed+", 8)) g_seed_offset = strtoull(argv[i] + 8, nullptr, 10);
  std::string only = argc > 1 && argv[argc - 1][0] != '+' ? argv[argc - 1] : "";
  auto want = [&](const char* n) { return only.empty() || only == n; };
  if (want("before_format")) test_before_format();
  if (want("counts")) test_counts();
  if (want("pool")) test_pool();
  if (want("erase_fail")) test_erase_fail();
  if (want("retire_on_fail")) test_retire_on_fail();
  if (want("badmark")) test_badmark();
  if (want("reset_midtraffic")) test_reset();
  if (want("snapshot_port")) test_snapshot_port();
  if (want("victim_greedy")) test_victim_greedy();
  if (want("victim_cost_benefit")) test_victim_cost_benefit();
  if (want("victim_gain")) test_victim_gain();
  if (want("victim_moving")) test_victim_moving();
  if (want("pending_flips")) test_pending_flips();
  if (want("priority")) test_priority();
  if (want("priority_only")) test_priority_only();
  if (want("gc_erase")) test_gc_erase();
  if (want("gc_retire")) test_gc_retire();
  if (want("retired_dies")) test_retired_dies();
  if (want("take_beside_gc_erase")) test_take_beside_gc_erase();
  if (want("floors")) test_floors();
  if (want("sld_rcnt")) test_sld_rcnt();
  if (want("wear_order")) test_wear_order();
  if (want("gbad")) test_gbad();
  if (want("summary_set")) test_summary_set();
  if (want("bad_load")) test_bad_load();
  if (want("reset_victims")) test_reset_victims();
  if (want("index_burst")) test_index_burst();
  if (want("mixed")) test_mixed();
  if (want("mj_release")) test_mj_release();
  if (want("pool_counts")) test_pool_counts();
  return g_failed_tests ? 1 : 0;
}
