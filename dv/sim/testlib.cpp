// Helpers shared by the directed top-level tests
#include "testlib.h"

#include <algorithm>

#include "bft_regs.h"
#include "workload.h"

namespace bft {

void require(bool cond, const std::string& msg) {
  if (!cond) throw TestFail(msg);
}

uint32_t reg(Env& e, uint32_t addr, const char* name) {
  bool err = false;
  uint32_t v = e.fw.read(addr, &err);
  require(!err, strf("APB read of %s (0x%03x) returns an error: the register is missing", name, addr));
  return v;
}

uint64_t counter(Env& e, uint32_t off, const char* name) {
  uint32_t lo = reg(e, BFT_CNT_LO(off), name);
  uint32_t hi = reg(e, BFT_CNT_HI(off), name);
  return (uint64_t(hi) << 32) | lo;
}

uint64_t small_pool(Env& e, unsigned pages, unsigned retire_dies, unsigned bad_blocks) {
  e.opt.blocks = kPoolBlocks;
  e.geom.blocks = kPoolBlocks;
  e.geom.pages = pages;
  e.nand.set_geometry(e.geom);
  uint64_t cap = capacity_limit(e.geom, e.geom.dies - retire_dies, bad_blocks, BFT_REG_MJ_RECLAIM_RESET, kTightLow,
                                kTightHigh, kTightReserve);
  e.opt.user_capacity = cap;
  e.opt.ns_units = cap;
  e.opt.boot_gc_tune = tune_word(kTightLow, kTightHigh, kTightReserve);
  return cap;
}

uint32_t tune_word(unsigned low, unsigned high, unsigned reserve) { return low | (high << 8) | (reserve << 16); }

uint64_t share_pool(Env& e, unsigned dies, unsigned planes, unsigned blocks, unsigned pages, unsigned share) {
  e.geom.dies = dies;
  e.geom.planes = planes;
  e.geom.blocks = blocks;
  e.geom.pages = pages;
  e.opt.blocks = blocks;
  e.nand.set_geometry(e.geom);
  uint64_t cap = capacity_limit(e.geom, e.geom.dies, 0, BFT_REG_MJ_RECLAIM_RESET, kTightLow, kTightHigh,
                                kTightReserve);
  e.opt.user_capacity = cap / share;
  e.opt.ns_units = cap / share;
  e.opt.boot_gc_tune = tune_word(kTightLow, kTightHigh, kTightReserve);
  boot(e);
  uint64_t limit = reg(e, BFT_REG_CAP_LIMIT, "CAP_LIMIT");
  require(limit == cap, strf("CAP_LIMIT %llu after boot, the rule gives %llu", (unsigned long long)limit,
                             (unsigned long long)cap));
  return cap;
}

void gc_tune(Env& e, unsigned low, unsigned high, unsigned reserve, unsigned policy) {
  bool check = e.fw.cfg_check;
  e.fw.cfg_check = false;
  uint64_t c = e.fw.cfg(kCfgGcTune, 0, tune_word(low, high, reserve), policy);
  e.fw.cfg_check = check;
  unsigned st = Firmware::cfgc_status(c);
  require(st == kCfgsOk, strf("GC_TUNE low %u high %u reserve %u completed with status %u", low, high, reserve, st));
}

void quiesce(Env& e) {
  auto f = e.host.flush();
  e.wait_done(f, 2000000);
  e.drain(2000000);
  g_check.note("quiescent");
}

void wait_nand_quiet(Env& e, uint64_t quiet, uint64_t limit) {
  uint64_t t0 = e.cycle, mark = 0, last = e.cycle;
  while (e.cycle - last < quiet && e.cycle - t0 < limit) {
    e.run(64);
    uint64_t ops = e.nand.stats.program_ops + e.nand.stats.erase_ops + e.nand.stats.read_ops;
    if (ops != mark) {
      mark = ops;
      last = e.cycle;
    }
  }
}

bool gc_read(Env& e, const NandOp& op) {
  return op.kind == kNkRead && !op.refs.empty() && !op.refs[0].first && e.ch[0]->is_gc_handle(op.refs[0].second);
}

bool gc_program(Env& e, const NandOp& op) {
  if (op.kind != kNkProgram) return false;
  for (auto& r : op.refs)
    if (!r.first && e.ch[0]->is_gc_handle(r.second)) return true;
  return false;
}

void fill_range(Env& e, uint32_t from, uint32_t to) {
  for (uint32_t l = from; l < to; l += 16) {
    while (e.host.pending() || e.host.in_flight() >= e.host.qd) e.tick();
    e.host.write(1, l, std::min<uint32_t>(16, to - l));
  }
  auto f = e.host.flush();
  e.wait_done(f, 2000000);
}

void read_all(Env& e, uint64_t to) {
  uint64_t size = to ? to : e.ref.ns_size(1);
  for (uint32_t l = 0; l < size; l += 32) {
    while (e.host.pending() || e.host.in_flight() >= e.host.qd) e.tick();
    e.host.read(1, l, uint32_t(std::min<uint64_t>(32, size - l)));
  }
  e.drain(2000000);
}

namespace summary_lib {

std::string sbt_dump(Env& e) {
  std::string s = "\n  superblocks (state/valid/erases):";
  for (unsigned sb = 1; sb < e.geom.blocks && sb < 64; sb++) {
    Firmware::SbEntry x = e.fw.sb_entry(sb);
    s += strf(" %u:%u/%u/%u", sb, x.state, x.valid, x.erases);
  }
  return s;
}

std::string list(const std::set<unsigned>& s) {
  std::string out;
  for (unsigned b : s) out += strf("%s%u", out.empty() ? "" : " ", b);
  return out.empty() ? std::string("none") : out;
}



bool gc_moved(Env& e, uint64_t& mark) {
  uint64_t now = e.nand.stats.erase_ops + counter(e, BFT_CNT_SUMMARY_SCANS, "SUMMARY_SCANS");
  bool moved = now != mark;
  mark = now;
  return moved;
}

void write_random(Env& e, uint64_t units, Rng& rng, unsigned streams, const std::function<bool()>& stop,
                  int alt_expect, const std::function<void(Cmd&)>& on_done) {
  uint64_t n = 0, last_units = e.host.stats.units_written + e.host.stats.cmds, last_progress = e.cycle;
  uint64_t gc_mark = 0;
  gc_moved(e, gc_mark);
  uint32_t size = uint32_t(e.ref.ns_size(1));
  while (n < units && !(stop && stop())) {
    if (e.host.pending() == 0 && e.host.in_flight() < e.host.qd) {
      Cmd c;
      c.opc = kOpcWrite;
      c.ns = 1;
      c.lba = uint32_t(rng.below(size));
      c.count = 1;
      c.stream = unsigned(rng.below(streams));
      c.alt_expect = alt_expect;
      c.on_done = on_done;
      e.host.submit(c);
      n++;
    }
    e.tick();
    if (!e.fw.live_ops.empty() && (e.cycle & 63) == 0) e.fw.poll_completions();
    uint64_t progress = e.host.stats.units_written + e.host.stats.cmds;
    if (progress != last_units) {
      last_units = progress;
      last_progress = e.cycle;
    }
    if (e.cycle - last_progress > 200000 && gc_moved(e, gc_mark)) last_progress = e.cycle;
    if (e.cycle - last_progress > 200000)
      throw TestFail(strf("host writes stalled for 200,000 cycles after %llu units (FREE_SBS %u, GC_VICTIMS %llu, "
                          "GC_ERASES %llu, SUMMARY_SCANS %llu, SUMMARY_WRITES %llu)\n",
                          (unsigned long long)e.host.stats.units_written, e.fw.read(BFT_REG_FREE_SBS),
                          (unsigned long long)e.fw.counter(BFT_CNT_GC_VICTIMS),
                          (unsigned long long)e.fw.counter(BFT_CNT_GC_ERASES),
                          (unsigned long long)e.fw.counter(BFT_CNT_SUMMARY_SCANS),
                          (unsigned long long)e.fw.counter(BFT_CNT_SUMMARY_WRITES)) +
                     e.hang_report() + sbt_dump(e));
  }
}

void write_until_gc(Env& e, Rng& rng, unsigned streams) {
  uint64_t limit = 12 * e.ref.ns_size(1), n = 0;
  while (e.nand.stats.units_gc == 0) {
    require(n < limit, strf("GC relocated nothing in %llu random writes", (unsigned long long)n));
    write_random(e, 128, rng, streams);
    n += 128;
  }
}

void collect(Env& e, Watch& w, const std::set<unsigned>& want, Rng& rng, unsigned fills, const std::string& what) {
  uint64_t limit = fills * e.ref.ns_size(1), n = 0;
  auto missing = [&] {
    std::set<unsigned> m;
    for (unsigned b : want)
      if (!w.erased.count(b)) m.insert(b);
    return m;
  };
  while (!missing().empty()) {
    if (n >= limit)
      throw TestFail(strf("%s: superblocks %s were not collected in %llu random writes", what.c_str(),
                          list(missing()).c_str(), (unsigned long long)n) +
                     sbt_dump(e));
    try {
      write_random(e, 128, rng);
    } catch (TestFail& f) {
      throw TestFail(std::string(f.what()) + strf("\n  waiting for superblocks %s", list(missing()).c_str()) +
                     w.report());
    }
    n += 128;
  }
  g_check.note(strf("%s: superblocks %s collected within %llu random writes", what.c_str(), list(want).c_str(),
                    (unsigned long long)n));
}

void cut_recover(Env& e, const std::string& label) {
  e.power_cut();
  for (;;) {
    try {
      e.recover(label, false);
      return;
    } catch (PowerCutNow&) {
      e.power_cut();
    }
  }
}

namespace {
std::vector<std::string> deferred;
}  // namespace

void expect(bool cond, const std::string& msg) {
  if (cond) return;
  g_check.note("deferred failure: " + msg);
  deferred.push_back(msg);
}

void end_deferred() {
  if (deferred.empty()) return;
  std::string all;
  for (auto& m : deferred) all += (all.empty() ? "" : "; ") + m;
  deferred.clear();
  throw TestFail(all);
}

uint64_t summary_scans(Env& e) { return counter(e, BFT_CNT_SUMMARY_SCANS, "SUMMARY_SCANS"); }
uint64_t summary_writes(Env& e) { return counter(e, BFT_CNT_SUMMARY_WRITES, "SUMMARY_WRITES"); }

}  // namespace summary_lib

}  // namespace bft
