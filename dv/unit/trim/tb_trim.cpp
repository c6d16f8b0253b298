// Unit testbench of bft_trim against a map-cache result model
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vbft_trim.h"
#include "verilated.h"

namespace {

constexpr uint32_t kUnmapped = 0xFFFFFFFFu;
constexpr uint32_t kLost = 0xFFFFFFFEu;
constexpr int kClientTrim = 2;
constexpr int kOpUnmap = 3;
constexpr int kNsId = 8;

bool is_special(uint32_t v) { return ((v >> 2) & 0xFFF) == 0xFFF; }
bool is_bufres(uint32_t v) { return is_special(v) && (v >> 24) == 0; }
uint32_t bufres(uint32_t slot) { return ((slot >> 2) << 14) | (0xFFFu << 2) | (slot & 3); }
uint32_t bufres_slot(uint32_t v) { return (((v >> 14) & 0x3FF) << 2) | (v & 3); }
uint32_t block_of(uint32_t v) { return (v >> 14) & 0x3FF; }

struct Segment {
  uint32_t gmi;   // segment base plus first entry
  uint32_t last;  // last entry
};

struct Range {
  int id;
  uint32_t gmi;
  uint32_t count;
  std::vector<Segment> segments;
  size_t issued = 0;
  size_t results_done = 0;  // operations whose last row was delivered
  uint64_t last_row_cycle = 0;
  int items_open = 0;
  bool done = false;
  bool ns = false;              // a namespace unmap on nsq
  bool fence = false;
  bool sent = false;
  std::set<uint32_t> wait_tags;  // older commands its first segment waits for
};

struct Item {
  bool drop;
  uint32_t value;  // superblock or slot
  int range;       // index into ranges
};

struct PendingOp {
  int range;
  uint32_t gmi;
  uint32_t first;
  uint32_t last;
  uint32_t ctx;
  uint32_t next_row;  // next row index to return
  uint64_t ready_cycle;
};

std::vector<Segment> split(uint32_t gmi, uint32_t count) {
  std::vector<Segment> out;
  uint64_t g = gmi;
  uint64_t end = uint64_t(gmi) + count;  // exclusive
  while (g < end) {
    uint64_t seg_end = ((g >> 6) + 1) << 6;
    uint64_t stop = std::min(seg_end, end);
    out.push_back({uint32_t(g), uint32_t((stop - 1) & 63)});
    g = stop;
  }
  return out;
}

class Tb {
 public:
  explicit Tb(uint64_t seed) : rng(seed) {
    errors_before = Verilated::threadContextp()->errorCount();
    dut = std::make_unique<Vbft_trim>();
    idle();
  }

  std::mt19937_64 rng;
  std::unique_ptr<Vbft_trim> dut;
  std::string error;
  uint64_t cycle = 0;

  // knobs
  double p_trq = 0.5;
  double p_map_ready = 0.7;
  double p_row = 0.8;
  double p_other = 0.15;
  double p_tcnt_ready = 0.7;
  double p_tdrop_ready = 0.7;
  int max_latency = 60;
  double p_nand = 0.5;
  double p_bufres = 0.25;
  double p_nsq = 0.5;
  double p_cmd = 0.0;  // host command acceptances seen by the fence
  double p_cpl = 0.0;  // host completions

  // statistics
  uint64_t items_expected = 0;
  uint64_t items_seen = 0;
  uint64_t rows_sent = 0;
  uint64_t ops_seen = 0;
  uint64_t ranges_done = 0;
  uint64_t seg_events = 0;
  uint64_t done_events = 0;
  uint64_t ns_done = 0;
  uint64_t fenced = 0;       // namespace ranges that had to wait for a command
  uint64_t host_cmds = 0;

  std::vector<Range> ranges;
  std::deque<int> to_send;  // range indices not yet offered

  bool ok() {
    if (error.empty() && Verilated::threadContextp()->errorCount() != errors_before)
      fail("assertion failed");
    return error.empty();
  }

  void fail(const std::string &why) {
    if (error.empty()) error = "cycle " + std::to_string(cycle) + ": " + why;
  }

  void idle() {
    dut->trq_valid = 0;
    dut->trim_map_ready = 0;
    dut->mres_valid = 0;
    dut->tcnt_ready = 0;
    dut->tdrop_ready = 0;
    dut->nsq_valid = 0;
    dut->host_cmd_valid = 0;
    dut->host_cmd_ready = 0;
    dut->host_cpl_valid = 0;
    dut->host_cpl_ready = 0;
  }

  void reset(int cycles) {
    dut->rst_n = 0;
    idle();
    for (int i = 0; i < cycles; i++) {
      dut->clk = 0;
      dut->eval();
      if (dut->trq_ready) fail("trq_ready during reset");
      if (dut->nsq_ready) fail("nsq_ready during reset");
      dut->clk = 1;
      dut->eval();
      cycle++;
    }
    dut->rst_n = 1;
    ranges.clear();
    to_send.clear();
    pending.clear();
    items.clear();
    id_busy.assign(8, false);
    offering = false;
    ns_offering = false;
    ns_to_send.clear();
    map.clear();
    inflight.clear();
  }

  // queue a namespace unmap range, with the fence on request
  void add_ns_range(uint32_t gmi, uint32_t count, bool fence) {
    Range r;
    r.id = kNsId;
    r.gmi = gmi & 0x7FFFFFFFu;
    if (uint64_t(r.gmi) + count > 0x80000000ull) r.gmi = 0x80000000u - count;
    r.count = count;
    r.segments = split(r.gmi, count);
    r.ns = true;
    r.fence = fence;
    ranges.push_back(r);
    ns_to_send.push_back(int(ranges.size()) - 1);
  }

  // queue a range with a free id; false if every id is in use
  bool add_range(uint32_t gmi, uint32_t count) {
    int id = -1;
    uint64_t first = rng();
    for (int i = 0; i < 8; i++) {
      int c = int((first + uint64_t(i)) & 7);
      if (!id_busy[c]) {
        id = c;
        break;
      }
    }
    if (id < 0) return false;
    id_busy[id] = true;
    Range r;
    r.id = id;
    r.gmi = gmi & 0x7FFFFFFFu;
    if (uint64_t(r.gmi) + count > 0x80000000ull) r.gmi = 0x80000000u - count;
    r.count = count;
    r.segments = split(r.gmi, count);
    ranges.push_back(r);
    to_send.push_back(int(ranges.size()) - 1);
    return true;
  }

  bool all_done() const {
    for (const Range &r : ranges)
      if (!r.done) return false;
    return true;
  }

  bool any_id_free() const {
    for (bool b : id_busy)
      if (!b) return true;
    return false;
  }

  void run(uint64_t n) {
    for (uint64_t i = 0; i < n && ok(); i++) step();
  }

  bool run_until_done(uint64_t limit) {
    for (uint64_t i = 0; i < limit && ok(); i++) {
      if (all_done() && to_send.empty() && ns_to_send.empty()) return true;
      step();
    }
    if (ok() && !all_done()) fail("ranges not finished");
    return all_done();
  }

  // the final check that nothing is left over
  void finish() {
    run(20);
    if (!items.empty()) fail(std::to_string(items.size()) + " decrements never delivered");
    if (seg_events != ops_seen) fail("segment events " + std::to_string(seg_events) +
                                     " for " + std::to_string(ops_seen) + " operations");
    if (done_events != ranges_done - ns_done) fail("done events differ from done pulses");
  }

 private:
  int errors_before = 0;
  std::vector<bool> id_busy = std::vector<bool>(8, false);
  std::deque<PendingOp> pending;
  std::deque<Item> items;      // delivered expected, in emission order
  bool offering = false;
  bool ns_offering = false;
  std::deque<int> ns_to_send;
  std::set<uint32_t> inflight;  // host tags accepted and not completed
  std::unordered_map<uint32_t, uint32_t> map;

  bool coin(double p) { return std::uniform_real_distribution<double>(0, 1)(rng) < p; }

  uint32_t random_value() {
    double x = std::uniform_real_distribution<double>(0, 1)(rng);
    if (x < p_nand) {
      uint32_t v;
      do {
        v = uint32_t(rng());
      } while (is_special(v));
      return v;
    }
    if (x < p_nand + p_bufres) return bufres(uint32_t(rng() & 0xFFF));
    if (x < p_nand + p_bufres + 0.15) return kLost;
    return kUnmapped;
  }

  uint32_t &entry(uint32_t gmi) {
    auto it = map.find(gmi);
    if (it == map.end()) it = map.emplace(gmi, random_value()).first;
    return it->second;
  }

  void step() {
    // range offers
    if (!offering && !to_send.empty() && coin(p_trq)) offering = true;
    dut->trq_valid = offering;
    if (offering) {
      const Range &r = ranges[to_send.front()];
      dut->trq_id = r.id;
      dut->trq_gmi = r.gmi;
      dut->trq_count = r.count;
    }

    if (!ns_offering && !ns_to_send.empty() && coin(p_nsq)) ns_offering = true;
    dut->nsq_valid = ns_offering;
    if (ns_offering) {
      const Range &r = ranges[ns_to_send.front()];
      dut->nsq_gmi = r.gmi;
      dut->nsq_count = r.count;
      dut->nsq_fence = r.fence;
    }

    // host commands and completions as the block ports show them
    dut->host_cmd_valid = 0;
    dut->host_cpl_valid = 0;
    bool cmd_fire = false;
    uint32_t cmd_tag = 0;
    bool cpl_clear = false;
    uint32_t cpl_tag = 0;
    if (coin(p_cmd) && inflight.size() < 900) {
      do {
        cmd_tag = uint32_t(rng() & 1023);
      } while (inflight.count(cmd_tag));
      dut->host_cmd_valid = 1;
      dut->host_cmd_tag = cmd_tag;
      dut->host_cmd_ready = coin(0.7);
      cmd_fire = dut->host_cmd_ready;
    } else {
      dut->host_cmd_valid = coin(0.1);
      dut->host_cmd_ready = 0;
      dut->host_cmd_tag = uint32_t(rng() & 1023);
    }
    if (!inflight.empty() && coin(p_cpl)) {
      auto it = inflight.begin();
      std::advance(it, long(rng() % inflight.size()));
      cpl_tag = *it;
      uint32_t kind = uint32_t(rng() % 10);
      uint64_t rec;
      if (kind < 5) {
        rec = (1ull << 60);  // DONE OK
        cpl_clear = true;
      } else if (kind < 7) {
        rec = (2ull << 60) | (1ull << 55);  // last READ_UNIT
        cpl_clear = true;
      } else if (kind < 8) {
        rec = (2ull << 60);  // a READ_UNIT that is not the last
      } else if (kind < 9) {
        rec = (1ull << 60) | (5ull << 56);  // DUP_TAG of a refused copy
      } else {
        rec = (3ull << 60);  // RELEASE, no tag
        cpl_tag = uint32_t(rng() & 1023);
      }
      rec |= uint64_t(cpl_tag) << 40;
      dut->host_cpl_valid = 1;
      dut->host_cpl_data = rec;
      dut->host_cpl_ready = coin(0.8);
      if (!dut->host_cpl_ready) cpl_clear = false;
    }

    dut->trim_map_ready = coin(p_map_ready);
    dut->tcnt_ready = coin(p_tcnt_ready);
    dut->tdrop_ready = coin(p_tdrop_ready);

    // a row result of some ready operation, or another client's result
    dut->mres_valid = 0;
    int row_op = -1;
    std::vector<size_t> ready_ops;
    for (size_t i = 0; i < pending.size(); i++)
      if (pending[i].ready_cycle <= cycle) ready_ops.push_back(i);
    if (!ready_ops.empty() && coin(p_row)) {
      row_op = int(ready_ops[rng() % ready_ops.size()]);
      build_row(pending[size_t(row_op)]);
    } else if (coin(p_other)) {
      dut->mres_valid = 1;
      dut->mres_client = uint32_t(rng() % 6);
      if (dut->mres_client == kClientTrim) dut->mres_client = 0;
      dut->mres_op = uint32_t(rng() % 11);
      dut->mres_ctx = uint32_t(rng() & 0xFFFFFF);
      dut->mres_row_mask = uint32_t(rng() & 0xFF);
      dut->mres_last = rng() & 1;
      for (int w = 0; w < 8; w++) dut->mres_row[w] = uint32_t(rng());
    }

    dut->clk = 0;
    dut->eval();
    if (dut->mres_valid && !dut->trim_mres_ready) fail("trim_mres_ready low with a result");

    // range handshakes; a fenced namespace range waits for the commands in
    // flight before this cycle, less one completed in it
    if (offering && dut->trq_ready) {
      int ri = to_send.front();
      to_send.pop_front();
      offering = false;
      ranges[size_t(ri)].sent = true;
    }
    if (ns_offering && dut->nsq_ready) {
      int ri = ns_to_send.front();
      ns_to_send.pop_front();
      ns_offering = false;
      Range &r = ranges[size_t(ri)];
      r.sent = true;
      if (r.fence) {
        r.wait_tags = inflight;
        if (cpl_clear) r.wait_tags.erase(cpl_tag);
        if (!r.wait_tags.empty()) fenced++;
      }
    }
    if (cpl_clear) {
      inflight.erase(cpl_tag);
      for (Range &r : ranges)
        if (r.ns && !r.done) r.wait_tags.erase(cpl_tag);
    }
    if (cmd_fire) {
      inflight.insert(cmd_tag);
      host_cmds++;
    }

    // operation handshake
    if (dut->trim_map_valid && dut->trim_map_ready) accept_op();

    // row consumed
    if (row_op >= 0) consume_row(size_t(row_op));

    // decrements and drops
    if (dut->tcnt_valid && dut->tcnt_ready) deliver(false, dut->tcnt_sb);
    if (dut->tdrop_valid && dut->tdrop_ready) deliver(true, dut->tdrop_slot);

    if (dut->trim_events & 1) seg_events++;
    if (dut->trim_events & 2) done_events++;
    if (bool(dut->trim_events & 2) != bool(dut->trdone_valid)) fail("done event without trdone");
    if (dut->trdone_valid) range_done(int(dut->trdone_id));
    if (dut->nsdone_valid) range_done(kNsId);

    dut->clk = 1;
    dut->eval();
    cycle++;
  }

  // the operation belongs to the oldest sent range of its id with segments left
  void accept_op() {
    int id = int(dut->trim_map_ctx & 15);
    int ri = -1;
    for (size_t i = 0; i < ranges.size() && ri < 0; i++) {
      const Range &c = ranges[i];
      if (c.id == id && c.sent && !c.done && c.issued < c.segments.size()) ri = int(i);
    }
    if (ri < 0) {
      fail("operation of id " + std::to_string(id) + " with no range outstanding");
      return;
    }
    Range &r = ranges[size_t(ri)];
    if (r.issued == 0 && !r.wait_tags.empty())
      fail("namespace unmap issued before " + std::to_string(r.wait_tags.size()) +
           " older commands completed");
    const Segment &s = r.segments[r.issued];
    ops_seen++;
    if (dut->trim_map_op != kOpUnmap || dut->trim_map_gmi != s.gmi ||
        (dut->trim_map_value & 63) != s.last || (dut->trim_map_value >> 6) != 0) {
      char buf[128];
      snprintf(buf, sizeof buf, "operation gmi %08x last %u, expected %08x last %u",
               dut->trim_map_gmi, dut->trim_map_value, s.gmi, s.last);
      fail(buf);
      return;
    }
    r.issued++;
    PendingOp p{ri, s.gmi, s.gmi & 63u, s.last, uint32_t(dut->trim_map_ctx), (s.gmi & 63u) >> 3,
                cycle + 1 + rng() % uint64_t(max_latency)};
    pending.push_back(p);
  }

  void build_row(const PendingOp &p) {
    uint32_t row = p.next_row;
    uint32_t seg_base = p.gmi & ~63u;
    uint32_t mask = 0;
    for (int e = 0; e < 8; e++) {
      uint32_t idx = row * 8 + uint32_t(e);
      uint32_t v;
      if (idx >= p.first && idx <= p.last) {
        mask |= 1u << e;
        v = entry(seg_base + idx);
      } else {
        v = uint32_t(rng()) & ~(0xFFFu << 2);  // a NAND value outside the mask
      }
      dut->mres_row[e] = v;
    }
    dut->mres_valid = 1;
    dut->mres_client = kClientTrim;
    dut->mres_op = kOpUnmap;
    dut->mres_gmi = p.gmi;
    dut->mres_ctx = p.ctx;
    dut->mres_row_mask = mask;
    dut->mres_last = (row == (p.last >> 3));
  }

  void consume_row(size_t index) {
    PendingOp &p = pending[index];
    Range &r = ranges[size_t(p.range)];
    uint32_t seg_base = p.gmi & ~63u;
    uint32_t row = p.next_row;
    for (int e = 0; e < 8; e++) {
      uint32_t idx = row * 8 + uint32_t(e);
      if (idx < p.first || idx > p.last) continue;
      uint32_t &v = entry(seg_base + idx);
      if (!is_special(v)) {
        items.push_back({false, block_of(v), p.range});
        r.items_open++;
        items_expected++;
      } else if (is_bufres(v)) {
        items.push_back({true, bufres_slot(v), p.range});
        r.items_open++;
        items_expected++;
      }
      v = kUnmapped;
    }
    rows_sent++;
    r.last_row_cycle = cycle;
    if (row == (p.last >> 3)) {
      r.results_done++;
      pending.erase(pending.begin() + long(index));
    } else {
      p.next_row++;
    }
  }

  // each delivery matches the oldest expected item with that value
  void deliver(bool drop, uint32_t value) {
    items_seen++;
    for (auto it = items.begin(); it != items.end(); ++it) {
      if (it->drop == drop && it->value == value) {
        ranges[size_t(it->range)].items_open--;
        items.erase(it);
        return;
      }
    }
    fail(std::string(drop ? "drop of slot " : "decrement of superblock ") +
         std::to_string(value) + " not expected");
  }

  void range_done(int id) {
    for (size_t i = 0; i < ranges.size(); i++) {
      Range &r = ranges[i];
      if (r.id != id || r.done || r.issued == 0) continue;
      if (r.ns) ns_done++;
      if (r.issued != r.segments.size() || r.results_done != r.segments.size()) {
        fail("trdone " + std::to_string(id) + " before every result");
      } else if (r.items_open != 0) {
        fail("trdone " + std::to_string(id) + " with " + std::to_string(r.items_open) +
             " decrements not delivered");
      } else if (cycle <= r.last_row_cycle) {
        fail("trdone in the cycle of the last row");
      }
      r.done = true;
      if (id < 8) id_busy[size_t(id)] = false;
      ranges_done++;
      return;
    }
    fail("trdone " + std::to_string(id) + " for no open range");
  }
};

struct Result {
  std::string name;
  bool pass;
};
std::vector<Result> results;

void report(const std::string &name, Tb &tb, const std::string &extra) {
  bool pass = tb.ok();
  results.push_back({name, pass});
  printf("RESULT trim/%s %s %s\n", name.c_str(), pass ? "PASS" : "FAIL",
         pass ? extra.c_str() : tb.error.c_str());
  fflush(stdout);
}

std::string stats(Tb &tb) {
  return std::to_string(tb.ranges_done) + " ranges, " + std::to_string(tb.ops_seen) +
         " segments, " + std::to_string(tb.rows_sent) + " rows, " +
         std::to_string(tb.items_seen) + " decrements and drops";
}

uint32_t random_count(Tb &tb) {
  uint32_t k = tb.rng() % 10;
  if (k < 4) return 1 + tb.rng() % 16;
  if (k < 7) return 1 + tb.rng() % 300;
  if (k < 9) return 1 + tb.rng() % 5000;
  return 1 + tb.rng() % 65536;
}

// random ranges, out-of-order results, backpressure everywhere
void test_random(uint64_t seed, const char *name, int n, double p_ready) {
  Tb tb(seed);
  tb.p_tcnt_ready = p_ready;
  tb.p_tdrop_ready = p_ready;
  tb.reset(3);
  // a small GMI window makes ranges overlap, so later ones find UNMAPPED entries
  for (int i = 0; i < n && tb.ok(); i++) {
    while (!tb.any_id_free() && tb.ok()) tb.run(10);
    uint32_t gmi = (i % 3 == 0) ? uint32_t(tb.rng() % 20000) : uint32_t(tb.rng());
    tb.add_range(gmi, random_count(tb));
    tb.run(tb.rng() % 30);
  }
  tb.run_until_done(3000000);
  tb.finish();
  report(name, tb, stats(tb));
}

// edge counts: one unit, whole segments, the maximum and every alignment
void test_edges(uint64_t seed) {
  Tb tb(seed);
  tb.reset(2);
  const uint32_t counts[] = {1, 2, 7, 8, 9, 63, 64, 65, 127, 128, 129, 65536};
  for (uint32_t c : counts) {
    for (uint32_t align : {0u, 1u, 7u, 8u, 63u}) {
      while (!tb.any_id_free() && tb.ok()) tb.run(10);
      tb.add_range(0x1000000u + align + (tb.rng() % 1000) * 64, c);
    }
  }
  tb.run_until_done(3000000);
  tb.finish();
  report("edges", tb, stats(tb));
}

// full-rate drain: with ready held high the decrements leave one a cycle
void test_drain_rate(uint64_t seed) {
  Tb tb(seed);
  tb.p_tcnt_ready = 1.0;
  tb.p_tdrop_ready = 1.0;
  tb.p_map_ready = 1.0;
  tb.p_row = 1.0;
  tb.p_other = 0.0;
  tb.max_latency = 4;
  tb.p_nand = 0.7;
  tb.p_bufres = 0.3;
  tb.reset(2);
  tb.add_range(0x200000, 65536);
  uint64_t start = tb.cycle;
  tb.run_until_done(1000000);
  uint64_t cycles = tb.cycle - start;
  tb.finish();
  double rate = double(tb.items_seen) / double(cycles);
  char extra[96];
  snprintf(extra, sizeof extra, "%.3f decrements a cycle over %llu cycles", rate,
           (unsigned long long)cycles);
  if (rate < 0.9) tb.fail(std::string("drain rate ") + extra);
  report("drain_rate", tb, extra);
}

// reset during traffic, then a range offered in the first cycle after reset
void test_reset_mid_traffic(uint64_t seed) {
  Tb tb(seed);
  for (int round = 0; round < 5 && tb.ok(); round++) {
    tb.reset(1 + tb.rng() % 3);
    tb.p_cmd = 0.3;
    tb.p_cpl = 0.2;
    for (int i = 0; i < 6; i++) tb.add_range(uint32_t(tb.rng()), random_count(tb));
    tb.add_ns_range(uint32_t(tb.rng()), random_count(tb), true);
    tb.run(50 + tb.rng() % 2000);
  }
  tb.reset(2);
  tb.p_trq = 1.0;
  tb.p_nsq = 1.0;
  tb.add_range(0x40, 200);
  tb.add_range(0x5000, 3);
  tb.add_ns_range(0x9000, 70, true);
  tb.run_until_done(100000);
  tb.finish();
  report("reset_mid_traffic", tb, stats(tb));
}


// namespace unmaps beside host ranges, each behind a fence over host commands
void test_ns_fence(uint64_t seed) {
  Tb tb(seed);
  tb.p_cmd = 0.3;
  tb.p_cpl = 0.25;
  tb.reset(3);
  tb.run(500);
  for (int i = 0; i < 40 && tb.ok(); i++) {
    uint32_t k = tb.rng() % 4;
    uint32_t count = (k == 0) ? 1u + tb.rng() % 300
                   : (k == 1) ? 1u + tb.rng() % 20000
                   : (k == 2) ? 64u * (1u + tb.rng() % 64)
                              : 1u + tb.rng() % (1u << 20);
    if (k == 3 && tb.rng() % 4) count = 1u + tb.rng() % 70000;
    tb.add_ns_range(uint32_t(tb.rng()), count, tb.rng() % 3 != 0);
    for (int h = 0; h < 3; h++) {
      if (tb.any_id_free()) tb.add_range(uint32_t(tb.rng()), random_count(tb));
    }
    tb.run(tb.rng() % 400);
  }
  tb.run_until_done(20000000);
  tb.finish();
  report("ns_fence", tb,
         stats(tb) + ", " + std::to_string(tb.ns_done) + " namespace ranges, " +
             std::to_string(tb.fenced) + " waited on commands, " +
             std::to_string(tb.host_cmds) + " host commands");
}

// the largest namespace piece, one whole extent, with both generators busy
void test_ns_extent(uint64_t seed) {
  Tb tb(seed);
  tb.p_tcnt_ready = 1.0;
  tb.p_tdrop_ready = 1.0;
  tb.p_nand = 0.1;
  tb.p_bufres = 0.05;
  tb.reset(2);
  tb.add_ns_range(0x300000, 1u << 20, true);
  tb.add_range(0x7000000, 65536);
  tb.add_ns_range(0x400010, 7, false);
  tb.run_until_done(8000000);
  tb.finish();
  report("ns_extent", tb, stats(tb) + ", " + std::to_string(tb.ns_done) + " namespace ranges");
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
  test_edges(seed + 1);
  test_random(seed + 2, "random", 200, 0.7);
  test_random(seed + 3, "random_slow_consumers", 80, 0.1);
  test_drain_rate(seed + 4);
  test_reset_mid_traffic(seed + 5);
  test_ns_fence(seed + 6);
  test_ns_extent(seed + 7);
  int failed = 0;
  for (const Result &r : results) failed += r.pass ? 0 : 1;
  printf("trim: %zu tests, %d failed\n", results.size(), failed);
  return failed ? 1 : 0;
}
