// Unit testbench of bft_sched: sources, a NAND channel model, status sinks and a scoreboard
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

#include "Vbft_sched.h"
#include "verilated.h"

namespace {

constexpr int kDies = 64;
constexpr int kChannels = 8;

// Beat and status codes, from the shared definitions
constexpr unsigned kNkRead = 1, kNkProgram = 2, kNkErase = 3, kNkSuspend = 4, kNkResume = 5,
                   kNkData = 8;
constexpr unsigned kOicHostRead = 0, kOicProgram = 1, kOicErase = 2, kOicGcRead = 3,
                   kOicJrnl = 4;
constexpr unsigned kNsOk = 0, kNsProgramFail = 1, kNsEraseFail = 2, kNsUncorrectable = 3;
// the scheduler's own status for a group program dropped at a fenced block or sent
// without its fenced planes
constexpr unsigned kNsAbort = 15;

// Queue classes of the scheduler's specification
enum List { kRead = 0, kHost = 1, kGc = 2, kMj = 3, kErase = 4 };
enum Src { kSrcHrd = 0, kSrcPrg = 1, kSrcErs = 2, kSrcJop = 3, kSrcGcr = 4, kSrcMjp = 5, kSrcs = 6 };

VerilatedContext* g_ctx = nullptr;
int g_argc = 0;
char** g_argv = nullptr;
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

struct Op {
  int src = 0;
  int list = 0;
  int die = 0;
  uint32_t pua = 0;
  uint16_t opid = 0;
  uint32_t ref = 0;
  bool refkind = false;
  unsigned pmask = 1;
  unsigned group = 0;
  unsigned pclass = 0;
  // open superblock context of a group program
  unsigned osb = 0;
  bool urgent = false;
  unsigned jkind = 0;
  // scoreboard
  uint64_t seq = 0;
  uint64_t accepted = 0;
  uint64_t dispatched = 0;
  bool is_dispatched = false;
  bool has_status = false;
  unsigned status = 0;
  unsigned fail_plane = 0;
  bool status_seen = false;
  // planes the NAND saw, and whether the fence took some away
  unsigned sent_mask = 0;
  bool stripped = false;
};

unsigned nb_kind(int list) {
  if (list == kRead) return kNkRead;
  if (list == kErase) return kNkErase;
  return kNkProgram;
}

// Group table contents seen through gt_rd
uint32_t gt_ref(unsigned group, unsigned index) { return 0x40000000u | (group << 8) | index; }
bool gt_kind(unsigned group, unsigned index) { return ((group + index) & 1) != 0; }

struct Params {
  unsigned suspend_wait = 200;
  unsigned suspend_limit = 2000;
  unsigned starve_limit = 4000;
  unsigned urgent_suspends = 3;
  unsigned host_share = 3;
  unsigned map_share = 2;
  unsigned t_read = 60;
  unsigned t_prog = 400;
  unsigned t_erase = 900;
  int nand_stall = 0;      // percent of cycles with m_nand_ready low
  int nstat_delay = 0;     // percent of cycles a ready status is held back
  int sink_stall = 0;      // percent of cycles a destination is not ready
  double error_rate = 0.0;
  unsigned blocks = 1000;  // programs and erases pick blocks 1 to this
  // Each context fills blocks of a die page by page with one mask and then moves on to a
  // fresh block, and every good plane must see its pages in order.
  bool sequential = false;
  int dies = kDies;  // random traffic goes to dies 0 to this
  uint64_t seed = 1;
};

// The fence of a (die, block) as the specification gives it: every plane that returned
// PROGRAM_FAIL for a group program since the block's erase, from one cycle to another
struct FenceSpan {
  unsigned planes = 0;
  uint64_t from = 0;
  uint64_t to = UINT64_MAX;
};

// A context's fill of its current block on a die in sequential traffic
struct Stream {
  unsigned block = 0;
  unsigned page = 0;
  unsigned pages = 0;
  unsigned mask = 0;
};

// Page order of one (die, plane, block) since its erase
struct PageTrack {
  bool known = false;
  unsigned last = 0;
  bool failed = false;
};

class Env;

// One die of the NAND model: main operation, suspension, inner operation during suspension
struct DieModel {
  int main = -1;
  uint64_t main_done = 0;
  bool suspended = false;
  uint64_t remaining = 0;
  bool resume_pending = false;
  int inner = -1;
  uint64_t inner_done = 0;
  unsigned suspends_of_main = 0;
};

struct Event {
  uint64_t cycle;
  int die;
  unsigned kind;
  int op;  // index, -1 for SUSPEND and RESUME
};

class Env {
 public:
  Params p;
  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vbft_sched> top;
  uint64_t cycle = 0;
  std::mt19937_64 rng;
  std::vector<Op> ops;
  std::deque<int> pending[kSrcs];
  std::map<uint32_t, int> by_opid;  // {class, index} of ops in flight
  uint64_t next_seq = 1;
  DieModel die[kDies];
  std::deque<uint32_t> stq[kChannels];
  bool st_held[kChannels] = {};
  // beat parser per channel
  bool in_op[kChannels] = {};
  unsigned beats_left[kChannels] = {};
  uint64_t head_word[kChannels] = {};
  uint64_t head_cycle[kChannels] = {};
  std::vector<std::pair<bool, uint32_t>> refs[kChannels];
  // gt_rd port
  unsigned gt_group_q = 0, gt_index_q = 0;
  // log
  std::vector<Event> events;
  unsigned status_by_dest[5] = {};
  std::function<unsigned(const Op&)> fault;
  bool sink_hold[5] = {};
  bool nand_hold[kChannels] = {};
  bool in_reset = false;
  int reset_cycles = 0;
  std::map<uint32_t, std::vector<FenceSpan>> fences;  // by (die, block)
  unsigned aborts = 0;
  unsigned strips = 0;
  unsigned fenced_now[kDies] = {};
  unsigned most_fenced = 0;
  std::map<uint32_t, PageTrack> pages;
  // The context rule that the fences rely on: a (die, block) takes group programs from one
  // context for the whole test, and a context never goes back to a block of a die it has left.
  std::map<uint32_t, unsigned> owner;
  unsigned cur_block[kDies][8] = {};
  Stream streams[kDies][8];
  unsigned next_fresh[kDies] = {};
  bool trace = getenv("SCHED_TRACE") != nullptr;

  explicit Env(const Params& prm) : p(prm), rng(prm.seed) {
    // a fresh context per test, so each model starts at time zero with its own random state
    ctx.reset(new VerilatedContext);
    ctx->commandArgs(g_argc, g_argv);
    ctx->fatalOnError(false);
    ctx->errorLimit(1000000000);
    g_ctx = ctx.get();
    top.reset(new Vbft_sched{g_ctx});
    top->reg_geom_dies = 64;
    apply_regs();
    reset(8);
  }

  void apply_regs() {
    top->reg_suspend_wait = p.suspend_wait;
    top->reg_suspend_limit = p.suspend_limit;
    top->reg_starve_limit = p.starve_limit;
    top->reg_urgent_suspends = p.urgent_suspends;
    top->reg_host_share = p.host_share;
    top->reg_map_share = p.map_share;
  }

  bool pct(int n) { return n > 0 && int(rng() % 100) < n; }

  void reset(int cycles) {
    in_reset = true;
    reset_cycles = 0;
    top->rst_n = 0;
    for (int i = 0; i < cycles; i++) step();
    top->rst_n = 1;
    in_reset = false;
  }

  // Drop everything the block and the NAND hold: a power cut of the channel side too
  void lose_state() {
    for (auto& q : pending) q.clear();
    for (auto& kv : by_opid) ops[kv.second].status_seen = true;
    by_opid.clear();
    for (auto& d : die) d = DieModel();
    fences.clear();
    for (auto& n : fenced_now) n = 0;
    pages.clear();
    groups_used.clear();
    sbs_used.clear();
    for (int c = 0; c < kChannels; c++) {
      stq[c].clear();
      st_held[c] = false;
      in_op[c] = false;
      beats_left[c] = 0;
      refs[c].clear();
    }
  }

  static uint32_t key(uint16_t opid) { return opid; }

  int add(Op o) {
    o.seq = 0;
    ops.push_back(o);
    int idx = int(ops.size()) - 1;
    pending[o.src].push_back(idx);
    return idx;
  }

  // -------------------------------------------------------------------------
  // Op builders
  // -------------------------------------------------------------------------
  unsigned next_read_index = 0, next_gc_index = 0, next_jrnl_index = 0;
  std::set<unsigned> groups_used, sbs_used;

  uint32_t pua_for(int d, unsigned plane, unsigned block, unsigned page, unsigned unit) {
    return (uint32_t(d) << 26) | (plane << 24) | (block << 14) | (page << 2) | unit;
  }

  int host_read(int d) {
    Op o;
    o.src = kSrcHrd;
    o.list = kRead;
    o.die = d;
    o.pua = pua_for(d, rng() % 4, 1 + rng() % 1000, rng() % 2000, rng() % 4);
    o.opid = uint16_t((kOicHostRead << 13) | (next_read_index++ & 0x1FFF));
    o.ref = uint32_t(rng());
    o.pmask = 1u << ((o.pua >> 24) & 3);
    return add(o);
  }

  int gc_read(int d) {
    Op o;
    o.src = kSrcGcr;
    o.list = kRead;
    o.die = d;
    o.pua = pua_for(d, rng() % 4, 1 + rng() % 1000, rng() % 2000, rng() % 4);
    o.opid = uint16_t((kOicGcRead << 13) | (next_gc_index++ & 0x1FFF));
    o.ref = uint32_t(rng());
    o.pmask = 1u << ((o.pua >> 24) & 3);
    return add(o);
  }

  unsigned free_group() {
    for (unsigned g = 0; g < 256; g++) {
      unsigned c = (g + unsigned(rng())) & 255;
      if (!groups_used.count(c) && !by_opid.count((kOicProgram << 13) | c)) {
        groups_used.insert(c);
        return c;
      }
    }
    return 256;
  }

  static uint32_t die_block(int d, unsigned block) { return uint32_t(d) << 16 | block; }
  static unsigned context_class(unsigned osb) { return osb < 4 ? 0 : osb < 6 ? 1 : 2; }

  unsigned pick_context(unsigned pclass) {
    return pclass == 2 ? 6u : pclass == 1 ? 4u + unsigned(rng() % 2) : unsigned(rng() % 4);
  }

  // A group for this (die, block) from the context keeps the rule.
  bool context_ok(int d, unsigned block, unsigned osb) {
    auto it = owner.find(die_block(d, block));
    return it == owner.end() || (it->second == osb && cur_block[d][osb] == block);
  }

  int program(int d, unsigned pclass, bool urgent = false, unsigned pmask = 0, unsigned blk = 0,
              int ctx = -1) {
    unsigned g = free_group();
    if (g > 255) return -1;
    Op o;
    // map/journal groups come on their own port, as bft_alloc sends them
    o.src = pclass == 2 ? kSrcMjp : kSrcPrg;
    o.list = pclass == 1 ? kGc : pclass == 2 ? kMj : kHost;
    o.pclass = pclass;
    o.die = d;
    o.group = g;
    o.pmask = pmask ? pmask : 1 + rng() % 15;
    unsigned block = blk, page = rng() % 2000;
    if (p.sequential && !blk) {
      // two host contexts, both GC contexts and the map/journal context
      unsigned osb = pclass == 2 ? 6u : pclass == 1 ? 4u + unsigned(rng() % 2) : unsigned(rng() % 2);
      Stream& st = streams[d][osb];
      if (!st.block || st.page == st.pages) {
        st.block = ++next_fresh[d];
        st.page = 0;
        st.pages = 16 + unsigned(rng() % 33);
        st.mask = o.pmask;
      }
      if (st.block > 1023) return -1;
      block = st.block;
      page = st.page++;
      o.pmask = st.mask;
      o.osb = osb;
    } else if (!blk) {
      for (int tries = 0;; tries++) {
        if (tries == 64) return -1;
        block = 1 + unsigned(rng() % p.blocks);
        auto it = owner.find(die_block(d, block));
        o.osb = it != owner.end() ? it->second : pick_context(pclass);
        if (context_class(o.osb) == pclass && context_ok(d, block, o.osb)) break;
      }
    } else {
      auto it = owner.find(die_block(d, block));
      o.osb = ctx >= 0 ? unsigned(ctx) : it != owner.end() ? it->second : pick_context(pclass);
    }
    owner[die_block(d, block)] = o.osb;
    cur_block[d][o.osb] = block;
    o.pua = pua_for(d, 0, block, page, 0);
    o.opid = uint16_t((kOicProgram << 13) | g);
    o.urgent = urgent;
    return add(o);
  }

  int erase(int d, unsigned blk = 0) {
    unsigned sb = blk;
    unsigned range = p.sequential ? std::max(1u, next_fresh[d]) : p.blocks < 1000 ? p.blocks : 1023;
    for (unsigned i = 0; i < 1024 && !sb; i++) {
      unsigned c = 1 + ((i + unsigned(rng())) % range);
      if (!sbs_used.count(c)) sb = c;
    }
    if (!sb || sbs_used.count(sb)) return -1;
    sbs_used.insert(sb);
    Op o;
    o.src = kSrcErs;
    o.list = kErase;
    o.die = d;
    o.pmask = 1 + rng() % 15;
    o.pua = pua_for(d, 0, sb, 0, 0);
    o.opid = uint16_t((kOicErase << 13) | sb);
    return add(o);
  }

  int jop(int d, unsigned kind, bool urgent = false) {
    Op o;
    o.src = kSrcJop;
    o.jkind = kind;
    o.list = kind == kNkProgram ? kMj : kind == kNkErase ? kErase : kRead;
    o.die = d;
    o.pmask = kind == kNkRead ? 1u : 1 + rng() % 15;
    o.pua = kind == kNkRead ? pua_for(d, 0, 1 + rng() % 1000, rng() % 2000, rng() % 4)
                            : pua_for(d, 0, 1 + rng() % 1000, kind == kNkErase ? 0 : rng() % 2000, 0);
    o.opid = uint16_t((kOicJrnl << 13) | (next_jrnl_index++ & 0x1FFF));
    o.ref = uint32_t(rng()) & 0x0FFFFFFF;
    o.refkind = true;
    o.urgent = urgent && kind == kNkProgram;
    return add(o);
  }

  int random_op(int d) {
    unsigned r = rng() % 100;
    if (r < 45) return host_read(d);
    if (r < 55) return gc_read(d);
    if (r < 70) return program(d, 0);
    if (r < 78) return program(d, 1);
    if (r < 84) return program(d, 2, rng() % 4 == 0);
    if (r < 87) return erase(d);
    if (r < 92) return jop(d, kNkRead);
    if (r < 97) return jop(d, kNkProgram, rng() % 4 == 0);
    return jop(d, kNkErase);
  }

  // -------------------------------------------------------------------------
  // Cycle
  // -------------------------------------------------------------------------
  void drive_sources() {
    const Op* cur[kSrcs] = {};
    for (int s = 0; s < kSrcs; s++)
      if (!pending[s].empty() && !in_reset) cur[s] = &ops[pending[s].front()];
    const Op* o;
    // a host read is offered only while its die's hrd_space credit is set
    o = cur[kSrcHrd];
    if (o && !((uint64_t(top->hrd_space) >> o->die) & 1)) o = nullptr;
    top->hrd_valid = o != nullptr;
    top->hrd_pua = o ? o->pua : 0;
    top->hrd_opid = o ? o->opid : 0;
    top->hrd_handle = o ? o->ref : 0;
    o = cur[kSrcPrg];
    top->prg_valid = o != nullptr;
    top->prg_die = o ? o->die : 0;
    top->prg_pmask = o ? o->pmask : 0;
    top->prg_block = o ? (o->pua >> 14) & 0x3FF : 0;
    top->prg_page = o ? (o->pua >> 2) & 0xFFF : 0;
    top->prg_group = o ? o->group : 0;
    top->prg_class = o ? o->pclass : 0;
    top->prg_osb = o ? o->osb : 0;
    top->prg_urgent = o ? o->urgent : 0;
    o = cur[kSrcMjp];
    top->mjp_valid = o != nullptr;
    top->mjp_die = o ? o->die : 0;
    top->mjp_pmask = o ? o->pmask : 0;
    top->mjp_block = o ? (o->pua >> 14) & 0x3FF : 0;
    top->mjp_page = o ? (o->pua >> 2) & 0xFFF : 0;
    top->mjp_group = o ? o->group : 0;
    top->mjp_urgent = o ? o->urgent : 0;
    o = cur[kSrcErs];
    top->ers_valid = o != nullptr;
    top->ers_die = o ? o->die : 0;
    top->ers_block = o ? (o->pua >> 14) & 0x3FF : 0;
    top->ers_pmask = o ? o->pmask : 0;
    top->ers_opid = o ? o->opid : 0;
    o = cur[kSrcJop];
    top->jop_valid = o != nullptr;
    top->jop_kind = o ? o->jkind : 0;
    top->jop_pua = o ? o->pua : 0;
    top->jop_pmask = o ? o->pmask : 0;
    top->jop_ref = o ? o->ref : 0;
    top->jop_opid = o ? o->opid : 0;
    top->jop_urgent = o ? o->urgent : 0;
    o = cur[kSrcGcr];
    top->gcr_valid = o != nullptr;
    top->gcr_pua = o ? o->pua : 0;
    top->gcr_opid = o ? o->opid : 0;
    top->gcr_ref = o ? o->ref : 0;
    top->gcr_kind = 0;
  }

  bool mj_urgent_level = false;

  void drive_env() {
    uint8_t ready = 0, sv = 0;
    for (int c = 0; c < kChannels; c++) {
      bool r = !nand_hold[c] && !pct(p.nand_stall);
      if (r) ready |= 1u << c;
      if (!st_held[c] && !stq[c].empty() && !pct(p.nstat_delay)) st_held[c] = true;
      if (st_held[c]) sv |= 1u << c;
      top->s_nstat_data[c] = st_held[c] ? stq[c].front() : 0;
    }
    top->m_nand_ready = ready;
    top->s_nstat_valid = sv;
    top->hrst_ready = !sink_hold[0] && !pct(p.sink_stall);
    top->pst_ready = !sink_hold[1] && !pct(p.sink_stall);
    top->est_ready = !sink_hold[2] && !pct(p.sink_stall);
    top->jst_ready = !sink_hold[3] && !pct(p.sink_stall);
    top->gst_ready = !sink_hold[4] && !pct(p.sink_stall);
    top->gt_rd_ref = gt_ref(gt_group_q, gt_index_q);
    top->gt_rd_kind = gt_kind(gt_group_q, gt_index_q);
    top->mj_urgent = mj_urgent_level;
  }

  std::function<void(int)> on_accept;

  void step() {
    drive_sources();
    drive_env();
    top->clk = 0;
    top->eval();

    // observe this cycle's transfers
    bool acc[kSrcs] = {top->hrd_valid && top->hrd_ready, top->prg_valid && top->prg_ready,
                       top->ers_valid && top->ers_ready, top->jop_valid && top->jop_ready,
                       top->gcr_valid && top->gcr_ready, top->mjp_valid && top->mjp_ready};
    if (in_reset) {
      if (top->hrd_ready || top->prg_ready || top->ers_ready || top->jop_ready || top->gcr_ready ||
          top->mjp_ready)
        fail(strf("input ready during reset at cycle %llu", (unsigned long long)cycle));
      if (top->s_nstat_ready) fail("s_nstat_ready during reset");
    }
    uint8_t nand_fire = top->m_nand_valid & top->m_nand_ready;
    uint64_t nand_word[kChannels];
    for (int c = 0; c < kChannels; c++)
      nand_word[c] = (uint64_t(top->m_nand_data[2 * c + 1]) << 32) | top->m_nand_data[2 * c];
    uint8_t st_fire = top->s_nstat_valid & top->s_nstat_ready;
    bool sink_fire[5] = {top->hrst_valid && top->hrst_ready, top->pst_valid && top->pst_ready,
                         top->est_valid && top->est_ready, top->jst_valid && top->jst_ready,
                         top->gst_valid && top->gst_ready};
    uint16_t sink_opid[5] = {top->hrst_opid, top->pst_opid, top->est_opid, top->jst_opid,
                             top->gst_opid};
    unsigned sink_status[5] = {top->hrst_status, top->pst_status, top->est_status,
                               top->jst_status, top->gst_status};
    unsigned pst_die = top->pst_die, pst_plane = top->pst_plane, est_die = top->est_die,
             est_plane = top->est_plane;
    unsigned gtg = top->gt_rd_group, gti = top->gt_rd_index;
    // outputs are registers, so they are checked once the first reset edge has passed
    if (in_reset && reset_cycles > 0 && top->m_nand_valid) fail("m_nand_valid during reset");
    if (in_reset) reset_cycles++;

    top->clk = 1;
    top->eval();
    g_ctx->timeInc(1);
    cycle++;
    if (in_reset) return;

    gt_group_q = gtg;
    gt_index_q = gti;

    for (int s = 0; s < kSrcs; s++) {
      if (!acc[s]) continue;
      int idx = pending[s].front();
      pending[s].pop_front();
      Op& o = ops[idx];
      o.seq = next_seq++;
      o.accepted = cycle;
      if (trace) printf("%llu accept src %d die %d list %d opid %04x\n", (unsigned long long)cycle,
                        s, o.die, o.list, o.opid);
      if (by_opid.count(o.opid)) fail(strf("test reused op id %04x", o.opid));
      by_opid[o.opid] = idx;
      if (on_accept) on_accept(idx);
    }
    for (int c = 0; c < kChannels; c++)
      if (nand_fire >> c & 1) {
        if (trace) printf("%llu ch%d beat %016llx\n", (unsigned long long)cycle, c,
                          (unsigned long long)nand_word[c]);
        beat(c, nand_word[c]);
      }
    if (trace)
      for (int c = 0; c < kChannels; c++)
        if (st_fire >> c & 1) printf("%llu ch%d status %08x\n", (unsigned long long)cycle, c, stq[c].front());
    for (int c = 0; c < kChannels; c++) {
      if (st_fire >> c & 1) {
        uint32_t w = stq[c].front();
        auto f = by_opid.find(uint16_t(w));
        if (f != by_opid.end() && ((w >> 16) & 0xF) == kNsProgramFail && group_op(ops[f->second]))
          fence_fail(ops[f->second]);
        stq[c].pop_front();
        st_held[c] = false;
      }
    }
    for (int k = 0; k < 5; k++)
      if (sink_fire[k]) sink(k, sink_opid[k], sink_status[k], pst_die, pst_plane, est_die, est_plane);
    run_dies();
  }

  // -------------------------------------------------------------------------
  // NAND channel model
  // -------------------------------------------------------------------------
  void beat(int c, uint64_t w) {
    unsigned kind = unsigned(w >> 60) & 0xF;
    if (!in_op[c]) {
      head_word[c] = w;
      head_cycle[c] = cycle;
      refs[c].clear();
      unsigned pm = unsigned(w >> 56) & 0xF;
      if (kind == kNkRead) {
        beats_left[c] = 1;
      } else if (kind == kNkProgram) {
        beats_left[c] = 4 * __builtin_popcount(pm);
        if (pm == 0) fail("PROGRAM header with an empty plane mask");
      } else if (kind == kNkErase || kind == kNkSuspend || kind == kNkResume) {
        beats_left[c] = 0;
      } else {
        fail(strf("ch%d header of unknown kind %u", c, kind));
        return;
      }
      if (beats_left[c] == 0) {
        op_complete(c);
      } else {
        in_op[c] = true;
      }
      return;
    }
    if (kind != kNkData) fail(strf("ch%d expected a data beat, got kind %u", c, kind));
    bool last = (w >> 58) & 1;
    beats_left[c]--;
    if (last != (beats_left[c] == 0)) fail(strf("ch%d last flag wrong", c));
    refs[c].push_back({bool((w >> 59) & 1), uint32_t(w)});
    if (beats_left[c] == 0) {
      in_op[c] = false;
      op_complete(c);
    }
  }

  void op_complete(int c) {
    uint64_t w = head_word[c];
    unsigned kind = unsigned(w >> 60) & 0xF;
    unsigned pm = unsigned(w >> 56) & 0xF;
    uint16_t opid = uint16_t(w >> 32);
    uint32_t pua = uint32_t(w);
    int d = int(pua >> 26);
    if (d % kChannels != c) fail(strf("die %d on channel %d", d, c));
    DieModel& dm = die[d];
    uint64_t now = cycle;
    if (kind == kNkSuspend || kind == kNkResume) {
      events.push_back({now, d, kind, -1});
      if (kind == kNkSuspend) {
        if (dm.main >= 0 && !dm.suspended && dm.main_done > now &&
            ops[dm.main].list != kRead) {
          dm.suspended = true;
          dm.remaining = dm.main_done - now;
          dm.resume_pending = false;
          dm.suspends_of_main++;
        }
      } else if (dm.suspended) {
        dm.resume_pending = true;
      }
      return;
    }
    auto it = by_opid.find(opid);
    if (it == by_opid.end()) {
      fail(strf("ch%d dispatch of unknown op id %04x", c, opid));
      return;
    }
    int idx = it->second;
    Op& o = ops[idx];
    if (o.is_dispatched) fail(strf("op %04x dispatched twice", opid));
    o.is_dispatched = true;
    o.dispatched = head_cycle[c];
    events.push_back({head_cycle[c], d, kind, idx});
    o.sent_mask = o.pmask;
    if (kind == kNkProgram && group_op(o)) {
      unsigned left = o.pmask & ~fence_planes(o);
      if (!left)
        fail(strf("program %04x to d%d/b%u mask %x went to NAND past the fence", o.opid, d,
                  block_of(o), o.pmask));
      else if (left != o.pmask) {
        o.sent_mask = left;
        o.stripped = true;
        strips++;
      }
      page_order(o, pm, (pua >> 2) & 0xFFF);
    }
    check_dispatch(idx, kind, pm, pua, c);
    if (kind == kNkErase) {
      fence_erase(d, block_of(o));
      for (unsigned q = 0; q < 4; q++) pages.erase(page_key(d, q, block_of(o)));
    }

    // the die takes it, suspended or idle
    unsigned t = kind == kNkRead ? p.t_read : kind == kNkProgram ? p.t_prog : p.t_erase;
    if (dm.main < 0 && dm.inner < 0) {
      dm.main = idx;
      dm.main_done = now + t;
      dm.suspended = false;
      dm.suspends_of_main = 0;
    } else if (dm.suspended && dm.inner < 0 &&
               (kind == kNkRead || (kind == kNkProgram && ops[dm.main].list == kErase))) {
      dm.inner = idx;
      dm.inner_done = now + t;
    } else {
      fail(strf("%s op %04x to die %d while it is busy", kind == kNkRead ? "READ" : "WRITE", opid,
                d));
    }
  }

  void finish(int idx) {
    Op& o = ops[idx];
    unsigned st = fault ? fault(o) : kNsOk;
    if (st == kNsOk && p.error_rate > 0 && std::uniform_real_distribution<>(0, 1)(rng) < p.error_rate)
      st = o.list == kRead ? kNsUncorrectable : o.list == kErase ? kNsEraseFail : kNsProgramFail;
    o.has_status = true;
    o.status = st;
    unsigned mask = o.sent_mask ? o.sent_mask : o.pmask;
    o.fail_plane = st == kNsOk ? 0 : unsigned(31 - __builtin_clz(mask));
    uint32_t w = o.opid | (st << 16) | (uint32_t(o.die) << 20) | (o.fail_plane << 26);
    stq[o.die % kChannels].push_back(w);
  }

  void run_dies() {
    uint64_t now = cycle;
    for (int d = 0; d < kDies; d++) {
      DieModel& dm = die[d];
      if (dm.inner >= 0 && now >= dm.inner_done) {
        finish(dm.inner);
        dm.inner = -1;
      }
      if (dm.main >= 0 && !dm.suspended && now >= dm.main_done) {
        finish(dm.main);
        dm.main = -1;
      }
      if (dm.suspended && dm.resume_pending && dm.inner < 0) {
        dm.suspended = false;
        dm.resume_pending = false;
        dm.main_done = now + dm.remaining;
      }
    }
  }

  // -------------------------------------------------------------------------
  // Fence model
  // -------------------------------------------------------------------------
  static unsigned block_of(const Op& o) { return (o.pua >> 14) & 0x3FF; }
  static bool group_op(const Op& o) { return o.src == kSrcPrg || o.src == kSrcMjp; }

  FenceSpan* open_fence(int d, unsigned block) {
    auto it = fences.find(die_block(d, block));
    if (it == fences.end() || it->second.empty() || it->second.back().to != UINT64_MAX)
      return nullptr;
    return &it->second.back();
  }

  // a PROGRAM_FAIL of a group program taken from s_nstat
  void fence_fail(const Op& o) {
    pages[page_key(o.die, o.fail_plane, block_of(o))].failed = true;
    FenceSpan* f = open_fence(o.die, block_of(o));
    unsigned bit = 1u << o.fail_plane;
    if (f && (f->planes & bit)) return;
    unsigned planes = bit;
    if (f) {
      f->to = cycle;
      planes |= f->planes;
    } else {
      most_fenced = std::max(most_fenced, ++fenced_now[o.die]);
    }
    fences[die_block(o.die, block_of(o))].push_back({planes, cycle, UINT64_MAX});
  }

  // an erase header of a fenced block ends its fence
  void fence_erase(int d, unsigned block) {
    FenceSpan* f = open_fence(d, block);
    if (!f) return;
    f->to = cycle;
    fenced_now[d]--;
  }

  unsigned fence_planes(const Op& o) {
    FenceSpan* f = open_fence(o.die, block_of(o));
    return f ? f->planes : 0;
  }

  // a group program whose planes were all fenced at some time since it was queued
  bool dropped_since(const Op& o, uint64_t from) {
    auto it = fences.find(die_block(o.die, block_of(o)));
    if (it == fences.end()) return false;
    for (auto& f : it->second)
      if ((f.planes & o.pmask) == o.pmask && f.to >= from) return true;
    return false;
  }

  // Every plane not failed since the block's erase takes the next page, with no gap
  static uint32_t page_key(int d, unsigned plane, unsigned block) {
    return uint32_t(d) << 16 | plane << 12 | block;
  }

  void page_order(const Op& o, unsigned pm, unsigned page) {
    if (!p.sequential) return;
    for (unsigned q = 0; q < 4; q++) {
      if (!(pm >> q & 1)) continue;
      PageTrack& t = pages[page_key(o.die, q, block_of(o))];
      if (t.failed) continue;
      if (t.known && page != t.last + 1)
        fail(strf("program %04x to d%d/p%u/b%u page %u, expected page %u", o.opid, o.die, q,
                  block_of(o), page, t.last + 1));
      t.known = true;
      t.last = page;
    }
  }

  // -------------------------------------------------------------------------
  // Scoreboard
  // -------------------------------------------------------------------------
  void check_dispatch(int idx, unsigned kind, unsigned pm, uint32_t pua, int c) {
    Op& o = ops[idx];
    if (kind != nb_kind(o.list))
      fail(strf("op %04x went out as kind %u, expected %u", o.opid, kind, nb_kind(o.list)));
    if (pm != o.sent_mask)
      fail(strf("op %04x plane mask %x, expected %x", o.opid, pm, o.sent_mask));
    uint32_t want_pua = o.pua;
    if (o.list == kErase && o.src == kSrcErs) want_pua = o.pua & 0xFFFFC000u;
    if (pua != want_pua) fail(strf("op %04x PUA %08x, expected %08x", o.opid, pua, want_pua));
    // data references
    auto& r = refs[c];
    if (o.list == kRead) {
      if (r.size() != 1 || r[0].second != o.ref || r[0].first != o.refkind)
        fail(strf("read %04x data reference wrong", o.opid));
    } else if (kind == kNkProgram) {
      unsigned n = 4 * __builtin_popcount(o.sent_mask);
      if (r.size() != n) fail(strf("program %04x has %zu data beats, expected %u", o.opid, r.size(), n));
      // the group table holds unit u of plane p at index {p, u}
      std::vector<unsigned> slot;
      for (unsigned p = 0; p < 4; p++)
        if (o.sent_mask & (1u << p))
          for (unsigned u = 0; u < 4; u++) slot.push_back(p * 4 + u);
      for (unsigned k = 0; k < r.size() && k < n; k++) {
        bool want_kind = o.src == kSrcJop ? true : gt_kind(o.group, slot[k]);
        uint32_t want_ref = o.src == kSrcJop ? o.ref + k : gt_ref(o.group, slot[k]);
        if (r[k].first != want_kind || r[k].second != want_ref) {
          fail(strf("program %04x unit %u reference %08x/%d, expected %08x/%d", o.opid, k,
                    r[k].second, r[k].first, want_ref, want_kind));
          break;
        }
      }
    }
    // order inside the die: each list first in, first out per source
    for (auto& kv : by_opid) {
      const Op& x = ops[kv.second];
      if (x.die != o.die || x.is_dispatched || &x == &o) continue;
      // a group program wholly fenced is dropped where it stands
      if (group_op(x) && dropped_since(x, x.accepted)) continue;
      if (x.list == o.list && x.src == o.src && x.seq < o.seq)
        fail(strf("op %04x passed older %04x of the same list on die %d", o.opid, x.opid, o.die));
      if (o.list == kErase && x.list == kRead && x.seq < o.seq)
        fail(strf("erase %04x passed older read %04x on die %d", o.opid, x.opid, o.die));
    }
  }

  void sink(int k, uint16_t opid, unsigned st, unsigned pdie, unsigned pplane, unsigned edie,
            unsigned eplane) {
    static const unsigned cls[5] = {kOicHostRead, kOicProgram, kOicErase, kOicJrnl, kOicGcRead};
    status_by_dest[k]++;
    if ((opid >> 13) != cls[k]) fail(strf("status %04x on the wrong port %d", opid, k));
    auto it = by_opid.find(opid);
    if (it == by_opid.end()) {
      fail(strf("status for unknown op id %04x", opid));
      return;
    }
    Op& o = ops[it->second];
    if (st == kNsAbort) {
      aborts++;
      if (k != 1 || !group_op(o)) fail(strf("ABORT status for %04x, not a group program", opid));
      if (o.is_dispatched) {
        // a stripped program's NAND OK comes back as ABORT
        if (!o.stripped)
          fail(strf("ABORT status for %04x, which went to NAND with its whole mask", opid));
        if (!o.has_status || o.status != kNsOk)
          fail(strf("ABORT status for stripped %04x, NAND status %u", opid, o.status));
        if (pdie != unsigned(o.die)) fail(strf("ABORT status die %u for %04x", pdie, opid));
      } else {
        if (!dropped_since(o, o.accepted))
          fail(strf("ABORT status for %04x to d%d/b%u mask %x, which no fence covered", opid,
                    o.die, block_of(o), o.pmask));
        if (pdie != unsigned(o.die) || !((o.pmask >> pplane) & 1))
          fail(strf("ABORT status die/plane %u/%u for %04x", pdie, pplane, opid));
        o.has_status = true;
      }
      o.status = st;
    } else {
      if (o.stripped && st == kNsOk)
        fail(strf("OK status for %04x, which went to NAND without its fenced planes", opid));
      if (!o.has_status) fail(strf("status for %04x before the NAND gave one", opid));
      if (st != o.status) fail(strf("status %u for %04x, expected %u", st, opid, o.status));
      if (k == 1 && (pdie != unsigned(o.die) || pplane != o.fail_plane))
        fail(strf("program status die/plane %u/%u for %04x", pdie, pplane, opid));
    }
    if (k == 2 && (edie != unsigned(o.die) || eplane != o.fail_plane))
      fail(strf("erase status die/plane %u/%u for %04x", edie, eplane, opid));
    o.status_seen = true;
    if (o.src == kSrcPrg || o.src == kSrcMjp) groups_used.erase(o.group);
    if (o.src == kSrcErs) sbs_used.erase((o.pua >> 14) & 0x3FF);
    by_opid.erase(it);
  }

  bool idle() const {
    for (auto& q : pending)
      if (!q.empty()) return false;
    return by_opid.empty();
  }

  bool drain(uint64_t limit) {
    uint64_t end = cycle + limit;
    while (cycle < end) {
      step();
      if (idle()) return true;
    }
    return false;
  }

  void run(uint64_t n) {
    for (uint64_t i = 0; i < n; i++) step();
  }

  int count_events(int d, unsigned kind, uint64_t from = 0) const {
    int n = 0;
    for (auto& e : events)
      if (e.die == d && e.kind == kind && e.cycle >= from) n++;
    return n;
  }

  const Event* first_event(int d, unsigned kind, uint64_t from = 0) const {
    for (auto& e : events)
      if (e.die == d && e.kind == kind && e.cycle >= from) return &e;
    return nullptr;
  }
};

// ---------------------------------------------------------------------------
// Tests
// ---------------------------------------------------------------------------
void report(const char* name, const std::string& extra = "") {
  if (g_ctx->errorCount() > 0) fail(strf("%d assertion failures", g_ctx->errorCount()));
  if (g_fail.empty()) {
    printf("RESULT sched/%s PASS%s%s\n", name, extra.empty() ? "" : " ", extra.c_str());
  } else {
    printf("RESULT sched/%s FAIL %s\n", name, g_fail.c_str());
    g_failed_tests++;
  }
  fflush(stdout);
  g_fail.clear();
  g_ctx->errorCount(0);
}

void test_idle_latency() {
  Params p;
  Env e(p);
  e.run(5);
  unsigned worst = 0;
  for (int d = 0; d < kDies; d += 9) {
    int idx = e.host_read(d);
    e.run(12);
    const Op& o = e.ops[idx];
    if (!o.is_dispatched) {
      fail(strf("read to idle die %d not dispatched in 12 cycles", d));
      break;
    }
    unsigned lat = unsigned(o.dispatched - o.accepted);
    worst = std::max(worst, lat);
  }
  if (!e.drain(2000)) fail("reads did not complete");
  printf("MEASURE sched/idle_latency hrd acceptance to header beat on m_nand: %u cycles\n", worst);
  if (worst > 7) fail(strf("latency %u cycles, budget 7", worst));
  report("idle_latency", strf("(%u cycles)", worst));
}

void random_traffic(const char* name, Params p, uint64_t cycles, int load_pct) {
  Env e(p);
  e.run(4);
  uint64_t end = e.cycle + cycles;
  size_t accepted_before = 0;
  while (e.cycle < end) {
    for (int s = 0; s < kSrcs; s++) {
      if (e.pending[s].size() < 2 && e.pct(load_pct)) {
        int d = int(e.rng() % unsigned(p.dies));
        if (s == kSrcHrd) e.host_read(d);
        if (s == kSrcGcr) e.gc_read(d);
        if (s == kSrcPrg) e.program(d, unsigned(e.rng() % 2), e.rng() % 5 == 0);
        if (s == kSrcMjp) e.program(d, 2, e.rng() % 5 == 0);
        if (s == kSrcErs) e.erase(d);
        if (s == kSrcJop) e.jop(d, e.rng() % 3 == 0 ? kNkRead : e.rng() % 2 ? kNkProgram : kNkErase,
                                e.rng() % 3 == 0);
      }
    }
    e.mj_urgent_level = (e.cycle / 5000) % 4 == 3;
    e.step();
  }
  e.mj_urgent_level = false;
  if (!e.drain(400000)) fail(strf("traffic did not drain: %zu ops in flight", e.by_opid.size()));
  size_t n = 0;
  for (auto& o : e.ops)
    if (o.status_seen) n++;
  (void)accepted_before;
  if (p.sequential && e.aborts == 0) fail("no program met a fence");
  if (p.sequential && e.strips == 0) fail("no program was sent without its fenced planes");
  if (p.sequential && e.most_fenced < 3)
    fail(strf("at most %u blocks of one die were fenced at once", e.most_fenced));
  report(name, e.aborts ? strf("(%zu operations, %u aborts, %u stripped, at most %u blocks of a "
                               "die fenced at once)",
                               n, e.aborts, e.strips, e.most_fenced)
                        : strf("(%zu operations)", n));
}

void test_reads_first() {
  Params p;
  p.t_read = 300;
  p.suspend_wait = 60000;
  p.starve_limit = 60000;
  Env e(p);
  e.run(4);
  int r0 = e.host_read(3);
  e.run(20);
  int pr = e.program(3, 0);
  e.run(10);
  int r1 = e.host_read(3);
  int r2 = e.gc_read(3);
  if (!e.drain(5000)) fail("did not drain");
  const Op &a = e.ops[r0], &b = e.ops[pr], &c1 = e.ops[r1], &c2 = e.ops[r2];
  if (!(a.dispatched < c1.dispatched && c1.dispatched < b.dispatched && c2.dispatched < b.dispatched))
    fail(strf("order R0 %llu R1 %llu R2 %llu P %llu: the program passed queued reads",
              (unsigned long long)a.dispatched, (unsigned long long)c1.dispatched,
              (unsigned long long)c2.dispatched, (unsigned long long)b.dispatched));
  report("reads_first");
}

void test_suspend_resume() {
  Params p;
  p.t_prog = 5000;
  p.t_read = 100;
  p.suspend_wait = 150;
  p.suspend_limit = 700;
  Env e(p);
  e.run(4);
  // reads drain: resume follows the last read
  int pr = e.program(5, 0);
  e.run(50);
  int r = e.host_read(5);
  e.run(1);
  uint64_t t_read = e.cycle;
  e.run(600);
  const Event* s = e.first_event(5, kNkSuspend);
  const Op& ro = e.ops[r];
  if (!s) {
    fail("no SUSPEND for a read waiting behind a program");
  } else {
    long wait = long(s->cycle) - long(t_read);
    if (wait < long(p.suspend_wait) || wait > long(p.suspend_wait) + 12)
      fail(strf("SUSPEND %ld cycles after the read queued, limit %u", wait, p.suspend_wait));
    if (!ro.is_dispatched || ro.dispatched < s->cycle) fail("read not dispatched after SUSPEND");
  }
  const Event* res = e.first_event(5, kNkResume);
  if (!res || !ro.has_status) {
    fail("no RESUME after the reads drained");
  } else if (res->cycle < ro.dispatched + p.t_read || res->cycle > ro.dispatched + p.t_read + 16) {
    fail(strf("RESUME at %llu, read done at %llu", (unsigned long long)res->cycle,
              (unsigned long long)(ro.dispatched + p.t_read)));
  }
  if (!e.drain(20000)) fail("did not drain");
  if (!e.ops[pr].status_seen) fail("program lost");

  // reads keep coming: resume at the suspend limit
  int pr2 = e.program(13, 1);
  e.run(40);
  uint64_t from = e.cycle;
  uint64_t stop = e.cycle + 3000;
  while (e.cycle < stop) {
    if (e.pending[kSrcHrd].empty()) e.host_read(13);
    e.step();
  }
  const Event* s2 = e.first_event(13, kNkSuspend, from);
  const Event* r2 = e.first_event(13, kNkResume, from);
  if (!s2 || !r2) {
    fail("no SUSPEND/RESUME under a steady read stream");
  } else {
    long held = long(r2->cycle) - long(s2->cycle);
    if (held < long(p.suspend_limit) || held > long(p.suspend_limit + p.t_read + 20))
      fail(strf("suspended for %ld cycles, limit %u", held, p.suspend_limit));
  }
  if (!e.drain(60000)) fail("did not drain");
  (void)pr2;
  report("suspend_resume");
}

void test_starvation() {
  Params p;
  p.t_read = 80;
  p.t_prog = 300;
  p.suspend_wait = 60000;
  p.starve_limit = 900;
  Env e(p);
  e.run(4);
  for (int i = 0; i < 4; i++) e.host_read(7);
  e.run(30);
  int pr = e.program(7, 0);
  int er = -1;
  uint64_t stop = e.cycle + 6000;
  while (e.cycle < stop) {
    if (e.pending[kSrcHrd].size() < 2) e.host_read(7);
    if (e.ops[pr].is_dispatched && er < 0) er = e.erase(7);
    e.step();
  }
  const Op& o = e.ops[pr];
  if (!o.is_dispatched) {
    fail("program starved by reads");
  } else {
    long waited = long(o.dispatched) - long(o.accepted);
    // the bound: the limit, plus the read running when it expires
    if (waited > long(p.starve_limit + p.t_read + 40))
      fail(strf("program waited %ld cycles, limit %u", waited, p.starve_limit));
  }
  if (er >= 0) {
    const Op& x = e.ops[er];
    if (!x.is_dispatched) fail("erase starved by reads");
    else if (long(x.dispatched - x.accepted) > long(p.starve_limit + p.t_read * 14 + 60))
      fail(strf("erase waited %ld cycles", long(x.dispatched - x.accepted)));
  }
  if (!e.drain(40000)) fail("did not drain");
  report("starvation");
}

void test_urgent() {
  Params p;
  p.t_read = 200;
  p.t_prog = 3000;
  p.t_erase = 8000;
  p.suspend_wait = 100;
  p.suspend_limit = 400;
  p.urgent_suspends = 2;
  p.starve_limit = 60000;
  Env e(p);
  e.run(4);
  // urgent group ahead of queued reads
  e.host_read(11);
  e.run(20);
  int ra = e.host_read(11);
  int rb = e.host_read(11);
  e.run(20);
  int u = e.program(11, 2, true);
  if (!e.drain(20000)) fail("did not drain");
  if (!(e.ops[u].dispatched < e.ops[ra].dispatched && e.ops[u].dispatched < e.ops[rb].dispatched))
    fail("urgent group did not go ahead of queued reads");

  // mj_urgent makes a queued map/journal group urgent
  e.host_read(19);
  e.run(20);
  int rc = e.host_read(19);
  e.run(5);
  int m = e.jop(19, kNkProgram, false);
  e.run(5);
  e.mj_urgent_level = true;
  if (!e.drain(20000)) fail("did not drain");
  e.mj_urgent_level = false;
  if (!(e.ops[m].dispatched < e.ops[rc].dispatched))
    fail("map/journal group under mj_urgent did not pass the queued read");

  // urgent group suspends a running erase and runs inside the suspension
  int er = e.erase(27);
  e.run(100);
  uint64_t from = e.cycle;
  int u2 = e.program(27, 2, true);
  e.run(200);
  const Event* s = e.first_event(27, kNkSuspend, from);
  if (!s || s->cycle > e.ops[u2].accepted + 12) fail("urgent group did not suspend the erase promptly");
  if (!e.ops[u2].is_dispatched) fail("urgent group not dispatched inside the erase suspension");
  if (!e.drain(40000)) fail("did not drain");
  if (!e.ops[er].status_seen) fail("suspended erase lost");

  // reads suspend an urgent program at most reg_urgent_suspends times
  int u3 = e.program(35, 2, true);
  e.run(30);
  uint64_t stop = e.cycle + 9000;
  while (e.cycle < stop && !e.ops[u3].has_status) {
    if (e.pending[kSrcHrd].empty()) e.host_read(35);
    e.step();
  }
  unsigned n = e.die[35].main == u3 ? e.die[35].suspends_of_main : 0;
  int sus = 0;
  for (auto& ev : e.events)
    if (ev.die == 35 && ev.kind == kNkSuspend && ev.cycle >= e.ops[u3].dispatched &&
        (!e.ops[u3].has_status || ev.cycle < e.ops[u3].dispatched + 20000))
      sus++;
  (void)n;
  if (sus > int(p.urgent_suspends))
    fail(strf("urgent program suspended %d times, limit %u", sus, p.urgent_suspends));
  if (sus == 0) fail("urgent program never suspended for reads");
  if (!e.drain(60000)) fail("did not drain");

  // a host program that holds the die while an urgent group waits is held to the same bound
  int h = e.program(43, 0, false);
  int u4 = -1;
  uint64_t h_end = 0;
  stop = e.cycle + 40000;
  while (e.cycle < stop && !(u4 >= 0 && e.ops[u4].has_status)) {
    if (e.pending[kSrcHrd].empty()) e.host_read(43);
    if (u4 < 0 && e.ops[h].is_dispatched && e.cycle > e.ops[h].dispatched + 600) u4 = e.program(43, 2, true);
    e.step();
    if (!h_end && e.ops[h].has_status) h_end = e.cycle;
  }
  int held = 0;
  if (u4 < 0 || !e.ops[u4].has_status) fail("urgent group behind a suspended host program never finished");
  else {
    for (auto& ev : e.events)
      if (ev.die == 43 && ev.kind == kNkSuspend && ev.cycle > e.ops[u4].accepted && ev.cycle < h_end) held++;
    if (held > int(p.urgent_suspends))
      fail(strf("host program ahead of an urgent group suspended %d times, limit %u", held, p.urgent_suspends));
  }
  if (!e.drain(60000)) fail("did not drain");

  // an urgent group for a die that host reads keep full still gets in
  e.program(21, 0);
  for (int i = 0; i < 3; i++) e.program(21, 0);
  int u5 = -1;
  uint64_t start = e.cycle;
  stop = e.cycle + 40000;
  while (e.cycle < stop && !(u5 >= 0 && e.ops[u5].is_dispatched)) {
    if (e.pending[kSrcHrd].empty()) e.host_read(21);
    if (u5 < 0 && e.cycle > start + 2000) u5 = e.program(21, 2, true);
    e.step();
  }
  long wait5 = (u5 >= 0 && e.ops[u5].is_dispatched) ? long(e.ops[u5].dispatched - e.ops[u5].accepted) : -1;
  long bound5 = long(3 * p.t_prog + 4 * p.suspend_limit + 10 * p.t_read);
  if (wait5 < 0 || wait5 > bound5)
    fail(strf("urgent group for a die full of host reads waited %ld cycles, bound %ld", wait5, bound5));
  if (!e.drain(60000)) fail("did not drain");
  report("urgent", strf("(%d suspends of the urgent program, %d of a host program ahead of one, "
                        "%ld cycles for a group to a die full of host reads)",
                        sus, held, wait5));
}

void test_share() {
  Params p;
  p.t_prog = 100;
  p.host_share = 3;
  p.map_share = 2;
  Env e(p);
  e.run(4);
  std::vector<int> order;
  e.on_accept = nullptr;
  uint64_t stop = e.cycle + 8000;
  while (e.cycle < stop) {
    if (e.pending[kSrcPrg].empty()) {
      unsigned cls = (e.rng() % 2) ? 0 : 1;
      // keep both classes queued: count what is waiting on the die
      int host_q = 0, gc_q = 0;
      for (auto& kv : e.by_opid) {
        const Op& x = e.ops[kv.second];
        if (x.die == 9 && !x.is_dispatched && x.list == kHost) host_q++;
        if (x.die == 9 && !x.is_dispatched && x.list == kGc) gc_q++;
      }
      cls = host_q <= gc_q ? 0 : 1;
      e.program(9, cls);
    }
    e.step();
  }
  if (!e.drain(40000)) fail("did not drain");
  int host = 0, gc = 0;
  for (auto& ev : e.events) {
    // both classes stay queued only until the feed stops
    if (ev.die != 9 || ev.op < 0 || ev.cycle < 1000 || ev.cycle > stop - 600) continue;
    if (e.ops[ev.op].list == kHost) host++;
    if (e.ops[ev.op].list == kGc) gc++;
  }
  double ratio = gc ? double(host) / gc : 0;
  if (gc == 0 || ratio < 2.6 || ratio > 3.4)
    fail(strf("host/GC grants %d/%d, share %u", host, gc, p.host_share));
  report("share", strf("(host %d, GC %d)", host, gc));
}

void test_erase_fence() {
  Params p;
  p.t_read = 150;
  p.starve_limit = 0;
  Env e(p);
  e.run(4);
  int r1 = e.host_read(2);
  e.run(1);
  // the second host read waits for the credit of die 2
  int r2 = e.host_read(2);
  for (int i = 0; i < 20 && e.ops[r2].seq == 0; i++) e.run(1);
  int r3 = e.gc_read(2);
  e.run(1);
  int er = e.erase(2);
  e.run(1);
  int r4 = e.host_read(2);
  if (!e.drain(10000)) fail("did not drain");
  const Op& x = e.ops[er];
  for (int r : {r1, r2, r3})
    if (e.ops[r].dispatched > x.dispatched) fail("erase passed an older read");
  (void)r4;
  // the same with the erase and the reads from the journal source
  int j1 = e.jop(10, kNkRead);
  e.run(1);
  int j2 = e.jop(10, kNkRead);
  e.run(1);
  int je = e.jop(10, kNkErase);
  if (!e.drain(10000)) fail("did not drain");
  if (e.ops[j1].dispatched > e.ops[je].dispatched || e.ops[j2].dispatched > e.ops[je].dispatched)
    fail("journal erase passed an older read");
  report("erase_fence");
}

bool top_space(Env& e, int d) { return (e.top->hrd_space >> d) & 1; }

void test_full_die() {
  Params p;
  p.t_prog = 6000;
  p.t_read = 50;
  p.suspend_wait = 60000;
  p.starve_limit = 60000;
  Env e(p);
  e.run(4);
  e.program(0, 0);
  e.run(20);
  for (int i = 0; i < 12; i++) e.host_read(0);
  for (int i = 0; i < 3; i++) e.program(0, 0);
  e.jop(0, kNkProgram);
  e.run(120);
  int queued = 0;
  for (auto& kv : e.by_opid)
    if (e.ops[kv.second].die == 0 && !e.ops[kv.second].is_dispatched) queued++;
  if (queued != 16) fail(strf("die 0 holds %d queued entries, expected 16", queued));
  if (top_space(e, 0)) fail("hrd_space[0] set with 12 reads queued");
  // one more read and program wait while other dies run
  int extra_read = e.host_read(0);
  int extra_prog = e.program(0, 0);
  // a host program behind it waits too, and a map/journal group on its own port does not
  int behind = e.program(9, 0);
  int mj = e.program(9, 2, true);
  uint64_t stop = e.cycle + 3000;
  int others = 0;
  while (e.cycle < stop) {
    if (e.pending[kSrcGcr].empty()) {
      e.gc_read(1 + int(e.rng() % 63));
      others++;
    }
    e.step();
  }
  // the program may wait in the source slice, but never enters the full queue
  if (e.ops[extra_read].seq != 0) fail("host read accepted without hrd_space");
  if (e.ops[extra_prog].is_dispatched) fail("program for the full die went out");
  if (e.ops[behind].is_dispatched) fail("host program passed the one waiting for the full die");
  if (!e.ops[mj].is_dispatched || e.ops[mj].dispatched > e.ops[mj].accepted + 200)
    fail("map/journal group waited behind a host program for the full die");
  int done_other = 0;
  for (auto& o : e.ops)
    if (o.die != 0 && o.status_seen) done_other++;
  if (done_other < 20) fail(strf("other dies starved: %d reads done", done_other));
  if (!e.drain(200000)) fail("did not drain");
  report("full_die", strf("(%d reads on other dies while die 0 was full)", done_other));
}

void test_nstat_errors() {
  Params p;
  p.t_read = 40;
  p.t_prog = 120;
  p.t_erase = 200;
  p.error_rate = 0.3;
  Env e(p);
  e.run(4);
  // hold the program sink shut while reads flow on every channel
  e.sink_hold[1] = true;
  for (int d : {0, 1, 8, 9}) e.program(d, 0);
  e.run(400);
  int reads = 0;
  uint64_t stop = e.cycle + 2000;
  while (e.cycle < stop) {
    if (e.pending[kSrcHrd].empty()) e.host_read(2 + int(e.rng() % 6) + 8 * int(e.rng() % 8));
    e.step();
  }
  for (auto& o : e.ops)
    if (o.list == kRead && o.status_seen) reads++;
  if (reads < 50) fail(strf("only %d reads completed while the program sink was held", reads));
  e.sink_hold[1] = false;
  uint64_t stop2 = e.cycle + 20000;
  while (e.cycle < stop2) {
    for (int s = 0; s < kSrcs; s++)
      if (e.pending[s].empty() && e.pct(20)) e.random_op(int(e.rng() % kDies));
    e.step();
  }
  if (!e.drain(200000)) fail("did not drain");
  unsigned errs = 0;
  for (auto& o : e.ops)
    if (o.status_seen && o.status != kNsOk) errs++;
  if (errs == 0) fail("no error statuses were exercised");
  report("nstat_errors", strf("(%u error statuses, %d reads past a held sink)", errs, reads));
}

// A PROGRAM_FAIL fences its block on its die: a queued group program that meets a failed
// plane goes to NAND without it and comes back as ABORT, or never reaches NAND when no plane is
// left, while other planes, blocks, dies and journal programs go on. A second failure adds its
// plane, every context of a die keeps its failed block fenced at once, an erase ends the fence
// of its block alone, and a context's failure in a newer block leaves the others in place.
void test_fence() {
  Params p;
  p.t_prog = 400;
  Env e(p);
  e.run(4);
  std::set<int> fail_ops;
  e.fault = [&](const Op& o) { return fail_ops.count(int(&o - &e.ops[0])) ? kNsProgramFail : kNsOk; };
  auto aborted = [&](int i) { return e.ops[i].status_seen && e.ops[i].status == kNsAbort; };
  auto issued = [&](int i) { return e.ops[i].is_dispatched && e.ops[i].status_seen; };
  std::vector<int> want_abort, want_issue, failing;
  std::vector<std::pair<int, unsigned>> want_strip;
  auto strip = [&](int i, unsigned mask) {
    want_abort.push_back(i);
    want_strip.push_back({i, mask});
  };
  // a program of context c (its class follows the context) that fails on its top plane
  auto failing_program = [&](int d, unsigned c, unsigned mask, unsigned blk) {
    int i = e.program(d, Env::context_class(c), false, mask, blk, int(c));
    fail_ops.insert(i);
    failing.push_back(i);
    return i;
  };
  auto prog = [&](int d, unsigned c, unsigned mask, unsigned blk) {
    return e.program(d, Env::context_class(c), false, mask, blk, int(c));
  };

  // the failing program runs while the rest queue behind it
  failing_program(5, 0, 0x6, 100);
  e.run(40);
  want_abort.push_back(prog(5, 0, 0x4, 100));
  want_issue.push_back(prog(5, 0, 0x3, 100));
  strip(prog(5, 0, 0xF, 100), 0xB);
  want_issue.push_back(prog(5, 1, 0x4, 101));
  want_issue.push_back(prog(13, 0, 0x4, 100));
  want_issue.push_back(prog(6, 4, 0x4, 100));
  if (!e.drain(20000)) fail("first round did not drain");

  // a second failure in the block adds plane 1
  failing_program(5, 0, 0x3, 100);
  e.run(40);
  want_abort.push_back(prog(5, 0, 0x2, 100));
  want_abort.push_back(prog(5, 0, 0x4, 100));
  want_issue.push_back(prog(5, 0, 0x1, 100));
  if (!e.drain(20000)) fail("second round did not drain");

  // an erase of the block ends the fence
  int er = e.erase(5, 100);
  failing.push_back(er);
  e.run(10);
  want_issue.push_back(prog(5, 0, 0x6, 100));
  if (!e.drain(20000)) fail("erase round did not drain");

  // Failures in two blocks with groups for both still queued: the second failure leaves the
  // first block fenced.
  failing_program(5, 1, 0x1, 300);
  failing_program(5, 4, 0x8, 400);
  e.run(10);
  strip(prog(5, 1, 0x3, 300), 0x2);
  strip(prog(5, 4, 0x9, 400), 0x1);
  want_abort.push_back(prog(5, 1, 0x1, 300));
  want_abort.push_back(prog(5, 4, 0x8, 400));
  if (!e.drain(20000)) fail("two-block round did not drain");

  // every other context of the die fails in a block of its own, seven fenced blocks at once
  const unsigned others[] = {0, 2, 3, 5, 6};
  for (unsigned c : others) failing_program(5, c, 0x2, 500 + c);
  if (!e.drain(20000)) fail("seven-block round did not drain");
  for (unsigned c : others) {
    want_abort.push_back(prog(5, c, 0x2, 500 + c));
    strip(prog(5, c, 0x6, 500 + c), 0x4);
  }
  want_abort.push_back(prog(5, 1, 0x1, 300));
  want_abort.push_back(prog(5, 4, 0x8, 400));
  // journal programs are not group programs and never meet a fence
  int j = e.jop(5, kNkProgram);
  e.ops[j].pua = e.pua_for(5, 0, 400, 7, 0);
  e.ops[j].pmask = 0x8;
  want_issue.push_back(j);
  if (!e.drain(20000)) fail("fenced-die round did not drain");

  // an erase frees the fence of its block only
  int er2 = e.erase(5, 300);
  failing.push_back(er2);
  e.run(10);
  want_issue.push_back(prog(5, 1, 0x1, 300));
  want_abort.push_back(prog(5, 4, 0x8, 400));
  want_abort.push_back(prog(5, 6, 0x2, 506));
  if (!e.drain(20000)) fail("second erase round did not drain");

  // A context that fails in a newer block gives up the fence of its older one, which it never
  // programs again. The other contexts keep theirs.
  failing_program(5, 4, 0x1, 410);
  e.run(40);
  want_abort.push_back(prog(5, 4, 0x1, 410));
  strip(prog(5, 4, 0x3, 410), 0x2);
  want_abort.push_back(prog(5, 5, 0x2, 505));
  want_abort.push_back(prog(5, 0, 0x2, 500));
  if (!e.drain(20000)) fail("replacement round did not drain");

  // a stripped program that fails stays a PROGRAM_FAIL and adds its plane
  failing_program(5, 0, 0x1, 600);
  e.run(40);
  int p17 = failing_program(5, 0, 0x3, 600);
  strip(prog(5, 0, 0x7, 600), 0x4);
  want_abort.push_back(prog(5, 0, 0x3, 600));
  if (!e.drain(20000)) fail("last round did not drain");
  if (!e.ops[p17].stripped || e.ops[p17].status != kNsProgramFail || e.ops[p17].fail_plane != 1)
    fail("stripped program with a NAND failure did not fail on plane 1");

  for (int i : want_abort)
    if (!aborted(i)) fail(strf("program %04x to a fenced plane was not aborted", e.ops[i].opid));
  for (int i : want_issue)
    if (!issued(i)) fail(strf("program %04x outside the fence did not reach NAND", e.ops[i].opid));
  for (auto& w : want_strip)
    if (e.ops[w.first].sent_mask != w.second || !e.ops[w.first].is_dispatched)
      fail(strf("program %04x went to NAND with mask %x, expected %x", e.ops[w.first].opid,
                e.ops[w.first].sent_mask, w.second));
  for (int i : failing)
    if (!issued(i)) fail(strf("op %04x did not reach NAND", e.ops[i].opid));
  if (e.most_fenced < 7) fail(strf("at most %u blocks of die 5 fenced at once", e.most_fenced));
  report("fence", strf("(%u aborts, %u stripped, %u blocks of one die fenced at once)", e.aborts,
                       e.strips, e.most_fenced));
}

void test_reset() {
  Params p;
  p.nand_stall = 20;
  p.nstat_delay = 20;
  p.sink_stall = 20;
  p.t_prog = 300;
  Env e(p);
  e.run(4);
  for (int round = 0; round < 4; round++) {
    uint64_t stop = e.cycle + 2000 + e.rng() % 3000;
    while (e.cycle < stop) {
      for (int s = 0; s < kSrcs; s++)
        if (e.pending[s].size() < 2 && e.pct(30)) e.random_op(int(e.rng() % kDies));
      e.step();
    }
    e.lose_state();
    e.reset(3 + int(e.rng() % 5));
    // a read in the first cycle after reset
    int r = e.host_read(int(e.rng() % kDies));
    if (!e.drain(100000)) fail("traffic after reset did not drain");
    if (!e.ops[r].status_seen) fail("first read after reset lost");
  }
  report("reset_midtraffic");
}

}  // namespace

int main(int argc, char** argv) {
  g_argc = argc;
  g_argv = argv;
  std::string only = argc > 1 && argv[argc - 1][0] != '+' ? argv[argc - 1] : "";
  auto want = [&](const char* n) { return only.empty() || only == n; };

  if (want("idle_latency")) test_idle_latency();
  if (want("ordering")) {
    Params p;
    p.seed = 11;
    random_traffic("ordering", p, 60000, 30);
  }
  if (want("reads_first")) test_reads_first();
  if (want("suspend_resume")) test_suspend_resume();
  if (want("starvation")) test_starvation();
  if (want("urgent")) test_urgent();
  if (want("share")) test_share();
  if (want("erase_fence")) test_erase_fence();
  if (want("full_die")) test_full_die();
  if (want("nstat_errors")) test_nstat_errors();
  if (want("backpressure")) {
    Params p;
    p.seed = 23;
    p.nand_stall = 60;
    p.nstat_delay = 40;
    p.sink_stall = 50;
    p.t_read = 30;
    p.t_prog = 100;
    p.t_erase = 150;
    random_traffic("backpressure", p, 40000, 40);
  }
  if (want("reset_midtraffic")) test_reset();
  if (want("fence")) test_fence();
  if (want("fence_random")) {
    // Sixteen dies, so the queues stay deep and failures fence blocks that later programs
    // and erases meet, with several contexts of a die fenced at once.
    Params p;
    p.seed = 31;
    p.dies = 16;
    p.error_rate = 0.08;
    p.nand_stall = 20;
    p.nstat_delay = 20;
    p.sink_stall = 30;
    p.t_read = 40;
    p.t_prog = 150;
    p.t_erase = 300;
    p.sequential = true;
    random_traffic("fence_random", p, 40000, 40);
  }

  return g_failed_tests ? 1 : 0;
}
