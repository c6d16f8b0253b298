// Unit testbench of bft_sbt: count updates, free pool, erases, bad maps and records against a model
#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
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
constexpr unsigned kFree = 0, kOpen = 2, kClosed = 3, kReserved = 4, kRetired = 5;
constexpr unsigned kRtSbErase = 4, kRtBadBlock = 5;
constexpr unsigned kNsOk = 0, kNsEraseFail = 2;
constexpr unsigned kOicErase = 2;

int g_argc = 0;
char** g_argv = nullptr;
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
};

// Reference model of the table, written from the unit's specification
struct Model {
  Geometry g;
  bool formatted = false;
  std::vector<int64_t> vcount = std::vector<int64_t>(kSbs, 0);
  std::vector<unsigned> state = std::vector<unsigned>(kSbs, kReserved);
  std::vector<bool> unclean = std::vector<bool>(kSbs, false);
  std::vector<unsigned> ecount = std::vector<unsigned>(kSbs, 0);
  std::vector<std::vector<bool>> bad = std::vector<std::vector<bool>>(kSbs, std::vector<bool>(256));
  std::set<unsigned> free;

  void format() {
    formatted = true;
    free.clear();
    for (unsigned sb = 0; sb < kSbs; sb++) {
      vcount[sb] = 0;
      ecount[sb] = 0;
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

  uint64_t debug_word(unsigned sb) const {
    return (uint64_t(vcount[sb]) & 0xFFFFF) | (uint64_t(state[sb]) << 20) |
           (uint64_t(unclean[sb]) << 24) | (uint64_t(ecount[sb]) << 32) |
           (uint64_t(bad_count(sb)) << 48);
  }
};

struct Erase {
  unsigned die, block, pmask;
  uint16_t opid;
  uint64_t done_at;
  unsigned status = kNsOk;
  unsigned plane = 0;
};

class Env {
 public:
  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vbft_sbt> top;
  Model m;
  uint64_t cycle = 0;
  std::mt19937_64 rng;
  bool in_reset = false;
  int reset_cycles = 0;

  // count ports
  struct Cnt {
    unsigned sb;
    bool dec;
  };
  std::deque<Cnt> wq, tq;
  std::vector<int64_t> pending_dec = std::vector<int64_t>(kSbs, 0);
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
  std::vector<unsigned> got;
  // badmark port
  std::deque<std::pair<unsigned, unsigned>> markq;
  // one-cycle pulses
  bool close_now = false;
  unsigned close_sb = 0;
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
  unsigned events[4] = {};
  // snapshot requester: holds valid until done, then stays low 1 to 3 cycles
  std::deque<unsigned> snap_list;
  bool snap_valid = false;
  unsigned snap_sb = 0;
  int snap_gap = 0;
  uint64_t snap_since = 0;
  uint64_t snap_max_wait = 0;
  std::vector<std::pair<unsigned, uint64_t>> snap_answers;
  uint64_t dbg_since = 0;
  uint64_t dbg_max_wait = 0;
  std::vector<char> answer_order;

  Env(const Geometry& g, uint64_t seed) : rng(seed) {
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
  }

  void step() {
    // drive
    bool wv = !wq.empty() && !in_reset, tv = !tq.empty() && !in_reset;
    top->wcnt_valid = wv;
    top->wcnt_sb = wv ? wq.front().sb : 0;
    top->wcnt_dec = wv ? wq.front().dec : 0;
    top->tcnt_valid = tv;
    top->tcnt_sb = tv ? tq.front().sb : 0;
    top->take_valid = take_on && !in_reset;
    top->take_cold = take_cold;
    top->close_valid = close_now;
    top->close_sb = close_sb;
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
    top->clk = 0;
    top->eval();

    // observe
    if (in_reset && (top->wcnt_ready || top->tcnt_ready || top->take_ready || top->badmark_ready ||
                     top->est_ready))
      fail("ready during reset");
    if (in_reset && reset_cycles > 0 && (top->ers_valid || top->srec_valid || top->got_valid))
      fail("valid output during reset");
    if (in_reset) reset_cycles++;
    bool wf = wv && top->wcnt_ready, tf = tv && top->tcnt_ready;
    bool take_f = top->take_valid && top->take_ready;
    bool got_f = top->got_valid;
    unsigned got_sb = top->got_sb;
    bool ers_f = top->ers_valid && top->ers_ready;
    Erase e{top->ers_die, top->ers_block, top->ers_pmask, uint16_t(top->ers_opid), 0};
    bool est_f = top->est_valid && top->est_ready;
    bool rec_f = top->srec_valid && top->srec_ready;
    uint64_t rec = top->srec_data;
    bool mark_f = top->badmark_valid && top->badmark_ready;
    bool fmt_done = top->fmt_done;
    bool dbg_d = top->dbg_sbt_done;
    uint64_t dbg_w = top->dbg_sbt_data;
    bool snap_d = top->ssnap_done;
    uint64_t snap_w = top->ssnap_data;
    if (badrd_out) {
      badrd_map.assign(256, false);
      for (int i = 0; i < 256; i++) badrd_map[i] = (top->badrd_map[i / 32] >> (i % 32)) & 1;
    }
    unsigned ev = top->sbt_events;

    top->clk = 1;
    top->eval();
    ctx->timeInc(1);
    cycle++;
    badrd_out = badrd_now && !in_reset;
    close_now = fmt_now = dbg_now = badrd_now = badwr_now = false;
    if (in_reset) return;

    for (int i = 0; i < 4; i++)
      if (ev >> i & 1) events[i]++;
    if (wf) {
      apply(wq.front().sb, wq.front().dec);
      wq.pop_front();
    }
    if (tf) {
      apply(tq.front().sb, true);
      tq.pop_front();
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
        snap_max_wait = std::max(snap_max_wait, cycle - snap_since);
        snap_valid = false;
        snap_gap = 1 + int(rng() % 3);
        answer_order.push_back('s');
      }
    }
  }

  std::deque<uint64_t> expect_rec;
  static uint64_t bad_rec(unsigned sb, unsigned index) {
    return (uint64_t(kRtBadBlock) << 58) | (uint64_t(index) << 10) | sb;
  }
  static uint64_t erase_rec(unsigned sb, unsigned ec) {
    return (uint64_t(kRtSbErase) << 58) | (uint64_t(ec) << 10) | sb;
  }

  void apply(unsigned sb, bool dec) {
    if (dec) {
      pending_dec[sb]--;
      if (m.vcount[sb] == 0) fail(strf("test decremented superblock %u below zero", sb));
      m.vcount[sb]--;
    } else {
      m.vcount[sb]++;
    }
  }

  // the superblock being erased and the erases the model expects for it
  int erase_sb = -1;
  std::map<unsigned, unsigned> erase_expect;  // die -> mask
  unsigned erase_good = 0;

  void on_erase(Erase e) {
    unsigned sb = e.block;
    if (e.opid != ((kOicErase << 13) | sb)) fail(strf("erase op id %04x for superblock %u", e.opid, sb));
    if (erase_sb != int(sb)) {
      // a new superblock: it must be free and unclean in the model
      if (!m.free.count(sb)) fail(strf("erase of superblock %u, which is not free", sb));
      if (!m.unclean[sb]) fail(strf("erase of clean superblock %u", sb));
      erase_sb = int(sb);
      erase_expect.clear();
      erase_good = 0;
      for (unsigned d = 0; d < m.g.dies; d++) {
        unsigned mask = m.good_mask(sb, d);
        if (mask) erase_expect[d] = mask;
      }
    }
    auto it = erase_expect.find(e.die);
    if (it == erase_expect.end()) {
      fail(strf("unexpected erase of superblock %u die %u", sb, e.die));
    } else {
      if (it->second != e.pmask)
        fail(strf("erase of %u die %u with planes %x, expected %x", sb, e.die, e.pmask, it->second));
      erase_expect.erase(it);
    }
    e.done_at = cycle + 20 + rng() % 40;
    unsigned plane = 0;
    e.status = erase_fault ? erase_fault(e, plane) : kNsOk;
    e.plane = plane;
    erase_good += __builtin_popcount(e.pmask);
    if (e.status == kNsEraseFail) {
      m.bad[sb][e.die * 4 + plane] = true;
      erase_good--;
      expect_rec.push_back(bad_rec(sb, e.die * 4 + plane));
    }
    ers_log.push_back(e);
    ers_running.push_back(e);
  }

  void on_got(unsigned sb) {
    got.push_back(sb);
    if (!m.free.count(sb)) fail(strf("got superblock %u, which is not free", sb));
    if (sb == 0) fail("superblock 0 handed out");
    bool was_unclean = m.unclean[sb];
    if (was_unclean) {
      if (erase_sb != int(sb)) fail(strf("unclean superblock %u handed out without an erase", sb));
      if (!erase_expect.empty()) fail(strf("superblock %u handed out before every good die was erased", sb));
      m.ecount[sb]++;
      m.unclean[sb] = false;
      expect_rec.push_back(erase_rec(sb, m.ecount[sb]));
    }
    m.state[sb] = kOpen;
    m.free.erase(sb);
    erase_sb = -1;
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

  // Compare every superblock of the geometry through the debug port
  void audit(const char* where, bool check_bad = true) {
    for (unsigned sb = 0; sb < m.g.blocks && g_fail.empty(); sb++) {
      uint64_t w = debug_read(sb);
      uint64_t want = m.debug_word(sb);
      uint64_t mask = check_bad ? 0x00FFFFFF01FFFFFFull : 0x0000FFFF01FFFFFFull;
      // state CLOSED carries a close time the model does not predict
      if ((w & mask) != (want & mask))
        fail(strf("%s: superblock %u debug word %016llx, expected %016llx", where, sb,
                  (unsigned long long)w, (unsigned long long)want));
    }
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
    }
    e.step();
  }
  e.wait([&] { return e.wq.empty() && e.tq.empty(); }, 100);
  e.run(5);
  e.audit("counts");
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
    e.erase_sb = -1;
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
  const uint64_t mask = 0x00FFFFFF01FFFFFFull;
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

}  // namespace

int main(int argc, char** argv) {
  g_argc = argc;
  g_argv = argv;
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
  return g_failed_tests ? 1 : 0;
}
