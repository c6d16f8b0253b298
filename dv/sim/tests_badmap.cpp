// Top-level tests of grown bad blocks across a power cycle
#include <algorithm>
#include <array>
#include <map>
#include <set>

#include "bft_regs.h"
#include "testlib.h"
#include "workload.h"

namespace bft {

namespace {

using Block = std::array<unsigned, 3>;  // die, plane, block

std::string name(const Block& b) { return strf("d%u/p%u/b%u", b[0], b[1], b[2]); }

Levels levels(const Geometry& g, unsigned dies, unsigned bad, unsigned mj_reclaim, unsigned high, unsigned reserve) {
  return capacity_levels(g, dies, bad, mj_reclaim, high, reserve);
}

void cut_recover(Env& e, const std::string& label) {
  e.power_cut();
  for (;;) {
    try {
      e.recover(label, false);
      return;
    } catch (PowerCutNow&) {
      g_check.note(strf("%s: power cut inside REPLAY", label.c_str()));
      e.power_cut();
    }
  }
}

// One random single-unit WRITE at a time up to qd until `units` were sent or stop() holds
void write_random(Env& e, uint64_t units, Rng& rng, const std::function<bool()>& stop = nullptr) {
  uint32_t size = uint32_t(e.ref.ns_size(1));
  uint64_t n = 0, last_units = e.host.stats.units_written, last_progress = e.cycle;
  while (n < units && !(stop && stop())) {
    if (e.host.pending() == 0 && e.host.in_flight() < e.host.qd) {
      e.host.write(1, uint32_t(rng.below(size)), 1);
      n++;
    }
    e.tick();
    if (e.host.stats.units_written != last_units) {
      last_units = e.host.stats.units_written;
      last_progress = e.cycle;
    }
    if (g_check.failed()) throw TestFail("check failed during random writes");
    require(e.cycle - last_progress < 3000000, "no WRITE completed for 3,000,000 cycles\n" + e.hang_report());
  }
}

// The bad-block count of every superblock in the table against the factory marks and the failures
// that the testbench injected, and CAP_LIMIT and CAP_FLOOR against the rule for their sum
void check_table(Env& e, const std::set<Block>& factory, const std::set<Block>& grown, const std::string& when) {
  std::map<unsigned, unsigned> want;
  for (auto& b : factory) want[b[2]]++;
  for (auto& b : grown) want[b[2]]++;
  std::string wrong;
  for (unsigned sb = 1; sb < e.geom.blocks; sb++) {
    Firmware::SbEntry x = e.fw.sb_entry(sb);
    unsigned w = want.count(sb) ? want[sb] : 0;
    if (x.bad != w) wrong += strf(" superblock %u has %u bad blocks, expected %u;", sb, x.bad, w);
  }
  require(wrong.empty(), when + ":" + wrong);

  // The pool count is published by a background pass
  e.run(1100);
  unsigned bad = unsigned(factory.size() + grown.size());
  Levels l = levels(e.geom, e.geom.dies, bad, BFT_REG_MJ_RECLAIM_RESET, kTightHigh, kTightReserve);
  uint32_t limit = reg(e, BFT_REG_CAP_LIMIT, "CAP_LIMIT"), floor = reg(e, BFT_REG_CAP_FLOOR, "CAP_FLOOR");
  uint32_t status = reg(e, BFT_REG_CAP_STATUS, "CAP_STATUS");
  g_check.note(strf("%s: %zu factory and %zu grown bad blocks, CAP_LIMIT %u CAP_FLOOR %u CAP_STATUS 0x%x (rule: %llu, "
                    "%llu)",
                    when.c_str(), factory.size(), grown.size(), limit, floor, status, (unsigned long long)l.limit,
                    (unsigned long long)l.floor));
  require(limit == l.limit && floor == l.floor,
          strf("%s: CAP_LIMIT %u and CAP_FLOOR %u; the capacity rule with %u bad blocks gives %llu and %llu",
               when.c_str(), limit, floor, bad, (unsigned long long)l.limit, (unsigned long long)l.floor));
  // the namespace was sized with room to spare, so neither level is crossed
  require(status == BFT_CAP_VALID, strf("%s: CAP_STATUS reads 0x%x, expected VALID alone", when.c_str(), status));
}

// Program and erase failures on several superblocks, some of them taken by a CHECKPOINT and the
// rest only in the journal, then a power cut. After REPLAY every grown bad block must be bad in the
// table again, the capacity levels must follow the rule, and no PROGRAM or ERASE may reach one of
// them while traffic and GC go on.
void t_badmap_replay(Env& e) {
  const unsigned kFactory = 2, kSnapFails = 4, kJournalFails = 3, kMargin = 1;
  small_pool(e, 4, 0, kFactory + kSnapFails + kJournalFails + kMargin);
  Rng rng(e.opt.seed), frng(e.opt.seed * 13 + 5);

  // Factory bad blocks on two pool superblocks, loaded over APB by the boot
  std::set<Block> factory;
  while (factory.size() < kFactory) {
    Block b = {unsigned(rng.below(e.geom.dies)), unsigned(rng.below(e.geom.planes)),
               1 + unsigned(rng.below(e.geom.blocks - 1))};
    factory.insert(b);
  }
  for (auto& b : factory) e.nand.mark_factory_bad(b[0], b[1], b[2]);
  boot(e);
  e.host.qd = 48;
  uint32_t size = uint32_t(e.ref.ns_size(1));
  fill_range(e, 0, size);

  // Failures, one per superblock, on host data programs and on any erase outside block 0
  std::set<Block> grown;
  std::set<unsigned> failed_sbs;
  bool armed = false, want_erase = false;
  auto pick = [&](const NandOp& op, unsigned& plane) {
    if (!armed || op.pua.block == 0 || failed_sbs.count(op.pua.block)) return false;
    std::vector<unsigned> planes;
    for (unsigned p = 0; p < 4; p++)
      if ((op.pmask >> p) & 1) planes.push_back(p);
    if (planes.empty()) return false;
    plane = planes[frng.below(planes.size())];
    grown.insert({op.die, plane, op.pua.block});
    failed_sbs.insert(op.pua.block);
    armed = false;
    return true;
  };
  e.faults.program_hook = [&](const NandOp& op, unsigned& plane) {
    if (want_erase) return false;
    for (auto& r : op.refs)
      if (r.first || e.ch[0]->is_gc_handle(r.second)) return false;
    if (!pick(op, plane)) return false;
    g_check.note(strf("PROGRAM_FAIL injected at %s plane %u", op.pua.str().c_str(), plane));
    return true;
  };
  e.faults.erase_hook = [&](const NandOp& op, unsigned& plane) {
    if (!want_erase || !pick(op, plane)) return false;
    g_check.note(strf("ERASE_FAIL injected at %s plane %u", op.pua.str().c_str(), plane));
    return true;
  };
  unsigned programs = 0, erases = 0;
  auto inject = [&](unsigned count, const std::string& phase) {
    for (unsigned i = 0; i < count; i++) {
      want_erase = (i % 2) == 1;
      armed = true;
      write_random(e, 12ull * size, rng, [&] { return !armed; });
      require(!armed, strf("%s: no %s took a failure in %llu writes", phase.c_str(),
                           want_erase ? "erase" : "host program", 12ull * size));
      (want_erase ? erases : programs)++;
      uint64_t t0 = e.cycle;
      while (counter(e, BFT_CNT_GROWN_BAD, "GROWN_BAD") < grown.size()) {
        require(e.cycle - t0 < 200000, strf("%s: GROWN_BAD stays below %zu for 200,000 cycles", phase.c_str(),
                                            grown.size()));
        e.run(256);
      }
    }
  };

  // The first failures go into the SBT snapshot of a CHECKPOINT
  inject(kSnapFails, "before the CHECKPOINT");
  e.drain(2000000);
  uint16_t s = e.fw.cfg_send(kCfgCheckpoint);
  uint64_t first = e.fw.cfg_wait(s, false, 1000000);
  uint64_t second = e.fw.cfg_wait(s, true, 3000000);
  require(Firmware::cfgc_status(first) == kCfgsOk && Firmware::cfgc_status(second) == kCfgsOk,
          strf("CHECKPOINT completed with statuses %u and %u", Firmware::cfgc_status(first),
               Firmware::cfgc_status(second)));
  std::set<Block> in_snapshot = grown;

  // The rest stay in the journal alone: no round may start before the cut
  bool err = false;
  e.fw.write(BFT_REG_CKPT_LENGTH, 0, &err);
  require(!err, "APB write of CKPT_LENGTH returns an error");
  uint64_t roots = e.roots_written;
  inject(kJournalFails, "after the CHECKPOINT");
  e.faults.program_hook = nullptr;
  e.faults.erase_hook = nullptr;
  write_random(e, size / 2, rng);
  auto f = e.host.flush();
  e.wait_done(f, 2000000);
  e.drain(2000000);
  require(e.roots_written == roots,
          strf("%llu roots were written after the CHECKPOINT, so the later failures are not in the journal alone",
               (unsigned long long)(e.roots_written - roots)));
  check_table(e, factory, grown, "before the cut");

  // Across a power cycle
  cut_recover(e, "grown bad blocks");
  check_table(e, factory, grown, "after REPLAY");

  // No PROGRAM or ERASE reaches a bad block, while traffic makes GC erase and refill the pool
  std::set<Block> bad = grown;
  bad.insert(factory.begin(), factory.end());
  std::string hit;
  unsigned touched = 0;
  std::set<unsigned> erased_failed;
  e.on_nand_op = [&](const NandOp& op, uint64_t) {
    if (op.kind != kNkProgram && op.kind != kNkErase) return;
    for (unsigned p = 0; p < 4; p++) {
      Block b = {op.die, p, op.pua.block};
      if (((op.pmask >> p) & 1) && bad.count(b) && hit.empty())
        hit = strf("%s to bad block %s at %s after REPLAY", op.kind == kNkErase ? "ERASE" : "PROGRAM",
                   name(b).c_str(), op.pua.str().c_str());
    }
    if (!failed_sbs.count(op.pua.block)) return;
    touched++;
    if (op.kind == kNkErase) erased_failed.insert(op.pua.block);
  };
  for (unsigned round = 0; round < 8 && erased_failed.size() < failed_sbs.size(); round++) write_random(e, size, rng);
  f = e.host.flush();
  e.wait_done(f, 2000000);
  e.drain(2000000);
  e.on_nand_op = nullptr;
  require(hit.empty(), hit);
  require(!erased_failed.empty(), "traffic after REPLAY erased none of the superblocks with grown bad blocks");
  check_table(e, factory, grown, "after traffic");
  printf("MEASURE badmap: %u program and %u erase failures on %zu superblocks, %zu in the CHECKPOINT and %zu in the "
         "journal alone, %zu factory bad blocks; after REPLAY %zu of those superblocks erased again and %u operations "
         "on them, none on a bad block\n",
         programs, erases, failed_sbs.size(), in_snapshot.size(), grown.size() - in_snapshot.size(), factory.size(),
         erased_failed.size(), touched);
  read_all(e);
  e.audit("end");
}

// ---------------------------------------------------------------------------
// Capacity limit lowered by grown bad blocks across a power cycle
// ---------------------------------------------------------------------------

constexpr unsigned kStWriteProtect = 6;

// GC_TUNE of the capacity case. High 7 holds out 18 of the small pool's 19 superblocks, so the
// one data superblock leaves a floor 24 units above the limit and two grown bad blocks of 16
// units cross both.
constexpr unsigned kCapLow = 4, kCapHigh = 7, kCapReserve = 2, kCapFails = 2;

Levels cap_levels(const Env& e, unsigned bad) {
  return levels(e.geom, e.geom.dies, bad, BFT_REG_MJ_RECLAIM_RESET, kCapHigh, kCapReserve);
}

void reg_write(Env& e, uint32_t addr, uint32_t v, const char* name) {
  bool err = false;
  e.fw.write(addr, v, &err);
  require(!err, strf("APB write of %s (0x%03x) returns an error", name, addr));
}

std::string cap_registers(Env& e) {
  return strf("CAP_LIMIT %u CAP_FLOOR %u ACTIVE_UNITS %u CAP_STATUS 0x%x IO_ENABLE 0x%x",
              reg(e, BFT_REG_CAP_LIMIT, "CAP_LIMIT"), reg(e, BFT_REG_CAP_FLOOR, "CAP_FLOOR"),
              reg(e, BFT_REG_ACTIVE_UNITS, "ACTIVE_UNITS"), reg(e, BFT_REG_CAP_STATUS, "CAP_STATUS"),
              reg(e, BFT_REG_IO_ENABLE, "IO_ENABLE"));
}

// The capacity registers, the level interrupts and HOST_ENABLE against the rule for `bad` grown bad
// blocks, after the 512 cycles a pass may take. USER_OVER is what the last USER_CAPACITY write decided.
void check_cap(Env& e, unsigned bad, bool user_over, const std::string& when) {
  const uint32_t level_irqs = BFT_IRQ_CAP_USER | BFT_IRQ_SPARE_LOW | BFT_IRQ_WRITE_PROTECT;
  e.run(1100);
  reg_write(e, BFT_REG_IRQ_STATUS, level_irqs, "IRQ_STATUS");
  e.run(16);
  Levels l = cap_levels(e, bad);
  uint64_t active = e.ref.active_units();
  bool spare_low = active > l.limit, protect = active > l.floor;
  uint32_t want = BFT_CAP_VALID | (user_over ? BFT_CAP_USER_OVER : 0) | (spare_low ? BFT_CAP_SPARE_LOW : 0) |
                  (protect ? BFT_CAP_WRITE_PROTECT : 0);
  uint32_t want_irq = (user_over ? BFT_IRQ_CAP_USER : 0) | (spare_low ? BFT_IRQ_SPARE_LOW : 0) |
                      (protect ? BFT_IRQ_WRITE_PROTECT : 0);
  uint32_t limit = reg(e, BFT_REG_CAP_LIMIT, "CAP_LIMIT"), floor = reg(e, BFT_REG_CAP_FLOOR, "CAP_FLOOR");
  uint32_t units = reg(e, BFT_REG_ACTIVE_UNITS, "ACTIVE_UNITS"), status = reg(e, BFT_REG_CAP_STATUS, "CAP_STATUS");
  uint32_t io = reg(e, BFT_REG_IO_ENABLE, "IO_ENABLE"), irq = reg(e, BFT_REG_IRQ_STATUS, "IRQ_STATUS");
  std::string seen = strf("CAP_LIMIT %u CAP_FLOOR %u ACTIVE_UNITS %u CAP_STATUS 0x%x IO_ENABLE 0x%x", limit, floor,
                          units, status, io);
  g_check.note(strf("%s: %u grown bad blocks, USER_CAPACITY %llu, %s (rule: %llu, %llu, %llu, 0x%x)", when.c_str(),
                    bad, (unsigned long long)e.opt.user_capacity, seen.c_str(), (unsigned long long)l.limit,
                    (unsigned long long)l.floor, (unsigned long long)active, want));
  require(limit == l.limit && floor == l.floor && units == active,
          strf("%s: %s; the capacity rule with %u grown bad blocks gives CAP_LIMIT %llu, CAP_FLOOR %llu and "
               "ACTIVE_UNITS %llu",
               when.c_str(), seen.c_str(), bad, (unsigned long long)l.limit, (unsigned long long)l.floor,
               (unsigned long long)active));
  require(status == want, strf("%s: USER_CAPACITY %llu, %s; expected CAP_STATUS 0x%x", when.c_str(),
                               (unsigned long long)e.opt.user_capacity, seen.c_str(), want));
  require((irq & level_irqs) == want_irq,
          strf("%s: the level interrupts read 0x%x in IRQ_STATUS after a clear, expected 0x%x", when.c_str(),
               irq & level_irqs, want_irq));
  uint32_t want_io = BFT_IO_ENABLE_IO | (user_over ? 0 : BFT_IO_ENABLE_HOST);
  require(io == want_io, strf("%s: %s; expected IO_ENABLE 0x%x", when.c_str(), seen.c_str(), want_io));
  require(want_irq == 0 || e.irq_level,
          strf("%s: irq is low with level sources 0x%x unmasked", when.c_str(), want_irq));
}

// A firmware write of USER_CAPACITY one above the limit of `bad` grown bad blocks holds every host
// command off, and a write of the limit itself lets the held ones in
void cap_write(Env& e, unsigned bad, int write_status, const std::string& when) {
  uint64_t limit = cap_levels(e, bad).limit;
  e.opt.user_capacity = limit + 1;
  reg_write(e, BFT_REG_USER_CAPACITY, uint32_t(limit + 1), "USER_CAPACITY");
  check_cap(e, bad, true, when + ", USER_CAPACITY above the limit");

  Cmd w;
  w.opc = kOpcWrite;
  w.ns = 1;
  w.lba = 8;
  w.count = 4;
  w.force_expect = write_status;
  CmdPtr held_read = e.host.read(1, 0, 8), held_write = e.host.submit(w);
  e.run(4000);
  require(!held_read->accepted && !held_write->accepted,
          strf("%s: USER_CAPACITY %llu above the limit %llu, yet s_cmd accepted a command (%s)", when.c_str(),
               (unsigned long long)e.opt.user_capacity, (unsigned long long)limit, cap_registers(e).c_str()));

  e.opt.user_capacity = limit;
  reg_write(e, BFT_REG_USER_CAPACITY, uint32_t(limit), "USER_CAPACITY");
  e.run_until([&] { return held_read->done && held_write->done; }, 200000,
              when + ": the held READ and WRITE once USER_CAPACITY is back at the limit");
  require(held_write->status == (write_status < 0 ? kStOk : unsigned(write_status)),
          strf("%s: the held WRITE completed with status %u", when.c_str(), held_write->status));
  check_cap(e, bad, false, when + ", USER_CAPACITY back at the limit");
}

// USER_CAPACITY and namespace 1 at the capacity limit, data written and flushed, then a host program
// failure and an erase failure, each a grown bad block that takes the limit and then the floor below
// the namespace, and a power cut. REPLAY restores the bad maps, and the lower limit must give
// spare-low and write-protect only: READs return the flushed data and WRITEs complete
// WRITE_PROTECT, because USER_CAPACITY was not written. A firmware write of USER_CAPACITY above the
// limit, before the failures and after REPLAY, must hold host commands off until a legal value.
void t_dr28_cap_replay(Env& e) {
  e.opt.blocks = kPoolBlocks;
  e.geom.blocks = kPoolBlocks;
  e.geom.pages = 4;
  e.nand.set_geometry(e.geom);
  Levels l0 = cap_levels(e, 0), l1 = cap_levels(e, 1), l2 = cap_levels(e, kCapFails);
  e.opt.user_capacity = e.opt.ns_units = l0.limit;
  e.opt.boot_gc_tune = tune_word(kCapLow, kCapHigh, kCapReserve);
  require(l0.limit > 0 && l1.limit < l0.limit && l1.floor >= l0.limit && l2.floor < l0.limit,
          strf("the case needs a namespace at the limit %llu inside the floor %llu of one grown bad block and "
               "outside the floor %llu of two",
               (unsigned long long)l0.limit, (unsigned long long)l1.floor, (unsigned long long)l2.floor));
  boot(e);
  Rng rng(e.opt.seed), frng(e.opt.seed * 7 + 1);
  uint32_t size = uint32_t(e.ref.ns_size(1));
  check_cap(e, 0, false, "after boot");
  cap_write(e, 0, -1, "at boot");
  fill_range(e, 0, size);

  // The bad maps come back from the journal alone: no round by journal length before the cut
  reg_write(e, BFT_REG_CKPT_LENGTH, 0, "CKPT_LENGTH");

  // A host program failure, then an erase failure, on superblocks of their own
  std::set<unsigned> failed_sbs;
  std::set<Block> grown;
  bool armed = false, want_erase = false;
  uint64_t fired_at = 0;
  auto pick = [&](const NandOp& op, unsigned& plane) {
    if (!armed || op.pua.block == 0 || failed_sbs.count(op.pua.block)) return false;
    std::vector<unsigned> planes;
    for (unsigned p = 0; p < 4; p++)
      if ((op.pmask >> p) & 1) planes.push_back(p);
    if (planes.empty()) return false;
    plane = planes[frng.below(planes.size())];
    grown.insert({op.die, plane, op.pua.block});
    failed_sbs.insert(op.pua.block);
    armed = false;
    fired_at = e.cycle;
    return true;
  };
  e.faults.program_hook = [&](const NandOp& op, unsigned& plane) {
    if (want_erase) return false;
    for (auto& r : op.refs)
      if (r.first || e.ch[0]->is_gc_handle(r.second)) return false;
    if (!pick(op, plane)) return false;
    g_check.note(strf("PROGRAM_FAIL injected at %s plane %u", op.pua.str().c_str(), plane));
    return true;
  };
  e.faults.erase_hook = [&](const NandOp& op, unsigned& plane) {
    if (!want_erase || !pick(op, plane)) return false;
    g_check.note(strf("ERASE_FAIL injected at %s plane %u", op.pua.str().c_str(), plane));
    return true;
  };
  // A WRITE accepted once the floor is crossed may see either answer, one accepted before it only OK
  std::string early;
  auto on_done = [&](Cmd& c) {
    if (c.status == kStWriteProtect && (!fired_at || c.t_accept < fired_at) && early.empty())
      early = strf("WRITE lba 0x%x accepted at cycle %llu completed WRITE_PROTECT before the failure that crosses "
                   "the floor (cycle %llu)",
                   c.lba, (unsigned long long)c.t_accept, (unsigned long long)fired_at);
  };
  for (unsigned i = 1; i <= kCapFails; i++) {
    want_erase = i == 2;
    armed = true;
    fired_at = 0;
    bool last = i == kCapFails;
    summary_lib::write_random(e, 12ull * size, rng, 1, [&] { return !armed; }, last ? int(kStWriteProtect) : -1,
                              on_done);
    require(!armed, strf("no %s took failure %u in %llu writes", want_erase ? "erase" : "host program", i,
                         12ull * size));
    uint64_t t0 = e.cycle;
    while (counter(e, BFT_CNT_GROWN_BAD, "GROWN_BAD") < i) {
      require(e.cycle - t0 < 200000, strf("GROWN_BAD stays below %u for 200,000 cycles", i));
      e.run(256);
    }
    e.drain(1000000);
    check_cap(e, i, false, strf("grown bad block %u", i));
  }
  e.faults.program_hook = nullptr;
  e.faults.erase_hook = nullptr;
  require(early.empty(), early);

  // Write-protected in service
  std::vector<CmdPtr> refused;
  for (unsigned i = 0; i < 4; i++) {
    Cmd c;
    c.opc = i == 3 ? kOpcTrim : kOpcWrite;
    c.ns = 1;
    c.count = 1 + unsigned(rng.below(8));
    c.lba = uint32_t(rng.below(size - c.count + 1));
    c.force_expect = int(kStWriteProtect);
    refused.push_back(e.host.submit(c));
  }
  auto f = e.host.flush();
  e.wait_done(f, 2000000);
  e.drain(1000000);
  require(f->status == kStOk, strf("FLUSH completed with status %u while write-protected", f->status));
  std::map<uint32_t, uint64_t> flushed;
  for (uint32_t lba = 0; lba < size; lba++) flushed[lba] = e.ref.latest(1, lba);
  g_check.note(strf("%llu roots written since the boot", (unsigned long long)e.roots_written));

  // Across a power cycle. If host commands stay held after REPLAY, the recovery probes hang and the
  // registers say why.
  try {
    cut_recover(e, "two grown bad blocks");
  } catch (TestFail& x) {
    std::string regs;
    try {
      regs = cap_registers(e);
    } catch (...) {
      regs = "registers not read";
    }
    throw TestFail(strf("after REPLAY with USER_CAPACITY %llu and %u grown bad blocks (rule: CAP_LIMIT %llu, "
                        "CAP_FLOOR %llu): %s; %s",
                        (unsigned long long)e.opt.user_capacity, kCapFails, (unsigned long long)l2.limit,
                        (unsigned long long)l2.floor, regs.c_str(), x.what()));
  }
  std::map<unsigned, unsigned> want_bad;
  for (auto& b : grown) want_bad[b[2]]++;
  std::string wrong;
  for (unsigned sb = 1; sb < e.geom.blocks; sb++) {
    unsigned bad = e.fw.sb_entry(sb).bad, w = want_bad.count(sb) ? want_bad[sb] : 0;
    if (bad != w) wrong += strf(" superblock %u has %u bad blocks, expected %u;", sb, bad, w);
  }
  require(wrong.empty(), "after REPLAY:" + wrong);
  check_cap(e, kCapFails, false, "after REPLAY");

  // READs return the flushed data, WRITEs and TRIMs complete WRITE_PROTECT
  std::string lost;
  for (uint32_t lba = 0; lba < size && lost.empty(); lba++)
    if (e.ref.latest(1, lba) != flushed[lba]) lost = strf("lba 0x%x no longer holds its flushed token", lba);
  require(lost.empty(), "after REPLAY: " + lost);
  read_all(e);
  refused.clear();
  for (unsigned i = 0; i < 8; i++) {
    Cmd c;
    c.opc = i % 4 == 3 ? kOpcTrim : kOpcWrite;
    c.ns = 1;
    c.count = 1 + unsigned(rng.below(8));
    c.lba = uint32_t(rng.below(size - c.count + 1));
    c.force_expect = int(kStWriteProtect);
    refused.push_back(e.host.submit(c));
  }
  f = e.host.flush();
  e.drain(1000000);
  require(f->status == kStOk, strf("FLUSH after REPLAY completed with status %u", f->status));
  for (auto& c : refused)
    require(c->done && c->status == kStWriteProtect,
            strf("after REPLAY: %s lba 0x%x completed with status %u, expected WRITE_PROTECT",
                 c->opc == kOpcWrite ? "WRITE" : "TRIM", c->lba, c->status));
  check_cap(e, kCapFails, false, "after the refused commands");

  // Only a firmware write above the lower limit holds the host off
  cap_write(e, kCapFails, int(kStWriteProtect), "after REPLAY");
  read_all(e);
  printf("MEASURE dr28: namespace and USER_CAPACITY %u units, CAP_LIMIT %llu to %llu and CAP_FLOOR %llu to %llu over "
         "%u grown bad blocks, REPLAY in %llu cycles\n",
         size, (unsigned long long)l0.limit, (unsigned long long)l2.limit, (unsigned long long)l0.floor,
         (unsigned long long)l2.floor, kCapFails, (unsigned long long)e.replay_cycles_last);
  e.audit("end");
}

}  // namespace

const std::vector<TestDef>& badmap_tests() {
  static const std::vector<TestDef> tests = {
      {"badmap_replay",
       "program and erase failures, some checkpointed and some only journalled, across a power cycle: every grown "
       "bad block stays bad",
       t_badmap_replay},
      {"dr28_cap_replay",
       "capacity at the limit, two grown bad blocks, power cycle: READs served, WRITEs write-protected, and only a "
       "USER_CAPACITY write above the limit holds the host off",
       t_dr28_cap_replay},
  };
  return tests;
}

}  // namespace bft
