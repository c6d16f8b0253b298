// Helpers shared by the directed top-level tests
#include "testlib.h"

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

void small_pool(Env& e, uint64_t ns_units, unsigned pages) {
  e.opt.blocks = 16;
  e.geom.blocks = 16;
  e.geom.pages = pages;
  e.nand.set_geometry(e.geom);
  e.opt.user_capacity = ns_units;
  e.opt.ns_units = ns_units;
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

}  // namespace bft
