// Unit testbench of bft_cmd_in with models of its neighbours
#include <verilated.h>

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstring>
#include <deque>
#include <functional>
#include <list>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vbft_cmd_in.h"
#include "ref_cmd_in.h"

using namespace ref;

static constexpr uint32_t MAP_UNMAPPED = 0xFFFFFFFFu;
static constexpr uint32_t MAP_LOST = 0xFFFFFFFEu;
enum { MOP_LOOKUP = 0, MOP_UPDATE = 1, MOP_CAS = 2, MOP_UNMAP = 3 };
enum { MCL_HOST = 0, MCL_WBUF = 1, MCL_TRIM = 2, MCL_JRNL = 3 };
enum { NSTS_OK = 0, NSTS_UNC = 3 };

static uint32_t bufres(uint32_t s) { return ((s >> 2) << 14) | (0xFFFu << 2) | (s & 3); }
static bool is_bufres(uint32_t v) { return ((v >> 2) & 0xFFF) == 0xFFF && (v >> 24) == 0; }
static uint32_t bufres_slot(uint32_t v) { return (((v >> 14) & 0x3FF) << 2) | (v & 3); }
static uint32_t make_pua(uint32_t die, uint32_t n) {
  return (die << 26) | (((n >> 12) & 0x3FF) << 14) | (((n >> 2) & 0x3FF) << 2) | (n & 3);
}

// environment settings of one test
struct Knobs {
  double p_cmd = 1.0;
  double p_cpl_ready = 1.0;
  double p_map_ready = 1.0;
  double p_mres = 1.0;
  int mres_lat_min = 4, mres_lat_max = 12;
  double p_wslot = 1.0;
  double p_space = 1.0;
  double p_hrd_ready = 1.0;
  int nand_lat_min = 20, nand_lat_max = 80;
  double p_unc = 0.0;
  double p_hrst = 1.0;
  double p_trq_ready = 1.0;
  int trim_lat_min = 10, trim_lat_max = 100;
  int flip_lat_min = 20, flip_lat_max = 200;
  size_t group = 4;
  double p_pace = 1.0;
  double p_noise = 0.0;
  uint32_t flip_dies = 8;
  uint64_t full_dies = 0;
  int jrnl_lat_min = 50, jrnl_lat_max = 300;
  double p_fence = 0.0;
};

struct Cmd {
  int opc = 0, tag = -1, ns = 0, stream = 0;
  uint32_t lba = 0, cnt = 0, buf = 0;
  bool dup = false;
  uint64_t seq = 0, acc_cycle = 0;
  int epoch = 0, exp_status = ST_OK;
  bool accepted = false, finished = false;
  std::vector<uint32_t> gmis;
  std::vector<Val> exp;
  std::vector<int> got;
  int records = 0;
  uint32_t ops = 0, upd_results = 0;
  std::vector<std::pair<uint32_t, uint32_t>> pieces;
  int pieces_sent = 0, pieces_done = 0;
  uint32_t units() const { return cnt + 1; }
};

struct WriteUnit {
  Cmd* cmd = nullptr;
  bool released = false, cas_ok = false;
  uint64_t rec = 0;
};

struct MapRes {
  int client = 0, op = 0;
  uint32_t gmi = 0, old = 0, nw = 0, ctx = 0;
  bool ok = false;
  uint64_t ready = 0;
};

struct SlotM {
  bool live = false;
  uint32_t gmi = 0, handle = 0;
  int gen = 0;
};

struct TrimJob {
  int id;
  uint32_t gmi, count;
  uint64_t done_at;
  bool applied;
  Cmd* cmd;
};

struct ReadJob {
  uint64_t at;
  uint32_t opid;
  int status;
};

class Tb {
 public:
  VerilatedContext* ctx;
  Vbft_cmd_in* top;
  std::mt19937_64 rng;
  Knobs k;
  uint64_t cyc = 0, start_cyc = 0;
  std::string failure;

  // configuration and host
  NsTable banks[2];
  int cfg_bank = 0;
  bool io_enable = true, fatal = false, write_protect = false;
  std::vector<std::unique_ptr<Cmd>> cmds;
  std::deque<Cmd*> to_send;
  Cmd* offer = nullptr;
  std::map<int, Cmd*> live;
  std::multimap<int, Cmd*> dups;
  std::vector<int> free_tags;
  uint64_t seq = 0;
  int flush_epoch = 0;
  HostMap refmap;
  std::unordered_map<uint32_t, WriteUnit> wunits;
  uint32_t next_buf = 0x100000;
  std::set<uint32_t> released_handles;
  std::map<uint32_t, int> release_expected;
  uint64_t accepted = 0, completed = 0, first_accept = 0, last_accept = 0, last_complete = 0;
  bool dup_wanted = false;

  // bft_cfg
  struct XRsp {
    uint64_t at;
    int status;
    uint32_t gf, gl;
  };
  std::deque<XRsp> xq;

  // bft_mapc
  std::map<uint32_t, uint32_t> mapv;
  std::list<MapRes> mres;
  std::list<MapRes>::iterator cand;
  bool cand_valid = false;
  std::unordered_map<int, uint32_t> upd_emitted;

  // bft_wbuf
  std::vector<int> free_slots;
  SlotM slots[4096];
  std::deque<int> group_wait;
  std::vector<std::pair<uint64_t, int>> flips;
  int gen_live[4] = {0, 0, 0, 0};
  uint32_t whrd_next = 0;
  uint32_t pua_count = 0;
  std::unordered_map<uint32_t, uint32_t> nand_tok;
  struct PuaInfo {
    int epoch;
    uint64_t rec;
  };
  std::unordered_map<uint32_t, PuaInfo> pua_info;
  bool wslot_offer = false;
  int wslot_id = 0;

  // bft_jrnl
  uint32_t append = 0, durable = 0, prog_target = 0;
  uint64_t prog_done = 0;
  bool prog = false, force = false;

  // bft_sched
  std::deque<ReadJob> reads;
  bool hrst_offer = false;
  ReadJob hrst_cur{};
  std::unordered_map<uint32_t, uint32_t> token_read;
  std::unordered_map<uint32_t, bool> injected;
  uint64_t space_now = ~0ull;

  // bft_trim
  std::vector<TrimJob> trims;

  // read fence: pool entries of NAND reads not yet on hrd, and per request
  // the entries it waits for
  std::set<uint32_t> pend_reads;
  struct Fence {
    uint64_t at;
    std::set<uint32_t> wait;
  };
  std::deque<Fence> fences;
  bool fence_now = false;
  uint64_t n_fence_req = 0, n_fence_done = 0, fence_max_wait = 0;

  // pad timing of the oldest FLUSH
  uint64_t last_pad = 0, pad_window = 0;
  Cmd* pad_flush = nullptr;

  // measurements
  uint64_t first_map_valid = 0;
  uint64_t outcome[4] = {0, 0, 0, 0};
  uint64_t n_done_ok = 0, n_done_err = 0, n_dup = 0, n_release = 0, n_flush = 0, n_trim = 0;

  Tb(VerilatedContext* c) : ctx(c), top(new Vbft_cmd_in(c)) {}

  void fail(const char* fmt, ...) {
    if (!failure.empty()) return;
    char b[512];
    va_list ap;
    va_start(ap, fmt);
    vsnprintf(b, sizeof b, fmt, ap);
    va_end(ap);
    failure = std::string(b) + " at cycle " + std::to_string(cyc);
  }

  double u() { return std::uniform_real_distribution<double>(0, 1)(rng); }
  int rnd(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }

  // -------------------------------------------------------------------------
  // environment reset
  // -------------------------------------------------------------------------
  void reset_models() {
    cmds.clear();
    to_send.clear();
    offer = nullptr;
    live.clear();
    dups.clear();
    free_tags.clear();
    for (int t = 0; t < 1024; t++) free_tags.push_back(t);
    std::shuffle(free_tags.begin(), free_tags.end(), rng);
    flush_epoch = 0;
    refmap.map.clear();
    wunits.clear();
    released_handles.clear();
    release_expected.clear();
    accepted = completed = first_accept = last_accept = last_complete = 0;
    xq.clear();
    mapv.clear();
    mres.clear();
    cand_valid = false;
    upd_emitted.clear();
    free_slots.clear();
    for (int s = 0; s < 4096; s++) {
      free_slots.push_back(s);
      slots[s] = SlotM{};
    }
    std::shuffle(free_slots.begin(), free_slots.end(), rng);
    group_wait.clear();
    flips.clear();
    for (int g = 0; g < 4; g++) gen_live[g] = 0;
    nand_tok.clear();
    pua_info.clear();
    wslot_offer = false;
    append = durable = prog_target = 0;
    prog = force = false;
    reads.clear();
    hrst_offer = false;
    token_read.clear();
    injected.clear();
    trims.clear();
    fatal = false;
    write_protect = false;
    cfg_bank = 0;
    io_enable = true;
    dup_wanted = false;
    last_pad = pad_window = 0;
    pad_flush = nullptr;
    pend_reads.clear();
    fences.clear();
    fence_now = false;
    n_fence_req = n_fence_done = fence_max_wait = 0;
  }

  void setup_namespaces() {
    for (int b = 0; b < 2; b++)
      for (int n = 0; n < 32; n++) banks[b].ns[n] = Namespace{};
    for (int b = 0; b < 2; b++) {
      banks[b].ns[1] = Namespace{true, 3u << 20, {5, 9, 2}};
      banks[b].ns[2] = Namespace{true, 0x40000, {7}};
      banks[b].ns[4] = Namespace{true, (5u << 20) / 2, {11, 12, 13}};
    }
    // namespace 3 exists only in the second bank
    banks[1].ns[3] = Namespace{true, 1u << 20, {20}};
  }

  // NAND-resident and lost entries present before the test
  void preseed(int ns, uint32_t lba, uint32_t count, uint32_t die_mod, bool lost_some) {
    for (uint32_t i = 0; i < count; i++) {
      uint32_t g = banks[0].gmi(ns, lba + i);
      if (lost_some && (i % 13) == 5) {
        mapv[g] = MAP_LOST;
        refmap.map[g] = Val{V_LOST, 0};
      } else {
        uint32_t p = make_pua(i % die_mod, 0x30000 + pua_count++);
        uint32_t tok = 0x70000000u + g;
        nand_tok[p] = tok;
        mapv[g] = p;
        refmap.map[g] = Val{V_NAND, tok};
      }
    }
  }

  void do_reset(int cycles) {
    top->rst_n = 0;
    for (int i = 0; i < cycles; i++) tick(false);
    top->rst_n = 1;
  }

  // -------------------------------------------------------------------------
  // host side
  // -------------------------------------------------------------------------
  Cmd* make(int opc, int ns, uint32_t lba, uint32_t cnt, int stream = 0) {
    auto c = std::make_unique<Cmd>();
    c->opc = opc;
    c->ns = ns;
    c->lba = lba;
    c->cnt = cnt;
    c->stream = stream;
    c->buf = next_buf;
    next_buf += 0x200;
    Cmd* p = c.get();
    cmds.push_back(std::move(c));
    return p;
  }
  void send(Cmd* c) { to_send.push_back(c); }

  void pack_cmd(const Cmd* c) {
    uint32_t w[4] = {0, 0, 0, 0};
    w[0] = c->buf;
    w[1] = c->lba;
    w[2] = (c->cnt & 0xFFFF) | (uint32_t(c->tag & 0x3FF) << 16) | (uint32_t(c->ns & 0x1F) << 26);
    w[3] = uint32_t(c->stream & 0xF) | (uint32_t(c->opc & 0xF) << 4);
    for (int i = 0; i < 4; i++) top->s_cmd_data[i] = w[i];
  }

  void on_accept(Cmd* c) {
    c->accepted = true;
    c->acc_cycle = cyc;
    c->seq = seq++;
    c->epoch = flush_epoch;
    accepted++;
    if (!first_accept) first_accept = cyc;
    last_accept = cyc;
    const NsTable& t = banks[cfg_bank];
    if (c->dup) {
      c->exp_status = ST_DUP_TAG;
      dups.insert({c->tag, c});
      return;
    }
    if (live.count(c->tag)) {
      fail("host model sent tag %d twice", c->tag);
      return;
    }
    live[c->tag] = c;
    upd_emitted[c->tag] = 0;
    c->exp_status = decode_status(c->opc, c->cnt, false, fatal, write_protect);
    if (c->exp_status == ST_OK && c->opc != OPC_FLUSH)
      c->exp_status = range_status(t, c->ns, c->lba, c->cnt);
    if (c->exp_status != ST_OK) return;
    if (c->opc == OPC_READ || c->opc == OPC_WRITE) {
      for (uint32_t i = 0; i < c->units(); i++) {
        uint32_t g = t.gmi(c->ns, c->lba + i);
        c->gmis.push_back(g);
        if (c->opc == OPC_READ) {
          c->exp.push_back(refmap.get(g));
        } else {
          refmap.write(g, c->buf + i);
          wunits[c->buf + i] = WriteUnit{c};
        }
      }
      c->got.assign(c->units(), 0);
    } else if (c->opc == OPC_TRIM) {
      c->pieces = pieces(t, c->ns, c->lba, c->units());
      for (auto& p : c->pieces) refmap.trim(p.first, p.second);
    } else if (c->opc == OPC_FLUSH) {
      flush_epoch++;
    }
  }

  void retire(Cmd* c) {
    c->finished = true;
    completed++;
    last_complete = cyc;
    live.erase(c->tag);
    free_tags.push_back(c->tag);
  }

  void check_flush(Cmd* f) {
    for (auto& up : cmds) {
      Cmd* c = up.get();
      if (!c->accepted || c->dup || c->seq >= f->seq || c->exp_status != ST_OK) continue;
      if (c->opc == OPC_TRIM && c->pieces_done < int(c->pieces.size()))
        fail("FLUSH tag %d done before older TRIM tag %d finished", f->tag, c->tag);
      if (c->opc != OPC_WRITE) continue;
      for (uint32_t i = 0; i < c->units(); i++) {
        auto& w = wunits[c->buf + i];
        if (!w.released)
          fail("FLUSH tag %d done while older write unit %x is not flipped", f->tag, c->buf + i);
        else if (w.cas_ok && int32_t(durable - uint32_t(w.rec)) < 0)
          fail("FLUSH tag %d done before record %llu is durable", f->tag, (unsigned long long)w.rec);
      }
    }
  }

  void on_record(uint64_t r) {
    int type = int(r >> 60) & 0xF, status = int(r >> 56) & 0xF, last = int(r >> 55) & 1;
    int opc = int(r >> 50) & 0xF, tag = int(r >> 40) & 0x3FF, unit = int(r >> 32) & 0xFF;
    uint32_t handle = uint32_t(r);
    if (type == CPLT_RELEASE) {
      auto it = release_expected.find(handle);
      if (it == release_expected.end() || it->second == 0) {
        fail("unexpected RELEASE handle %x", handle);
        return;
      }
      if (--it->second == 0) release_expected.erase(it);
      n_release++;
      released_handles.insert(handle);
      return;
    }
    if (type == CPLT_DONE && status == ST_DUP_TAG) {
      auto it = dups.find(tag);
      if (it == dups.end()) {
        fail("DUP_TAG record for tag %d with no duplicate sent", tag);
        return;
      }
      if (it->second->opc != opc) fail("DUP_TAG record opcode %d, sent %d", opc, it->second->opc);
      if (!live.count(tag)) fail("DUP_TAG for tag %d after the original completed", tag);
      it->second->finished = true;
      dups.erase(it);
      n_dup++;
      return;
    }
    auto lit = live.find(tag);
    if (lit == live.end()) {
      fail("record type %d for tag %d not in flight", type, tag);
      return;
    }
    Cmd* c = lit->second;
    if (type == CPLT_DONE) {
      if (c->exp_status != status) {
        fail("tag %d opc %d status %d expected %d", tag, c->opc, status, c->exp_status);
        return;
      }
      if (opc != c->opc) fail("tag %d DONE opcode %d expected %d", tag, opc, c->opc);
      if (status == ST_OK) {
        if (c->opc == OPC_READ) fail("READ tag %d got a DONE", tag);
        if (c->opc == OPC_WRITE && upd_emitted[tag] != c->units())
          fail("WRITE tag %d done with %u of %u UPDATE results", tag, upd_emitted[tag], c->units());
        if (c->opc == OPC_TRIM && c->pieces_done != int(c->pieces.size()))
          fail("TRIM tag %d done before its unmap finished", tag);
        if (c->opc == OPC_FLUSH) check_flush(c);
        n_flush += c->opc == OPC_FLUSH;
        n_trim += c->opc == OPC_TRIM;
        n_done_ok++;
      } else {
        n_done_err++;
      }
      retire(c);
      return;
    }
    if (type != CPLT_UNIT) {
      fail("bad record type %d", type);
      return;
    }
    if (c->opc != OPC_READ || c->exp_status != ST_OK) {
      fail("unit record for tag %d that is not a good READ", tag);
      return;
    }
    if (unit >= int(c->units()) || c->got[unit]) {
      fail("tag %d unit %d repeated or out of range", tag, unit);
      return;
    }
    c->got[unit] = 1;
    c->records++;
    outcome[status & 3]++;
    bool final = (c->records == int(c->units()));
    if (last != int(final)) fail("tag %d unit %d LAST %d, expected %d", tag, unit, last, int(final));
    uint32_t dest = c->buf + unit;
    const Val& e = c->exp[unit];
    bool ok = false;
    switch (status) {
      case RU_ZERO:
        ok = e.kind == V_UNMAPPED && handle == dest;
        break;
      case RU_HIT:
        ok = e.kind == V_WRITTEN && handle == e.token;
        if (released_handles.count(handle)) fail("HIT on handle %x after its release", handle);
        break;
      case RU_NAND:
        ok = (e.kind == V_WRITTEN || e.kind == V_NAND) && handle == dest && token_read.count(dest) &&
             token_read[dest] == e.token && !injected[dest];
        break;
      case RU_MEDIA:
        ok = handle == dest && (e.kind == V_LOST || injected[dest]);
        break;
      default:
        break;
    }
    if (!ok)
      fail("tag %d unit %d outcome %d handle %x, expected kind %d token %x", tag, unit, status, handle,
           int(e.kind), e.token);
    if (final) retire(c);
  }

  // -------------------------------------------------------------------------
  // one clock
  // -------------------------------------------------------------------------
  void drive() {
    bool in_reset = !top->rst_n;
    top->cfg_epoch = cfg_bank;
    top->cfg_bank = cfg_bank;
    top->cfg_io_enable = io_enable;
    top->cfg_write_protect = write_protect;
    top->mapc_fatal = fatal;
    top->pace_allow = u() < k.p_pace;
    top->m_cpl_ready = u() < k.p_cpl_ready;
    top->host_map_ready = u() < k.p_map_ready;
    top->trq_ready = u() < k.p_trq_ready;
    top->rfence_req = !in_reset && (fence_now || u() < k.p_fence);
    fence_now = false;

    // host
    if (!offer && !to_send.empty() && !free_tags.empty() && !in_reset && u() < k.p_cmd) {
      offer = to_send.front();
      to_send.pop_front();
      offer->tag = free_tags.back();
      free_tags.pop_back();
      pack_cmd(offer);
    }
    top->s_cmd_valid = offer != nullptr;

    // translation answer
    top->xlat_rsp_valid = 0;
    top->xlat_rsp_status = rnd(0, 15);
    top->xlat_rsp_gmi_first = uint32_t(rng()) & 0x7FFFFFFF;
    top->xlat_rsp_gmi_last = uint32_t(rng()) & 0x7FFFFFFF;
    if (!xq.empty() && xq.front().at == cyc) {
      top->xlat_rsp_valid = 1;
      top->xlat_rsp_status = xq.front().status;
      top->xlat_rsp_gmi_first = xq.front().gf;
      top->xlat_rsp_gmi_last = xq.front().gl;
    }

    // map results: oldest ready result with no older result on its segment
    cand_valid = false;
    std::set<uint32_t> segs;
    for (auto it = mres.begin(); it != mres.end(); ++it) {
      uint32_t seg = it->gmi >> 6;
      if (it->ready <= cyc && !segs.count(seg)) {
        cand = it;
        cand_valid = true;
        break;
      }
      segs.insert(seg);
      if (segs.size() > 64) break;
    }
    top->mres_valid = 0;
    if (cand_valid) {
      top->mres_client = cand->client;
      top->mres_op = cand->op;
      top->mres_gmi = cand->gmi;
      top->mres_old = cand->old;
      top->mres_new = cand->nw;
      top->mres_ok = cand->ok;
      top->mres_ctx = cand->ctx;
    }

    // write buffer
    if (!wslot_offer && !free_slots.empty() && !in_reset && u() < k.p_wslot) {
      wslot_offer = true;
      wslot_id = free_slots.back();
      free_slots.pop_back();
    }
    top->wslot_valid = wslot_offer;
    top->wslot_id = wslot_id;
    top->whrd_handle = whrd_next;
    top->wbuf_gen_busy = (gen_live[0] ? 1 : 0) | (gen_live[1] ? 2 : 0) | (gen_live[2] ? 4 : 0) |
                         (gen_live[3] ? 8 : 0);

    // scheduler
    uint64_t sp = 0;
    for (int d = 0; d < 64; d++)
      if (u() < k.p_space) sp |= 1ull << d;
    sp &= ~k.full_dies;
    space_now = sp;
    top->hrd_space = sp;
    if (!hrst_offer && !reads.empty() && !in_reset && u() < k.p_hrst) {
      for (auto it = reads.begin(); it != reads.end(); ++it) {
        if (it->at <= cyc) {
          hrst_cur = *it;
          reads.erase(it);
          hrst_offer = true;
          break;
        }
      }
    }
    top->hrst_valid = hrst_offer;
    top->hrst_opid = hrst_cur.opid;
    top->hrst_status = hrst_cur.status;

    // trim engine
    top->trdone_valid = 0;
    top->trdone_id = rnd(0, 7);
    for (auto it = trims.begin(); it != trims.end(); ++it) {
      if (it->done_at <= cyc) {
        if (!it->applied) unmap(it->gmi, it->count);
        top->trdone_valid = 1;
        top->trdone_id = it->id;
        it->cmd->pieces_done++;
        trims.erase(it);
        break;
      }
    }

    // journal
    top->jrnl_append_count = append;
    top->jrnl_durable_count = durable;
  }

  void unmap(uint32_t gmi, uint32_t count) {
    mapv.erase(mapv.lower_bound(gmi), mapv.lower_bound(gmi + count));
  }

  uint32_t map_get(uint32_t g) {
    auto it = mapv.find(g);
    return it == mapv.end() ? MAP_UNMAPPED : it->second;
  }

  // an older-generation write must be durable before a later write or trim replaces it
  void check_generation(uint32_t g, int epoch, const char* what, int tag) {
    uint32_t v = map_get(g);
    if (is_bufres(v)) {
      const SlotM& s = slots[bufres_slot(v)];
      auto it = wunits.find(s.handle);
      if (s.live && it != wunits.end() && it->second.cmd->epoch < epoch)
        fail("%s tag %d replaced gmi %x of an older generation before its FLUSH", what, tag, g);
    } else if (pua_info.count(v)) {
      const PuaInfo& p = pua_info[v];
      if (p.epoch < epoch && int32_t(durable - uint32_t(p.rec)) < 0)
        fail("%s tag %d replaced gmi %x before its journal record was durable", what, tag, g);
    }
  }

  // once the oldest FLUSH has every older WRITE acknowledged, a pad must follow soon
  void check_pad() {
    Cmd* f = nullptr;
    for (auto& kv : live)
      if (kv.second->opc == OPC_FLUSH && kv.second->exp_status == ST_OK && (!f || kv.second->seq < f->seq))
        f = kv.second;
    if (f != pad_flush) {
      pad_flush = f;
      pad_window = 0;
    }
    if (!f || pad_window) {
      if (f && cyc > pad_window + 100 && last_pad < f->acc_cycle)
        fail("no flush_pad within 100 cycles of FLUSH tag %d becoming ready to pad", f->tag);
      return;
    }
    for (auto& kv : live)
      if (kv.second->opc == OPC_WRITE && kv.second->seq < f->seq) return;
    pad_window = cyc;
  }

  void tick(bool run_models = true) {
    top->clk = 0;
    drive();
    top->eval();

    // inputs that follow the unit's own outputs this cycle
    bool mres_fire = cand_valid && top->cmd_mres_ready && u() < k.p_mres && top->rst_n;
    top->mres_valid = mres_fire;
    uint32_t die = (top->hrd_pua >> 26) & 63;
    top->hrd_ready = top->hrd_valid && ((space_now >> die) & 1) && u() < k.p_hrd_ready;
    if (dup_wanted && !offer && top->s_cmd_ready && top->rst_n) {
      // a duplicate is offered only when it is taken at once, so the original is surely in flight
      for (auto& kv : live) {
        Cmd* o = kv.second;
        if (o->opc == OPC_WRITE && o->exp_status == ST_OK && upd_emitted[o->tag] + 1 < o->units()) {
          Cmd* d = make(OPC_READ, 2, 0, 0);
          d->dup = true;
          d->tag = o->tag;
          pack_cmd(d);
          offer = d;
          dup_wanted = false;
          break;
        }
      }
    }
    top->s_cmd_valid = offer != nullptr;
    top->eval();

    // sample handshakes
    bool rst = top->rst_n;
    bool cmd_fire = rst && top->s_cmd_valid && top->s_cmd_ready;
    bool cpl_fire = rst && top->m_cpl_valid && top->m_cpl_ready;
    uint64_t cpl = top->m_cpl_data;
    bool map_fire = rst && top->host_map_valid && top->host_map_ready;
    int map_op = top->host_map_op;
    uint32_t map_gmi = top->host_map_gmi, map_value = top->host_map_value, map_ctx = top->host_map_ctx;
    bool slot_fire = rst && top->wslot_valid && top->wslot_ready;
    bool wsinit = rst && top->wsinit_valid;
    uint32_t wsi_slot = top->wsinit_slot, wsi_gmi = top->wsinit_gmi, wsi_handle = top->wsinit_handle;
    int wsi_gen = top->wsinit_gen;
    bool whrd = rst && top->whrd_valid;
    uint32_t whrd_slot = top->whrd_slot;
    bool hrd_fire = rst && top->hrd_valid && top->hrd_ready;
    uint32_t hrd_pua = top->hrd_pua, hrd_opid = top->hrd_opid, hrd_handle = top->hrd_handle;
    bool hrst_fire = rst && top->hrst_valid && top->hrst_ready;
    bool trq_fire = rst && top->trq_valid && top->trq_ready;
    int trq_id = top->trq_id;
    uint32_t trq_gmi = top->trq_gmi, trq_count = top->trq_count;
    bool xlat = rst && top->xlat_valid;
    int xbank = top->xlat_bank, xns = top->xlat_ns;
    uint32_t xfirst = top->xlat_lba_first, xlast = top->xlat_lba_last;
    bool flush_pad = rst && top->flush_pad;
    bool jforce = rst && top->jforce_host;
    bool fence_req = rst && top->rfence_req;
    bool fence_done = rst && top->rfence_done;
    bool mres_nand_lookup = false;
    uint32_t mres_pool = 0;
    if (rst && mres_fire) {
      const MapRes& r = *cand;
      mres_nand_lookup = r.client == MCL_HOST && r.op == MOP_LOOKUP && !((r.ctx >> 22) & 1) &&
                         r.old != MAP_UNMAPPED && !is_bufres(r.old) && ((r.old >> 2) & 0xFFF) != 0xFFF;
      mres_pool = r.ctx & 0x3FF;
    }
    if (rst && top->host_map_valid && !first_map_valid) first_map_valid = cyc + 1;

    top->clk = 1;
    top->eval();
    if (ctx->gotError() || ctx->gotFinish()) fail("assertion failed");
    cyc++;
    if (!run_models) return;

    // read fence: a done retires the oldest request, whose reads must all have
    // moved on hrd; reads taken in the request's own cycle are not waited for
    if (fence_done) {
      if (fences.empty()) {
        fail("rfence_done with no request outstanding");
      } else {
        Fence& f = fences.front();
        if (!f.wait.empty())
          fail("rfence_done while pool entry %u, translated before the request, is not on hrd",
               *f.wait.begin());
        fence_max_wait = std::max(fence_max_wait, cyc - f.at);
        if (!jforce) fail("rfence_done without a jforce_host pulse");
        fences.pop_front();
        n_fence_done++;
      }
    }
    if (fence_req) {
      fences.push_back(Fence{cyc, pend_reads});
      n_fence_req++;
    }
    if (hrd_fire) {
      uint32_t idx = hrd_opid & 0x3FF;
      if (!pend_reads.erase(idx)) fail("hrd for pool entry %u with no NAND result", idx);
      for (auto& f : fences) f.wait.erase(idx);
    }
    if (mres_nand_lookup) pend_reads.insert(mres_pool);
    if (!fences.empty() && fences.front().wait.empty() && cyc - fences.front().at > 20000)
      fail("read fence of cycle %llu never reported", (unsigned long long)fences.front().at);

    // completions first, so a tag retired this cycle may be reused by the host
    if (cpl_fire) on_record(cpl);
    if (cmd_fire && offer) {
      on_accept(offer);
      offer = nullptr;
    }

    if (xlat) {
      XRsp r{cyc + 1, ST_OK, 0, 0};
      const Namespace& n = banks[xbank].ns[xns];
      if (!n.active)
        r.status = ST_NS_INACTIVE;
      else if (xlast < xfirst || xlast >= n.size)
        r.status = ST_LBA_RANGE;
      else {
        r.gf = banks[xbank].gmi(xns, xfirst);
        r.gl = banks[xbank].gmi(xns, xlast);
      }
      if (r.status != ST_OK) {
        r.gf = uint32_t(rng()) & 0x7FFFFFFF;
        r.gl = uint32_t(rng()) & 0x7FFFFFFF;
      }
      xq.push_back(r);
    }
    if (!xq.empty() && xq.front().at + 1 == cyc) xq.pop_front();

    // slot announcements come at or before their UPDATE
    if (wsinit) {
      SlotM& s = slots[wsi_slot];
      if (s.live) fail("slot %u announced twice", wsi_slot);
      s.live = true;
      s.gmi = wsi_gmi;
      s.handle = wsi_handle;
      s.gen = wsi_gen;
      gen_live[wsi_gen]++;
      auto it = wunits.find(wsi_handle);
      if (it == wunits.end()) fail("wsinit handle %x of no write unit", wsi_handle);
    }

    // map cache: results are computed at acceptance
    if (mres_fire) {
      MapRes r = *cand;
      mres.erase(cand);
      if (r.client == MCL_HOST && r.op == MOP_UPDATE) {
        int tag = (r.ctx >> 12) & 0x3FF;
        upd_emitted[tag]++;
        uint32_t s = r.ctx & 0xFFF;
        group_wait.push_back(int(s));
      }
      if (r.client == MCL_WBUF && r.op == MOP_CAS) {
        uint32_t s = r.ctx & 0xFFF;
        if (!(r.ctx >> 23)) {
          SlotM& sl = slots[s];
          release_expected[sl.handle]++;
          auto it = wunits.find(sl.handle);
          if (it != wunits.end()) {
            it->second.released = true;
            it->second.cas_ok = r.ok;
            if (r.ok) {
              it->second.rec = append + 1;
              pua_info[r.nw] = PuaInfo{it->second.cmd->epoch, append + 1};
            }
          }
          if (r.ok) append++;
          sl.live = false;
          gen_live[sl.gen]--;
          free_slots.insert(free_slots.begin() + rnd(0, int(free_slots.size())), int(s));
        }
      }
    }
    if (map_fire) {
      MapRes r;
      r.client = MCL_HOST;
      r.op = map_op;
      r.gmi = map_gmi;
      r.old = map_get(map_gmi);
      r.ctx = map_ctx;
      r.ready = cyc + rnd(k.mres_lat_min, k.mres_lat_max);
      if (map_op == MOP_UPDATE) {
        int tag = (map_ctx >> 12) & 0x3FF;
        auto it = live.find(tag);
        if (it == live.end() || it->second->opc != OPC_WRITE)
          fail("UPDATE for tag %d which is no write in flight", tag);
        else {
          Cmd* c = it->second;
          check_generation(map_gmi, c->epoch, "WRITE", tag);
          if (c->ops >= c->units() || c->gmis[c->ops] != map_gmi)
            fail("WRITE tag %d unit %u sent to gmi %x", tag, c->ops, map_gmi);
          c->ops++;
          uint32_t s = map_ctx & 0xFFF;
          if (map_value != bufres(s)) fail("UPDATE value %x for slot %u", map_value, s);
          if (!slots[s].live) fail("UPDATE for slot %u never announced", s);
        }
        r.nw = map_value;
        mapv[map_gmi] = map_value;
      } else if (map_op != MOP_LOOKUP) {
        fail("host map op %d", map_op);
      }
      mres.push_back(r);
    }
    if (u() < k.p_noise) {
      MapRes r;
      r.client = rnd(0, 1) ? MCL_TRIM : MCL_JRNL;
      r.op = r.client == MCL_TRIM ? MOP_UNMAP : MOP_LOOKUP;
      r.gmi = uint32_t(rng()) & 0x7FFFFFFF;
      r.old = uint32_t(rng());
      r.ctx = uint32_t(rng()) & 0xFFFFFF;
      r.ready = cyc + 2;
      mres.push_back(r);
    }

    // write buffer
    if (slot_fire) {
      if (!wslot_offer) fail("slot taken while none offered");
      wslot_offer = false;
    }
    whrd_next = whrd ? slots[whrd_slot].handle : uint32_t(rng());
    while (group_wait.size() >= k.group || (flush_pad && !group_wait.empty())) {
      size_t n = std::min(group_wait.size(), k.group);
      uint64_t at = cyc + rnd(k.flip_lat_min, k.flip_lat_max);
      for (size_t i = 0; i < n; i++) {
        flips.push_back({at, group_wait.front()});
        group_wait.pop_front();
      }
    }
    for (auto it = flips.begin(); it != flips.end();) {
      if (it->first <= cyc) {
        int s = it->second;
        uint32_t p = make_pua(rnd(0, int(k.flip_dies) - 1), pua_count++);
        nand_tok[p] = slots[s].handle;
        MapRes r;
        r.client = MCL_WBUF;
        r.op = MOP_CAS;
        r.gmi = slots[s].gmi;
        r.old = map_get(r.gmi);
        r.ok = r.old == bufres(uint32_t(s));
        r.nw = p;
        if (r.ok) mapv[r.gmi] = p;
        r.ctx = uint32_t(s);
        r.ready = cyc + rnd(k.mres_lat_min, k.mres_lat_max);
        mres.push_back(r);
        it = flips.erase(it);
      } else {
        ++it;
      }
    }

    // journal: a program starts when forced or when enough records wait
    if (flush_pad) last_pad = cyc;
    check_pad();
    if (jforce) force = true;
    if (prog && prog_done <= cyc) {
      durable = prog_target;
      prog = false;
    }
    if (!prog && append != durable && (force || append - durable >= 8)) {
      prog = true;
      force = false;
      prog_target = append;
      prog_done = cyc + rnd(k.jrnl_lat_min, k.jrnl_lat_max);
    }

    // scheduler
    if (hrd_fire) {
      if (!((space_now >> ((hrd_pua >> 26) & 63)) & 1)) fail("hrd accepted for a full die");
      if (token_read.count(hrd_handle)) fail("second NAND read for handle %x", hrd_handle);
      auto t = nand_tok.find(hrd_pua);
      token_read[hrd_handle] = t == nand_tok.end() ? 0xBADBADu : t->second;
      bool unc = u() < k.p_unc;
      injected[hrd_handle] = unc;
      reads.push_back(ReadJob{cyc + rnd(k.nand_lat_min, k.nand_lat_max), hrd_opid, unc ? NSTS_UNC : NSTS_OK});
    }
    if (hrst_fire) hrst_offer = false;

    // trim engine
    if (trq_fire) {
      Cmd* owner = nullptr;
      for (auto& kv : live) {
        Cmd* c = kv.second;
        if (c->opc != OPC_TRIM || c->exp_status != ST_OK) continue;
        for (auto& p : c->pieces)
          if (p.first == trq_gmi && p.second == trq_count) owner = c;
      }
      if (!owner) {
        fail("trq gmi %x count %u matches no TRIM", trq_gmi, trq_count);
      } else {
        owner->pieces_sent++;
        for (auto& kv : live) {
          Cmd* c = kv.second;
          if (c->seq < owner->seq && c->opc == OPC_WRITE && c->exp_status == ST_OK && c->ops < c->units())
            fail("TRIM tag %d sent before older WRITE tag %d issued", owner->tag, c->tag);
        }
        for (auto it = mapv.lower_bound(trq_gmi); it != mapv.end() && it->first < trq_gmi + trq_count; ++it)
          check_generation(it->first, owner->epoch, "TRIM", owner->tag);
        for (auto& j : trims)
          if (j.id == trq_id) fail("trim id %d reused while active", trq_id);
        bool now = u() < 0.5;
        if (now) unmap(trq_gmi, trq_count);
        trims.push_back(TrimJob{trq_id, trq_gmi, trq_count, cyc + rnd(k.trim_lat_min, k.trim_lat_max), now, owner});
      }
    }
  }

  // -------------------------------------------------------------------------
  // test flow
  // -------------------------------------------------------------------------
  void start(uint64_t seed, const Knobs& kn) {
    rng.seed(seed);
    k = kn;
    failure.clear();
    ctx->gotError(false);
    ctx->gotFinish(false);
    reset_models();
    setup_namespaces();
    for (auto& o : outcome) o = 0;
    n_done_ok = n_done_err = n_dup = n_release = n_flush = n_trim = 0;
    do_reset(4);
    first_map_valid = 0;
    start_cyc = cyc;
  }

  bool busy() const { return !live.empty() || !to_send.empty() || offer || !dups.empty(); }

  // run until the host has nothing left, or time runs out
  bool drain(uint64_t limit) {
    uint64_t end = cyc + limit;
    while (busy() && cyc < end && failure.empty()) tick();
    if (failure.empty() && busy())
      fail("timeout with %zu commands in flight, %zu to send", live.size(), to_send.size());
    return failure.empty();
  }

  void run(uint64_t n) {
    for (uint64_t i = 0; i < n && failure.empty(); i++) tick();
  }

  // keep up to qd commands in flight from a generator
  void stream(int count, int qd, const std::function<Cmd*(int)>& gen, uint64_t limit) {
    int made = 0;
    uint64_t end = cyc + limit;
    while ((made < count || busy()) && cyc < end && failure.empty()) {
      while (made < count && int(live.size() + to_send.size() + (offer ? 1 : 0)) < qd) send(gen(made++));
      tick();
    }
    if (failure.empty() && busy()) fail("timeout with %zu commands in flight", live.size());
  }
};

// ---------------------------------------------------------------------------
// tests
// ---------------------------------------------------------------------------
static int failures = 0;

static void report(Tb& tb, const char* name) {
  // every read fence must be answered once the traffic has drained
  for (int i = 0; i < 200 && !tb.fences.empty() && tb.failure.empty(); i++) tb.tick();
  if (!tb.fences.empty()) tb.fail("%zu read fence(s) unanswered after the drain", tb.fences.size());
  if (tb.n_fence_req)
    printf("INFO cmd_in/%s read fences %llu, longest wait %llu cycles\n", name,
           (unsigned long long)tb.n_fence_req, (unsigned long long)tb.fence_max_wait);
  printf("INFO cmd_in/%s cycles %llu done_ok %llu (flush %llu trim %llu) errors %llu dup %llu "
         "units nand %llu hit %llu zero %llu media %llu releases %llu\n",
         name, (unsigned long long)(tb.cyc - tb.start_cyc), (unsigned long long)tb.n_done_ok, (unsigned long long)tb.n_flush,
         (unsigned long long)tb.n_trim, (unsigned long long)tb.n_done_err, (unsigned long long)tb.n_dup,
         (unsigned long long)tb.outcome[RU_NAND], (unsigned long long)tb.outcome[RU_HIT],
         (unsigned long long)tb.outcome[RU_ZERO], (unsigned long long)tb.outcome[RU_MEDIA],
         (unsigned long long)tb.n_release);
  if (tb.failure.empty())
    printf("RESULT cmd_in/%s PASS\n", name);
  else {
    printf("RESULT cmd_in/%s FAIL %s\n", name, tb.failure.c_str());
    failures++;
  }
  fflush(stdout);
}

static Knobs stressed() {
  Knobs k;
  k.p_cmd = 0.7;
  k.p_cpl_ready = 0.6;
  k.p_map_ready = 0.6;
  k.p_mres = 0.7;
  k.mres_lat_min = 2;
  k.mres_lat_max = 40;
  k.p_wslot = 0.6;
  k.p_space = 0.8;
  k.p_hrd_ready = 0.7;
  k.p_unc = 0.05;
  k.p_hrst = 0.6;
  k.p_trq_ready = 0.5;
  k.p_pace = 0.8;
  k.p_noise = 0.05;
  k.p_fence = 0.002;
  return k;
}

// random mix with errors, duplicates, trims and flushes
static Cmd* random_cmd(Tb& tb, int i, bool errors) {
  int r = tb.rnd(0, 99);
  int ns = tb.rnd(0, 9) < 7 ? 1 : 4;
  uint32_t size = ns == 1 ? (3u << 20) : ((5u << 20) / 2);
  // hot windows near extent edges make overlaps and crossings common
  uint32_t base = tb.rnd(0, 3) == 0 ? ((1u << 20) - 300) : (tb.rnd(0, 1) ? 0x2000 : (2u << 20) - 200);
  uint32_t lba = base + tb.rnd(0, 600);
  if (lba + 300 >= size) lba = 0x2000;
  if (errors && tb.rnd(0, 99) < 6) {
    switch (tb.rnd(0, 4)) {
      case 0: return tb.make(tb.rnd(0, 1) ? 0 : tb.rnd(5, 15), 1, lba, 0);
      case 1: return tb.make(OPC_READ, 6, 10, 0);
      case 2: return tb.make(OPC_WRITE, 2, 0x3FFF0, 31);
      case 3: return tb.make(OPC_WRITE, 1, lba, uint32_t(tb.rnd(256, 2000)));
      default: return tb.make(OPC_TRIM, 1, 0xFFFFFFF0u, 40);
    }
  }
  if (r < 40) return tb.make(OPC_READ, ns, lba, uint32_t(tb.rnd(0, 9) < 8 ? tb.rnd(0, 7) : tb.rnd(0, 255)));
  if (r < 80)
    return tb.make(OPC_WRITE, ns, lba, uint32_t(tb.rnd(0, 9) < 8 ? tb.rnd(0, 7) : tb.rnd(0, 255)), tb.rnd(0, 3));
  if (r < 92) return tb.make(OPC_TRIM, ns, lba, uint32_t(tb.rnd(0, 9) < 8 ? tb.rnd(0, 63) : tb.rnd(0, 2000)));
  (void)i;
  return tb.make(OPC_FLUSH, 0, 0, 0);
}

static std::string only;
static bool want(const char* name) { return only.empty() || only == name; }

int main(int argc, char** argv) {
  for (int i = 1; i < argc; i++)
    if (std::strncmp(argv[i], "+test=", 6) == 0) only = argv[i] + 6;
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  ctx->fatalOnError(false);
  Tb tb(ctx.get());
  tb.top->clk = 0;
  tb.top->rst_n = 0;

  // first cycle after reset: the command waits for table initialisation
  if (want("first_cycle_after_reset")) {
    Knobs k;
    tb.start(1, k);
    tb.send(tb.make(OPC_WRITE, 1, 100, 3));
    uint64_t t0 = tb.cyc;
    while (tb.accepted == 0 && tb.cyc < t0 + 3000 && tb.failure.empty()) tb.tick();
    if (tb.accepted == 0)
      tb.fail("command never accepted after reset");
    else if (tb.cyc - t0 < 1024)
      tb.fail("command accepted %llu cycles after reset, before the tables were ready",
              (unsigned long long)(tb.cyc - t0));
    tb.send(tb.make(OPC_READ, 1, 100, 3));
    tb.drain(5000);
    report(tb, "first_cycle_after_reset");
  }

  // stage count from acceptance to the LOOKUP request
  if (want("read_latency")) {
    Knobs k;
    tb.start(2, k);
    tb.run(1100);
    tb.first_map_valid = 0;
    tb.send(tb.make(OPC_READ, 1, 0x500, 0));
    tb.drain(2000);
    uint64_t lat = tb.first_map_valid - tb.first_accept;
    printf("MEASURE cmd_in/read_accept_to_map_request %llu cycles\n", (unsigned long long)lat);
    if (tb.failure.empty() && lat > 7) tb.fail("%llu cycles from acceptance to LOOKUP", (unsigned long long)lat);
    report(tb, "read_latency");
  }

  // same-granule sequential streams at QD 64
  const char* stream_names[3] = {"seq_granule_write_qd64", "seq_granule_read_qd64", "seq_granule_mixed_qd64"};
  for (int s = 0; s < 3; s++) {
    if (!want(stream_names[s])) continue;
    Knobs k;
    k.mres_lat_min = k.mres_lat_max = 12;
    k.flip_lat_min = 100;
    k.flip_lat_max = 100;
    tb.start(10 + s, k);
    tb.run(1100);
    if (s == 1) {
      tb.stream(2048, 64, [&](int i) { return tb.make(OPC_WRITE, 1, 0x4000 + uint32_t(i), 0); }, 200000);
      tb.accepted = tb.completed = tb.first_accept = 0;
    }
    const int n = 2048;
    tb.stream(n, 64, [&](int i) {
      uint32_t lba = 0x4000 + uint32_t(s == 2 ? i / 2 : i);
      int opc = s == 0 ? OPC_WRITE : s == 1 ? OPC_READ : (i & 1 ? OPC_READ : OPC_WRITE);
      return tb.make(opc, 1, lba, 0);
    }, 200000);
    double span_acc = double(tb.last_accept - tb.first_accept + 1);
    double span_done = double(tb.last_complete - tb.first_accept + 1);
    printf("MEASURE cmd_in/%s acceptance %.3f commands/cycle, %.2f cycles per translated command\n",
           stream_names[s], n / span_acc, span_done / n);
    if (tb.failure.empty() && span_done / n > 4.0) tb.fail("%.2f cycles per command", span_done / n);
    report(tb, stream_names[s]);
  }

  // read after write and write after read on one unit, with random map latency
  if (want("read_after_write") || want("write_after_read")) {
    Knobs k;
    k.mres_lat_min = 2;
    k.mres_lat_max = 60;
    k.p_map_ready = 0.5;
    tb.start(20, k);
    tb.run(1100);
    for (int r = 0; r < 200; r++) {
      uint32_t lba = 0x800 + uint32_t(r % 5);
      tb.send(tb.make(OPC_WRITE, 1, lba, 0));
      tb.send(tb.make(OPC_READ, 1, lba, 0));
    }
    tb.drain(100000);
    report(tb, "read_after_write");
    tb.start(21, k);
    tb.run(1100);
    tb.preseed(1, 0x900, 16, 8, false);
    for (int r = 0; r < 200; r++) {
      uint32_t lba = 0x900 + uint32_t(r % 16);
      tb.send(tb.make(OPC_READ, 1, lba, uint32_t(r % 3)));
      tb.send(tb.make(OPC_WRITE, 1, lba, 0));
    }
    tb.drain(100000);
    report(tb, "write_after_read");
  }

  // overlap with an active trim, including a trim across an extent edge
  if (want("trim_overlap")) {
    Knobs k;
    k.trim_lat_min = 200;
    k.trim_lat_max = 600;
    tb.start(30, k);
    tb.run(1100);
    uint32_t edge = (1u << 20) - 40;
    tb.send(tb.make(OPC_WRITE, 1, edge, 79));
    tb.send(tb.make(OPC_TRIM, 1, edge - 100, 199));
    tb.send(tb.make(OPC_READ, 1, edge, 79));
    tb.send(tb.make(OPC_WRITE, 1, edge + 20, 9));
    tb.send(tb.make(OPC_READ, 1, edge, 79));
    tb.send(tb.make(OPC_READ, 1, 0x100, 3));
    for (int i = 0; i < 20; i++) {
      tb.send(tb.make(OPC_TRIM, 4, uint32_t(i) * 100, 99));
      tb.send(tb.make(OPC_READ, 4, uint32_t(i) * 100 + 50, 0));
    }
    tb.drain(100000);
    report(tb, "trim_overlap");
  }

  // flush generations: overlapping writes wait for the older FLUSH, which needs pads
  if (want("flush_rules")) {
    Knobs k;
    k.group = 16;
    k.flip_lat_min = 300;
    k.flip_lat_max = 900;
    k.jrnl_lat_min = 400;
    k.jrnl_lat_max = 800;
    tb.start(40, k);
    tb.run(1100);
    for (int round = 0; round < 6; round++) {
      for (int i = 0; i < 5; i++) tb.send(tb.make(OPC_WRITE, 1, 0xA00 + uint32_t(i * 3), 2));
      tb.send(tb.make(OPC_TRIM, 1, 0xB00, 15));
      tb.send(tb.make(OPC_FLUSH, 0, 0, 0));
      tb.send(tb.make(OPC_WRITE, 1, 0xA00, 3));
      tb.send(tb.make(OPC_TRIM, 1, 0xA04, 3));
      tb.send(tb.make(OPC_READ, 1, 0xA00, 15));
      tb.send(tb.make(OPC_FLUSH, 0, 0, 0));
      tb.send(tb.make(OPC_FLUSH, 0, 0, 0));
      tb.send(tb.make(OPC_FLUSH, 0, 0, 0));
      tb.send(tb.make(OPC_FLUSH, 0, 0, 0));
    }
    tb.drain(400000);
    report(tb, "flush_rules");
  }

  // duplicate tags: the command in flight is unaffected
  if (want("duplicate_tags")) {
    Knobs k;
    k.p_wslot = 0.05;
    tb.start(50, k);
    tb.run(1100);
    for (int i = 0; i < 40; i++) tb.send(tb.make(OPC_WRITE, 1, 0xC00 + uint32_t(i * 8), 7));
    int dups_sent = 0;
    uint64_t end = tb.cyc + 200000;
    while ((tb.busy() || dups_sent < 20) && tb.cyc < end && tb.failure.empty()) {
      if (dups_sent < 20 && !tb.dup_wanted && tb.cyc % 50 == 0) {
        tb.dup_wanted = true;
        dups_sent++;
      }
      tb.tick();
    }
    tb.dup_wanted = false;
    tb.drain(100000);
    size_t dup_cmds = 0;
    for (auto& c : tb.cmds) dup_cmds += c->dup && c->finished;
    if (tb.failure.empty() && dup_cmds < 10) tb.fail("only %zu duplicates completed", dup_cmds);
    report(tb, "duplicate_tags");
  }

  // one die full while the others run, then the pool fills completely
  if (want("overflow_pool_full")) {
    Knobs k;
    k.full_dies = 1ull << 5;
    k.nand_lat_min = 50;
    k.nand_lat_max = 150;
    tb.start(60, k);
    tb.run(1100);
    tb.preseed(2, 0, 0x3000, 8, false);
    // die 5 holds units 5, 13, 21, ... of namespace 2
    for (int i = 0; i < 700; i++) tb.send(tb.make(OPC_READ, 2, uint32_t(i) * 8 + 5, 0));
    for (int i = 0; i < 300; i++) tb.send(tb.make(OPC_READ, 2, uint32_t(i) * 8 + 2, 0));
    uint64_t end = tb.cyc + 60000;
    while (tb.cyc < end && tb.failure.empty() && tb.completed < 300) tb.tick();
    if (tb.failure.empty() && tb.completed < 300)
      tb.fail("reads to free dies blocked: %llu done", (unsigned long long)tb.completed);
    // more than the pool: everything stalls until die 5 drains
    for (int i = 0; i < 600; i++) tb.send(tb.make(OPC_READ, 2, uint32_t(i) * 8 + 5 + 0x1800 * 0, 0));
    for (int i = 0; i < 200; i++) tb.send(tb.make(OPC_READ, 2, uint32_t(i) * 8 + 3, 0));
    tb.run(20000);
    tb.k.full_dies = 0;
    tb.drain(200000);
    report(tb, "overflow_pool_full");
  }

  // read fence: idle answer, reads held behind a full die, overlapping requests
  if (want("read_fence")) {
    Knobs k;
    k.nand_lat_min = 20;
    k.nand_lat_max = 60;
    tb.start(65, k);
    tb.run(1100);
    tb.preseed(2, 0, 0x1000, 8, false);
    tb.fence_now = true;
    uint64_t t0 = tb.cyc;
    while (tb.n_fence_done == 0 && tb.cyc < t0 + 100 && tb.failure.empty()) tb.tick();
    uint64_t idle_lat = tb.cyc - t0;
    printf("MEASURE cmd_in/read_fence_idle %llu cycles\n", (unsigned long long)idle_lat);
    if (tb.failure.empty() && (tb.n_fence_done != 1 || idle_lat > 6))
      tb.fail("idle read fence answered after %llu cycles", (unsigned long long)idle_lat);
    // die 5 is full: its reads wait in the pool, and so do fences behind them
    tb.k.full_dies = 1ull << 5;
    for (int i = 0; i < 40; i++) tb.send(tb.make(OPC_READ, 2, uint32_t(i) * 8 + 5, 0));
    for (int i = 0; i < 40; i++) tb.send(tb.make(OPC_READ, 2, uint32_t(i) * 8 + 2, 0));
    tb.run(600);
    if (tb.failure.empty() && tb.pend_reads.size() < 40)
      tb.fail("only %zu reads held for the full die", tb.pend_reads.size());
    // six requests, four in consecutive cycles, so some wait for a free generation
    for (int i = 0; i < 4 && tb.failure.empty(); i++) {
      tb.fence_now = true;
      tb.tick();
    }
    for (int i = 0; i < 8; i++) tb.send(tb.make(OPC_READ, 2, 0x400 + uint32_t(i) * 8 + 5, 0));
    tb.run(300);
    tb.fence_now = true;
    tb.run(50);
    tb.fence_now = true;
    tb.run(2000);
    if (tb.failure.empty() && tb.n_fence_done != 1)
      tb.fail("%llu read fences answered while their reads wait for a full die",
              (unsigned long long)(tb.n_fence_done - 1));
    tb.k.full_dies = 0;
    tb.drain(100000);
    if (tb.failure.empty() && tb.n_fence_done != 7)
      tb.fail("%llu of 7 read fences answered", (unsigned long long)tb.n_fence_done);
    report(tb, "read_fence");
  }

  // every error completion, with the epoch taken at acceptance
  if (want("error_completions")) {
    Knobs k;
    tb.start(70, k);
    tb.run(1100);
    tb.send(tb.make(0, 1, 0, 0));
    tb.send(tb.make(9, 1, 0, 0));
    tb.send(tb.make(OPC_READ, 7, 0, 0));
    tb.send(tb.make(OPC_READ, 3, 0, 0));
    tb.send(tb.make(OPC_WRITE, 2, 0x3FFFF, 1));
    tb.send(tb.make(OPC_TRIM, 2, 0x3FFFF, 0));
    tb.send(tb.make(OPC_TRIM, 2, 0x30000, 65535));
    tb.send(tb.make(OPC_READ, 1, 0, 256));
    tb.send(tb.make(OPC_WRITE, 1, 0, 65535));
    tb.send(tb.make(OPC_READ, 1, 0xFFFFFFFF, 1));
    tb.send(tb.make(OPC_READ, 1, 0, 255));
    tb.send(tb.make(OPC_TRIM, 1, 0, 65535));
    tb.drain(20000);
    tb.cfg_bank = 1;
    tb.send(tb.make(OPC_WRITE, 3, 0x10, 3));
    tb.send(tb.make(OPC_READ, 3, 0x10, 3));
    tb.drain(20000);
    tb.cfg_bank = 0;
    tb.send(tb.make(OPC_READ, 3, 0x10, 3));
    tb.drain(20000);
    tb.fatal = true;
    tb.send(tb.make(OPC_READ, 1, 0, 0));
    tb.send(tb.make(OPC_FLUSH, 0, 0, 0));
    tb.send(tb.make(OPC_WRITE, 1, 0, 0));
    tb.drain(20000);
    tb.fatal = false;
    // write-protect: WRITE and TRIM refused, READ and FLUSH go on
    tb.write_protect = true;
    tb.send(tb.make(OPC_WRITE, 1, 0x40, 3));
    tb.send(tb.make(OPC_TRIM, 1, 0x40, 3));
    tb.send(tb.make(OPC_READ, 1, 0x40, 3));
    tb.send(tb.make(OPC_FLUSH, 0, 0, 0));
    tb.send(tb.make(OPC_WRITE, 1, 0, 300));
    tb.send(tb.make(9, 1, 0, 0));
    tb.drain(20000);
    tb.write_protect = false;
    // I/O disabled: nothing is accepted
    tb.io_enable = false;
    uint64_t before = tb.accepted;
    tb.send(tb.make(OPC_READ, 1, 0, 0));
    tb.run(200);
    if (tb.failure.empty() && tb.accepted != before) tb.fail("command accepted with I/O disabled");
    tb.io_enable = true;
    tb.drain(20000);
    report(tb, "error_completions");
  }

  // backpressure on every interface with a random mix
  if (want("backpressure")) {
    tb.start(80, stressed());
    tb.run(1100);
    tb.preseed(1, 0x2000, 0x300, 8, true);
    tb.stream(3000, 48, [&](int i) { return random_cmd(tb, i, true); }, 2000000);
    report(tb, "backpressure");
  }

  // WRITEs held by pacing, and READs behind them on the same LBAs, wait on s_cmd, so a flip
  // never finds an old-bank command in acceptance for more than a few cycles and the bank
  // copy is not held up
  if (want("paced_write_flip")) {
    Knobs k;
    k.p_pace = 0.0;
    tb.start(85, k);
    tb.run(1100);
    for (int i = 0; i < 24; i++) {
      tb.send(tb.make(OPC_WRITE, 1, 0x3000 + 4 * uint32_t(i), 3));
      tb.send(tb.make(OPC_READ, 1, 0x3000 + 4 * uint32_t(i), 3));
    }
    tb.run(400);
    tb.cfg_bank = 1;
    tb.run(8);
    uint64_t held = 0;
    for (int i = 0; i < 400; i++) {
      tb.tick();
      held += tb.top->xlat_old_wait;
    }
    if (tb.failure.empty() && held) tb.fail("xlat_old_wait high for %llu cycles after a flip", (unsigned long long)held);
    tb.k.p_pace = 1.0;
    tb.drain(200000);
    report(tb, "paced_write_flip");
  }

  // reset in mid-traffic, then traffic again from the first cycle after reset
  if (want("reset_mid_traffic")) {
    tb.start(90, stressed());
    tb.run(1100);
    for (int i = 0; i < 300; i++) tb.send(random_cmd(tb, i, true));
    tb.run(2500);
    std::string before = tb.failure;
    if (before.empty() && tb.live.size() < 10) before = "too little traffic in flight at the reset";
    Knobs k = stressed();
    tb.start(91, k);
    tb.send(tb.make(OPC_READ, 1, 0x2000, 3));
    tb.stream(1500, 48, [&](int i) { return random_cmd(tb, i, true); }, 2000000);
    if (tb.failure.empty() && !before.empty()) tb.failure = "before the reset: " + before;
    report(tb, "reset_mid_traffic");
  }

  // random traffic on fixed seeds
  const uint64_t seeds[4] = {101, 202, 303, 404};
  for (uint64_t sd : seeds) {
    char name[64];
    snprintf(name, sizeof name, "random_seed_%llu", (unsigned long long)sd);
    if (!want(name)) continue;
    Knobs k = sd % 2 ? stressed() : Knobs();
    k.p_unc = 0.03;
    k.p_fence = 0.002;
    tb.start(sd, k);
    tb.run(1100);
    tb.preseed(1, 0x2000, 0x300, 8, true);
    int dup_every = 97;
    int made = 0;
    uint64_t end = tb.cyc + 3000000;
    while ((made < 4000 || tb.busy()) && tb.cyc < end && tb.failure.empty()) {
      while (made < 4000 && int(tb.live.size() + tb.to_send.size() + (tb.offer ? 1 : 0)) < 64) {
        tb.send(random_cmd(tb, made, true));
        if (++made % dup_every == 0) tb.dup_wanted = true;
      }
      tb.tick();
    }
    tb.dup_wanted = false;
    tb.drain(100000);
    report(tb, name);
  }

  tb.top->final();
  printf("cmd_in: %d failing test(s)\n", failures);
  delete tb.top;
  return failures ? 1 : 0;
}
