// Firmware model: APB programming, config queue and debug window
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
  cfg_valid = cfg_valid_;
  for (int i = 0; i < 4; i++) cfg_data[i] = cfg_data_[i];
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
  if (cfg_valid_ && cfg_ready) {
    cfg_valid_ = false;
    cfg_fired_ = true;
  }
}

void Firmware::power_loss() {
  irq_mask = 0;
  apb_busy_ = false;
  apb_done_ = false;
  cfg_valid_ = false;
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
  uint16_t seq = seq_++;
  cfg_data_[0] = (op & 0xFF) | (uint32_t(seq) << 8) | ((ns & 0x1F) << 24);
  cfg_data_[1] = a0;
  cfg_data_[2] = a1;
  cfg_data_[3] = a2;
  cfg_valid_ = true;
  cfg_fired_ = false;
  env_.run_until([&] { return cfg_fired_; }, 200000, strf("s_cfg to accept operation %u", op));
  if (verbose) g_check.note(strf("s_cfg accepted operation %u sequence %u", op, seq));
  return seq;
}

uint64_t Firmware::cfg_wait(uint16_t seq, bool second, uint64_t limit) {
  uint64_t start = env_.cycle;
  while (true) {
    for (size_t i = 0; i < completions.size(); i++) {
      uint64_t c = completions[i];
      if ((c & 0xFFFF) == seq && bool((c >> 28) & 1) == second) {
        completions.erase(completions.begin() + i);
        return c;
      }
    }
    uint32_t st = read(BFT_REG_CFGC_STATUS);
    if (BFT_CFGC_COUNT(st)) {
      if ((irq_mask & BFT_IRQ_CFGC) && !env_.irq_level)
        g_check.fail("irq", "irq is low while the config completion FIFO holds an entry and CFGC is unmasked");
      uint32_t lo = read(BFT_REG_CFGC_DATA_LO);
      uint32_t hi = read(BFT_REG_CFGC_DATA_HI);
      completions.push_back((uint64_t(hi) << 32) | lo);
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
  uint64_t c = cfg_wait(s);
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

void Firmware::bring_up(bool create_ns) {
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

  g_check.note("sending REPLAY");
  env_.host.replay_sent = true;
  uint64_t c = cfg(kCfgReplay);
  g_check.note(strf("REPLAY done with status %u", cfgc_status(c)));
  if (cfgc_status(c) != kCfgsOk) throw TestFail(strf("REPLAY completed with status %u", cfgc_status(c)));
  if (!(read(BFT_REG_IO_ENABLE) & 1)) g_check.fail("cfg", "IO_ENABLE is clear after REPLAY completed");
  replay_done = true;
  env_.host.enabled = true;
  env_.ref.reset();
  env_.extent_map.clear();
  if (create_ns) ns_create(1, env_.opt.ns_units);
}

void Firmware::ns_create(unsigned ns, uint64_t units, unsigned expect) {
  uint64_t c = cfg(kCfgNsCreate, ns, uint32_t(units));
  if (cfgc_status(c) != expect)
    g_check.fail("cfg", strf("NS_CREATE ns %u of %llu units completed with status %u, expected %u", ns,
                             (unsigned long long)units, cfgc_status(c), expect));
  if (cfgc_status(c) == kCfgsOk) env_.ref.ns_create(ns, units);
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
