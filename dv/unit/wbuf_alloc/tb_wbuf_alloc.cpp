// Write-buffer and allocator unit test: models of cmd_in, gc, mapc, trim, sbt, sched, jrnl and DDR
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vtb_wbuf_alloc.h"
#include "verilated.h"

static Vtb_wbuf_alloc* dut;
static std::mt19937_64 rng;
static uint64_t cyc;
static bool failed;
static std::string reason;
// Cycle watchdog: no test runs longer than this, so a hang ends as a failure.
// The longest passing test takes under 100,000 cycles.
static const uint64_t TEST_CYCLE_LIMIT = 1500000;
static uint64_t test_start;
static const char* test_name = "";

#define CHECK(cond, ...)                                    \
  do {                                                      \
    if (!(cond) && !failed) {                               \
      char buf_[256];                                       \
      snprintf(buf_, sizeof buf_, __VA_ARGS__);             \
      failed = true;                                        \
      reason = std::string(buf_) + " @" + std::to_string(cyc); \
    }                                                       \
  } while (0)

// map values and PUA fields
static const uint32_t UNMAPPED = 0xFFFFFFFFu;
static bool is_special(uint32_t v) { return ((v >> 2) & 0xFFF) == 0xFFF; }
static bool is_bufres(uint32_t v) { return is_special(v) && (v >> 24) == 0; }
static bool is_nand(uint32_t v) { return !is_special(v); }
static uint32_t bufres(uint32_t s) { return ((s >> 2) << 14) | (0xFFFu << 2) | (s & 3); }
static uint32_t slot_of(uint32_t v) { return (((v >> 14) & 0x3FF) << 2) | (v & 3); }
static int sb_of(uint32_t v) { return (v >> 14) & 0x3FF; }
static uint32_t make_pua(int die, int plane, int block, int page, int unit) {
  return (uint32_t(die) << 26) | (uint32_t(plane) << 24) | (uint32_t(block) << 14) |
         (uint32_t(page) << 2) | uint32_t(unit);
}

static double urand() { return std::uniform_real_distribution<double>(0, 1)(rng); }
static uint32_t rnd(uint32_t n) { return n ? uint32_t(rng() % n) : 0; }
static bool chance(double p) { return urand() < p; }

// map-cache op codes and clients
enum { MOP_UPDATE = 1, MOP_CAS = 2, MOP_UNMAP = 3, MOP_GC_CAS = 10 };
enum { MCL_HOST = 0, MCL_WBUF = 1, MCL_TRIM = 2 };
static const uint32_t PAD_HANDLE = 0xBFFF0000u;
static const uint32_t P2L_BASE = 0x0200000u;
static const uint32_t P2L_SUM = 0xFFFFFFFDu;
static const uint32_t GC_FIRST = 3840;  // GC share: the top 256 slots
static const int ERASE_MARK = -1;       // an erase status in the status stream
static const int GOT_ERASING = 1 << 30; // got waits for the erase status
enum { WCO_INC = 0, WCO_DEC = 1, WCO_FLIP = 2, WCO_LAND = 3, WCO_MISS = 4 };
enum { TKC_HOST = 0, TKC_GC = 1, TKC_MJ = 2 };

struct Cfg {
  int dies = 8, planes = 4, pages = 4;
  int timeout = 400;
  double ready = 1.0;      // probability each ready or valid of the environment is high
  double pfail = 0.0;      // program failure per group
  double mjfail = 0.0;     // program failure per map/journal group
  double trim = 0.0;       // trims per host write
  int drop_delay = 40;     // largest delay of a trim drop after its UNMAP result
  int writes = 2000;
  int gmis = 300;
  int jal = 0;
  int pool = 60;
  double bad = 0.05;       // bad (die, plane) probability
  bool bad_die = true;     // one die of some superblocks fully bad
  int prog_min = 30, prog_max = 300;
  int max_cycles = 400000;
  bool hold_pool = false;  // free pool starts empty and opens later
  int host_floor = 0;      // host takes refused while the pool holds this many or fewer
  int gc_floor = 0;        // GC takes refused while the pool holds this many or fewer
  bool pv_checks = true;
  int streams = 16;
  std::set<int> mj_fail_at;  // map/journal groups, counted from one, that fail
  int gc_units = 0;          // relocated units sent on gsinit
  double gc_stale = 0.3;     // share of them whose expected PUA is no longer in the map
  double sumfail = 0.0;      // program failure per group holding summary units
  int b_delay = 20;          // largest DDR write response delay
  int b_err_at = -1;         // DDR write response, counted from zero, that carries an error
  uint64_t retired = 0;      // retired-die mask from reset
  uint64_t retire_more = 0;  // dies added to the mask once writes_left reaches retire_at
  int retire_at = -1;
  double srw_ok = 1.0;        // share of summary rewrites answered as written
  int srw_delay_min = 20;     // answer delay of a summary rewrite
  int srw_delay_max = 400;
  int erase_time = 0;         // every take erases first; its status queues behind programs
};

// a summary rewrite in the journal model
struct Srw {
  uint64_t due;
  int sb;
  bool ok;
  uint32_t pua;
};

struct GcSlot {
  bool live = false, inited = false;
  uint32_t gmi = 0, handle = 0, expect = 0;
  int cold = 0;
};

// one placed position of a data superblock, in placement order
struct Pos {
  uint32_t pua;
  bool sum;
  uint32_t word;  // expected P2L word
};

struct Slot {
  bool live = false, inited = false, updated = false;
  uint32_t gmi = 0, handle = 0, prev = 0;
  int gen = 0, stream = 0;
};

struct MapOp {
  int client, op;
  uint32_t gmi, value, expect, ctx;
  uint64_t t;
};
struct MapRes {
  int client, op;
  uint32_t gmi, old_v, new_v, ctx;
  bool ok;
  uint64_t t;
};

struct Group {
  int die, pmask, block, page, cls, urgent;
  uint32_t ref[16];
  int kind[16];
  int read_index = 0;
  bool read_done = false;
  uint64_t t_done = 0;
  bool fail = false;
  // met the scheduler's fence: no plane left, or sent without its fenced planes and OK
  bool abort = false;
  int fail_plane = 0;
  int area_out = 0;
};

struct Env {
  Cfg c;
  // host
  Slot slots[4096];
  std::deque<std::pair<uint64_t, uint32_t>> init_q;  // time, slot
  std::unordered_map<uint32_t, uint32_t> handle_slot;
  uint32_t next_handle = 0x10000000u;
  int writes_left = 0, live_model = 0;
  int gen_model[4] = {0, 0, 0, 0};
  int smap[16];
  // mapc
  std::unordered_map<uint32_t, uint32_t> map;
  std::deque<MapOp> in_q;
  std::deque<MapRes> res_q;
  std::deque<std::pair<uint64_t, uint32_t>> drop_q;
  std::unordered_map<uint32_t, uint32_t> expect_cas;
  int cas_ok = 0, cas_dead = 0, drops = 0;
  // sbt
  std::map<int, long> count;
  std::deque<int> pool;
  std::set<int> opened, closed;
  std::map<int, std::vector<uint8_t>> bad;  // per sb, 256 entries
  int got_delay = -1, got_sb = -1;
  int badrd_pending = -1;
  std::deque<std::pair<int, int>> badmarks;
  std::set<std::pair<int, int>> grown;           // blocks of the walker's marks
  std::set<int> sb_all_bad;  // superblocks that lost every good block while open
  std::set<int> open_records;
  int area_sb[16];                 // superblock that last opened on each P2L area
  std::map<int, int> sb_area;      // area of each opened superblock
  int ctx_opens[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  std::map<int, int> take_class_of;  // class of the take that got each superblock
  bool mj_take_held = false;       // a map/journal take was refused last cycle
  long host_refused = 0;           // cycles a host take request met the host floor
  int host_takes = 0, host_opening = 0;
  std::map<int, long> pend;        // pending flips per superblock
  int flips_counted = 0;
  std::map<int, int> flips_sb, flips_sb_want;
  // summaries
  std::map<int, std::vector<Pos>> sb_pos;
  std::map<int, int> sb_next_k;
  std::set<int> sb_sum_failed;
  std::map<int, uint32_t> close_pua_want, close_rec_pua;
  int sum_units = 0, sum_closes_ok = 0, sum_closes_bad = 0, sum_issue_checks = 0;
  std::deque<int> gprio_want;
  int gprio_seen = 0;
  // summary rewrites: requests in order, answers per superblock, areas held for them
  std::deque<Srw> srw_q;
  std::map<int, Srw> srw_answer;
  std::set<int> srw_asked;
  int srw_area[16];
  int srw_requests = 0, srw_ok = 0, srw_bad = 0, srw_closes = 0;
  size_t srw_most_waiting = 0;
  uint32_t srw_next = 0;
  // gc
  GcSlot gslots[4096];
  std::deque<std::pair<uint64_t, uint32_t>> gc_init_q;
  int gc_left = 0, gc_live = 0, gc_ok = 0, gc_dead = 0;
  long updates_taken = 0;
  uint32_t next_gc_handle = 0x20000000u;
  // sched
  std::map<int, Group> groups;
  std::deque<int> gt_q;
  int gt_cur = -1;
  std::deque<int> pst_q;                 // group ids, and ERASE_MARK for an erase status
  uint64_t erase_due = 0;                // end of the erase of the superblock being taken
  std::map<int, long> sb_last_slot;
  std::map<int, int> sb_groups, sb_pending;
  std::set<int> sb_failed;
  // the scheduler's fences: failed planes of each (die, block) since the block's erase
  std::map<std::pair<int, int>, int> fenced;
  int fence_aborts = 0, fence_strips = 0;
  std::map<uint32_t, int> pua_status;  // 1 ok, 2 failed
  int pads = 0, prg_count = 0, mj_groups = 0, prg_units = 0;
  int prg_class_count[4] = {0, 0, 0, 0};
  uint64_t last_prg = 0;
  // jrnl
  int jal_sent = 0;
  uint32_t ann_next = 0, dur_checked = 0;
  std::map<uint32_t, std::pair<int, uint32_t>> pos_info;
  std::map<int, uint32_t> jal_ref_of;
  bool mj_urgent = false;
  // ddr
  std::unordered_map<uint64_t, uint32_t> mem;
  bool aw_pending = false;
  uint64_t aw_addr = 0;
  std::deque<std::pair<uint64_t, int>> b_q;  // due time, area
  int area_out[16];                           // writes without a response per area
  int b_count = 0;
  bool fatal_seen = false;
  // misc
  int whrd_slot = -1, pv_slot = -1;
  uint32_t pv_expect = 0;
  bool flush_pulse = false, pace_stop = false;
  int gc_quiet = 0;  // cycles since the last GC slot was handed out or init sent
  int events_pad = 0, events_open = 0, events_close = 0, events_fail = 0;
  int flips_ok_ev = 0, flips_dead_ev = 0;
  bool drive_traffic = true;
  // retired dies
  uint64_t mask = 0, mask_seen = 0;
  bool mask_changed = false;
  std::map<int, uint64_t> sb_mask;          // mask the opener used for each superblock
  std::deque<std::pair<int, int>> open_marks;  // marks of retired planes, in opener order
  std::set<int> finish_sbs;                 // data superblocks open at the last mask change
  int retire_marks = 0;
  // superblocks not closed at a mask change, with the dies the change added; a map/journal one
  // takes them out of its layout and marks their planes
  std::map<int, uint64_t> sb_strip;
  std::set<int> sb_mj;                      // superblocks that took map/journal groups
  std::set<std::pair<int, int>> strip_marks;
  std::map<int, int> strip_groups;          // later groups of such a superblock on those dies
  long strip_jal = -1;                      // jal units sent at the change
  int strip_late = 0;                       // groups after the change on a die it added
};

static Env* e;
static bool debug = getenv("WA_DEBUG") != nullptr;

static void init_env(const Cfg& c) {
  delete e;
  e = new Env();
  e->c = c;
  e->writes_left = c.writes;
  e->gc_left = c.gc_units;
  for (int a = 0; a < 16; a++) e->area_sb[a] = -1, e->area_out[a] = 0, e->srw_area[a] = -1;
  for (int s = 0; s < 16; s++) e->smap[s] = s % 4;
  // random initial map: old data sits in superblocks 500..519
  for (int g = 0; g < c.gmis; g++) {
    uint32_t v = UNMAPPED;
    if (chance(0.7)) {
      int sb = 500 + rnd(20);
      v = make_pua(rnd(c.dies), rnd(c.planes), sb, rnd(c.pages), rnd(4));
      e->count[sb]++;
    }
    e->map[g] = v;
  }
  for (int i = 0; i < c.pool; i++) {
    int sb = 1 + i;
    e->pool.push_back(sb);
    std::vector<uint8_t> b(256, 0);
    for (int d = 0; d < 64; d++)
      for (int p = 0; p < 4; p++) b[d * 4 + p] = chance(c.bad);
    if (c.bad_die && chance(0.3)) {
      int d = rnd(c.dies);
      for (int p = 0; p < 4; p++) b[d * 4 + p] = 1;
    }
    e->bad[sb] = b;
  }
  if (c.hold_pool) e->pool.clear();
  // a mask from reset is a change from zero for the allocator, as a mask loaded at start is
  e->mask = c.retired;
}

static bool good_plane(int sb, int d, int p) {
  auto it = e->sb_mask.find(sb);
  bool retired = it != e->sb_mask.end() && (it->second >> d & 1);
  return d < e->c.dies && p < e->c.planes && !e->bad[sb][d * 4 + p] && !retired;
}

// ---------------------------------------------------------------------------
// Drive inputs for this cycle from model state
// ---------------------------------------------------------------------------
static bool rdy() { return chance(e->c.ready); }

static void drive() {
  Env& m = *e;
  dut->reg_geom_dies = m.c.dies;
  dut->reg_geom_planes = m.c.planes;
  dut->reg_geom_pages = m.c.pages;
  dut->reg_p2l_base = P2L_BASE;
  dut->reg_pad_handle = PAD_HANDLE;
  dut->reg_group_timeout = m.c.timeout;
  dut->smap_wr_valid = 0;
  dut->flush_pad = m.flush_pulse;
  m.flush_pulse = false;
  dut->pace_stop = m.pace_stop;
  // GC groups are padded only once no relocation is on its way, as bft_gc does it
  dut->gc_pad = m.gc_live > 0 && m.gc_quiet >= 256;
  dut->mj_urgent = m.mj_urgent;
  if (m.c.retire_more && m.writes_left <= m.c.retire_at) m.mask |= m.c.retire_more;
  dut->retired_mask = m.mask;

  // slot requests and inits
  dut->wslot_ready = m.drive_traffic && m.writes_left > 0 && rdy();
  dut->wsinit_valid = 0;
  if (!m.init_q.empty() && m.init_q.front().first <= cyc) {
    uint32_t s = m.init_q.front().second;
    m.init_q.pop_front();
    Slot& sl = m.slots[s];
    dut->wsinit_valid = 1;
    dut->wsinit_slot = s;
    dut->wsinit_gmi = sl.gmi;
    dut->wsinit_handle = sl.handle;
    dut->wsinit_gen = sl.gen;
    dut->wsinit_stream = sl.stream;
    sl.inited = true;
    m.gen_model[sl.gen]++;
    m.in_q.push_back({MCL_HOST, MOP_UPDATE, sl.gmi, bufres(s), 0, s, cyc + 1 + rnd(3)});
  }

  // relocated units: the GC model takes a GC slot and inits it a little later
  dut->gslot_ready = m.drive_traffic && m.gc_left > 0 && chance(0.2);
  dut->gsinit_valid = 0;
  if (!m.gc_init_q.empty() && m.gc_init_q.front().first <= cyc) {
    uint32_t s = m.gc_init_q.front().second;
    GcSlot& g = m.gslots[s];
    if (!g.inited) {
      // the expected PUA is the map's value now, or an address the map no longer holds
      g.gmi = rnd(m.c.gmis);
      uint32_t cur = m.map[g.gmi];
      if (is_nand(cur) && !chance(m.c.gc_stale)) g.expect = cur;
      else g.expect = make_pua(rnd(m.c.dies), rnd(m.c.planes), 520 + rnd(4), rnd(m.c.pages), rnd(4));
      g.inited = true;
    }
    dut->gsinit_valid = 1;
    dut->gsinit_slot = s;
    dut->gsinit_gmi = g.gmi;
    dut->gsinit_handle = g.handle;
    dut->gsinit_expect = g.expect;
    dut->gsinit_cold = g.cold;
  }

  // handle and previous-value reads of live slots
  dut->whrd_valid = 0;
  m.whrd_slot = -1;
  dut->pv_rd_valid = 0;
  m.pv_slot = -1;
  if (chance(0.2)) {
    uint32_t s = rnd(4096);
    // a slot is never read in the cycle its fields are written
    bool writing = dut->wsinit_valid && dut->wsinit_slot == s;
    if (m.slots[s].live && m.slots[s].inited && !writing) {
      dut->whrd_valid = 1;
      dut->whrd_slot = s;
      m.whrd_slot = s;
    }
  }
  if (m.c.pv_checks && chance(0.1)) {
    uint32_t s = rnd(4096);
    if (m.slots[s].live && m.slots[s].updated) {
      dut->pv_rd_valid = 1;
      dut->pv_rd_slot = s;
      m.pv_slot = s;
    }
  }

  // Map-cache results, gated by the other consumers as the map cache does. The
  // fields stay up between results and our ready may follow them, so valid is
  // decided after they are driven.
  dut->mres_valid = 0;
  if (!m.res_q.empty() && m.res_q.front().t <= cyc) {
    MapRes& r = m.res_q.front();
    dut->mres_client = r.client;
    dut->mres_op = r.op;
    dut->mres_gmi = r.gmi;
    dut->mres_old = r.old_v;
    dut->mres_new = r.new_v;
    dut->mres_ok = r.ok;
    dut->mres_ctx = r.ctx;
    dut->eval();
    dut->mres_valid = rdy() && dut->wbuf_mres_ready;
  }
  dut->wbuf_map_ready = rdy();

  // trim drops arrive some time after their UNMAP result
  dut->tdrop_valid = 0;
  if (!m.drop_q.empty() && m.drop_q.front().first <= cyc) {
    dut->tdrop_valid = 1;
    dut->tdrop_slot = m.drop_q.front().second;
  }

  // sbt
  dut->wcnt_ready = rdy();
  // The pool takes one request at a time, from its idle state, and grants it by the floor
  // of the class on take_class, as bft_sbt does. It has no random stall, because the
  // allocator withdraws a host or GC take whenever take_ready is low.
  dut->eval();
  int floor = 0;
  if (dut->take_class == TKC_HOST) floor = m.c.host_floor;
  else if (dut->take_class == TKC_GC) floor = m.c.gc_floor;
  dut->take_ready = m.got_delay < 0 && int(m.pool.size()) > floor;
  dut->got_valid = 0;
  if (m.got_delay == 0) {
    dut->got_valid = 1;
    dut->got_sb = m.got_sb;
  }
  if (m.badrd_pending >= 0) {
    std::vector<uint8_t>& b = m.bad[m.badrd_pending];
    for (int w = 0; w < 8; w++) {
      uint32_t word = 0;
      for (int i = 0; i < 32; i++) word |= uint32_t(b[w * 32 + i]) << i;
      dut->badrd_map[w] = word;
    }
  }
  dut->badmark_ready = rdy();
  dut->arec_ready = rdy();

  // sched
  dut->prg_ready = rdy();
  dut->mjp_ready = rdy();
  if (m.gt_cur < 0 && !m.gt_q.empty()) {
    m.gt_cur = m.gt_q.front();
    m.gt_q.pop_front();
  }
  dut->gt_rd_valid = 0;
  if (m.gt_cur >= 0) {
    Group& g = m.groups[m.gt_cur];
    dut->gt_rd_group = m.gt_cur;
    dut->gt_rd_index = g.read_index;
    dut->gt_rd_valid = g.pmask >> (g.read_index >> 2) & 1;
  }
  dut->pst_valid = 0;
  if (!m.pst_q.empty() && m.pst_q.front() != ERASE_MARK) {
    Group& g = m.groups[m.pst_q.front()];
    dut->pst_valid = rdy();
    dut->pst_opid = (1u << 13) | uint32_t(m.pst_q.front());
    dut->pst_status = g.abort ? 15 : g.fail ? 1 : 0;
    dut->pst_die = g.die;
    dut->pst_plane = g.fail_plane;
  }

  // jrnl
  dut->jal_valid = 0;
  if (m.drive_traffic && m.jal_sent < m.c.jal && (m.ann_next - m.dur_checked) < 150) {
    dut->jal_valid = rdy();
    dut->jal_ref = 0x00800000u + m.jal_sent;
    dut->jal_id = m.jal_sent & 0xFF;
    dut->jal_urgent = (m.jal_sent % 7) == 0;
  }

  // journal summary writer: answers in request order, each after its own delay
  dut->srw_ready = rdy();
  dut->srw_done_valid = 0;
  if (!m.srw_q.empty() && m.srw_q.front().due <= cyc) {
    const Srw& w = m.srw_q.front();
    dut->srw_done_valid = 1;
    dut->srw_done_sb = w.sb;
    dut->srw_done_ok = w.ok;
    dut->srw_done_pua = w.pua;
  }

  // ddr
  dut->m_ddr_ar_ready = 1;
  dut->m_ddr_r_valid = 0;
  dut->m_ddr_aw_ready = rdy();
  // like bft_ddr_arb, data is taken only after its address
  dut->m_ddr_w_ready = m.aw_pending && rdy();
  dut->m_ddr_b_valid = 0;
  dut->m_ddr_b_err = 0;
  if (!m.b_q.empty() && m.b_q.front().first <= cyc) {
    dut->m_ddr_b_valid = 1;
    dut->m_ddr_b_err = m.b_count == m.c.b_err_at;
  }
}

// ---------------------------------------------------------------------------
// Sample the transfers of this cycle and update the models
// ---------------------------------------------------------------------------
static void map_accept() {
  Env& m = *e;
  if (dut->wbuf_map_valid && dut->wbuf_map_ready) {
    uint32_t slot = dut->wbuf_map_ctx & 0xFFF;
    if (slot >= GC_FIRST) {
      GcSlot& g = m.gslots[slot];
      CHECK(dut->wbuf_map_op == MOP_GC_CAS, "GC slot %u CAS op %d", slot, int(dut->wbuf_map_op));
      CHECK(g.live && g.inited, "CAS for dead GC slot %u", slot);
      CHECK(dut->wbuf_map_gmi == g.gmi, "GC CAS gmi %x want %x", dut->wbuf_map_gmi, g.gmi);
      CHECK(dut->wbuf_map_expect == g.expect, "GC CAS expect %08x want %08x",
            dut->wbuf_map_expect, g.expect);
      CHECK((dut->wbuf_map_ctx >> 23) & 1, "GC CAS without context bit 23");
    } else {
      Slot& sl = m.slots[slot];
      CHECK(dut->wbuf_map_op == MOP_CAS, "CAS op %d", int(dut->wbuf_map_op));
      CHECK(sl.live, "CAS for dead slot %u", slot);
      CHECK(dut->wbuf_map_gmi == sl.gmi, "CAS gmi %x want %x", dut->wbuf_map_gmi, sl.gmi);
      CHECK(dut->wbuf_map_expect == bufres(slot), "CAS expect %x", dut->wbuf_map_expect);
      CHECK(((dut->wbuf_map_ctx >> 12) & 3) == uint32_t(sl.gen), "CAS ctx gen");
      CHECK(!((dut->wbuf_map_ctx >> 23) & 1), "host CAS with context bit 23");
    }
    auto it = m.expect_cas.find(slot);
    CHECK(it != m.expect_cas.end(), "unexpected flip of slot %u", slot);
    if (it != m.expect_cas.end()) {
      CHECK(it->second == dut->wbuf_map_value, "flip pua %08x want %08x", dut->wbuf_map_value,
            it->second);
      m.expect_cas.erase(it);
    }
    uint32_t old_v = m.map[dut->wbuf_map_gmi];
    bool ok = old_v == dut->wbuf_map_expect;
    if (ok) m.map[dut->wbuf_map_gmi] = dut->wbuf_map_value;
    m.res_q.push_back({MCL_WBUF, int(dut->wbuf_map_op), dut->wbuf_map_gmi, old_v, dut->wbuf_map_value,
                       dut->wbuf_map_ctx, ok, cyc + 2 + rnd(6)});
    return;
  }
  if (!m.in_q.empty() && m.in_q.front().t <= cyc) {
    MapOp op = m.in_q.front();
    m.in_q.pop_front();
    uint32_t old_v = m.map[op.gmi];
    if (op.op == MOP_UPDATE) {
      m.map[op.gmi] = op.value;
      m.res_q.push_back({op.client, op.op, op.gmi, old_v, op.value, op.ctx, true, cyc + 2 + rnd(6)});
    } else {
      m.map[op.gmi] = UNMAPPED;
      m.res_q.push_back({op.client, op.op, op.gmi, old_v, UNMAPPED, 0, true, cyc + 2 + rnd(6)});
    }
  }
}

static void result_taken(const MapRes& r) {
  Env& m = *e;
  if (r.client == MCL_HOST && r.op == MOP_UPDATE) {
    m.updates_taken++;
    Slot& sl = m.slots[r.ctx];
    sl.prev = is_bufres(r.old_v) ? m.slots[slot_of(r.old_v)].prev : r.old_v;
    sl.updated = true;
    if (m.c.trim > 0 && chance(m.c.trim)) {
      m.in_q.push_back({MCL_TRIM, MOP_UNMAP, uint32_t(rnd(m.c.gmis)), 0, 0, 0, cyc + rnd(20)});
    }
  } else if (r.client == MCL_WBUF && (r.ctx & 0xFFF) >= GC_FIRST) {
    GcSlot& g = m.gslots[r.ctx & 0xFFF];
    if (r.ok) m.gc_ok++, m.cas_ok++;
    else m.gc_dead++, m.cas_dead++;
    g.live = false;
    m.gc_live--;
    m.handle_slot.erase(g.handle);
  } else if (r.client == MCL_WBUF) {
    uint32_t s = r.ctx & 0xFFF;
    Slot& sl = m.slots[s];
    if (r.ok) {
      m.cas_ok++;
    } else {
      m.cas_dead++;
    }
    sl.live = false;
    m.live_model--;
    m.gen_model[sl.gen]--;
    m.handle_slot.erase(sl.handle);
  } else if (r.client == MCL_TRIM) {
    if (is_bufres(r.old_v)) {
      m.drop_q.push_back({cyc + 1 + rnd(m.c.drop_delay), slot_of(r.old_v)});
    } else if (is_nand(r.old_v)) {
      m.count[sb_of(r.old_v)]--;
    }
  }
}

static uint64_t p2l_addr(int area, uint32_t pua) {
  uint64_t idx = (uint64_t((pua >> 2) & 0xFFF) << 10) | (uint64_t(pua >> 26) << 4) |
                 (((pua >> 24) & 3) << 2) | (pua & 3);
  return (uint64_t(P2L_BASE) << 12) + (uint64_t(area) << 24) + (idx << 2);
}

// data unit of a group: the GMI of its host or GC slot, or -1 if none
static bool unit_slot(uint32_t handle, uint32_t* slot, uint32_t* gmi, int* osb) {
  Env& m = *e;
  auto it = m.handle_slot.find(handle);
  if (it == m.handle_slot.end()) return false;
  *slot = it->second;
  if (*slot >= GC_FIRST) {
    *gmi = m.gslots[*slot].gmi;
    *osb = 4 + m.gslots[*slot].cold;
  } else {
    *gmi = m.slots[*slot].gmi;
    *osb = m.smap[m.slots[*slot].stream];
  }
  return true;
}

// every unit of a group has been read on gt_rd: record the positions of data superblocks
static void group_read(int gid) {
  Env& m = *e;
  Group& g = m.groups[gid];
  if (g.cls == 2) return;
  bool has_sum = false;
  int area = m.sb_area.count(g.block) ? m.sb_area[g.block] : -1;
  for (int p = 0; p < 4; p++) {
    if (!(g.pmask >> p & 1)) continue;
    for (int u = 0; u < 4; u++) {
      int i = p * 4 + u;
      Pos pos{make_pua(g.die, p, g.block, g.page, u), false, 0xFFFFFFFFu};
      if (g.kind[i]) {
        pos.sum = true;
        pos.word = P2L_SUM;
        has_sum = true;
        int k = m.sb_next_k[g.block]++;
        uint32_t want = P2L_BASE + uint32_t(area) * 4096 + k;
        CHECK(g.ref[i] == want, "sb %d summary unit %d ref %08x want %08x", g.block, k, g.ref[i],
              want);
        CHECK(k < m.c.pages, "sb %d has more than %d summary units", g.block, m.c.pages);
        m.sum_units++;
      } else if (g.ref[i] != PAD_HANDLE) {
        uint32_t slot, gmi;
        int osb;
        CHECK(unit_slot(g.ref[i], &slot, &gmi, &osb), "placed handle %08x has no slot", g.ref[i]);
        pos.word = gmi;
      }
      if (debug)
        printf("%llu sb %d page %d die %d plane %d unit %d sum %d ref %08x\n",
               (unsigned long long)cyc, g.block, g.page, g.die, p, u, int(pos.sum), g.ref[i]);
      if (!m.sb_pos[g.block].empty() && m.sb_pos[g.block].back().sum)
        CHECK(pos.sum, "sb %d data after its summary", g.block);
      m.sb_pos[g.block].push_back(pos);
    }
  }
  // a summary group leaves only after every P2L write of its superblock has its response
  if (has_sum) {
    CHECK(g.area_out == 0, "summary group of sb %d issued with %d P2L writes outstanding",
          g.block, g.area_out);
    m.sum_issue_checks++;
  }
}

static void group_status(int gid) {
  Env& m = *e;
  Group& g = m.groups[gid];
  // every NAND failure is of a plane not failed before, and an abort marks nothing
  std::pair<int, int> block{g.block, g.die * 4 + g.fail_plane};
  bool mark = g.fail;
  bool redo = g.fail || g.abort;
  if (mark && g.cls != 2) m.gprio_want.push_back(g.block);
  for (int p = 0; p < 4; p++) {
    if (!(g.pmask >> p & 1)) continue;
    for (int u = 0; u < 4; u++) {
      int i = p * 4 + u;
      uint32_t pua = make_pua(g.die, p, g.block, g.page, u);
      m.pua_status[pua] = redo ? 2 : 1;
      if (g.kind[i] && g.cls != 2 && redo) m.sb_sum_failed.insert(g.block);
      if (redo) continue;
      uint32_t want;
      int osb;
      if (g.kind[i]) {
        if (g.cls != 2) continue;
        want = 0xFFFFFFFEu;
        osb = 6;
      } else if (g.ref[i] == PAD_HANDLE) {
        want = 0xFFFFFFFFu;
        osb = -1;
      } else {
        uint32_t s, gmi;
        bool found = unit_slot(g.ref[i], &s, &gmi, &osb);
        CHECK(found, "programmed handle %08x has no slot", g.ref[i]);
        if (!found) continue;
        if (s >= GC_FIRST) CHECK(m.gslots[s].live, "programmed GC slot %u not live", s);
        else CHECK(m.slots[s].live, "programmed slot %u not live", s);
        CHECK(!m.expect_cas.count(s), "slot %u programmed twice", s);
        m.expect_cas[s] = pua;
        m.flips_sb_want[g.block]++;
        want = gmi;
      }
      // the P2L area is kept until its context has opened two more superblocks
      int area = m.sb_area.count(g.block) ? m.sb_area[g.block] : -1;
      // Data words are checked at close, once their writes have responses. A map/journal
      // word is checked here if its write is already in.
      if (osb == 6 && area >= 0 && m.area_sb[area] == g.block &&
          m.mem.count(p2l_addr(area, pua))) {
        CHECK(area / 2 == osb, "sb %d of context %d on area %d", g.block, osb, area);
        uint64_t addr = p2l_addr(area, pua);
        auto it = m.mem.find(addr);
        CHECK(it != m.mem.end() && it->second == want, "P2L at %llx is %08x want %08x",
              (unsigned long long)addr, it == m.mem.end() ? 0u : it->second, want);
      }
    }
  }
  if (mark) m.badmarks.push_back(block);
  m.sb_pending[g.block]--;
}

// at close: the last positions are the summary, its words are in the P2L area, and the
// summary flag and PUA match
static void check_close(int sb) {
  Env& m = *e;
  // the superblock table has every FLIP into the superblock before its close
  CHECK(m.flips_sb[sb] == m.flips_sb_want[sb], "sb %d closed after %d of %d FLIPs", sb,
        m.flips_sb[sb], m.flips_sb_want[sb]);
  if (m.sb_area.count(sb) == 0 || m.sb_area[sb] >= 12) return;
  std::vector<Pos>& v = m.sb_pos[sb];
  int sums = 0;
  uint32_t first = 0;
  for (auto& pos : v)
    if (pos.sum && sums++ == 0) first = pos.pua;
  bool want_ok = sums == m.c.pages && !m.sb_sum_failed.count(sb);
  // a summary that failed or came out short is written again and the close waits for it
  bool rewrite = !want_ok;
  CHECK(rewrite == bool(m.srw_asked.count(sb)), "sb %d closed with rewrite request %d want %d", sb,
        int(m.srw_asked.count(sb)), int(rewrite));
  if (rewrite) {
    auto it = m.srw_answer.find(sb);
    CHECK(it != m.srw_answer.end(), "sb %d closed before its rewrite answered", sb);
    if (it != m.srw_answer.end()) {
      want_ok = it->second.ok;
      first = it->second.pua;
      m.srw_answer.erase(it);
    }
    m.srw_asked.erase(sb);
    m.srw_closes++;
  }
  CHECK(bool(dut->close_sum_ok) == want_ok, "sb %d closed with sum_ok %d want %d (%d units)", sb,
        int(dut->close_sum_ok), int(want_ok), sums);
  if (sums > 0) CHECK(dut->close_sum_pua == first, "sb %d sum PUA %08x want %08x", sb,
                      dut->close_sum_pua, first);
  if (want_ok) m.sum_closes_ok++;
  else m.sum_closes_bad++;
  for (int a = 0; a < 16; a++)
    if (m.srw_area[a] == sb) m.srw_area[a] = -1;
  // the SB_CLOSE record carries summary unit 0, or UNMAPPED without a summary
  uint32_t rec_want = want_ok ? first : 0xFFFFFFFFu;
  if (m.close_rec_pua.count(sb)) {
    CHECK(m.close_rec_pua[sb] == rec_want, "sb %d SB_CLOSE PUA %08x want %08x", sb,
          m.close_rec_pua[sb], rec_want);
    m.close_rec_pua.erase(sb);
  } else {
    m.close_pua_want[sb] = rec_want;
  }
  int area = m.sb_area[sb];
  if (m.area_sb[area] == sb) {
    for (auto& pos : v) {
      auto it = m.mem.find(p2l_addr(area, pos.pua));
      CHECK(it != m.mem.end() && it->second == pos.word, "sb %d P2L of %08x is %08x want %08x",
            sb, pos.pua, it == m.mem.end() ? 0u : it->second, pos.word);
    }
  }
  m.sb_pos.erase(sb);
}

static void sample() {
  Env& m = *e;
  // retired dies: the opener takes the mask in the cycle after its bad map read, and the
  // data superblocks open at a change hold open_clear low until they have closed
  if (m.badrd_pending >= 0) {
    int sb = m.badrd_pending;
    m.sb_mask[sb] = m.mask;
    // the planes of retired dies are marked bad after the open, lowest die and plane first
    for (int d = 0; d < m.c.dies; d++)
      for (int p = 0; p < m.c.planes; p++)
        if ((m.mask >> d & 1) && !m.bad[sb][d * 4 + p]) m.open_marks.push_back({sb, d * 4 + p});
  }
  if (m.mask != m.mask_seen) {
    CHECK(!dut->open_clear, "open_clear high in the cycle of a mask change");
    for (auto& kv : m.sb_mask)
      if (!m.closed.count(kv.first)) m.sb_strip[kv.first] |= m.mask & ~m.mask_seen;
    m.strip_jal = m.jal_sent;
    for (int sb : m.open_records)
      if (!m.closed.count(sb) && m.sb_area.count(sb) && m.sb_area[sb] / 2 < 6)
        m.finish_sbs.insert(sb);
    m.mask_seen = m.mask;
    m.mask_changed = true;
  }
  if (!m.finish_sbs.empty())
    CHECK(!dut->open_clear, "open_clear high with sb %d still open", *m.finish_sbs.begin());
  if (!m.mask_changed) CHECK(dut->open_clear, "open_clear low without a mask change");
  // slots
  if (dut->wslot_valid && dut->wslot_ready) {
    uint32_t s = dut->wslot_id;
    Slot& sl = m.slots[s];
    CHECK(!sl.live, "slot %u handed out twice", s);
    sl = Slot();
    sl.live = true;
    sl.gmi = rnd(m.c.gmis);
    sl.handle = m.next_handle++;
    sl.gen = rnd(4);
    sl.stream = rnd(m.c.streams);
    m.handle_slot[sl.handle] = s;
    m.live_model++;
    m.writes_left--;
    m.init_q.push_back({cyc + 1 + rnd(3), s});
  }
  if (dut->gslot_valid && dut->gslot_ready) {
    uint32_t s = dut->gslot_id;
    GcSlot& g = m.gslots[s];
    CHECK(s >= GC_FIRST, "GC slot %u outside the GC share", s);
    CHECK(!g.live, "GC slot %u handed out twice", s);
    g = GcSlot();
    g.live = true;
    g.handle = m.next_gc_handle++;
    g.cold = rnd(2);
    m.handle_slot[g.handle] = s;
    m.gc_live++;
    m.gc_left--;
    m.gc_init_q.push_back({cyc + 1 + rnd(8), s});
  }
  if (dut->gsinit_valid && dut->gsinit_ready) m.gc_init_q.pop_front();
  if ((dut->gslot_valid && dut->gslot_ready) || !m.gc_init_q.empty())
    m.gc_quiet = 0;
  else if (m.gc_quiet < 256)
    m.gc_quiet++;
  map_accept();
  if (dut->mres_valid) {
    MapRes r = m.res_q.front();
    m.res_q.pop_front();
    result_taken(r);
  }
  if (dut->tdrop_valid && dut->tdrop_ready) {
    uint32_t s = m.drop_q.front().second;
    m.drop_q.pop_front();
    m.slots[s].prev = UNMAPPED;
    m.drops++;
  }
  if (dut->wcnt_valid && dut->wcnt_ready) {
    int sb = dut->wcnt_sb;
    long& cnt = m.count[sb];
    long& pend = m.pend[sb];
    switch (dut->wcnt_op) {
      case WCO_INC: cnt++; break;
      case WCO_DEC: cnt--; break;
      case WCO_FLIP: pend++, m.flips_counted++, m.flips_sb[sb]++; break;
      case WCO_LAND: cnt++, pend--; break;
      case WCO_MISS: pend--; break;
      default: CHECK(false, "count op %d", int(dut->wcnt_op));
    }
    CHECK(cnt >= 0, "count of superblock %d below zero", sb);
    CHECK(pend >= 0, "pending flips of superblock %d below zero", sb);
  }
  if (dut->gprio_valid) {
    CHECK(!m.gprio_want.empty() && m.gprio_want.front() == int(dut->gprio_sb),
          "gprio for sb %d", int(dut->gprio_sb));
    if (!m.gprio_want.empty()) m.gprio_want.pop_front();
    m.gprio_seen++;
  }
  // superblock table
  if (m.got_delay > 0 && m.got_delay != GOT_ERASING) m.got_delay--;
  else if (m.got_delay == 0) m.got_delay = -1;
  // take handshake: a host or GC take only while the pool would grant it, a refused
  // map/journal take held with its class
  if (dut->take_valid && dut->take_class != TKC_MJ)
    CHECK(dut->take_ready, "class %d take offered while the pool refuses it", int(dut->take_class));
  if (m.mj_take_held)
    CHECK(dut->take_valid && dut->take_class == TKC_MJ, "refused map/journal take withdrawn");
  m.mj_take_held = dut->take_valid && !dut->take_ready && dut->take_class == TKC_MJ;
  if (dut->take_class == TKC_HOST && m.host_opening == 0 && m.got_delay < 0 &&
      int(m.pool.size()) <= m.c.host_floor)
    m.host_refused++;
  if (dut->take_valid && dut->take_ready) {
    if (dut->take_class == TKC_HOST) {
      CHECK(int(m.pool.size()) > m.c.host_floor, "host take granted at the host floor");
      m.host_takes++;
      m.host_opening++;
    }
    m.got_sb = m.pool.front();
    for (auto it = m.fenced.begin(); it != m.fenced.end();)
      it = it->first.second == m.got_sb ? m.fenced.erase(it) : std::next(it);
    m.take_class_of[m.got_sb] = dut->take_class;
    m.pool.pop_front();
    m.got_delay = rnd(4);
    if (m.c.erase_time) {
      m.got_delay = GOT_ERASING;
      m.erase_due = cyc + m.c.erase_time;
    }
    m.opened.insert(m.got_sb);
  }
  m.badrd_pending = dut->badrd_valid ? int(dut->badrd_sb) : -1;
  if (dut->badrd_valid) CHECK(m.opened.count(dut->badrd_sb), "bad map read of sb %d", int(dut->badrd_sb));
  if (dut->arec_valid && dut->arec_ready) {
    uint64_t r = dut->arec_data;
    int type = (r >> 58) & 31;
    int sb = r & 0x3FF;
    if (type == 2) {
      CHECK(m.opened.count(sb) && !m.open_records.count(sb), "SB_OPEN for %d", sb);
      m.open_records.insert(sb);
      int ctx = (r >> 10) & 7;
      int want_class = ctx == 6 ? TKC_MJ : (ctx >= 4 ? TKC_GC : TKC_HOST);
      if (ctx < 4) m.host_opening--;
      // the record can leave after the next take, so the class is kept per superblock
      int took = m.take_class_of.count(sb) ? m.take_class_of[sb] : -1;
      CHECK(took == want_class, "context %d took sb %d with class %d", ctx, sb, took);
      // each context uses its two P2L areas in turn, and reuses one only after its
      // previous superblock has closed
      int area = 2 * ctx + (m.ctx_opens[ctx]++ & 1);
      if (m.area_sb[area] >= 0)
        CHECK(m.closed.count(m.area_sb[area]), "area %d reused before sb %d closed", area,
              m.area_sb[area]);
      m.area_sb[area] = sb;
      m.sb_area[sb] = area;
    } else if (type == 7) {
      // the map/journal successor is named right after its SB_OPEN
      CHECK(m.open_records.count(sb), "NEXT_MAP_SB for %d before its SB_OPEN", sb);
    } else {
      CHECK(type == 3, "record type %d", type);
      CHECK(m.open_records.count(sb) && m.sb_pending[sb] == 0, "SB_CLOSE for %d", sb);
      CHECK(((r >> 42) & 0xFFFF) == 0, "SB_CLOSE for %d with bits 57:42 set", sb);
      uint32_t pua = uint32_t(r >> 10);
      if (m.close_pua_want.count(sb)) {
        CHECK(pua == m.close_pua_want[sb], "sb %d SB_CLOSE PUA %08x want %08x", sb, pua,
              m.close_pua_want[sb]);
        m.close_pua_want.erase(sb);
      } else if (m.sb_area.count(sb) && m.sb_area[sb] < 12) {
        m.close_rec_pua[sb] = pua;
      }
    }
  }
  // summary rewrite: the superblock has every group back, its P2L area is complete in DDR
  // and the reference names unit 0 of that area
  if (dut->srw_valid && dut->srw_ready) {
    int sb = dut->srw_sb;
    int area = m.sb_area.count(sb) ? m.sb_area[sb] : -1;
    CHECK(area >= 0 && area < 12, "rewrite of sb %d on area %d", sb, area);
    CHECK(!m.closed.count(sb) && !m.srw_asked.count(sb), "second rewrite of sb %d", sb);
    CHECK(m.sb_pending[sb] == 0, "rewrite of sb %d with %d groups in flight", sb,
          m.sb_pending[sb]);
    int sums = 0;
    for (auto& pos : m.sb_pos[sb]) sums += pos.sum;
    CHECK(sums != m.c.pages || m.sb_sum_failed.count(sb),
          "rewrite of sb %d with %d good summary units", sb, sums);
    if (area >= 0 && area < 12) {
      uint32_t want = P2L_BASE + uint32_t(area) * 4096;
      CHECK(dut->srw_ref == want, "rewrite of sb %d ref %08x want %08x", sb, dut->srw_ref, want);
      CHECK(m.area_out[area] == 0, "rewrite of sb %d with %d P2L writes outstanding", sb,
            m.area_out[area]);
      for (auto& pos : m.sb_pos[sb]) {
        auto it = m.mem.find(p2l_addr(area, pos.pua));
        CHECK(it != m.mem.end() && it->second == pos.word,
              "rewrite of sb %d: P2L of %08x is %08x want %08x", sb, pos.pua,
              it == m.mem.end() ? 0u : it->second, pos.word);
      }
      m.srw_area[area] = sb;
    }
    Srw w;
    w.due = cyc + m.c.srw_delay_min + rnd(m.c.srw_delay_max - m.c.srw_delay_min);
    w.sb = sb;
    w.ok = chance(m.c.srw_ok);
    // a new address on the map/journal stream, never one of the data superblocks
    w.pua = make_pua(m.srw_next % 8, (m.srw_next / 8) % 4, 1000 + (m.srw_next / 32) % 20,
                     (m.srw_next / 640) % 16, 0);
    m.srw_next++;
    m.srw_q.push_back(w);
    m.srw_asked.insert(sb);
    m.srw_requests++;
    if (m.srw_q.size() > m.srw_most_waiting) m.srw_most_waiting = m.srw_q.size();
  }
  if (dut->srw_done_valid) {
    const Srw& w = m.srw_q.front();
    CHECK(!m.closed.count(w.sb), "rewrite answer for closed sb %d", w.sb);
    m.srw_answer[w.sb] = w;
    if (w.ok) m.srw_ok++;
    else m.srw_bad++;
    m.srw_q.pop_front();
  }
  if (dut->close_valid) {
    int sb = dut->close_sb;
    CHECK(m.opened.count(sb) && !m.closed.count(sb), "close of %d", sb);
    CHECK(m.sb_pending[sb] == 0, "close of %d with %d groups in flight", sb, m.sb_pending[sb]);
    check_close(sb);
    if (!m.sb_failed.count(sb) && m.sb_mj.count(sb) && m.sb_strip.count(sb)) {
      // the dies added while it was open hold at most the group in flight at the change
      int want = 0, most = 0;
      for (int d = 0; d < m.c.dies; d++) {
        bool any = false;
        for (int p = 0; p < m.c.planes; p++) any |= good_plane(sb, d, p);
        want += any;
        most += any && (m.sb_strip[sb] >> d & 1);
      }
      CHECK(m.sb_groups[sb] <= want * m.c.pages, "sb %d closed with %d groups, at most %d", sb,
            m.sb_groups[sb], want * m.c.pages);
      CHECK(m.strip_groups[sb] <= most, "sb %d took %d groups on retired dies after the change",
            sb, m.strip_groups[sb]);
    } else if (!m.sb_failed.count(sb)) {
      int want = 0;
      for (int d = 0; d < m.c.dies; d++) {
        bool any = false;
        for (int p = 0; p < m.c.planes; p++) any |= good_plane(sb, d, p);
        want += any;
      }
      CHECK(m.sb_groups[sb] == want * m.c.pages, "sb %d closed with %d groups want %d", sb,
            m.sb_groups[sb], want * m.c.pages);
    }
    m.closed.insert(sb);
    m.finish_sbs.erase(sb);
  }
  // a mark is the next failed block or the next retired plane of the opener
  if (dut->badmark_valid && dut->badmark_ready) {
    std::pair<int, int> mark{int(dut->badmark_sb), int(dut->badmark_index)};
    bool walk = !m.badmarks.empty() && m.badmarks.front() == mark;
    bool open = !walk && !m.open_marks.empty() && m.open_marks.front() == mark;
    // otherwise a retired plane taken out of the open map/journal superblock, marked once
    bool strip = false;
    if (!walk && !open) {
      auto it = m.sb_strip.find(mark.first);
      strip = it != m.sb_strip.end() && (it->second >> (mark.second / 4) & 1) &&
              !m.bad[mark.first][mark.second] && m.strip_marks.insert(mark).second;
    }
    CHECK(walk || open || strip, "badmark %d/%d", mark.first, mark.second);
    CHECK(bool(dut->retire_mark) == (open || strip), "retire_mark %d on badmark %d/%d",
          int(dut->retire_mark), mark.first, mark.second);
    if (walk) {
      if (debug)
        printf("%llu badmark sb %d index %d\n", (unsigned long long)cyc, mark.first, mark.second);
      m.badmarks.pop_front();
      m.grown.insert(mark);
      bool any = false;
      for (int d = 0; d < m.c.dies; d++)
        for (int p = 0; p < m.c.planes; p++)
          any |= good_plane(mark.first, d, p) && !m.grown.count({mark.first, d * 4 + p});
      if (!any && !m.closed.count(mark.first)) m.sb_all_bad.insert(mark.first);
    }
    if (open) m.open_marks.pop_front();
    if (open || strip) m.retire_marks++;
  } else {
    CHECK(!dut->retire_mark, "retire_mark without a mark");
  }
  // scheduler: host and GC groups on prg, map/journal groups on mjp
  auto take_group = [&](int gid, Group g) {
    CHECK(!m.groups.count(gid), "group %d issued while in flight", gid);
    CHECK(m.open_records.count(g.block), "program to sb %d before its open record", g.block);
    if (debug)
      printf("%llu take group %d sb %d die %d page %d mask %x class %d\n", (unsigned long long)cyc,
             gid, g.block, g.die, g.page, g.pmask, g.cls);
    CHECK(g.pmask != 0, "group %d of sb %d die %d page %d with an empty plane mask", gid, g.block,
          g.die, g.page);
    for (int p = 0; p < 4; p++)
      if (g.pmask >> p & 1) CHECK(good_plane(g.block, g.die, p), "program to bad plane");
    long slot_pos = long(g.page) * 64 + g.die;
    auto it = m.sb_last_slot.find(g.block);
    CHECK(it == m.sb_last_slot.end() || it->second < slot_pos, "sb %d out of order %d/%d", g.block,
          g.page, g.die);
    m.sb_last_slot[g.block] = slot_pos;
    m.sb_groups[g.block]++;
    m.sb_pending[g.block]++;
    if (g.cls == 2) m.sb_mj.insert(g.block);
    {
      auto st = m.sb_strip.find(g.block);
      if (st != m.sb_strip.end() && (st->second >> g.die & 1)) {
        m.strip_groups[g.block]++;
        m.strip_late++;
      }
    }
    g.fail = chance(g.cls == 2 ? m.c.mjfail : m.c.pfail);
    if (m.sb_area.count(g.block)) g.area_out = m.area_out[m.sb_area[g.block]];
    for (int p = 0; p < 4; p++) m.prg_units += 4 * (g.pmask >> p & 1);
    // the last page holds the summary; its groups fail at their own rate
    if (g.cls != 2 && g.page == m.c.pages - 1 && m.c.sumfail > 0 && chance(m.c.sumfail))
      g.fail = true;
    if (g.cls == 2 && m.c.mj_fail_at.count(++m.mj_groups)) g.fail = true;
    if (g.fail) {
      int planes[4], n = 0;
      for (int p = 0; p < 4; p++)
        if (g.pmask >> p & 1) planes[n++] = p;
      g.fail_plane = planes[rnd(n)];
      m.sb_failed.insert(g.block);
    }
    g.t_done = cyc + m.c.prog_min + rnd(m.c.prog_max - m.c.prog_min);
    m.groups[gid] = g;
    m.gt_q.push_back(gid);
    m.prg_count++;
    m.prg_class_count[g.cls & 3]++;
    m.last_prg = cyc;
  };
  if (dut->prg_valid && dut->prg_ready) {
    CHECK(dut->prg_class != 2, "map/journal group %d on the host and GC port", int(dut->prg_group));
    Group g;
    g.die = dut->prg_die;
    g.pmask = dut->prg_pmask;
    g.block = dut->prg_block;
    g.page = dut->prg_page;
    g.cls = dut->prg_class;
    g.urgent = dut->prg_urgent;
    take_group(dut->prg_group, g);
  }
  if (dut->mjp_valid && dut->mjp_ready) {
    Group g;
    g.die = dut->mjp_die;
    g.pmask = dut->mjp_pmask;
    g.block = dut->mjp_block;
    g.page = dut->mjp_page;
    g.cls = 2;
    g.urgent = dut->mjp_urgent;
    take_group(dut->mjp_group, g);
  }
  if (dut->pst_valid && dut->pst_ready) {
    int gid = m.pst_q.front();
    if (debug && m.groups[gid].cls == 2)
      printf("%llu pst mj group %d die %d page %d fail %d\n", (unsigned long long)cyc, gid,
             m.groups[gid].die, m.groups[gid].page, m.groups[gid].fail);
    m.pst_q.pop_front();
    group_status(gid);
    m.groups.erase(gid);
  }
  // jrnl
  if (dut->jal_valid && dut->jal_ready) {
    m.jal_ref_of[m.jal_sent] = dut->jal_ref;
    m.jal_sent++;
  }
  if (dut->jpos_valid) {
    CHECK(dut->jpos_pos == m.ann_next, "jpos %u want %u", dut->jpos_pos, m.ann_next);
    m.pos_info[dut->jpos_pos] = {int(dut->jpos_id), dut->jpos_pua};
    // Without failures a position is the jal index. A unit sent well after a mask change
    // never lands on a die the change retired.
    if (m.strip_jal >= 0 && m.c.mjfail == 0 && m.c.mj_fail_at.empty() &&
        long(dut->jpos_pos) >= m.strip_jal + 8)
      CHECK(!(m.mask >> (dut->jpos_pua >> 26) & 1), "jpos %u on retired die %u", dut->jpos_pos,
            unsigned(dut->jpos_pua >> 26));
    if (debug)
      printf("%llu jpos %u id %u pua %08x\n", (unsigned long long)cyc, dut->jpos_pos,
             unsigned(dut->jpos_id), dut->jpos_pua);
    m.ann_next++;
  }
  // ddr
  if (dut->m_ddr_aw_valid && dut->m_ddr_aw_ready) {
    CHECK(!m.aw_pending, "second address before data");
    m.aw_pending = true;
    m.aw_addr = dut->m_ddr_aw_addr;
    int area = int((m.aw_addr - (uint64_t(P2L_BASE) << 12)) >> 24);
    CHECK(area >= 0 && area < 16, "P2L write outside the region %llx",
          (unsigned long long)m.aw_addr);
    CHECK(m.srw_area[area & 15] < 0, "P2L write to area %d while sb %d waits for its rewrite",
          area, m.srw_area[area & 15]);
    m.area_out[area & 15]++;
    CHECK(dut->m_ddr_aw_len == 0, "P2L burst length");
  }
  if (dut->m_ddr_w_valid && dut->m_ddr_w_ready) {
    CHECK(m.aw_pending && dut->m_ddr_w_last, "data beat without address");
    for (int l = 0; l < 8; l++) {
      if ((dut->m_ddr_w_strb >> (l * 4)) & 1) {
        m.mem[m.aw_addr + l * 4] = dut->m_ddr_w_data[l];
        if (debug && ((m.aw_addr >> 24) & 7) == 6)
          printf("%llu p2l %llx %08x\n", (unsigned long long)cyc,
                 (unsigned long long)(m.aw_addr + l * 4), dut->m_ddr_w_data[l]);
      }
    }
    m.aw_pending = false;
    // the response follows the data beat
    m.b_q.push_back({cyc + 1 + rnd(m.c.b_delay),
                     int((m.aw_addr - (uint64_t(P2L_BASE) << 12)) >> 24) & 15});
  }
  if (dut->m_ddr_b_valid && dut->m_ddr_b_ready) {
    m.area_out[m.b_q.front().second]--;
    m.b_q.pop_front();
    m.b_count++;
  }
  // events
  m.events_pad += (dut->alloc_events >> 1) & 1;
  m.events_open += (dut->alloc_events >> 2) & 1;
  m.events_close += (dut->alloc_events >> 3) & 1;
  m.events_fail += dut->alloc_events & 1;
  m.flips_ok_ev += dut->wbuf_events & 1;
  m.flips_dead_ev += (dut->wbuf_events >> 1) & 1;
}

// after the clock edge: read-port data and the registered outputs
static void post() {
  Env& m = *e;
  if (m.whrd_slot >= 0)
    CHECK(dut->whrd_handle == m.slots[m.whrd_slot].handle, "whrd of slot %d", m.whrd_slot);
  if (m.pv_slot >= 0)
    CHECK(dut->pv_rd_value == m.slots[m.pv_slot].prev, "pv_rd of slot %d is %08x want %08x",
          m.pv_slot, dut->pv_rd_value, m.slots[m.pv_slot].prev);
  CHECK(dut->wbuf_live_count == uint32_t(m.live_model + m.gc_live), "live count %u want %d",
        dut->wbuf_live_count, m.live_model + m.gc_live);
  CHECK(!dut->alloc_fatal || m.b_count > m.c.b_err_at && m.c.b_err_at >= 0,
        "fatal status without a DDR write error");
  for (int g = 0; g < 4; g++)
    CHECK(((dut->wbuf_gen_busy >> g) & 1) == (m.gen_model[g] != 0), "generation %d busy", g);
  if (m.gt_cur >= 0) {
    Group& g = m.groups[m.gt_cur];
    g.ref[g.read_index] = dut->gt_rd_ref;
    g.kind[g.read_index] = dut->gt_rd_kind;
    if (g.pmask >> (g.read_index >> 2) & 1) {
      if (g.kind[g.read_index] == 0 && g.ref[g.read_index] == PAD_HANDLE) m.pads++;
    }
    if (++g.read_index == 16) {
      g.read_done = true;
      group_read(m.gt_cur);
      m.gt_cur = -1;
    }
  }
  // The erase status of a take shares the status stream with program statuses, as on a
  // channel, so it reaches the table only once the statuses ahead of it are taken.
  if (m.erase_due && m.erase_due <= cyc) {
    m.pst_q.push_back(ERASE_MARK);
    m.erase_due = 0;
  }
  if (!m.pst_q.empty() && m.pst_q.front() == ERASE_MARK) {
    m.pst_q.pop_front();
    m.got_delay = 0;
  }
  // Groups finish in time order. A die runs one program at a time, so a group that ends after
  // a failure of its block has met that block's fence: it is aborted when no plane is left, and
  // otherwise programmed without the fenced planes, OK (an abort) or failing on a plane left.
  for (auto& kv : m.groups) {
    Group& g = kv.second;
    if (g.read_done && g.t_done && g.t_done <= cyc) {
      int& fence = m.fenced[{g.die, g.block}];
      int met = fence & g.pmask, left = g.pmask & ~fence;
      if (met) {
        int lowest = __builtin_ctz(met);
        if (!left) {
          g.fail = false;
          g.abort = true;
          g.fail_plane = lowest;
          m.fence_aborts++;
        } else {
          m.fence_strips++;
          if (g.fail && (met >> g.fail_plane & 1)) {
            int planes[4], n = 0;
            for (int p = 0; p < 4; p++)
              if (left >> p & 1) planes[n++] = p;
            g.fail_plane = planes[rnd(n)];
          }
          if (!g.fail) {
            g.abort = true;
            g.fail_plane = lowest;
          }
        }
      }
      if (g.fail) fence |= 1 << g.fail_plane;
      m.pst_q.push_back(kv.first);
      g.t_done = 0;
    }
  }
  // durable prefix of the map/journal stream
  uint32_t dur = dut->mj_durable_pos;
  if (debug && dur != m.dur_checked) printf("%llu durable %u\n", (unsigned long long)cyc, dur);
  CHECK(dur >= m.dur_checked, "durable position moved back %u < %u", dur, m.dur_checked);
  while (m.dur_checked < dur && !failed) {
    uint32_t p = m.dur_checked;
    auto it = m.pos_info.find(p);
    CHECK(it != m.pos_info.end(), "durable past unannounced position %u", p);
    if (it == m.pos_info.end()) break;
    int st = m.pua_status.count(it->second.second) ? m.pua_status[it->second.second] : 0;
    if (st != 1) {
      bool covered = false;
      // walk only the announced positions, as a broken prefix can be far off
      for (auto jt = std::next(it); jt != m.pos_info.end() && jt->first < dur; ++jt) {
        if (jt->second.first == it->second.first && m.pua_status.count(jt->second.second) &&
            m.pua_status[jt->second.second] == 1)
          covered = true;
      }
      CHECK(st == 2 && covered, "durable past position %u (status %d) without a programmed copy", p,
            st);
    }
    m.dur_checked++;
  }
}

static void cycle() {
  drive();
  dut->clk = 0;
  dut->eval();
  sample();
  dut->clk = 1;
  dut->eval();
  cyc++;
  post();
  if (cyc - test_start > TEST_CYCLE_LIMIT) {
    printf("RESULT wbuf_alloc/%s FAIL cycle watchdog: the test ran past %llu cycles @%llu\n", test_name,
           (unsigned long long)TEST_CYCLE_LIMIT, (unsigned long long)cyc);
    fflush(stdout);
    dut->final();
    exit(1);
  }
}

static void reset(int n) {
  dut->rst_n = 0;
  for (int i = 0; i < n; i++) {
    drive();
    dut->wslot_ready = 0;
    dut->jal_valid = 0;
    dut->mres_valid = 0;
    dut->tdrop_valid = 0;
    dut->pst_valid = 0;
    dut->gslot_ready = 0;
    dut->gsinit_valid = 0;
    dut->m_ddr_b_valid = 0;
    dut->srw_done_valid = 0;
    dut->clk = 0;
    dut->eval();
    CHECK(i == 0 || (!dut->wbuf_mres_ready && !dut->jal_ready && !dut->pst_ready &&
                     !dut->gsinit_ready && !dut->gslot_valid && !dut->wslot_valid),
          "ready in reset");
    dut->clk = 1;
    dut->eval();
    cyc++;
  }
  dut->rst_n = 1;
}

static bool quiet() {
  Env& m = *e;
  return m.writes_left <= 0 && m.live_model == 0 && m.init_q.empty() && m.in_q.empty() &&
         m.res_q.empty() && m.drop_q.empty() && m.groups.empty() && m.expect_cas.empty() &&
         m.jal_sent == m.c.jal && m.dur_checked == m.ann_next &&
         m.ann_next >= uint32_t(m.jal_sent) && !dut->wcnt_valid && m.gc_left <= 0 &&
         m.gc_live == 0 && m.b_q.empty() && m.srw_q.empty();
}

// run traffic to the end, padding partial groups now and then, then audit
static bool drain_and_audit(uint64_t limit) {
  Env& m = *e;
  uint64_t start = cyc;
  // cycle watchdog: a run that makes no progress for this long has hung
  const uint64_t stall_limit = 50000;
  uint64_t last_change = cyc;
  long last_mark = -1;
  while (!quiet() && !failed && cyc - start < limit) {
    if ((cyc % 500) == 0) m.flush_pulse = true;
    m.mj_urgent = m.writes_left <= 0 && m.jal_sent == m.c.jal;
    cycle();
    // Pads, pad groups and announced positions are not progress: a stuck stream can pad
    // or copy forever without programming anything durable.
    long mark = long(m.cas_ok) + m.cas_dead + m.writes_left + m.gc_left + m.jal_sent +
                long(m.dur_checked) + m.drops;
    if (mark != last_mark) {
      last_mark = mark;
      last_change = cyc;
    } else if (cyc - last_change > stall_limit) {
      CHECK(false, "cycle watchdog: no progress for %llu cycles (writes %d live %d gc %d/%d groups %zu "
            "cas %zu jal %d/%u/%u)", (unsigned long long)stall_limit, m.writes_left, m.live_model,
            m.gc_left, m.gc_live, m.groups.size(), m.expect_cas.size(), m.jal_sent, m.ann_next,
            m.dur_checked);
      break;
    }
  }
  CHECK(quiet(), "no drain: writes %d live %d groups %zu cas %zu jal %d/%u/%u", m.writes_left,
        m.live_model, m.groups.size(), m.expect_cas.size(), m.jal_sent, m.ann_next, m.dur_checked);
  for (int i = 0; i < 20; i++) cycle();
  // counts against the references in the final map
  std::map<int, long> ref;
  for (auto& kv : m.map)
    if (is_nand(kv.second)) ref[sb_of(kv.second)]++;
  for (auto& kv : m.count)
    CHECK(ref[kv.first] == kv.second, "sb %d count %ld refs %ld", kv.first, kv.second, ref[kv.first]);
  for (auto& kv : ref)
    CHECK(m.count[kv.first] == kv.second, "sb %d count %ld refs %ld", kv.first, m.count[kv.first],
          kv.second);
  CHECK(dut->wbuf_live_count == 0 && dut->wbuf_gen_busy == 0, "slots left live");
  CHECK(m.flips_ok_ev == m.cas_ok && m.flips_dead_ev == m.cas_dead, "flip events %d/%d want %d/%d",
        m.flips_ok_ev, m.flips_dead_ev, m.cas_ok, m.cas_dead);
  CHECK(m.events_pad == m.pads, "pad events %d want %d", m.events_pad, m.pads);
  for (auto& kv : m.pend)
    CHECK(kv.second == 0, "sb %d left with %ld pending flips", kv.first, kv.second);
  CHECK(m.flips_counted == m.cas_ok + m.cas_dead, "%d FLIPs for %d flip CASes", m.flips_counted,
        m.cas_ok + m.cas_dead);
  CHECK(m.gprio_want.empty(), "%zu data program failures without gprio", m.gprio_want.size());
  CHECK(m.badmarks.empty() && m.open_marks.empty(), "%zu failed blocks and %zu retired planes "
        "not marked", m.badmarks.size(), m.open_marks.size());
  return !failed;
}

static void report(const char* name) {
  Env& m = *e;
  printf("  %s: %llu cycles, %d groups, %d flips ok, %d dead, %d drops, %d pads, %d fails, %zu closed, "
         "%u positions\n",
         name, (unsigned long long)cyc, m.prg_count, m.cas_ok, m.cas_dead, m.drops, m.pads,
         m.events_fail, m.closed.size(), m.ann_next);
  if (m.gc_ok + m.gc_dead || m.sum_units)
    printf("  %s: %d GC flips ok, %d dead, %d summary units, %d summaries ok, %d failed, "
           "%d summary issue checks, %d gprio\n",
           name, m.gc_ok, m.gc_dead, m.sum_units, m.sum_closes_ok, m.sum_closes_bad,
           m.sum_issue_checks, m.gprio_seen);
  if (m.fence_aborts + m.fence_strips)
    printf("  %s: %d groups met a fence, %d of them with planes left\n", name,
           m.fence_aborts + m.fence_strips, m.fence_strips);
  if (m.srw_requests)
    printf("  %s: %d summary rewrites, %d written, %d not written, %d closes after a rewrite, "
           "at most %zu waiting\n",
           name, m.srw_requests, m.srw_ok, m.srw_bad, m.srw_closes, m.srw_most_waiting);
  printf("RESULT wbuf_alloc/%s %s %s\n", name, failed ? "FAIL" : "PASS",
         failed ? reason.c_str() : "");
  fflush(stdout);
}

static void start(const Cfg& c, uint64_t seed) {
  rng.seed(seed);
  failed = false;
  reason.clear();
  init_env(c);
  reset(4);
}

// ---------------------------------------------------------------------------
// Tests
// ---------------------------------------------------------------------------
static bool test_chain() {
  Cfg c;
  c.gmis = 40;  // many overwrites in the buffer
  c.writes = 1500;
  c.prog_min = 400;
  c.prog_max = 900;
  start(c, 101);
  return drain_and_audit(200000);
}

static bool test_flips() {
  Cfg c;
  c.writes = 4000;
  c.gmis = 200;
  c.trim = 0.2;
  start(c, 202);
  bool ok = drain_and_audit(300000);
  CHECK(e->cas_dead > 50 && e->cas_ok > 500, "too few flips %d ok %d dead", e->cas_ok, e->cas_dead);
  return ok && !failed;
}

// Drops that arrive long after the slot's flip CAS has failed: the slot must
// wait for its drop and then free, so nothing stays live at the end.
static bool test_trim_late_drop() {
  Cfg c;
  c.writes = 1500;
  c.gmis = 40;
  c.trim = 0.8;
  c.prog_min = 20;
  c.prog_max = 60;
  c.drop_delay = 3000;
  start(c, 404);
  bool ok = drain_and_audit(400000);
  CHECK(e->drops > 100, "too few drops %d", e->drops);

  // every slot must be back on the free list: take them all
  std::set<uint32_t> ids;
  for (int i = 0; i < 5000 && ids.size() < GC_FIRST && !failed; i++) {
    drive();
    dut->wslot_ready = 1;
    dut->clk = 0;
    dut->eval();
    if (dut->wslot_valid) ids.insert(dut->wslot_id);
    dut->clk = 1;
    dut->eval();
    cyc++;
  }
  CHECK(ids.size() == GC_FIRST, "only %zu of %u host slots came back to the free list", ids.size(),
        GC_FIRST);
  return ok && !failed;
}

static bool test_trim() {
  Cfg c;
  c.writes = 2000;
  c.gmis = 60;
  c.trim = 0.8;
  c.prog_min = 200;
  c.prog_max = 600;
  start(c, 303);
  bool ok = drain_and_audit(300000);
  CHECK(e->drops > 100, "too few drops %d", e->drops);
  return ok && !failed;
}

static bool test_stripe() {
  Cfg c;
  c.writes = 6000;
  c.gmis = 5000;
  c.bad = 0.15;
  c.planes = 3;
  c.dies = 6;
  start(c, 404);
  bool ok = drain_and_audit(400000);
  CHECK(e->closed.size() >= 3, "only %zu superblocks closed", e->closed.size());
  return ok && !failed;
}

// a few units, then a pad request; the group must leave soon with pads
static bool pad_case(int mode) {
  Cfg c;
  c.writes = 3;
  c.streams = 1;
  c.timeout = mode == 1 ? 300 : 0;
  c.bad = 0;
  c.bad_die = false;
  start(c, 505 + mode);
  Env& m = *e;
  for (int i = 0; i < 100; i++) cycle();
  CHECK(m.prg_count == 0, "group issued before the pad request");
  uint64_t t0 = cyc;
  if (mode == 0) m.flush_pulse = true;
  if (mode == 2) m.pace_stop = true;
  while (m.prg_count == 0 && cyc - t0 < 2000 && !failed) cycle();
  uint64_t took = cyc - t0;
  if (mode == 1)
    CHECK(took >= 150 && took < 300, "timeout pad after %llu cycles", (unsigned long long)took);
  else
    CHECK(took < 60, "pad after %llu cycles", (unsigned long long)took);
  for (int i = 0; i < 40; i++) cycle();
  CHECK(m.pads == 13, "pads %d want 13", m.pads);
  m.pace_stop = false;
  return drain_and_audit(50000);
}

// A flush request that finds no partial group lapses once the units already on their way
// are placed, so a unit arriving much later is not padded at once.
static bool test_flush_lapses() {
  Cfg c;
  c.writes = 3;
  c.streams = 1;
  c.timeout = 0;
  c.bad = 0;
  c.bad_die = false;
  start(c, 515);
  Env& m = *e;
  m.drive_traffic = false;
  for (int i = 0; i < 20; i++) cycle();
  m.flush_pulse = true;
  for (int i = 0; i < 100; i++) cycle();
  m.drive_traffic = true;
  for (int i = 0; i < 300; i++) cycle();
  CHECK(m.prg_count == 0 && m.pads == 0, "%d groups and %d pads after a lapsed flush",
        m.prg_count, m.pads);
  m.flush_pulse = true;
  return drain_and_audit(50000);
}

static bool test_program_fail() {
  Cfg c;
  c.writes = 5000;
  c.gmis = 1000;
  c.pfail = 0.08;
  c.prog_min = 100;
  c.prog_max = 1500;
  start(c, 606);
  bool ok = drain_and_audit(500000);
  CHECK(e->events_fail > 5, "only %d failures", e->events_fail);
  return ok && !failed;
}

// Two dies of one plane: a superblock whose two blocks both fail has no position left, so it
// closes after the group being built, and its summary is written again on the journal.
static bool test_fail_all_bad() {
  Cfg c;
  c.dies = 2;
  c.planes = 1;
  c.pages = 16;
  c.writes = 4000;
  c.gmis = 1000;
  c.streams = 1;
  c.pfail = 0.15;
  c.bad = 0.0;
  c.bad_die = false;
  c.prog_min = 20;
  c.prog_max = 120;
  c.pool = 200;
  start(c, 2222);
  bool ok = drain_and_audit(600000);
  Env& m = *e;
  CHECK(m.sb_all_bad.size() >= 2, "%zu superblocks lost every block while open",
        m.sb_all_bad.size());
  CHECK(m.srw_requests >= 2, "only %d summary rewrites", m.srw_requests);
  return ok && !failed;
}

static bool test_mj() {
  Cfg c;
  c.writes = 800;
  c.jal = 600;
  c.mjfail = 0.03;
  c.mj_fail_at = {3, 9, 10, 20};
  c.prog_min = 50;
  c.prog_max = 1200;
  start(c, 707);
  bool ok = drain_and_audit(500000);
  CHECK(e->ann_next > 600 && e->events_fail >= 4, "no reissue seen (%u positions)", e->ann_next);
  return ok && !failed;
}

// every map/journal group from the third to the twentieth fails, so the copies of one
// round fail again and again; the round must keep retrying and never stall
static bool test_mj_storm() {
  Cfg c;
  c.writes = 400;
  c.jal = 500;
  c.mjfail = 0.1;
  for (int g = 3; g <= 20; g++) c.mj_fail_at.insert(g);
  c.prog_min = 40;
  c.prog_max = 900;
  start(c, 717);
  bool ok = drain_and_audit(600000);
  CHECK(e->events_fail >= 18, "only %d failures", e->events_fail);
  return ok && !failed;
}

static bool test_pool_empty() {
  Cfg c;
  c.writes = 3000;
  c.hold_pool = true;
  start(c, 808);
  Env& m = *e;
  for (int i = 0; i < 3000; i++) cycle();
  CHECK(m.writes_left > 0 && m.prg_count == 0, "progress without a superblock");
  CHECK(!dut->take_valid || !dut->take_ready, "take with an empty pool");
  for (int i = 0; i < 60; i++) m.pool.push_back(1 + i);
  return drain_and_audit(300000);
}

// Run at the host floor until a host take request meets it, with no host open in flight.
static bool wait_host_floor(int limit) {
  Env& m = *e;
  m.host_refused = 0;
  for (int i = 0; i < limit && m.host_refused == 0; i++) cycle();
  return m.host_refused > 0;
}

static int host_opens() {
  Env& m = *e;
  return m.ctx_opens[0] + m.ctx_opens[1] + m.ctx_opens[2] + m.ctx_opens[3];
}

// Host units that wait for a superblock hold back no map result: with every
// host take refused, host admission stops at the slot offer while the
// relocation CAS results keep coming.
static bool test_host_wait() {
  Cfg c;
  c.writes = 2000;
  c.gc_units = 400;
  c.streams = 1;
  start(c, 1515);
  Env& m = *e;
  for (int i = 0; i < 20000; i++) cycle();
  CHECK(m.ctx_opens[4] > 0 && m.ctx_opens[5] > 0, "GC contexts not open");
  m.c.host_floor = 1000;
  m.writes_left += 3000;
  m.gc_left += 800;
  CHECK(wait_host_floor(200000), "no host take meets the host floor");
  int gc_before = m.gc_ok + m.gc_dead;
  int opens_before = host_opens();
  int takes_before = m.host_takes;
  int refused = 0, offered = 0;
  for (int i = 0; i < 30000; i++) {
    cycle();
    if (!m.res_q.empty() && m.res_q.front().t < cyc && !dut->wbuf_mres_ready) refused++;
    if (dut->wslot_valid) offered++;
  }
  CHECK(m.host_takes == takes_before && host_opens() == opens_before,
        "host superblock taken at the host floor");
  CHECK(m.live_model > 0, "no host unit waits at the host floor");
  CHECK(m.gc_ok + m.gc_dead >= gc_before + 64,
        "only %d relocation CAS results while host units wait", m.gc_ok + m.gc_dead - gc_before);
  CHECK(refused < 15000, "map results refused in %d of 30,000 cycles while host units wait",
        refused);
  CHECK(offered < 1000, "host slots offered in %d of 30,000 cycles while host units wait", offered);
  // once the pool has room the waiting host units are placed
  m.c.host_floor = 0;
  bool ok = drain_and_audit(600000);
  CHECK(host_opens() > opens_before, "no host superblock opened once the pool has room");
  return ok && !failed;
}

// Host takes are refused, as at the host floor of the pool, once the GC
// contexts have opened. While host units wait for a superblock, the
// relocations must still be placed and programmed.
static bool test_host_floor() {
  Cfg c;
  c.writes = 2000;
  c.gc_units = 400;
  start(c, 1414);
  Env& m = *e;
  for (int i = 0; i < 20000; i++) cycle();
  CHECK(m.ctx_opens[4] > 0 && m.ctx_opens[5] > 0, "GC contexts not open");
  m.c.host_floor = 1000;
  m.writes_left += 6000;
  m.gc_left += 800;
  CHECK(wait_host_floor(200000), "no host take meets the host floor");
  int gc_before = m.prg_class_count[1];
  int opens_before = host_opens();
  int takes_before = m.host_takes;
  for (int i = 0; i < 30000; i++) cycle();
  CHECK(m.host_takes == takes_before && host_opens() == opens_before,
        "host superblock taken at the host floor");
  CHECK(m.live_model > 0, "no host unit waits at the host floor");
  CHECK(m.prg_class_count[1] >= gc_before + 16, "only %d GC groups while host units wait",
        m.prg_class_count[1] - gc_before);
  // once the pool has room the waiting host units are placed
  m.c.host_floor = 0;
  bool ok = drain_and_audit(600000);
  CHECK(host_opens() > opens_before, "no host superblock opened once the pool has room");
  return ok && !failed;
}

static bool test_backpressure() {
  Cfg c;
  c.ready = 0.35;
  c.writes = 3000;
  c.gmis = 150;
  c.trim = 0.2;
  c.jal = 300;
  c.pfail = 0.03;
  c.mjfail = 0.05;
  start(c, 909);
  return drain_and_audit(900000);
}

static bool test_reset() {
  Cfg c;
  c.writes = 100000;
  c.jal = 100000;
  c.trim = 0.1;
  c.gc_units = 100000;
  start(c, 1010);
  for (int i = 0; i < 3000 + int(rnd(500)); i++) cycle();
  // new traffic after the reset, with a slot request and a journal unit in the first cycle
  Cfg c2;
  c2.writes = 1500;
  c2.jal = 100;
  c2.gc_units = 300;
  init_env(c2);
  reset(3);
  drive();
  dut->wslot_ready = 1;
  dut->gslot_ready = 1;
  dut->jal_valid = 1;
  dut->jal_ref = 0x00800000u;
  dut->jal_id = 0;
  dut->clk = 0;
  dut->eval();
  CHECK(dut->jal_ready, "no journal unit taken in the first cycle after reset");
  CHECK(dut->gsinit_ready, "no GC init taken in the first cycle after reset");
  sample();
  dut->clk = 1;
  dut->eval();
  cyc++;
  post();
  return drain_and_audit(300000);
}

static bool test_random(uint64_t seed) {
  Cfg c;
  c.ready = 0.5 + 0.5 * (seed % 2);
  c.writes = 4000;
  c.gmis = 100 + (seed % 5) * 200;
  c.trim = 0.15;
  c.jal = 400;
  c.pfail = 0.03;
  c.mjfail = 0.05;
  c.timeout = 200 + (seed % 3) * 500;
  c.gc_units = 800;
  start(c, seed);
  return drain_and_audit(900000);
}

// relocated units through to their GC_CAS: about a third expect an address the map no
// longer holds, and host writes and trims land on the same GMIs meanwhile
static bool test_gc_slots() {
  Cfg c;
  c.writes = 2500;
  c.gmis = 150;
  c.trim = 0.1;
  c.gc_units = 1500;
  start(c, 1111);
  bool ok = drain_and_audit(600000);
  CHECK(e->gc_ok > 300 && e->gc_dead > 300, "GC flips %d ok, %d dead", e->gc_ok, e->gc_dead);
  return ok && !failed;
}

// The small geometry, 16 pages of 8 dies and 4 planes: 2,048 units and 16 summary units
// per superblock, one stream so several superblocks fill and reuse their areas.
static bool test_summary() {
  Cfg c;
  c.pages = 16;
  c.bad = 0.03;
  c.writes = 9000;
  c.gmis = 6000;
  c.streams = 1;
  c.b_delay = 200;
  c.prog_min = 30;
  c.prog_max = 200;
  start(c, 1212);
  bool ok = drain_and_audit(900000);
  Env& m = *e;
  CHECK(m.sum_closes_ok >= 3, "only %d superblocks closed with a summary", m.sum_closes_ok);
  CHECK(m.ctx_opens[0] >= 4, "only %d opens, areas not reused", m.ctx_opens[0]);
  printf("  summary: %d summary units of %d programmed units (%.2f%%)\n", m.sum_units,
         m.prg_units, 100.0 * m.sum_units / (m.prg_units ? m.prg_units : 1));
  return ok && !failed;
}

// failures of summary groups and of data groups around them
static bool test_summary_fail() {
  Cfg c;
  c.writes = 6000;
  c.gmis = 3000;
  c.streams = 2;
  c.pfail = 0.03;
  c.sumfail = 0.5;
  c.prog_min = 50;
  c.prog_max = 800;
  c.srw_ok = 0.0;
  c.srw_delay_min = 1;
  c.srw_delay_max = 2;
  start(c, 1313);
  bool ok = drain_and_audit(900000);
  CHECK(e->sum_closes_bad >= 2 && e->sum_closes_ok >= 2, "summaries %d ok, %d failed",
        e->sum_closes_ok, e->sum_closes_bad);
  return ok && !failed;
}

// Failed summaries written again by the journal model: four streams, so several superblocks
// wait for their answers at once, answers up to 3,000 cycles late and a quarter not written.
static bool test_summary_rewrite() {
  Cfg c;
  c.writes = 8000;
  c.gmis = 3000;
  c.streams = 4;
  c.pfail = 0.02;
  c.sumfail = 0.6;
  c.prog_min = 50;
  c.prog_max = 600;
  c.srw_ok = 0.75;
  c.srw_delay_min = 200;
  c.srw_delay_max = 3000;
  start(c, 1414);
  bool ok = drain_and_audit(900000);
  Env& m = *e;
  CHECK(m.srw_ok >= 3 && m.srw_bad >= 1, "rewrites %d written, %d not written", m.srw_ok,
        m.srw_bad);
  CHECK(m.srw_closes == m.srw_requests, "%d closes after %d rewrites", m.srw_closes,
        m.srw_requests);
  CHECK(m.srw_most_waiting >= 2, "at most %zu rewrites waiting at once", m.srw_most_waiting);
  return ok && !failed;
}

// Failed data groups of one stream while it places its summary: on the last page half of the
// groups fail, so many units come back to a context that can only place them in its next
// superblock. That superblock is erased first, and the erase status queues behind program
// statuses, so the walker must keep taking statuses while the retry queue is full.
static bool test_retry_full() {
  Cfg c;
  c.writes = 5000;
  c.gmis = 2000;
  c.streams = 1;
  c.bad = 0.0;
  c.bad_die = false;
  c.sumfail = 0.5;
  c.prog_min = 100;
  c.prog_max = 400;
  c.erase_time = 600;
  start(c, 1616);
  bool ok = drain_and_audit(900000);
  Env& m = *e;
  CHECK(m.events_fail >= 20, "only %d program failures", m.events_fail);
  return ok && !failed;
}

// an error on a P2L write response sets the fatal status, which holds until reset
static bool test_ddr_error() {
  Cfg c;
  c.writes = 1500;
  c.b_err_at = 40;
  start(c, 1414);
  Env& m = *e;
  uint64_t t0 = cyc;
  while (m.b_count <= 40 && cyc - t0 < 200000 && !failed) {
    CHECK(!dut->alloc_fatal, "fatal before the error");
    cycle();
  }
  for (int i = 0; i < 3; i++) cycle();
  CHECK(dut->alloc_fatal, "no fatal status after a DDR write error");
  bool ok = drain_and_audit(300000);
  CHECK(dut->alloc_fatal, "fatal status dropped");
  reset(2);
  cycle();
  CHECK(!dut->alloc_fatal, "fatal status kept over reset");
  return ok && !failed;
}

// Retired dies: two dies in the mask from reset and a third added half way (mode 0) or once
// the traffic has drained (mode 1). Programs stay off the dies each superblock left out, the
// opener marks their planes bad, and the data superblocks open at the change are padded to
// their close even when no traffic comes.
static bool test_retire(int mode) {
  Cfg c;
  c.writes = 3000;
  c.gmis = 400;
  c.pool = 200;
  c.ready = 0.7;
  c.pfail = 0.05;
  c.jal = 200;
  c.gc_units = 300;
  c.retired = (1u << 2) | (1u << 5);
  if (mode == 0) c.retire_more = 1u << 6, c.retire_at = 1500;
  start(c, 1515 + mode);
  Env& m = *e;
  bool ok = drain_and_audit(900000);
  if (mode == 1 && ok) {
    m.mask |= 1u << 6;
    uint64_t t0 = cyc;
    cycle();
    while ((!m.finish_sbs.empty() || !m.groups.empty() || !dut->open_clear) &&
           cyc - t0 < 200000 && !failed)
      cycle();
    CHECK(m.mask_changed, "mask change not seen");
    ok = drain_and_audit(300000);
  }
  CHECK(m.finish_sbs.empty(), "%zu superblocks open at the mask change never closed",
        m.finish_sbs.size());
  CHECK(dut->open_clear, "open_clear low after every superblock closed");
  CHECK(m.retire_marks > 0, "no retired plane marked");
  printf("  retire_%d: %d retired planes marked, %d opens, %zu closed\n", mode, m.retire_marks,
         int(m.open_records.size()), m.closed.size());
  return ok && !failed;
}

// A die that the open map/journal superblock uses is retired while journal units flow. Its
// planes leave the layout, at most the group in flight there completes, later units land on
// other dies, positions stay continuous and the planes are marked bad for that superblock.
static bool test_retire_mj() {
  Cfg c;
  c.writes = 1500;
  c.gmis = 300;
  c.pool = 200;
  c.ready = 0.8;
  c.jal = 1600;
  c.bad = 0.02;
  c.bad_die = false;
  c.pages = 16;
  c.retire_more = 1u << 3;
  c.retire_at = 700;
  start(c, 3131);
  Env& m = *e;
  bool ok = drain_and_audit(900000);
  CHECK(m.mask_changed, "mask change not seen");
  int stripped = 0, late = 0;
  for (auto& kv : m.sb_strip) {
    if (!m.sb_mj.count(kv.first)) continue;
    stripped++;
    late += m.strip_groups[kv.first];
    CHECK(m.strip_groups[kv.first] <= __builtin_popcountll(kv.second),
          "map/journal sb %d took %d groups on retired dies after the change", kv.first,
          m.strip_groups[kv.first]);
  }
  CHECK(stripped > 0, "no map/journal superblock open at the change");
  CHECK(!m.strip_marks.empty(), "no retired plane of the open map/journal superblock marked");
  // A host stream is padded for the retirement only once none of its admitted units waits, so
  // its close can come after the last write has drained.
  int close_wait = 0;
  while (!dut->open_clear && close_wait < 50000) {
    cycle();
    close_wait++;
  }
  CHECK(dut->open_clear, "open_clear low 50,000 cycles after the drain");
  printf("  retire_mj: open_clear %d cycles after the drain\n", close_wait);
  printf("  retire_mj: %d map/journal superblocks at the change, %zu planes marked, %d groups "
         "after the change on the die\n", stripped, m.strip_marks.size(), late);
  return ok && !failed;
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Verilated::randReset(2);
  dut = new Vtb_wbuf_alloc;
  int fails = 0;
  struct T {
    const char* name;
    bool (*fn)();
  } tests[] = {
      {"update_chain", test_chain},
      {"flip_cas_counts", test_flips},
      {"trim_drop", test_trim},
      {"stripe_badmap", test_stripe},
      {"pad_flush", [] { return pad_case(0); }},
      {"pad_timeout", [] { return pad_case(1); }},
      {"pad_pace_stop", [] { return pad_case(2); }},
      {"program_fail", test_program_fail},
      {"fail_all_bad", test_fail_all_bad},
      {"mj_durable", test_mj},
      {"pool_empty", test_pool_empty},
      {"host_floor", test_host_floor},
      {"host_wait", test_host_wait},
      {"backpressure", test_backpressure},
      {"reset_mid_traffic", test_reset},
      {"random_1", [] { return test_random(11); }},
      {"random_2", [] { return test_random(12); }},
      {"mj_storm", test_mj_storm},
      {"trim_late_drop", test_trim_late_drop},
      {"gc_slots", test_gc_slots},
      {"summary_small_geometry", test_summary},
      {"summary_fail", test_summary_fail},
      {"summary_rewrite", test_summary_rewrite},
      {"retry_full", test_retry_full},
      {"ddr_write_error", test_ddr_error},
      {"flush_lapses", test_flush_lapses},
      {"retire_midway", [] { return test_retire(0); }},
      {"retire_idle", [] { return test_retire(1); }},
      {"retire_mj", test_retire_mj},
  };
  const char* only = argc > 1 && argv[argc - 1][0] != '+' ? argv[argc - 1] : nullptr;
  for (auto& t : tests) {
    if (only && strcmp(only, t.name)) continue;
    if (getenv("WA_SKIP") && strstr(getenv("WA_SKIP"), t.name)) continue;
    test_name = t.name;
    test_start = cyc;
    t.fn();
    report(t.name);
    fails += failed;
    // the first failure is the verdict, so the run ends there
    if (failed) break;
  }
  dut->final();
  delete dut;
  return fails ? 1 : 0;
}
