// Unit testbench of bft_wl against a sweep-level model of wear leveling and the die drain
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vbft_wl.h"
#include "verilated.h"

namespace {

enum State { FREE = 0, ERASING = 1, OPEN = 2, CLOSED = 3, RESERVED = 4, RETIRED = 5, VICTIM = 6,
             MAPJ = 7 };

constexpr int kEvMove = 0;
constexpr int kEvBad = 1;
constexpr int kEvUnit = 2;
constexpr int kEvRetired = 3;
constexpr int kEvDone = 4;

struct Row {
  int state = FREE;
  uint32_t ecount = 0;
  uint32_t close = 0;
};

// Reference model, written from the unit document: per-pass figures and the drain pointer
struct Model {
  uint32_t blocks = 128;
  // pass
  bool pass_live = false;
  bool any = false;
  uint32_t mn = 0, mx = 0;
  bool cold_any = false;
  uint32_t cold_sb = 0, cold_e = 0, cold_c = 0;
  // last whole pass
  bool result = false;
  uint32_t spread = 0;
  bool result_cold = false;
  uint32_t result_cold_sb = 0;
  bool over = false;
  // drain
  int drain = 0;  // 0 idle, 1 walk, 2 map/journal, 3 end
  uint32_t ptr = 0;
  uint32_t die = 0;
  bool busy = false;
  bool busy_drain = false;
  uint32_t busy_sb = 0;
  bool expect_request = false;

  static bool older(uint32_t a, uint32_t b) { return ((a - b) & 0x8000u) != 0; }

  void tap(uint32_t sb, const Row &r, bool open_clear) {
    if (sb == 0) {
      if (pass_live && any) {
        staged_spread = (mx - mn) & 0xFFFF;
        staged_cold = cold_any;
        staged_cold_sb = cold_sb;
        staged_gap = (mx - cold_e) & 0xFFFF;
        fresh = true;
      }
      pass_live = true;
      any = false;
      cold_any = false;
    } else if (pass_live) {
      bool counted = r.state != RESERVED && r.state != RETIRED && r.state != MAPJ;
      if (counted) {
        if (!any || r.ecount < mn) mn = r.ecount;
        if (!any || r.ecount > mx) mx = r.ecount;
        any = true;
      }
      if (r.state == CLOSED) {
        bool colder = !cold_any || r.ecount < cold_e || (r.ecount == cold_e && older(r.close, cold_c));
        if (colder) {
          cold_any = true;
          cold_sb = sb;
          cold_e = r.ecount;
          cold_c = r.close;
        }
      }
    }
    if (drain == 1 && !busy && sb == ptr) {
      if (r.state == CLOSED) {
        busy = true;
        busy_drain = true;
        busy_sb = sb;
        expect_request = true;
      } else if (!(r.state == VICTIM || (r.state == OPEN && !open_clear))) {
        step();
      }
    }
  }

  void step() {
    if (ptr + 1 >= blocks) drain = 2;
    else ptr++;
  }

  // a pass result reaches the nomination logic a few cycles after the tap of superblock 0
  void apply(uint32_t threshold) {
    if (!fresh) return;
    fresh = false;
    result = true;
    spread = staged_spread;
    result_cold = staged_cold;
    result_cold_sb = staged_cold_sb;
    over = spread > threshold && staged_gap > threshold;
  }

  bool fresh = false;
  uint32_t staged_spread = 0;
  bool staged_cold = false;
  uint32_t staged_cold_sb = 0;
  uint32_t staged_gap = 0;
};

struct Result {
  std::string name;
  bool pass;
  std::string why;
};
std::vector<Result> results;

class Tb {
 public:
  Tb(uint64_t seed, uint32_t blocks) : rng(seed) {
    errors_before = Verilated::threadContextp()->errorCount();
    dut = std::make_unique<Vbft_wl>();
    model.blocks = blocks;
    rows.resize(blocks);
    dut->reg_geom_blocks = blocks;
    dut->reg_wl_threshold = 64;
    dut->reg_wl_enable = 1;
    dut->reg_wl_rate = 2000;
    dut->cfg_io_enable = 1;
    dut->reg_geom_dies = 8;
    dut->reg_geom_planes = 4;
    dut->reg_geom_pages = 16;
    dut->reg_user_capacity = 1000;
    clear_inputs();
  }

  std::mt19937_64 rng;
  std::unique_ptr<Vbft_wl> dut;
  Model model;
  std::vector<Row> rows;
  std::string error;
  uint64_t cycle = 0;
  uint64_t errors_before = 0;
  bool open_clear = true;

  // figures
  uint64_t events[5] = {0, 0, 0, 0, 0};
  uint64_t expect_events[5] = {0, 0, 0, 0, 0};
  uint64_t nominations = 0;
  uint64_t drain_requests = 0;
  uint64_t retire_marks = 0;
  uint64_t last_nominate = 0;
  uint64_t last_rate = 0;
  bool nominated_once = false;
  uint64_t eligible_since = 0;
  bool eligible = false;
  int pending_done = -1;  // cycles until wlv_done
  bool pending_taken = false;
  bool request_seen = false;
  int jdr_delay = -1;
  bool done_seen = false;

  bool ok() {
    if (error.empty() && Verilated::threadContextp()->errorCount() != errors_before)
      fail("assertion failed");
    return error.empty();
  }

  void fail(const std::string &why) {
    if (error.empty()) error = "cycle " + std::to_string(cycle) + ": " + why;
  }

  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng) < p; }
  uint32_t pick(uint32_t n) { return uint32_t(rng() % n); }

  void clear_inputs() {
    dut->swp_valid = 0;
    dut->grown_bad = 0;
    dut->retire_mark = 0;
    dut->sb_retired = 0;
    dut->dret_valid = 0;
    dut->wlv_ready = 0;
    dut->wlv_done = 0;
    dut->wlv_taken = 0;
    dut->drain_unit = 0;
    dut->jdr_done = 0;
    dut->ret_chk_valid = 0;
    dut->ret_commit = 0;
    dut->ret_load_valid = 0;
    dut->open_clear = open_clear;
  }

  void tick() {
    dut->clk = 0;
    dut->eval();
    dut->clk = 1;
    dut->eval();
    cycle++;
    for (int e = 0; e < 5; e++)
      if ((dut->wl_events >> e) & 1) events[e]++;
  }

  void reset(int cycles) {
    dut->rst_n = 0;
    clear_inputs();
    for (int i = 0; i < cycles; i++) tick();
    dut->rst_n = 1;
    Model fresh_model;
    fresh_model.blocks = model.blocks;
    model = fresh_model;
    pending_done = -1;
    request_seen = false;
    jdr_delay = -1;
    eligible = false;
    nominated_once = false;
  }

  void random_table(uint32_t spread) {
    rows[0].state = RESERVED;
    for (uint32_t s = 1; s < model.blocks; s++) {
      Row &r = rows[s];
      int pick_state = pick(20);
      r.state = pick_state < 9 ? CLOSED : pick_state < 12 ? FREE : pick_state < 14 ? OPEN :
                pick_state < 15 ? VICTIM : pick_state < 16 ? RETIRED : pick_state < 17 ? MAPJ :
                pick_state < 18 ? ERASING : CLOSED;
      r.ecount = 100 + pick(spread + 1);
      r.close = uint32_t(rng()) & 0xFFFF;
    }
  }

  // one step of four cycles: an optional tap in the first, answers in the third
  void step(bool tap, uint32_t sb) {
    clear_inputs();
    if (tap) {
      dut->swp_valid = 1;
      dut->swp_sb = sb;
      dut->swp_state = rows[sb].state;
      dut->swp_ecount = rows[sb].ecount;
      dut->swp_close = rows[sb].close;
      model.tap(sb, rows[sb], open_clear);
    }
    if (chance(0.02)) {
      dut->grown_bad = 1;
      expect_events[kEvBad]++;
    }
    if (chance(0.01)) {
      dut->sb_retired = 1;
      expect_events[kEvRetired]++;
    }
    // a retired-plane mark: the table's bad-mark pulse of the next cycle is not counted
    bool retire_mark = chance(0.02);
    dut->retire_mark = retire_mark;
    for (int c = 0; c < 4; c++) {
      if (c == 1 && retire_mark) {
        dut->retire_mark = 0;
        dut->grown_bad = 1;
        retire_marks++;
      }
      if (c == 2 && pending_done == 0) {
        dut->wlv_done = 1;
        dut->wlv_taken = pending_taken;
        if (model.busy_drain) {
          if (pending_taken) model.step();
        } else if (pending_taken) {
          expect_events[kEvMove]++;
        } else {
          // a refused nomination gives the rate timer back
          last_rate = 0;
        }
        model.busy = false;
        model.busy_drain = false;
        pending_done = -1;
        request_seen = false;
      }
      if (c == 2 && model.drain == 1 && chance(0.05)) {
        dut->drain_unit = 1;
        expect_events[kEvUnit]++;
      }
      watch_request();
      watch_jdr(c);
      tick();
      dut->wlv_done = 0;
      dut->wlv_taken = 0;
      dut->drain_unit = 0;
      dut->jdr_done = 0;
      if (c == 0) {
        dut->swp_valid = 0;
        dut->grown_bad = 0;
        dut->sb_retired = 0;
      }
      if (c == 1) dut->grown_bad = 0;
    }
    if (pending_done > 0) pending_done--;
    model.apply(dut->reg_wl_threshold);
    check_status();
  }

  void watch_request() {
    dut->wlv_ready = 0;
    if (!dut->wlv_valid) return;
    if (!request_seen) {
      request_seen = true;
      if (dut->wlv_drain) {
        drain_requests++;
        if (!model.expect_request) fail("drain request not expected, sb " + std::to_string(dut->wlv_sb));
        else if (dut->wlv_sb != model.busy_sb)
          fail("drain request for sb " + std::to_string(dut->wlv_sb) + ", expected " +
               std::to_string(model.busy_sb));
        model.expect_request = false;
        pending_taken = chance(0.8);
      } else {
        nominations++;
        if (model.drain != 0) fail("nomination during a drain");
        if (model.busy) fail("nomination with a request outstanding");
        if (!model.result || !model.result_cold || !model.over || !dut->reg_wl_enable)
          fail("nomination not allowed by the last pass");
        if (dut->wlv_sb != model.result_cold_sb)
          fail("nominated sb " + std::to_string(dut->wlv_sb) + ", expected " +
               std::to_string(model.result_cold_sb));
        if (nominated_once && cycle - last_nominate < last_rate)
          fail("nominations closer than WL_RATE");
        last_nominate = cycle;
        last_rate = dut->reg_wl_rate;
        nominated_once = true;
        model.over = false;
        model.busy = true;
        model.busy_drain = false;
        pending_taken = chance(0.7);
      }
      pending_done = 1 + pick(6);
    }
    if (chance(0.6)) dut->wlv_ready = 1;
    else if (pending_done == 0) pending_done = 1;
  }

  void watch_jdr(int c) {
    if (model.drain == 2 && dut->jdr_valid) {
      if (dut->jdr_die != model.die) fail("map/journal drain die");
      if (jdr_delay < 0) jdr_delay = 3 + pick(20);
      if (c == 1 && jdr_delay == 0) {
        dut->jdr_done = 1;
        model.drain = 3;
        jdr_delay = -1;
      } else if (c == 1 && jdr_delay > 0) {
        jdr_delay--;
      }
    }
    if (dut->drain_done) {
      if (model.drain != 3) fail("drain done early");
      model.drain = 0;
      expect_events[kEvDone]++;
      done_seen = true;
    }
  }

  void check_status() {
    // eligibility for a nomination, as the model sees it
    bool can = model.result && model.result_cold && model.over && dut->reg_wl_enable &&
               model.drain == 0 && !model.busy &&
               (!nominated_once || cycle - last_nominate >= last_rate + 8);
    if (can && !eligible) eligible_since = cycle;
    eligible = can;
    if (can && cycle - eligible_since > 40) fail("nomination missing");
    if (model.result && dut->wl_spread != model.spread)
      fail("spread " + std::to_string(dut->wl_spread) + ", expected " + std::to_string(model.spread));
    if (model.drain == 1) {
      if (!dut->drain_busy) fail("drain not busy");
      if (dut->drain_left != model.blocks - model.ptr)
        fail("drain_left " + std::to_string(dut->drain_left) + ", expected " +
             std::to_string(model.blocks - model.ptr));
    }
    if (model.drain == 0 && dut->drain_busy && !dut->drain_done) fail("drain busy when idle");
  }

  void start_drain(uint32_t die) {
    clear_inputs();
    dut->dret_valid = 1;
    dut->dret_die = die;
    tick();
    dut->dret_valid = 0;
    model.drain = model.blocks > 1 ? 1 : 2;
    model.ptr = 1;
    model.die = die;
    done_seen = false;
  }

  // one sweep pass with random gaps
  void pass() {
    for (uint32_t s = 0; s < model.blocks && ok(); s++) {
      while (chance(0.2) && ok()) step(false, 0);
      step(true, s);
    }
  }

  // the table moves on a little between passes
  void churn() {
    for (uint32_t s = 1; s < model.blocks; s++) {
      Row &r = rows[s];
      if (r.state == VICTIM && chance(0.3)) r.state = FREE;
      else if (r.state == OPEN && chance(0.2)) r.state = CLOSED;
      else if (r.state == FREE && chance(0.05)) r.state = OPEN;
      if (chance(0.05)) r.ecount++;
    }
  }

  bool finish(const std::string &name) {
    for (int e = 0; e < 5; e++) {
      if (events[e] != expect_events[e])
        fail("event " + std::to_string(e) + " counted " + std::to_string(events[e]) + ", expected " +
             std::to_string(expect_events[e]));
    }
    bool pass_ok = ok();
    results.push_back({name, pass_ok, error});
    printf("RESULT wl/%s %s nominations %llu, drain requests %llu, moves %llu %s\n", name.c_str(),
           pass_ok ? "PASS" : "FAIL", (unsigned long long)nominations,
           (unsigned long long)drain_requests, (unsigned long long)events[kEvMove],
           error.empty() ? "" : error.c_str());
    return pass_ok;
  }
};

// spread, coldest pick and the rate limit over many passes
void test_leveling(uint64_t seed) {
  Tb tb(seed, 128);
  tb.reset(4);
  tb.random_table(200);
  for (int p = 0; p < 40 && tb.ok(); p++) {
    tb.pass();
    tb.churn();
    if (p == 20) tb.dut->reg_wl_rate = 300;
  }
  if (tb.nominations == 0) tb.fail("no nomination");
  tb.finish("leveling");
}

// spread below the threshold, and leveling disabled: no nomination
void test_quiet(uint64_t seed) {
  Tb tb(seed, 64);
  tb.reset(4);
  tb.random_table(40);
  for (int p = 0; p < 10 && tb.ok(); p++) tb.pass();
  tb.dut->reg_wl_enable = 0;
  tb.random_table(300);
  for (int p = 0; p < 10 && tb.ok(); p++) tb.pass();
  // a cold FREE superblock alone holds the spread up: no CLOSED one is worth moving
  tb.dut->reg_wl_enable = 1;
  tb.random_table(30);
  for (uint32_t s = 1; s < tb.model.blocks; s++)
    if (tb.rows[s].state == FREE) tb.rows[s].ecount = 0;
  tb.pass();
  tb.pass();
  uint64_t before = tb.nominations;
  for (int p = 0; p < 10 && tb.ok(); p++) tb.pass();
  if (tb.model.spread <= 64) tb.fail("table without a spread");
  if (tb.nominations != before) tb.fail("nomination of a superblock that is not cold");
  tb.finish("quiet");
}

// a drain walks every superblock, waits on OPEN and VICTIM rows, retries refusals
void test_drain(uint64_t seed, bool open_clear_late) {
  Tb tb(seed, 128);
  tb.reset(4);
  tb.random_table(300);
  tb.open_clear = !open_clear_late;
  // a GC victim and an open superblock right at the start hold the pointer for a few passes
  tb.rows[1].state = VICTIM;
  tb.rows[2].state = OPEN;
  tb.rows[3].state = CLOSED;
  tb.pass();
  tb.start_drain(5);
  for (int p = 0; p < 200 && tb.ok() && !tb.done_seen; p++) {
    tb.pass();
    if (p < 4 && tb.model.ptr != 1) tb.fail("pointer passed a VICTIM row");
    if (p == 4) tb.rows[1].state = FREE;
    if (p >= 4) tb.churn();
    if (p == 6) tb.open_clear = true;
  }
  if (!tb.done_seen) tb.fail("drain did not finish");
  if (!tb.dut->drain_done_flag) tb.fail("done flag not set");
  if (tb.dut->drain_die != 5) tb.fail("drain die");
  // leveling comes back after the drain
  for (int p = 0; p < 4 && tb.ok(); p++) tb.pass();
  tb.finish(open_clear_late ? "drain_open_wait" : "drain");
}

// reset in the middle of a drain, then a drain started in the first cycle after reset
void test_reset_mid_drain(uint64_t seed) {
  Tb tb(seed, 64);
  tb.reset(4);
  tb.random_table(300);
  tb.pass();
  tb.start_drain(3);
  for (int i = 0; i < 150 && tb.ok(); i++) tb.step(i % 2 == 0, (i / 2) % 64);
  tb.reset(3);
  for (int e = 0; e < 5; e++) tb.expect_events[e] = tb.events[e];
  if (tb.dut->wlv_valid || tb.dut->drain_busy || tb.dut->jdr_valid || tb.dut->wl_spread != 0 ||
      tb.dut->drain_done_flag)
    tb.fail("state left after reset");
  tb.start_drain(7);
  for (int p = 0; p < 200 && tb.ok() && !tb.done_seen; p++) {
    tb.pass();
    tb.churn();
  }
  if (!tb.done_seen) tb.fail("drain after reset did not finish");
  tb.finish("reset_mid_drain");
}

// REPLAY completing with retired dies starts a drain by itself, reporting the highest die
void test_restart(uint64_t seed) {
  Tb tb(seed, 64);
  tb.dut->cfg_io_enable = 0;
  tb.reset(4);
  // the mask arrives with the config snapshot during REPLAY
  tb.dut->ret_load_valid = 1;
  tb.dut->ret_load_mask = (1ull << 3) | (1ull << 9);
  tb.tick();
  tb.dut->ret_load_valid = 0;
  if (tb.dut->retired_mask != ((1ull << 3) | (1ull << 9))) tb.fail("mask not loaded");
  tb.random_table(300);
  tb.pass();
  if (tb.dut->drain_busy) tb.fail("drain before REPLAY completed");
  tb.dut->cfg_io_enable = 1;
  tb.clear_inputs();
  tb.tick();
  tb.model.drain = 1;
  tb.model.ptr = 1;
  tb.model.die = 9;
  tb.done_seen = false;
  for (int p = 0; p < 200 && tb.ok() && !tb.done_seen; p++) {
    tb.pass();
    tb.churn();
  }
  if (!tb.done_seen) tb.fail("restarted drain did not finish");
  if (tb.dut->drain_die != 9) tb.fail("restarted drain die");
  // no second start while the I/O stays enabled
  for (int p = 0; p < 3 && tb.ok(); p++) tb.pass();
  if (tb.dut->drain_busy) tb.fail("drain started again");
  tb.finish("restart_after_replay");
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  Verilated::threadContextp()->errorLimit(1000000);
  uint64_t seed = 11;
  for (int i = 1; i < argc; i++) {
    std::string a = argv[i];
    if (a.rfind("--seed=", 0) == 0) seed = std::stoull(a.substr(7));
  }
  test_leveling(seed + 1);
  test_quiet(seed + 2);
  test_drain(seed + 3, false);
  test_drain(seed + 4, true);
  test_reset_mid_drain(seed + 5);
  test_restart(seed + 6);
  int failed = 0;
  for (const Result &r : results) failed += r.pass ? 0 : 1;
  printf("wl: %zu tests, %d failed\n", results.size(), failed);
  return failed ? 1 : 0;
}
