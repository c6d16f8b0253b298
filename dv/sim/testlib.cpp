// Helpers shared by the directed top-level tests
#include "testlib.h"

#include <algorithm>

#include "bft_regs.h"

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

void gc_tune(Env& e, unsigned low, unsigned high, unsigned reserve, unsigned policy) {
  bool check = e.fw.cfg_check;
  e.fw.cfg_check = false;
  uint64_t c = e.fw.cfg(kCfgGcTune, 0, tune_word(low, high, reserve), policy);
  e.fw.cfg_check = check;
  unsigned st = Firmware::cfgc_status(c);
  require(st == kCfgsOk, strf("GC_TUNE low %u high %u reserve %u completed with status %u", low, high, reserve, st));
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

}  // namespace bft
