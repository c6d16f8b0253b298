// Firmware model: APB programming, config queue and debug window
#include <algorithm>

#include "bft_regs.h"
#include "harness.h"

namespace bft {

void Firmware::drive(bool& psel, bool& penable, bool& pwrite, uint32_t& paddr, uint32_t& pwdata,
                     bool& cfg_valid, uint32_t cfg_data[4]) {
  psel = apb_busy_;
  penable = apb_busy_ && apb_phase_ == 1;
  pwrite = apb_write_;
  paddr = apb_addr_;
  pwdata = apb_wdata_;
  cfg_valid = !cfg_queue_.empty();
  for (int i = 0; i < 4; i++) cfg_data[i] = 0;
  if (cfg_valid) {
    const CfgOp& c = *cfg_queue_.front();
    cfg_data[0] = (c.op & 0xFF) | (uint32_t(c.seq) << 8) | ((c.ns & 0x1F) << 24);
    cfg_data[1] = c.a0;
    cfg_data[2] = c.a1;
    cfg_data[3] = c.a2;
  }
}

void Firmware::edge(bool pready, uint32_t prdata, bool pslverr, bool cfg_ready) {
  if (apb_busy_) {
    if (apb_phase_ == 0) {
      apb_phase_ = 1;
    } else if (pready) {
      apb_rdata_ = prdata;
      apb_err_ = pslverr;
      apb_busy_ = false;
      apb_done_ = true;
    }
  }
  if (!cfg_queue_.empty() && cfg_ready) {
    CfgPtr c = cfg_queue_.front();
    cfg_queue_.pop_front();
    cfg_accepted(c);
  }
}

void Firmware::cfg_accepted(const CfgPtr& c) {
  c->accepted = true;
  c->t_accept = env_.cycle;
  last_fired_ = c;
  bool data_op = c->op == kCfgNsCreate || c->op == kCfgNsResize || c->op == kCfgNsDelete;
  if (data_op && c->ns < 32) {
    c->expect = env_.ref.cfg_expect(c->op, c->ns, c->a0, env_.opt.user_capacity);
    c->old_size = env_.ref.ns_size(c->ns);
    // A namespace whose removed range is not yet released answers BUSY, and extents held by any
    // unreleased unmap may make a create or grow short of room
    if (unmap_pending(c->ns) || !unmaps_known) c->alt = kCfgsBusy;
    bool widens = c->op == kCfgNsCreate || (c->op == kCfgNsResize && c->a0 > c->old_size);
    if (widens && (!unmapping.empty() || !unmaps_known)) c->alt2 = kCfgsNoCapacity;
    if (c->expect == kCfgsOk) {
      c->model = true;
      env_.ref.cfg_begin(c->op, c->ns, c->a0);
    }
  }
  live_ops.push_back(c);
  if (on_cfg_accept) on_cfg_accept(*c);
}

void Firmware::cfg_completed(const CfgPtr& c, uint64_t completion) {
  c->done = true;
  c->t_done = env_.cycle;
  c->completion = completion;
  unsigned st = c->status();
  bool alt = (c->alt >= 0 && st == unsigned(c->alt)) || (c->alt2 >= 0 && st == unsigned(c->alt2));
  if (alt) c->expect = st;
  if (c->model) {
    env_.ref.cfg_end(c->ns, st == kCfgsOk);
    for (auto it = env_.extent_map.begin(); it != env_.extent_map.end();)
      it = it->first.first == c->ns ? env_.extent_map.erase(it) : std::next(it);
  }
  if (st == kCfgsOk && c->model && (c->op == kCfgNsDelete || (c->op == kCfgNsResize && c->a0 < c->old_size)))
    unmapping.push_back({c->ns, ++unmaps_expected});
  if (c->op == kCfgGcTune && st == kCfgsOk) {
    gc_tune_arg0 = c->a0;
    gc_tune_arg1 = c->a1;
  }
  if (c->check && c->expect != RefModel::kUnspecified && st != c->expect)
    g_check.fail("cfg", strf("operation %u ns %u arg 0x%x (sequence %u) completed with status %u, expected %u%s", c->op,
                             c->ns, c->a0, c->seq, st, c->expect,
                             st == kCfgsUnsupported ? " (not built)" : ""));
  if (c->check && c->expect == RefModel::kUnspecified && c->op >= kCfgNsCreate && c->op <= kCfgNsDelete &&
      st == kCfgsOk)
    g_check.fail("cfg", strf("operation %u ns %u arg 0x%x on a namespace in the wrong state completed OK", c->op,
                             c->ns, c->a0));
  done_ops.push_back(c);
  if (on_cfg_done) on_cfg_done(*c);
}

CfgPtr Firmware::cfg_post(unsigned op, unsigned ns, uint32_t a0, uint32_t a1, uint32_t a2, bool check) {
  auto c = std::make_shared<CfgOp>();
  c->op = op;
  c->ns = ns;
  c->a0 = a0;
  c->a1 = a1;
  c->a2 = a2;
  c->seq = seq_++;
  c->check = check;
  c->t_post = env_.cycle;
  unsigned low = a0 & 0xFF, high = (a0 >> 8) & 0xFF, reserve = (a0 >> 16) & 0xFF;
  if (op == kCfgStreamMap) c->expect = a0 < 16 && a1 < 4 ? kCfgsOk : kCfgsBadArg;
  if (op == kCfgGcTune) {
    c->expect = a1 <= 1 && reserve < low && low < high ? kCfgsOk : kCfgsBadArg;
    if (c->expect == kCfgsOk && limit_for(a0) < env_.opt.user_capacity) c->expect = kCfgsNoCapacity;
  }
  if (op == kCfgCheckpoint) c->expect = kCfgsOk;
  if (op == kCfgDieRetire) c->expect = a0 >= env_.geom.dies ? kCfgsBadArg : RefModel::kUnspecified;
  if (op > kCfgReplay) c->expect = kCfgsBadOp;
  cfg_queue_.push_back(c);
  return c;
}

void Firmware::poll_completions() {
  while (true) {
    uint32_t st = read(BFT_REG_CFGC_STATUS);
    if (!BFT_CFGC_COUNT(st)) return;
    if ((irq_mask & BFT_IRQ_CFGC) && !env_.irq_level)
      g_check.fail("irq", "irq is low while the config completion FIFO holds an entry and CFGC is unmasked");
    uint32_t lo = read(BFT_REG_CFGC_DATA_LO);
    uint32_t hi = read(BFT_REG_CFGC_DATA_HI);
    uint64_t comp = (uint64_t(hi) << 32) | lo;
    uint16_t seq = uint16_t(comp & 0xFFFF);
    bool second = (comp >> 28) & 1;
    bool matched = false;
    for (size_t i = 0; i < live_ops.size(); i++) {
      CfgPtr c = live_ops[i];
      if (c->seq != seq || second) continue;
      live_ops.erase(live_ops.begin() + long(i));
      cfg_completed(c, comp);
      matched = true;
      break;
    }
    if (second)
      for (auto& c : done_ops)
        if (c->seq == seq) c->second_done = true;
    if (!matched && !second) {
      bool known = false;
      for (auto& c : done_ops) known |= c->seq == seq;
      if (!known) g_check.fail("cfg", strf("config completion for sequence %u, which is not outstanding", seq));
    }
    completions.push_back(comp);
    if (completions.size() > 256) completions.erase(completions.begin());
  }
}

void Firmware::power_loss() {
  irq_mask = 0;
  apb_busy_ = false;
  apb_done_ = false;
  cfg_queue_.clear();
  unmaps_known = false;
  unmapping.clear();
  for (auto& c : live_ops) cut_ops.push_back(c);
  live_ops.clear();
  completions.clear();
  replay_done = false;
}

uint32_t Firmware::read(uint32_t addr, bool* err) {
  apb_busy_ = true;
  apb_write_ = false;
  apb_addr_ = addr;
  apb_phase_ = 0;
  apb_done_ = false;
  env_.run_until([&] { return apb_done_; }, 64, strf("APB read of 0x%03x", addr));
  if (err)
    *err = apb_err_;
  else if (apb_err_)
    g_check.fail("apb", strf("read of 0x%03x answered with pslverr", addr));
  return apb_rdata_;
}

void Firmware::write(uint32_t addr, uint32_t data, bool* err) {
  if (addr == BFT_REG_IRQ_MASK) irq_mask = data & BFT_IRQ_ALL;
  apb_busy_ = true;
  apb_write_ = true;
  apb_addr_ = addr;
  apb_wdata_ = data;
  apb_phase_ = 0;
  apb_done_ = false;
  env_.run_until([&] { return apb_done_; }, 64, strf("APB write of 0x%03x", addr));
  if (addr == BFT_REG_CONTROL && (data & BFT_CONTROL_COUNTER_CLEAR) && !apb_err_)
    env_.pad_units_base = env_.nand.stats.units_pad;
  if (err)
    *err = apb_err_;
  else if (apb_err_)
    g_check.fail("apb", strf("write of 0x%08x to 0x%03x answered with pslverr", data, addr));
}

uint64_t Firmware::counter(uint32_t offset) {
  uint32_t lo = read(BFT_CNT_LO(offset));
  uint32_t hi = read(BFT_CNT_HI(offset));
  return (uint64_t(hi) << 32) | lo;
}

uint16_t Firmware::cfg_send(unsigned op, unsigned ns, uint32_t a0, uint32_t a1, uint32_t a2) {
  CfgPtr c = cfg_post(op, ns, a0, a1, a2, cfg_check);
  env_.run_until([&] { return c->accepted; }, 200000, strf("s_cfg to accept operation %u", op));
  if (verbose) g_check.note(strf("s_cfg accepted operation %u sequence %u", op, c->seq));
  return c->seq;
}

uint64_t Firmware::cfg_wait(uint16_t seq, bool second, uint64_t limit) {
  uint64_t start = env_.cycle;
  while (true) {
    for (size_t i = 0; i < completions.size(); i++) {
      uint64_t c = completions[i];
      if ((c & 0xFFFF) == seq && bool((c >> 28) & 1) == second) {
        completions.erase(completions.begin() + long(i));
        return c;
      }
    }
    uint32_t st = read(BFT_REG_CFGC_STATUS);
    if (BFT_CFGC_COUNT(st)) {
      poll_completions();
      continue;
    }
    if (env_.cycle - start > limit)
      throw TestFail(strf("no config completion for sequence %u within %llu cycles (IRQ_RAW 0x%x, epoch %u)", seq,
                          (unsigned long long)limit, read(BFT_REG_IRQ_RAW), read(BFT_REG_CFG_EPOCH)));
    env_.run(16);
  }
  return 0;
}

uint64_t Firmware::cfg(unsigned op, unsigned ns, uint32_t a0, uint32_t a1, uint32_t a2) {
  uint16_t s = cfg_send(op, ns, a0, a1, a2);
  // a REPLAY that rebuilds from a root fills and scans the map region: millions of cycles
  uint64_t c = cfg_wait(s, false, op == kCfgReplay ? 12000000 : 400000);
  if (((c >> 16) & 0xFF) != op)
    g_check.fail("cfg", strf("completion of sequence %u names operation %u, sent %u", s,
                             unsigned((c >> 16) & 0xFF), op));
  return c;
}

void Firmware::reset_apply(unsigned cycles) {
  env_.set_reset(true);
  env_.run(cycles);
  env_.set_reset(false);
}

void Firmware::bring_up(bool create_ns, bool recover) {
  const Geometry& g = env_.geom;

  // Tables initialise after reset; the config queue opens when they are ready
  env_.run_until([&] { return env_.cfg_ready_seen; }, 300000, "s_cfg_ready after reset");

  env_.run(env_.opt.boot_wait);
  g_check.note("s_cfg_ready is up, programming the registers");
  uint32_t id = read(BFT_REG_ID);
  if (id != BFT_REG_ID_RESET) g_check.fail("apb", strf("ID reads 0x%08x", id));
  write(BFT_REG_IRQ_MASK, BFT_IRQ_ALL);
  write(BFT_REG_GEOM_DIES, g.dies);
  write(BFT_REG_GEOM_PLANES, g.planes);
  write(BFT_REG_GEOM_BLOCKS, g.blocks);
  write(BFT_REG_GEOM_PAGES, g.pages);
  write(BFT_REG_USER_CAPACITY, uint32_t(env_.opt.user_capacity));
  write(BFT_REG_L2P_BASE, l2p_base);
  write(BFT_REG_PAD_HANDLE, pad_handle);
  if (env_.opt.group_timeout) write(BFT_REG_GROUP_TIMEOUT, env_.opt.group_timeout);
  if (read(BFT_REG_GEOM_DIES) != g.dies || read(BFT_REG_GEOM_PAGES) != g.pages ||
      read(BFT_REG_GEOM_BLOCKS) != g.blocks || read(BFT_REG_GEOM_PLANES) != g.planes)
    g_check.fail("apb", "geometry registers do not read back");
  jrnl_base = read(BFT_REG_JRNL_BASE);
  env_.bufs.put(pad_handle, Data::of_token(kPadToken));
  for (auto& ch : env_.ch) ch->set_pad_handle(pad_handle);

  for (auto& b : env_.nand.factory_bad_list()) write(BFT_REG_BAD_LOAD, BFT_BAD_LOAD(b[2], b[0], b[1], 1));

  if (before_replay) before_replay();
  g_check.note("sending REPLAY");
  env_.host.replay_sent = true;
  uint64_t c = cfg(kCfgReplay);
  g_check.note(strf("REPLAY done with status %u", cfgc_status(c)));
  if (cfgc_status(c) != kCfgsOk) throw TestFail(strf("REPLAY completed with status %u", cfgc_status(c)));
  if (!(read(BFT_REG_IO_ENABLE) & 1)) g_check.fail("cfg", "IO_ENABLE is clear after REPLAY completed");
  replay_done = true;
  env_.host.enabled = true;
  env_.extent_map.clear();
  if (recover) return;
  // A USER_CAPACITY legal only at other levels waits for its GC_TUNE before the namespace
  if (env_.opt.boot_gc_tune) {
    uint64_t t = cfg(kCfgGcTune, 0, env_.opt.boot_gc_tune, env_.opt.boot_gc_policy);
    if (cfgc_status(t) != kCfgsOk) throw TestFail(strf("GC_TUNE 0x%06x at boot completed with status %u",
                                                       env_.opt.boot_gc_tune, cfgc_status(t)));
  }
  unmaps_known = true;
  unmaps_expected = 0;
  unmapping.clear();
  env_.durability_enabled = true;
  env_.ref.reset();
  if (create_ns) ns_create(1, env_.opt.ns_units);
}

void Firmware::ns_create(unsigned ns, uint64_t units, unsigned expect) {
  uint64_t c = cfg(kCfgNsCreate, ns, uint32_t(units));
  if (cfgc_status(c) != expect)
    g_check.fail("cfg", strf("NS_CREATE ns %u of %llu units completed with status %u, expected %u", ns,
                             (unsigned long long)units, cfgc_status(c), expect));
}

Levels capacity_levels(const Geometry& g, unsigned dies_in_service, unsigned bad_blocks, unsigned mj_reclaim,
                       unsigned high, unsigned reserve) {
  int64_t k = int64_t(dies_in_service) * g.planes;
  int64_t n = k * g.pages * 4;
  int64_t d = n - g.pages;
  int64_t gain = n / 16;
  int64_t pool = int64_t(g.blocks) - 1;
  int64_t u = (pool * k - int64_t(bad_blocks)) * g.pages * 4 - pool * g.pages;
  int64_t h = std::max<int64_t>({int64_t(high), int64_t(reserve) + 3, 5});
  int64_t held = 10 + int64_t(mj_reclaim) + h;
  int64_t data = pool - held;
  Levels out{0, 0};
  if (data <= 0) return out;
  int64_t limit = u - held * d - data * gain;
  int64_t floor = u - held * d - data * (gain / 4);
  out.limit = limit > 0 ? uint64_t(limit) : 0;
  out.floor = floor > 0 ? uint64_t(floor) : 0;
  return out;
}

uint64_t capacity_limit(const Geometry& g, unsigned dies_in_service, unsigned bad_blocks, unsigned mj_reclaim,
                        unsigned low, unsigned high, unsigned reserve) {
  (void)low;
  return capacity_levels(g, dies_in_service, bad_blocks, mj_reclaim, high, reserve).limit;
}

uint64_t Firmware::limit_for(uint32_t tune) const {
  unsigned bad = 0;
  for (auto& b : env_.nand.factory_bad_list())
    if (b[2] > 0 && b[2] < env_.geom.blocks && b[0] < env_.geom.dies) bad++;
  return capacity_limit(env_.geom, env_.geom.dies - dies_retired, bad, BFT_REG_MJ_RECLAIM_RESET, tune & 0xFF,
                        (tune >> 8) & 0xFF, (tune >> 16) & 0xFF);
}

void Firmware::clean_all() {
  write(BFT_REG_DBG_CLEAN, BFT_DBG_CLEAN_START);
  uint64_t start = env_.cycle;
  while (!(read(BFT_REG_DBG_CLEAN) & BFT_DBG_CLEAN_DONE)) {
    if (env_.cycle - start > 400000) throw TestFail("debug clean-all never finished");
    env_.run(8);
  }
}

Firmware::SbEntry Firmware::sb_entry(unsigned sb) {
  write(BFT_REG_DBG_SBT_CTRL, sb & BFT_DBG_SBT_SB_MASK);
  uint64_t start = env_.cycle;
  while (!(read(BFT_REG_DBG_SBT_CTRL) & BFT_DBG_SBT_DONE)) {
    if (env_.cycle - start > 10000) throw TestFail(strf("debug read of superblock %u never finished", sb));
  }
  uint32_t lo = read(BFT_REG_DBG_SBT_LO);
  uint32_t hi = read(BFT_REG_DBG_SBT_HI);
  return {BFT_SBT_VCOUNT(lo), BFT_SBT_STATE(lo), BFT_SBT_UNCLEAN(lo), BFT_SBT_ECOUNT(hi), BFT_SBT_BADCOUNT(hi)};
}

}  // namespace bft

namespace bft {

void Firmware::refresh_unmaps() {
  if (unmapping.empty()) return;
  uint64_t done = counter(BFT_CNT_UNMAPS_DONE);
  if (!unmaps_known) return;
  for (auto it = unmapping.begin(); it != unmapping.end();)
    it = it->second <= done ? unmapping.erase(it) : std::next(it);
}

}  // namespace bft
