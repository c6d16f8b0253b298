// Directed and random top-level tests, and the measurements of the targets
#include <algorithm>
#include <cstring>
#include <set>

#include "bft_regs.h"
#include "workload.h"

namespace bft {

std::string g_target = "direct run";

uint64_t small_pool(Env& e, unsigned pages, unsigned retire_dies, unsigned bad_blocks);

namespace {

void require(bool cond, const std::string& msg) {
  if (!cond) throw TestFail(msg);
}

uint32_t irq_status(Env& e) { return e.fw.read(BFT_REG_IRQ_STATUS); }

bool find_token(Env& e, uint64_t token, Pua& where) {
  bool found = false;
  e.nand.for_each_unit([&](const Pua& p, const Data& d) {
    if (!found && d.kind == Data::kToken && d.token == token) {
      where = p;
      found = true;
    }
  });
  return found;
}

void wait_all(Env& e, std::vector<CmdPtr>& cmds, uint64_t limit = 600000) {
  e.run_until(
      [&] {
        for (auto& c : cmds)
          if (!c->done) return false;
        return true;
      },
      limit, strf("%zu commands to complete", cmds.size()));
}

unsigned busy_dies(Env& e) {
  unsigned n = 0;
  for (auto& c : e.ch) n += c->busy_dies();
  return n;
}

// Random traffic on a window of LBAs, QD bounded, for a number of commands
void random_traffic(Env& e, uint64_t cmds, uint32_t window, unsigned max_units, unsigned flush_pct,
                    unsigned trim_pct, Rng& rng) {
  uint64_t issued = 0;
  while (issued < cmds) {
    if (e.host.pending() == 0 && e.host.in_flight() < e.host.qd) {
      unsigned pick = unsigned(rng.below(100));
      uint32_t n = 1 + uint32_t(rng.below(max_units));
      uint32_t l = uint32_t(rng.below(window - n + 1));
      if (pick < flush_pct)
        e.host.flush();
      else if (pick < flush_pct + trim_pct)
        e.host.trim(1, l, n);
      else if (pick < 55)
        e.host.write(1, l, n, unsigned(rng.below(4)));
      else
        e.host.read(1, l, n);
      issued++;
    }
    e.tick();
  }
}

// ---------------------------------------------------------------------------
// Data path
// ---------------------------------------------------------------------------

void t_write_read(Env& e) {
  boot(e);
  auto w = e.host.write(1, 0x100, 8);
  e.wait_done(w);
  auto r1 = e.host.read(1, 0x100, 8);
  e.wait_done(r1);
  e.drain();
  auto r2 = e.host.read(1, 0x100, 8);
  e.wait_done(r2);
  require(r2->outcomes[kRuNand] == 8, strf("READ after drain: %u of 8 units from NAND", r2->outcomes[kRuNand]));
  e.audit("end");
}

void hold_groups(Env& e) { e.fw.write(BFT_REG_GROUP_TIMEOUT, BFT_REG_GROUP_TIMEOUT_MASK); }

void t_read_outcomes(Env& e) {
  boot(e);
  hold_groups(e);
  auto w = e.host.write(1, 0x40, 1);
  e.wait_done(w);
  auto hit = e.host.read(1, 0x40, 1);
  auto zero = e.host.read(1, 0x9000, 1);
  e.wait_done(hit);
  e.wait_done(zero);
  require(hit->outcomes[kRuHit] == 1, "READ of a buffered unit did not return HIT");
  require(zero->outcomes[kRuZero] == 1, "READ of an unwritten unit did not return ZERO");
  auto f = e.host.flush();
  e.wait_done(f);
  e.drain();
  auto nand = e.host.read(1, 0x40, 1);
  e.wait_done(nand);
  require(nand->outcomes[kRuNand] == 1, "READ after FLUSH did not return NAND");
  e.audit("end");
}

void t_overwrite_in_buffer(Env& e) {
  boot(e);
  hold_groups(e);
  std::vector<CmdPtr> all;
  for (int i = 0; i < 3; i++) {
    all.push_back(e.host.write(1, 0x200, 4));
    all.push_back(e.host.read(1, 0x200, 4));
  }
  all.push_back(e.host.write(1, 0x202, 1));
  all.push_back(e.host.read(1, 0x200, 4));
  wait_all(e, all);
  unsigned hits = 0;
  for (auto& c : all) hits += c->outcomes[kRuHit];
  require(hits == 16, strf("%u of 16 buffered units read as HIT", hits));
  auto f = e.host.flush();
  e.wait_done(f);
  e.drain();
  auto r = e.host.read(1, 0x200, 4);
  e.wait_done(r);
  e.audit("end");
}

void t_hit_flip_race(Env& e) {
  boot(e);
  Rng rng(e.opt.seed);
  e.host.qd = 48;
  // Writes paced below the program bandwidth, so reads of recent units meet their flips
  uint32_t next = 0;
  uint64_t last_write = 0;
  while (next < 1600) {
    if (e.host.pending() == 0 && e.host.in_flight() < e.host.qd) {
      if (e.cycle - last_write >= 150) {
        e.host.write(1, next % 1024, 4);
        next += 4;
        last_write = e.cycle;
      } else if (next >= 8) {
        uint32_t back = 4 + uint32_t(rng.below(std::min<uint32_t>(next - 4, 1000)));
        e.host.read(1, (next - back) % 1024 & ~3u, 4);
      }
    }
    e.tick();
  }
  e.drain();
  auto& o = e.host.stats.outcome;
  require(o[kRuHit] > 0 && o[kRuNand] > 0,
          strf("reads racing the flips saw %llu HIT and %llu NAND outcomes; both must occur",
               (unsigned long long)o[kRuHit], (unsigned long long)o[kRuNand]));
  e.audit("end");
}

void t_row_updates(Env& e) {
  boot(e);
  e.host.qd = 64;
  for (uint32_t l = 0; l < 64; l++) e.host.write(1, l, 1);
  for (uint32_t l = 0; l < 64; l += 8) e.host.read(1, l, 8);
  e.drain();
  Rng rng(e.opt.seed);
  random_traffic(e, 1500, 64, 1, 0, 0, rng);
  e.drain();
  e.audit("end");
}

void t_trim_small(Env& e) {
  boot(e);
  for (uint32_t l = 0; l < 64; l += 8) e.host.write(1, l, 8);
  auto f = e.host.flush();
  e.wait_done(f);
  e.drain();
  e.host.trim(1, 8, 4);
  e.host.trim(1, 20, 1);
  e.host.read(1, 0, 32);
  e.host.write(1, 9, 2);
  e.host.read(1, 8, 8);
  e.drain();
  e.host.read(1, 0, 64);
  e.drain();
  e.audit("end");
}

void t_trim_large(Env& e) {
  boot(e);
  Rng rng(e.opt.seed);
  e.host.qd = 64;
  std::vector<uint32_t> lbas;
  for (int i = 0; i < 200; i++) {
    uint32_t l = uint32_t(rng.below(0x14000 - 4));
    lbas.push_back(l);
    e.host.write(1, l, 4);
  }
  e.drain();
  for (int i = 0; i < 16; i++) e.host.read(1, lbas[i], 4);
  auto t = e.host.trim(1, 0, 65536);
  for (int i = 0; i < 64; i++) {
    uint32_t l = lbas[rng.below(lbas.size())];
    if (i % 3 == 0)
      e.host.write(1, l, 2);
    else
      e.host.read(1, l, 4);
  }
  e.host.trim(1, 65536 + 100, 300);
  e.wait_done(t, 1000000);
  e.drain();
  for (int i = 0; i < 64; i++) e.host.read(1, lbas[i], 4);
  e.drain();
  e.audit("end");
}

void t_flush_durability(Env& e) {
  boot(e);
  Rng rng(e.opt.seed);
  e.host.qd = 32;
  unsigned checked = 0;
  e.host.on_flush_done = [&](Cmd&) {
    if (e.durability_enabled) {
      e.durability_check(strf("flush %u", checked));
      checked++;
    }
  };
  random_traffic(e, 400, 2048, 8, 3, 0, rng);
  auto f = e.host.flush();
  e.wait_done(f);
  e.drain();
  require(checked > 0, "no FLUSH completed, so durability was never checked");
  e.audit("end");
}

void t_overlap(Env& e) {
  boot(e);
  Rng rng(e.opt.seed);
  e.host.qd = 64;
  random_traffic(e, 800, 256, 16, 1, 10, rng);
  e.drain();
  e.audit("end");
}

void t_backpressure(Env& e) {
  boot(e);
  e.set_backpressure(30);
  Rng rng(e.opt.seed);
  e.host.qd = 32;
  random_traffic(e, 1500, 4096, 8, 2, 5, rng);
  e.drain(1500000);
  e.audit("end");
}

void t_mixed(Env& e) {
  boot(e);
  e.host.qd = 64;
  run_workload(e, "mixed70", 2000, 0);
  e.audit("end");
}

void t_seq(Env& e) {
  boot(e);
  run_workload(e, "seqwrite", 64, 0);
  run_workload(e, "seqread", 64, 0);
  e.audit("end");
}

void t_hot(Env& e) {
  boot(e);
  e.host.qd = 64;
  run_workload(e, "overwrite-hot", 800, 0);
  e.audit("end");
}

void t_trim_mix(Env& e) {
  boot(e);
  e.host.qd = 32;
  run_workload(e, "trim-mix", 300, 0);
  e.audit("end");
}

// ---------------------------------------------------------------------------
// Errors
// ---------------------------------------------------------------------------

void t_errors(Env& e) {
  boot(e);
  uint64_t size = e.ref.ns_size(1);
  std::vector<CmdPtr> all;
  auto add = [&](unsigned opc, unsigned ns, uint32_t lba, uint32_t n) {
    Cmd c;
    c.opc = opc;
    c.ns = ns;
    c.lba = lba;
    c.count = n;
    all.push_back(e.host.submit(c));
  };
  add(0, 1, 0, 1);
  add(9, 1, 0, 1);
  add(15, 1, 0, 1);
  add(kOpcWrite, 7, 0, 1);
  add(kOpcRead, 7, 0, 1);
  add(kOpcTrim, 7, 0, 1);
  add(kOpcRead, 1, uint32_t(size - 1), 2);
  add(kOpcWrite, 1, uint32_t(size), 1);
  add(kOpcTrim, 1, uint32_t(size - 100), 101);
  add(kOpcWrite, 1, 0, 257);
  add(kOpcRead, 1, 0, 300);
  wait_all(e, all);
  for (auto& c : all) require(c->status == c->expect, "an error completion carried the wrong status");
  // counters may trail the completion that reports their event by a few cycles
  e.run(16);
  uint64_t errors = e.fw.counter(BFT_CNT_ERRORS);
  require(errors == all.size(), strf("ERRORS counter %llu after %zu rejected commands", (unsigned long long)errors, all.size()));
  require(irq_status(e) & BFT_IRQ_CMD_ERROR, "CMD_ERROR interrupt status not set");
  require(e.top && true, "");
  // A rejected command changes nothing
  e.host.read(1, 0, 8);
  e.host.read(1, uint32_t(size - 1), 1);
  e.drain();
  e.audit("end");
}

void t_dup_tag(Env& e) {
  boot(e);
  for (uint32_t l = 0; l < 256; l += 32) e.host.write(1, l, 32);
  auto f = e.host.flush();
  e.wait_done(f);
  e.drain();
  Cmd r;
  r.opc = kOpcRead;
  r.lba = 0;
  r.count = 256;
  r.tag = 77;
  auto orig = e.host.submit(r);
  e.run_until([&] { return orig->accepted; }, 10000, "acceptance of the long READ");
  Cmd w;
  w.opc = kOpcWrite;
  w.lba = 0x500;
  w.count = 1;
  w.tag = 77;
  auto dup = e.host.submit(w);
  e.wait_done(dup);
  e.wait_done(orig);
  require(dup->status == kStDupTag, strf("duplicate tag completed with status %u", dup->status));
  require(orig->outcomes[kRuNand] == 256, "the READ in flight was disturbed by the duplicate");
  require(irq_status(e) & BFT_IRQ_DUP_TAG, "DUP_TAG interrupt status not set");
  require(e.fw.counter(BFT_CNT_DUP_TAGS) == 1, "DUP_TAGS counter is not 1");
  auto r2 = e.host.read(1, 0x500, 1);
  e.wait_done(r2);
  require(r2->outcomes[kRuZero] == 1, "the duplicate WRITE changed the map");
  e.drain();
  e.audit("end");
}

void t_cfg_ops(Env& e) {
  boot(e);
  auto st = [&](uint64_t c) { return Firmware::cfgc_status(c); };
  uint64_t c = e.fw.cfg(kCfgNsCreate, 1, 100);
  require(st(c) == kCfgsBadArg, strf("NS_CREATE of an active namespace: status %u", st(c)));
  c = e.fw.cfg(kCfgNsCreate, 2, 0);
  require(st(c) == kCfgsBadArg, strf("NS_CREATE of size zero: status %u", st(c)));
  c = e.fw.cfg(kCfgNsCreate, 3, uint32_t(e.opt.user_capacity));
  require(st(c) == kCfgsNoCapacity, strf("NS_CREATE past the user capacity: status %u", st(c)));
  c = e.fw.cfg(kCfgReplay);
  require(st(c) == kCfgsBadState, strf("REPLAY with I/O enabled: status %u", st(c)));
  c = e.fw.cfg(0x55);
  require(st(c) == kCfgsBadOp, strf("unknown operation: status %u", st(c)));
  for (unsigned s = 0; s < 16; s++) {
    c = e.fw.cfg(kCfgStreamMap, 0, s, s % 4);
    require(st(c) == kCfgsOk, strf("STREAM_MAP %u: status %u", s, st(c)));
  }
  c = e.fw.cfg(kCfgStreamMap, 0, 3, 4);
  require(st(c) == kCfgsBadArg, strf("STREAM_MAP to open superblock 4: status %u", st(c)));
  uint32_t epoch = e.fw.read(BFT_REG_CFG_EPOCH);
  e.fw.ns_create(2, 0x4000);
  require(e.fw.read(BFT_REG_CFG_EPOCH) != epoch, "NS_CREATE did not advance the epoch");
  for (unsigned s = 0; s < 16; s++) e.host.write(1, 0x1000 + s * 16, 16, s);
  for (unsigned s = 0; s < 8; s++) e.host.write(2, s * 16, 16, s);
  e.host.read(2, 0, 128);
  e.host.read(2, 0x2000, 64);
  e.host.read(1, 0x8000, 64);
  e.drain();
  e.audit("end");
}

void t_cfg_urgent(Env& e) {
  e.opt.group_timeout = BFT_REG_GROUP_TIMEOUT_MASK;
  e.fw.reset_apply(16);
  uint64_t t0 = e.cycle;
  e.fw.bring_up(false);
  uint64_t replay = e.cycle - t0;
  t0 = e.cycle;
  e.fw.ns_create(1, e.opt.ns_units);
  uint64_t create = e.cycle - t0;
  g_check.note(strf("with GROUP_TIMEOUT at its maximum: REPLAY %llu cycles, NS_CREATE %llu cycles",
                    (unsigned long long)replay, (unsigned long long)create));
  require(create < 50000, strf("NS_CREATE took %llu cycles, over the 50,000 of a commit", (unsigned long long)create));
  auto w = e.host.write(1, 0, 4);
  auto f = e.host.flush();
  e.wait_done(f, 100000);
}

void t_unsupported(Env& e) {
  boot(e);
  const unsigned ops[] = {kCfgNsResize, kCfgNsDelete, kCfgGcTune};
  e.fw.cfg_check = false;
  for (unsigned op : ops) {
    uint64_t c = e.fw.cfg(op, 1, op == kCfgGcTune ? 0x040C08 : 0x1000);
    unsigned s = Firmware::cfgc_status(c);
    require(s == kCfgsUnsupported || s == kCfgsOk,
            strf("operation %u completed with status %u", op, s));
    if (s == kCfgsUnsupported) g_check.note(strf("operation %u is not built (UNSUPPORTED)", op));
  }
}

void t_checkpoint(Env& e) {
  boot(e);
  for (uint32_t l = 0; l < 512; l += 16) e.host.write(1, l, 16);
  e.drain();
  uint16_t s = e.fw.cfg_send(kCfgCheckpoint);
  uint64_t c = e.fw.cfg_wait(s);
  unsigned st = Firmware::cfgc_status(c);
  require(st != kCfgsUnsupported, "CHECKPOINT completes UNSUPPORTED: not built");
  require(st == kCfgsOk, strf("CHECKPOINT completed with status %u", st));
  uint64_t c2 = e.fw.cfg_wait(s, true, 3000000);
  require(Firmware::cfgc_status(c2) == kCfgsOk, "second CHECKPOINT completion not OK");
  require(irq_status(e) & BFT_IRQ_CKPT_DONE, "CKPT_DONE interrupt status not set");
  e.audit("end");
}

void t_apb(Env& e) {
  e.fw.reset_apply(16);
  e.run_until([&] { return e.cfg_ready_seen; }, 300000, "s_cfg_ready after reset");
  struct R {
    uint32_t addr, reset;
  };
  const R regs[] = {{BFT_REG_ID, BFT_REG_ID_RESET},
                    {BFT_REG_VERSION, BFT_REG_VERSION_RESET},
                    {BFT_REG_CONTROL, BFT_REG_CONTROL_RESET},
                    {BFT_REG_GEOM_DIES, BFT_REG_GEOM_DIES_RESET},
                    {BFT_REG_GEOM_PLANES, BFT_REG_GEOM_PLANES_RESET},
                    {BFT_REG_GEOM_BLOCKS, BFT_REG_GEOM_BLOCKS_RESET},
                    {BFT_REG_GEOM_PAGES, BFT_REG_GEOM_PAGES_RESET},
                    {BFT_REG_L2P_BASE, BFT_REG_L2P_BASE_RESET},
                    {BFT_REG_P2L_BASE, BFT_REG_P2L_BASE_RESET},
                    {BFT_REG_JRNL_BASE, BFT_REG_JRNL_BASE_RESET},
                    {BFT_REG_CKPT_BASE, BFT_REG_CKPT_BASE_RESET},
                    {BFT_REG_GC_BUF_BASE, BFT_REG_GC_BUF_BASE_RESET},
                    {BFT_REG_GC_BUF_COUNT, BFT_REG_GC_BUF_COUNT_RESET},
                    {BFT_REG_PAD_HANDLE, BFT_REG_PAD_HANDLE_RESET},
                    {BFT_REG_GROUP_TIMEOUT, BFT_REG_GROUP_TIMEOUT_RESET},
                    {BFT_REG_SUSPEND_WAIT, BFT_REG_SUSPEND_WAIT_RESET},
                    {BFT_REG_SUSPEND_LIMIT, BFT_REG_SUSPEND_LIMIT_RESET},
                    {BFT_REG_STARVE_LIMIT, BFT_REG_STARVE_LIMIT_RESET},
                    {BFT_REG_URGENT_SUSPENDS, BFT_REG_URGENT_SUSPENDS_RESET},
                    {BFT_REG_HOST_SHARE, BFT_REG_HOST_SHARE_RESET},
                    {BFT_REG_MAP_SHARE, BFT_REG_MAP_SHARE_RESET},
                    {BFT_REG_CKPT_LENGTH, BFT_REG_CKPT_LENGTH_RESET},
                    {BFT_REG_USER_CAPACITY, BFT_REG_USER_CAPACITY_RESET},
                    {BFT_REG_BAD_LOAD, BFT_REG_BAD_LOAD_RESET},
                    {BFT_REG_IRQ_STATUS, BFT_REG_IRQ_STATUS_RESET},
                    {BFT_REG_IRQ_MASK, BFT_REG_IRQ_MASK_RESET},
                    {BFT_REG_IO_ENABLE, 0}};
  for (auto& r : regs) {
    uint32_t v = e.fw.read(r.addr);
    if (v != r.reset) g_check.fail("apb", strf("register 0x%03x resets to 0x%08x, expected 0x%08x", r.addr, v, r.reset));
  }
  struct M {
    uint32_t addr, mask;
  };
  const M masks[] = {{BFT_REG_HOST_SHARE, BFT_REG_HOST_SHARE_MASK},
                     {BFT_REG_GROUP_TIMEOUT, BFT_REG_GROUP_TIMEOUT_MASK},
                     {BFT_REG_USER_CAPACITY, BFT_REG_USER_CAPACITY_MASK},
                     {BFT_REG_PAD_HANDLE, BFT_REG_PAD_HANDLE_MASK},
                     {BFT_REG_IRQ_MASK, BFT_IRQ_ALL}};
  for (auto& m : masks) {
    uint32_t old = e.fw.read(m.addr);
    e.fw.write(m.addr, 0xFFFFFFFFu);
    uint32_t v = e.fw.read(m.addr);
    if (v != m.mask) g_check.fail("apb", strf("register 0x%03x reads 0x%08x after writing ones, expected 0x%08x", m.addr, v, m.mask));
    e.fw.write(m.addr, old);
  }
  bool err = false;
  e.fw.read(0x00C, &err);
  if (!err) g_check.fail("apb", "read of unlisted address 0x00C gave no pslverr");
  e.fw.write(0x7F0, 1, &err);
  if (!err) g_check.fail("apb", "write of unlisted address 0x7F0 gave no pslverr");
  const std::pair<uint32_t, uint32_t> bad_geom[] = {{BFT_REG_GEOM_DIES, 0},   {BFT_REG_GEOM_DIES, 65},
                                                    {BFT_REG_GEOM_PLANES, 5}, {BFT_REG_GEOM_BLOCKS, 1025},
                                                    {BFT_REG_GEOM_PAGES, 4095}, {BFT_REG_GEOM_PAGES, 0}};
  for (auto& g : bad_geom) {
    uint32_t before = e.fw.read(g.first);
    e.fw.write(g.first, g.second, &err);
    if (!err) g_check.fail("apb", strf("geometry write of %u to 0x%03x gave no pslverr", g.second, g.first));
    if (e.fw.read(g.first) != before) g_check.fail("apb", strf("rejected geometry write changed 0x%03x", g.first));
  }
  e.fw.write(BFT_REG_ID, 0x12345678, &err);
  if (err || e.fw.read(BFT_REG_ID) != BFT_REG_ID_RESET) g_check.fail("apb", "write to read-only ID was not ignored quietly");

  e.fw.bring_up();
  require(irq_status(e) & BFT_IRQ_REPLAY_DONE, "REPLAY_DONE interrupt status not set");
  for (int i = 0; i < 10; i++) e.host.write(1, i * 4, 4);
  for (int i = 0; i < 5; i++) e.host.read(1, i * 4, 2);
  e.host.trim(1, 0, 4);
  e.host.flush();
  e.drain();
  require(e.fw.counter(BFT_CNT_CMD_WRITE) == 10, "CMD_WRITE counter is not 10");
  require(e.fw.counter(BFT_CNT_CMD_READ) == 5, "CMD_READ counter is not 5");
  require(e.fw.counter(BFT_CNT_CMD_TRIM) == 1, "CMD_TRIM counter is not 1");
  require(e.fw.counter(BFT_CNT_CMD_FLUSH) == 1, "CMD_FLUSH counter is not 1");
  require(e.fw.counter(BFT_CNT_UNITS_WRITTEN) == 40, "UNITS_WRITTEN counter is not 40");
  require(e.fw.counter(BFT_CNT_UNITS_READ) == 10, "UNITS_READ counter is not 10");
  e.fw.write(BFT_REG_CONTROL, BFT_CONTROL_COUNTER_CLEAR);
  require(e.fw.counter(BFT_CNT_CMD_WRITE) == 0, "COUNTER_CLEAR left CMD_WRITE non-zero");
  e.fw.write(BFT_REG_IRQ_STATUS, BFT_IRQ_ALL);
  require((irq_status(e) & BFT_IRQ_REPLAY_DONE) == 0, "IRQ_STATUS bit did not clear on write of 1");
  require(e.top && true, "");
}

void t_uncorrectable(Env& e) {
  boot(e);
  auto w = e.host.write(1, 0x300, 16);
  e.wait_done(w);
  e.drain();
  Pua where;
  require(find_token(e, w->tokens[3], where), "written unit not found on NAND");
  e.faults.uncorrectable_at.insert(where.encode());
  auto r = e.host.read(1, 0x300, 16);
  e.wait_done(r);
  require(r->outcomes[kRuMedia] == 1, strf("%u MEDIA outcomes for one uncorrectable unit", r->outcomes[kRuMedia]));
  e.faults.uncorrectable_at.clear();
  e.audit("end");
}

// ---------------------------------------------------------------------------
// Flash faults and geometry
// ---------------------------------------------------------------------------

void t_program_fail(Env& e) {
  boot(e);
  unsigned fired = 0;
  unsigned others = 0;
  e.faults.program_hook = [&](const NandOp& op, unsigned& plane) {
    if (fired || op.pua.page == 0 || op.refs.empty() || op.refs[0].first) return false;
    unsigned busy = busy_dies(e);
    if (busy < 3) return false;
    fired++;
    others = busy - 1;
    for (unsigned p = 0; p < 4; p++)
      if ((op.pmask >> p) & 1) plane = p;
    g_check.note(strf("PROGRAM_FAIL injected at %s plane %u with %u other dies busy", op.pua.str().c_str(), plane, others));
    return true;
  };
  Rng rng(e.opt.seed);
  e.host.qd = 64;
  random_traffic(e, 400, 8192, 8, 1, 0, rng);
  e.drain(1500000);
  require(fired == 1, "no program ran with enough other dies busy to inject the failure");
  require(e.fw.counter(BFT_CNT_PROGRAM_FAILS) == 1, "PROGRAM_FAILS counter is not 1");
  require(irq_status(e) & BFT_IRQ_PROGRAM_FAIL, "PROGRAM_FAIL interrupt status not set");
  e.faults.program_hook = nullptr;
  e.audit("end");
}

void t_bad_blocks(Env& e) {
  // Die 0 has no good plane in superblock 1, and scattered blocks elsewhere
  for (unsigned p = 0; p < 4; p++) e.nand.mark_factory_bad(0, p, 1);
  e.nand.mark_factory_bad(5, 1, 2);
  e.nand.mark_factory_bad(3, 3, 2);
  e.nand.mark_factory_bad(7, 0, 3);
  boot(e);
  e.host.qd = 64;
  for (uint32_t l = 0; l < 6144; l += 32) {
    e.host.write(1, l, 32);
    e.run_until([&] { return e.host.pending() == 0; }, 400000, "write acceptance");
  }
  e.drain(2000000);
  for (uint32_t l = 0; l < 6144; l += 256) e.host.read(1, l, 256);
  e.drain(2000000);
  e.audit("end");
}

void t_journal_fail(Env& e) {
  boot(e);
  unsigned fired = 0;
  e.faults.program_hook = [&](const NandOp& op, unsigned& plane) {
    if (fired) return false;
    for (size_t i = 0; i < op.data.size(); i++) {
      if (op.data[i].kind != Data::kBlob) continue;
      uint32_t m;
      memcpy(&m, op.data[i].blob->data(), 4);
      if (m != 0x4A524E4Cu) continue;
      fired++;
      for (unsigned p = 0; p < 4; p++)
        if ((op.pmask >> p) & 1) plane = p;
      g_check.note(strf("PROGRAM_FAIL injected on a journal unit at %s", op.pua.str().c_str()));
      return true;
    }
    return false;
  };
  unsigned checks = 0;
  e.host.on_flush_done = [&](Cmd&) {
    e.durability_check(strf("flush %u", checks));
    checks++;
  };
  Rng rng(e.opt.seed);
  for (int round = 0; round < 4; round++) {
    for (int i = 0; i < 40; i++) e.host.write(1, uint32_t(rng.below(4096)), 4);
    auto f = e.host.flush();
    e.wait_done(f, 800000);
  }
  e.drain();
  require(fired == 1, "no journal unit was programmed, so the failure was never injected");
  e.faults.program_hook = nullptr;
  e.audit("end");
}

void t_group_timeout(Env& e) {
  e.opt.group_timeout = 2000;
  boot(e);
  for (uint32_t l = 0x600; l < 0x700; l += 32) e.host.write(1, l, 32);
  e.drain();
  uint64_t pads_before = e.fw.counter(BFT_CNT_PAD_UNITS);
  auto w = e.host.write(1, 0x700, 3);
  e.wait_done(w);
  uint64_t t0 = e.cycle;
  uint64_t bound = 2000 + e.opt.timing.t_prog + 16 * e.opt.timing.t_xfer + 4000;
  e.run_until([&] { return w->releases == 3; }, bound, "RELEASE of a partial group with no FLUSH");
  g_check.note(strf("partial group released %llu cycles after its WRITE completed", (unsigned long long)(e.cycle - t0)));
  require(e.fw.counter(BFT_CNT_PAD_UNITS) > pads_before, "PAD_UNITS did not rise for the padded group");
  require(e.nand.stats.units_pad > 0, "no unit was programmed from the pad handle");
  e.audit("end");
}

void t_suspend(Env& e) {
  boot(e);
  for (uint32_t l = 0; l < 1024; l += 32) e.host.write(1, l, 32);
  auto f = e.host.flush();
  e.wait_done(f);
  e.drain();
  std::vector<uint32_t> lat;
  Rng rng(e.opt.seed);
  e.host.qd = 32;
  uint64_t issued = 0;
  while (issued < 400) {
    if (e.host.pending() == 0 && e.host.in_flight() < e.host.qd) {
      if (issued % 2)
        e.host.write(1, 2048 + uint32_t(rng.below(8192)), 8);
      else
        e.host.read(1, uint32_t(rng.below(1024)), 1)->on_done = [&](Cmd& c) {
          lat.push_back(uint32_t(c.t_done - c.t_accept));
        };
      issued++;
    }
    e.tick();
  }
  e.drain();
  uint64_t dut = e.fw.counter(BFT_CNT_SUSPENDS);
  g_check.note(strf("read latency p50 %.0f p99 %.0f max %.0f, %llu suspends", percentile(lat, 0.5),
                    percentile(lat, 0.99), percentile(lat, 1.0), (unsigned long long)e.nand.stats.suspends));
  require(e.nand.stats.suspends > 0, "reads waited behind programs but no SUSPEND reached a running program");
  require(dut >= e.nand.stats.suspends, "SUSPENDS counter below the suspends the channels saw");
  e.audit("end");
}

// ---------------------------------------------------------------------------
// Reset
// ---------------------------------------------------------------------------

void t_reset(Env& e) {
  // An access in the first cycle after the power-on reset
  e.set_reset(true);
  e.run(16);
  e.set_reset(false);
  e.host.probe_early = true;
  auto early = e.host.flush();
  uint32_t id = e.fw.read(BFT_REG_ID);
  require(id == BFT_REG_ID_RESET, strf("ID reads 0x%08x in the first cycles after reset", id));
  require(e.fw.read(BFT_REG_IO_ENABLE) == 0, "IO_ENABLE set before REPLAY");
  e.host.probe_early = false;
  e.fw.bring_up();
  e.wait_done(early);

  // Traffic, then a reset at a random cycle
  Rng rng(e.opt.seed);
  e.host.qd = 48;
  uint64_t stop = e.cycle + 20000 + rng.below(40000);
  uint64_t issued = 0;
  while (e.cycle < stop) {
    if (e.host.pending() == 0 && e.host.in_flight() < e.host.qd) {
      uint32_t l = uint32_t(rng.below(16384));
      if (rng.percent(60))
        e.host.write(1, l, 1 + uint32_t(rng.below(8)));
      else
        e.host.read(1, l, 1 + uint32_t(rng.below(8)));
      issued++;
    }
    e.tick();
  }
  g_check.note(strf("reset after %llu commands with %zu in flight", (unsigned long long)issued, e.host.in_flight()));
  e.power_cut();
  e.run(8 + rng.below(24));
  e.set_reset(false);

  // First cycle after reset: a command and a config operation waiting, APB read. The
  // command is a READ: a FLUSH accepted after the cut would claim the lost writes as flushed.
  e.host.probe_early = true;
  Cmd pr;
  pr.opc = kOpcRead;
  pr.ns = 1;
  pr.lba = 0;
  pr.count = 1;
  pr.lenient = true;
  auto probe = e.host.submit(pr);
  id = e.fw.read(BFT_REG_ID);
  require(id == BFT_REG_ID_RESET, strf("ID reads 0x%08x in the first cycles after reset", id));
  require(e.fw.read(BFT_REG_IO_ENABLE) == 0, "IO_ENABLE set after reset before REPLAY");
  require(!probe->accepted, "s_cmd accepted a command after reset before REPLAY");
  e.host.probe_early = false;

  // Recover from the root and the journal, then continue
  e.recover("mid-traffic reset", false, 0, true);
  e.wait_done(probe);
  random_traffic(e, 1200, 16384, 8, 2, 3, rng);
  e.drain();
  e.audit("after reset");
}

void t_fatal(Env& e) {
  boot(e);
  e.host.write(1, 0, 8);
  e.drain();
  uint64_t base = uint64_t(e.fw.l2p_base) << 12;
  e.ddr.set_error_range(base + 0x10000, base + 0x10000 + 0x40000);
  Cmd r;
  r.opc = kOpcRead;
  r.lba = 0x4000 + 0x20;
  r.count = 1;
  r.lenient = true;
  auto miss = e.host.submit(r);
  e.run_until([&] { return (e.fw.read(BFT_REG_CONTROL) & BFT_CONTROL_FATAL) != 0; }, 20000,
              "CONTROL.FATAL after an SLVERR");
  require(irq_status(e) & BFT_IRQ_FATAL, "FATAL interrupt status not set");
  Cmd w;
  w.opc = kOpcWrite;
  w.lba = 0x10;
  w.count = 1;
  w.force_expect = kStFatal;
  auto after = e.host.submit(w);
  e.wait_done(after, 20000);
  require(after->status == kStFatal, "a command after the AXI error did not complete FATAL");
  (void)miss;
  e.power_cut();
  e.ddr.set_error_range(1, 0);
  e.recover("after the fatal error", false);
  require((e.fw.read(BFT_REG_CONTROL) & BFT_CONTROL_FATAL) == 0, "FATAL survived reset");
  auto w2 = e.host.write(1, 0x10, 1);
  e.wait_done(w2);
  require(w2->status == kStOk, "WRITE after reset did not complete OK");
  e.drain();
  e.audit("after reset");
}

// ---------------------------------------------------------------------------
// Free pool exhausted with every stream open
// ---------------------------------------------------------------------------

void t_pool_exhausted(Env& e) {
  // The tightest legal pool, so the pool runs dry quickly. GC_TUNE low 2, high 3, reserve 1 has the
  // same capacity limit as the boot levels and the lowest reserve.
  small_pool(e, 4, 0, 0);
  boot(e);
  for (unsigned s = 0; s < 4; s++) e.fw.cfg(kCfgStreamMap, 0, s, s);
  e.fw.cfg_check = false;
  uint64_t gc = Firmware::cfgc_status(e.fw.cfg(kCfgGcTune, 0, 0x010302, 0));
  e.fw.cfg_check = true;
  Rng rng(e.opt.seed);
  e.host.qd = 64;
  uint64_t units = 0, target = 2 * e.opt.ns_units;
  uint64_t last_progress = e.cycle, last_units = 0;
  while (units < target) {
    if (e.host.pending() == 0 && e.host.in_flight() < e.host.qd) {
      e.host.write(1, uint32_t(rng.below(e.opt.ns_units)), 1, unsigned(rng.below(4)));
      units++;
    }
    e.tick();
    if (e.host.stats.units_written != last_units) {
      last_units = e.host.stats.units_written;
      last_progress = e.cycle;
    }
    if (e.cycle - last_progress > 1000000)
      throw TestFail(strf("host writes stalled after %llu of %llu units (GC_TUNE status %llu%s, FREE_SBS %u, "
                          "GC_VICTIMS %llu, GC_RELOCATED %llu, GC_ERASES %llu, PACE_STALLS %llu)\n",
                          (unsigned long long)last_units, (unsigned long long)target, (unsigned long long)gc,
                          gc == kCfgsUnsupported ? ", GC not built" : "", e.fw.read(BFT_REG_FREE_SBS),
                          (unsigned long long)e.fw.counter(BFT_CNT_GC_VICTIMS),
                          (unsigned long long)e.fw.counter(BFT_CNT_GC_RELOCATED),
                          (unsigned long long)e.fw.counter(BFT_CNT_GC_ERASES),
                          (unsigned long long)e.fw.counter(BFT_CNT_PACE_STALLS)) +
                     e.hang_report());
  }
  e.drain(2000000);
  e.audit("end");
}

// ---------------------------------------------------------------------------
// Measurements
// ---------------------------------------------------------------------------

void measure_line(const std::string& what, double value, const std::string& unit, const std::string& target) {
  printf("MEASURE %s = %.2f %s, target %s (make %s)\n", what.c_str(), value, unit.c_str(), target.c_str(),
         g_target.c_str());
}

void m_hit_latency(Env& e) {
  e.set_backpressure(0);
  boot(e);
  auto w = e.host.write(1, 0x80, 16);
  e.wait_done(w);
  auto f = e.host.flush();
  e.wait_done(f);
  e.drain();
  auto warm = e.host.read(1, 0x80, 1);
  e.wait_done(warm);
  std::vector<uint32_t> lat;
  for (uint32_t i = 1; i < 16; i++) {
    Pua where;
    require(find_token(e, w->tokens[i], where), "written unit not on NAND");
    // Wait for an idle die and a quiet block
    e.run_until([&] { return e.ch[where.die % 8]->idle(); }, 200000, "idle die");
    e.run(64);
    uint64_t header = 0;
    e.on_read_header = [&](const NandOp&, uint64_t now) {
      if (!header) header = now;
    };
    auto r = e.host.read(1, 0x80 + i, 1);
    e.wait_done(r);
    e.on_read_header = nullptr;
    require(header > r->t_accept, "no READ header seen");
    lat.push_back(uint32_t(header - r->t_accept));
  }
  double worst = percentile(lat, 1.0);
  measure_line("map-cache hit to m_nand READ header on an idle die (worst of 15)", worst, "cycles", "at most 24");
  measure_line("map-cache hit to m_nand READ header on an idle die (median)", percentile(lat, 0.5), "cycles",
               "at most 24");
  require(worst <= 24, strf("hit-to-dispatch latency %.0f cycles, target 24", worst));
}

void m_throughput(Env& e) {
  e.opt.ddr_latency = 220;
  e.ddr.set_latency(220);
  e.set_backpressure(0);
  e.opt.ns_units = e.opt.user_capacity;
  boot(e);
  e.host.qd = 256;
  Rng rng(e.opt.seed);
  const uint32_t hot_segments = 512;
  const uint32_t cold_base = hot_segments * 64;
  const uint32_t cold_segments = uint32_t((e.opt.ns_units - cold_base) / 64);
  for (uint32_t s = 0; s < hot_segments; s++) e.host.read(1, s * 64, 1);
  e.drain();
  uint64_t hits0 = e.fw.counter(BFT_CNT_MAP_HITS), miss0 = e.fw.counter(BFT_CNT_MAP_MISSES);
  const uint64_t total = 6000, window_start = 1000;
  uint64_t c_start = 0, issued = 0;
  uint64_t acc_start = 0;
  while (issued < total) {
    if (e.host.pending() == 0 && e.host.in_flight() < e.host.qd) {
      uint32_t l = rng.percent(90) ? uint32_t(rng.below(hot_segments * 64))
                                   : cold_base + uint32_t(rng.below(cold_segments)) * 64 + uint32_t(rng.below(64));
      e.host.read(1, l, 1);
      issued++;
    }
    e.tick();
    if (!c_start && e.host.stats.accepted >= window_start + hot_segments) {
      c_start = e.cycle;
      acc_start = e.host.stats.accepted;
    }
  }
  uint64_t c_end = e.cycle, acc_end = e.host.stats.accepted;
  e.drain();
  uint64_t hits = e.fw.counter(BFT_CNT_MAP_HITS) - hits0, miss = e.fw.counter(BFT_CNT_MAP_MISSES) - miss0;
  double per = double(c_end - c_start) / double(acc_end - acc_start);
  measure_line("translated READ commands at 90% hot, 220-cycle DDR", per, "cycles per command", "at most 4");
  measure_line("map-cache hit ratio during that run", hits + miss ? 100.0 * hits / double(hits + miss) : 0, "%",
               "about 90");
  measure_line("mean DDR read latency seen", e.ddr.stats.ar ? double(e.ddr.stats.read_latency_sum) / e.ddr.stats.ar : 0,
               "cycles", "220 set");

  // Sequential 4 KiB reads in one granule, the case of the design review
  e.host.qd = 64;
  uint64_t a0 = e.host.stats.accepted, t0 = e.cycle;
  for (uint32_t i = 0; i < 2048; i++) {
    e.host.read(1, i % 256, 1);
    e.run_until([&] { return e.host.pending() == 0; }, 100000, "sequential read acceptance");
  }
  double seq = double(e.cycle - t0) / double(e.host.stats.accepted - a0);
  e.drain();
  measure_line("sequential 4 KiB READs in one granule at QD 64", seq, "cycles per command", "at most 4");
  require(per <= 4.0, strf("%.2f cycles per translated command, target 4", per));
}

void m_flush(Env& e) {
  boot(e);
  Rng rng(e.opt.seed);
  std::vector<uint32_t> lat;
  for (int round = 0; round < 6; round++) {
    for (int i = 0; i < 64; i++) e.host.write(1, uint32_t(rng.below(16384)), 1);
    e.run_until([&] { return e.host.pending() == 0; }, 100000, "writes");
    auto f = e.host.flush();
    e.wait_done(f, 800000);
    lat.push_back(uint32_t(f->t_done - f->t_accept));
  }
  e.drain();
  auto idle = e.host.flush();
  e.wait_done(idle);
  measure_line("FLUSH latency after 64 random 4 KiB writes (median of 6)", percentile(lat, 0.5), "cycles", "none");
  measure_line("FLUSH latency after 64 random 4 KiB writes (worst of 6)", percentile(lat, 1.0), "cycles", "none");
  measure_line("FLUSH latency with nothing buffered", double(idle->t_done - idle->t_accept), "cycles", "none");
}

void m_journal(Env& e) {
  boot(e);
  e.host.qd = 64;
  e.opt.flush_every = 256;
  uint64_t units = run_workload(e, "randwrite", 0, 1536);
  uint64_t jrnl_units = e.fw.counter(BFT_CNT_JRNL_UNITS), records = e.fw.counter(BFT_CNT_JRNL_RECORDS);
  measure_line("journal bytes per host unit (randwrite, FLUSH every 256 commands)",
               double(e.nand.stats.units_journal) * 4096.0 / double(units), "bytes", "none");
  measure_line("journal records per host unit", double(records) / double(units), "records", "none");
  measure_line("journal units issued (counter) per 1,000 host units", 1000.0 * double(jrnl_units) / double(units), "units",
               "none");
  measure_line("NAND units programmed per host unit without GC (padding and journal included)",
               double(e.nand.stats.units_programmed) / double(units), "units", "none");
}

}  // namespace

const std::vector<TestDef>& all_tests() {
  static const std::vector<TestDef> tests = {
      {"write_read", "WRITE then READ back through NAND, audit", t_write_read},
      {"read_outcomes", "READ outcomes ZERO, HIT and NAND", t_read_outcomes},
      {"overwrite_in_buffer", "overwrites of buffered units read as HIT with the latest handle", t_overwrite_in_buffer},
      {"hit_flip_race", "reads of units while their programs complete and flip", t_hit_flip_race},
      {"row_updates", "back-to-back single-unit writes to one map row and segment", t_row_updates},
      {"trim_small", "small TRIMs with reads and rewrites", t_trim_small},
      {"trim_large", "65,536-unit TRIM with reads and writes racing it", t_trim_large},
      {"flush_durability", "FLUSH under random writes with the journal durability check", t_flush_durability},
      {"overlap", "overlapping multi-unit commands on a 256-LBA window", t_overlap},
      {"backpressure", "random traffic with 30% backpressure on every port", t_backpressure},
      {"mixed70", "mixed 70/30 4 KiB traffic", t_mixed},
      {"sequential", "sequential 128 KiB writes and reads", t_seq},
      {"overwrite_hot", "overwrites of a hot 64-LBA set on four streams", t_hot},
      {"trim_mix", "writes, reads, TRIMs and FLUSHes", t_trim_mix},
      {"errors", "every error completion, with no state change", t_errors},
      {"dup_tag", "duplicate tag while the first command is in flight", t_dup_tag},
      {"cfg_ops", "NS_CREATE and STREAM_MAP results and errors", t_cfg_ops},
      {"cfg_urgent", "REPLAY and NS_CREATE complete with GROUP_TIMEOUT at its maximum", t_cfg_urgent},
      {"cfg_unsupported", "config operations not yet built answer UNSUPPORTED", t_unsupported},
      {"checkpoint", "CHECKPOINT completions", t_checkpoint},
      {"apb", "register reset values, access errors, counters and interrupts", t_apb},
      {"uncorrectable", "uncorrectable NAND read gives a MEDIA record", t_uncorrectable},
      {"program_fail", "PROGRAM_FAIL mid-superblock with other dies busy", t_program_fail},
      {"bad_blocks", "factory bad blocks loaded and skipped", t_bad_blocks},
      {"journal_program_fail", "a journal unit's program fails, then FLUSH", t_journal_fail},
      {"group_timeout", "a partial group is padded and programmed with no FLUSH", t_group_timeout},
      {"suspend", "reads behind programs use SUSPEND", t_suspend},
      {"reset", "access in the first cycle after reset, reset in mid-traffic, recover and continue", t_reset},
      {"fatal", "AXI SLVERR sets FATAL until reset", t_fatal},
      {"pool_exhausted", "free pool exhausted with every stream open", t_pool_exhausted},
      {"measure_hit_latency", "cycles from s_cmd to the m_nand READ header on a map-cache hit", m_hit_latency},
      {"measure_throughput", "translated commands per cycle at 90% hits with a 220-cycle DDR", m_throughput},
      {"measure_flush", "FLUSH latency", m_flush},
      {"measure_journal", "journal bytes per host unit", m_journal},
  };
  static std::vector<TestDef> all;
  if (all.empty()) {
    all = tests;
    for (auto& t : more_tests()) all.push_back(t);
    for (auto& t : wl_tests()) all.push_back(t);
    for (auto& t : mj_tests()) all.push_back(t);
    for (auto& t : cover_tests()) all.push_back(t);
    for (auto& t : summary_tests()) all.push_back(t);
    for (auto& t : summary2_tests()) all.push_back(t);
    for (auto& t : gcnet_tests()) all.push_back(t);
    for (auto& t : badmap_tests()) all.push_back(t);
    for (auto& t : mjret_tests()) all.push_back(t);
    for (auto& t : limit_tests()) all.push_back(t);
    for (auto& t : pfail_tests()) all.push_back(t);
    for (auto& t : pfopen_tests()) all.push_back(t);
    for (auto& t : smap_tests()) all.push_back(t);
    for (auto& t : gcpad_tests()) all.push_back(t);
    for (auto& t : pace_tests()) all.push_back(t);
    for (auto& t : gcbase_tests()) all.push_back(t);
    for (auto& t : pfrand_tests()) all.push_back(t);
    for (auto& t : limsweep_tests()) all.push_back(t);
    for (auto& t : gcprio_tests()) all.push_back(t);
    for (auto& t : mjlost_tests()) all.push_back(t);
  }
  return all;
}

}  // namespace bft
