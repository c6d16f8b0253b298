// Top-level tests of summary addresses, spare-low and write-protect
#include <algorithm>
#include <map>
#include <memory>
#include <set>

#include "bft_regs.h"
#include "p2l_check.h"
#include "testlib.h"
#include "workload.h"

namespace bft {

namespace {

using namespace summary_lib;

constexpr unsigned kStWriteProtect = 6;

void reg_write(Env& e, uint32_t addr, uint32_t v, const char* name) {
  bool err = false;
  e.fw.write(addr, v, &err);
  require(!err, strf("APB write of %s (0x%03x) returns an error", name, addr));
}

Levels levels(const Geometry& g, unsigned dies, unsigned bad, unsigned mj_reclaim, unsigned high, unsigned reserve) {
  return capacity_levels(g, dies, bad, mj_reclaim, high, reserve);
}

// ---------------------------------------------------------------------------
// Summary addresses
// ---------------------------------------------------------------------------

// A power cut while a host and a GC superblock hold data and have no summary, and the REPLAY after
// it. The P2L area that REPLAY rebuilt for each of them is checked against the models. Returns the
// data superblocks open at the cut.
std::set<unsigned> open_cut_replay(Env& e, std::unique_ptr<Watch>& watch, Rng& rng) {
  small_pool(e);
  boot(e);
  for (unsigned s = 0; s < 2; s++) e.fw.cfg(kCfgStreamMap, 0, s, s);
  watch = std::make_unique<Watch>(e);
  Watch& w = *watch;
  auto areas = p2l_capture(e);
  e.host.qd = 64;
  write_until_gc(e, rng, 2);

  // Writes until a host and a GC superblock hold data and have no summary yet
  auto kinds = [&](const std::set<unsigned>& open, bool gc) {
    for (unsigned b : open)
      if (w.sb[b].gc == gc) return true;
    return false;
  };
  for (unsigned n = 0;; n++) {
    std::set<unsigned> open = w.open_with_data();
    if (kinds(open, true) && kinds(open, false)) break;
    require(n < 64, strf("no moment with both a host and a GC superblock open (open now: %s)", list(open).c_str()));
    write_random(e, 64, rng, 2);
  }
  auto f = e.host.flush();
  e.wait_done(f, 2000000);

  // The CHECKPOINT commit makes every record appended before it durable, the open records of these
  // superblocks included
  std::set<unsigned> before = w.open_with_data();
  uint16_t s = e.fw.cfg_send(kCfgCheckpoint);
  e.fw.cfg_wait(s, false, 1000000);
  std::set<unsigned> open;
  for (unsigned b : w.open_with_data())
    if (before.count(b)) open.insert(b);
  e.power_cut();
  std::set<unsigned> at_cut;
  for (unsigned b : w.open_with_data())
    if (open.count(b)) at_cut.insert(b);
  std::set<unsigned> gc_open;
  for (unsigned b : at_cut)
    if (w.sb[b].gc) gc_open.insert(b);
  g_check.note(strf("power cut with data superblocks %s open (GC: %s)", list(at_cut).c_str(), list(gc_open).c_str()));
  require(!gc_open.empty() && gc_open.size() < at_cut.size(),
          strf("the cut left open data superblocks %s, GC ones %s: the case needs both kinds", list(at_cut).c_str(),
               list(gc_open).c_str()));
  for (;;) {
    try {
      e.recover("open superblocks", false);
      break;
    } catch (PowerCutNow&) {
      e.power_cut();
    }
  }
  for (auto& m : p2l_check(e, *areas, at_cut)) expect(false, m);
  return at_cut;
}

// Host and GC superblocks open at a power cut. REPLAY must write the rebuilt P2L of each as its
// summary, so that GC then collects every data superblock from summaries alone (DR-25).
void t_dr25_open_cut_summary(Env& e) {
  std::unique_ptr<Watch> watch;
  Rng rng(e.opt.seed);
  std::set<unsigned> at_cut = open_cut_replay(e, watch, rng);
  Watch& w = *watch;
  expect(summary_scans(e) == 0, "SUMMARY_SCANS is not 0 after REPLAY");

  // GC over every data superblock
  std::set<unsigned> data = w.live_blocks(), counted_at_cut;
  for (unsigned b : at_cut)
    if (data.count(b)) counted_at_cut.insert(b);
  g_check.note(strf("after REPLAY superblocks %s hold counted data, %s of them open at the cut", list(data).c_str(),
                    list(counted_at_cut).c_str()));
  w.erased.clear();
  collect(e, w, data, rng, 12, "after REPLAY");
  e.drain(2000000);
  uint64_t scans = summary_scans(e), writes = summary_writes(e);
  printf("MEASURE dr25: %zu data superblocks open at the cut, %zu collected after REPLAY, SUMMARY_WRITES %llu, "
         "SUMMARY_SCANS %llu\n",
         at_cut.size(), data.size(), (unsigned long long)writes, (unsigned long long)scans);
  expect(scans == 0, strf("SUMMARY_SCANS is %llu after GC of every superblock; REPLAY gave the superblocks open at "
                           "the cut (%s) no summary",
                           (unsigned long long)scans, list(at_cut).c_str()));
  expect(writes >= counted_at_cut.size(),
         strf("SUMMARY_WRITES is %llu with %zu data superblocks open at the cut (%s) holding counted data",
              (unsigned long long)writes, counted_at_cut.size(), list(counted_at_cut).c_str()));
  read_all(e);
  e.audit("end");
  end_deferred();
}

// The same cut, for the P2L areas that REPLAY rebuilds for its open superblocks
void t_p2l_open_cut(Env& e) {
  std::unique_ptr<Watch> watch;
  Rng rng(e.opt.seed);
  open_cut_replay(e, watch, rng);
  read_all(e);
  e.audit("end");
  end_deferred();
}

// The program of one data superblock's summary fails. Its summary must be written again on the
// map/journal stream, and GC of that superblock must read it rather than scan the map (DR-24).
void t_dr24_summary_fail(Env& e) {
  small_pool(e, 4, 0, 1);
  boot(e);
  Watch w(e);
  Rng rng(e.opt.seed);
  e.host.qd = 64;
  int failed = -1;
  e.faults.program_hook = [&](const NandOp& op, unsigned& plane) {
    if (failed >= 0 || op.pua.block == 0 || !w.sb[op.pua.block].data) return false;
    for (size_t i = 0; i < op.refs.size(); i++)
      if (w.summary_ref(op.refs[i])) {
        plane = Watch::plane_of_beat(op.pmask, i);
        failed = int(op.pua.block);
        w.erased.erase(op.pua.block);
        g_check.note(strf("PROGRAM_FAIL injected on the summary of superblock %d at %s plane %u", failed,
                          op.pua.str().c_str(), plane));
        return true;
      }
    return false;
  };
  fill_range(e, 0, uint32_t(e.ref.ns_size(1)));
  for (uint64_t n = 0; failed < 0; n += 128) {
    require(n < 4 * e.ref.ns_size(1), "no summary program of a data superblock was seen");
    write_random(e, 128, rng);
  }
  e.faults.program_hook = nullptr;
  collect(e, w, {unsigned(failed)}, rng, 8, "after the summary failure");
  e.drain(2000000);
  uint64_t scans = summary_scans(e), writes = summary_writes(e);
  uint64_t fails = counter(e, BFT_CNT_PROGRAM_FAILS, "PROGRAM_FAILS");
  uint64_t grown = counter(e, BFT_CNT_GROWN_BAD, "GROWN_BAD");
  printf("MEASURE dr24 summary failure: superblock %d, SUMMARY_WRITES %llu, SUMMARY_SCANS %llu, PROGRAM_FAILS %llu, "
         "GROWN_BAD %llu\n",
         failed, (unsigned long long)writes, (unsigned long long)scans, (unsigned long long)fails,
         (unsigned long long)grown);
  require(fails == 1 && grown == 1,
          strf("PROGRAM_FAILS %llu and GROWN_BAD %llu after one failed summary program", (unsigned long long)fails,
               (unsigned long long)grown));
  expect(writes >= 1, "SUMMARY_WRITES is 0 after a summary program failed");
  expect(scans == 0, strf("SUMMARY_SCANS is %llu: GC scanned the map for superblock %d instead of reading its "
                           "summary written again",
                           (unsigned long long)scans, failed));
  read_all(e);
  e.audit("end");
  end_deferred();
}

// Mixed traffic on namespace 1 until pred holds, with config completions polled and a stall watchdog
void traffic_until(Env& e, Rng& rng, const std::function<bool()>& pred, uint64_t limit, const std::string& what) {
  uint64_t t0 = e.cycle, last = e.host.stats.units_written + e.host.stats.units_read, last_move = e.cycle;
  uint32_t size = uint32_t(e.ref.ns_size(1));
  while (!pred()) {
    if (!e.host.pending() && e.host.in_flight() < e.host.qd) {
      uint32_t n = 1 + uint32_t(rng.below(8));
      uint32_t l = uint32_t(rng.below(size - n + 1));
      unsigned pick = unsigned(rng.below(100));
      if (pick < 3)
        e.host.flush();
      else if (pick < 55)
        e.host.write(1, l, n, unsigned(rng.below(2)));
      else
        e.host.read(1, l, n);
    }
    e.tick();
    if ((e.cycle & 63) == 0) e.fw.poll_completions();
    uint64_t u = e.host.stats.units_written + e.host.stats.units_read;
    if (u != last) {
      last = u;
      last_move = e.cycle;
    }
    if (e.cycle - last_move > 300000)
      throw TestFail(strf("host traffic stalled for 300,000 cycles while waiting for %s (FREE_SBS %u)\n", what.c_str(),
                          e.fw.read(BFT_REG_FREE_SBS)) +
                     e.hang_report() + sbt_dump(e));
    if (e.cycle - t0 > limit)
      throw TestFail(strf("%s did not happen within %llu cycles of traffic", what.c_str(), (unsigned long long)limit));
  }
}

// Closed data superblocks keep their summaries on one die, which is then retired and made
// unreadable. The summaries written again on the map/journal stream must carry GC over every
// superblock after a power cycle, with no map scan and no lost write (DR-24).
void t_dr24_retire_summaries(Env& e) {
  small_pool(e, 4, 1);
  boot(e);
  Watch w(e);
  Rng rng(e.opt.seed);
  e.host.qd = 48;
  fill_range(e, 0, uint32_t(e.ref.ns_size(1)));
  for (uint64_t n = 0; w.closed_with_data().size() < 3; n += 128) {
    require(n < 4 * e.ref.ns_size(1), "fewer than three closed data superblocks with a summary");
    write_random(e, 128, rng);
  }
  auto f = e.host.flush();
  e.wait_done(f, 2000000);
  e.drain(2000000);

  // The die that holds the most summaries of closed superblocks
  std::map<unsigned, std::set<unsigned>> by_die;
  for (unsigned b : w.closed_with_data())
    for (auto& kv : w.sb[b].summary_units) by_die[Pua::decode(kv.second).die].insert(b);
  unsigned die = 0;
  size_t most = 0;
  for (auto& kv : by_die)
    if (kv.second.size() > most) {
      most = kv.second.size();
      die = kv.first;
    }
  std::set<unsigned> on_die = by_die[die];
  g_check.note(strf("summaries of closed superblocks %s lie on die %u", list(on_die).c_str(), die));

  // Nothing may program, erase or host-read the die once its drain is done
  uint64_t watch_mask = 0;
  std::string first_bad;
  w.extra = [&](const NandOp& op, uint64_t now) {
    if (!((watch_mask >> op.die) & 1) || !first_bad.empty()) return;
    bool host_read = op.kind == kNkRead && !op.refs.empty() && !op.refs[0].first &&
                     !e.ch[0]->is_gc_handle(op.refs[0].second);
    if (op.kind == kNkProgram || op.kind == kNkErase || host_read)
      first_bad = strf("%s at %s, cycle %llu", op.kind == kNkProgram ? "PROGRAM" : op.kind == kNkErase ? "ERASE" : "host READ",
                       op.pua.str().c_str(), (unsigned long long)now);
  };

  w.erased.clear();
  CfgPtr c = e.fw.cfg_post(kCfgDieRetire, 0, die, 0, 0, true);
  c->expect = kCfgsOk;
  traffic_until(e, rng, [&] { return c->done; }, 6000000, "the DIE_RETIRE completion");
  require(c->status() == kCfgsOk, strf("DIE_RETIRE of die %u completed with status %u", die, c->status()));
  e.fw.dies_retired++;
  e.retired_dies |= 1ull << die;
  watch_mask = 1ull << die;
  std::set<unsigned> kept;
  for (unsigned b : on_die)
    if (!w.erased.count(b)) kept.insert(b);
  uint64_t writes = summary_writes(e);
  g_check.note(strf("DIE_RETIRE of die %u done; superblocks %s kept their summaries there through the drain, "
                    "SUMMARY_WRITES %llu",
                    die, list(kept).c_str(), (unsigned long long)writes));
  expect(writes >= kept.size(), strf("SUMMARY_WRITES is %llu after the drain of die %u, which held the summaries of "
                                      "superblocks %s",
                                      (unsigned long long)writes, die, list(kept).c_str()));

  // The die unreadable across a power cycle
  f = e.host.flush();
  e.wait_done(f, 2000000);
  e.drain(2000000);
  e.faults.unreadable_dies |= 1ull << die;
  uint64_t media0 = e.host.stats.outcome[kRuMedia], faults0 = g_check.count();
  cut_recover(e, "retired die unreadable");
  require(g_check.count() == faults0, "recovery check failed with the retired die unreadable");

  std::set<unsigned> data = w.live_blocks();
  w.erased.clear();
  collect(e, w, data, rng, 12, "after REPLAY");
  e.drain(2000000);
  uint64_t scans = summary_scans(e);
  printf("MEASURE dr24 retire: die %u, %zu summaries on it kept through the drain, SUMMARY_WRITES %llu at the drain "
         "end, %zu superblocks collected after REPLAY, SUMMARY_SCANS %llu\n",
         die, kept.size(), (unsigned long long)writes, data.size(), (unsigned long long)scans);
  expect(scans == 0, strf("SUMMARY_SCANS is %llu after GC of every superblock with die %u unreadable",
                           (unsigned long long)scans, die));
  read_all(e);
  require(e.host.stats.outcome[kRuMedia] == media0,
          strf("%llu READ units returned MEDIA with retired die %u unreadable",
               (unsigned long long)(e.host.stats.outcome[kRuMedia] - media0), die));
  e.audit("end");
  expect(first_bad.empty(), strf("a retired die was used after its drain: %s", first_bad.c_str()));
  end_deferred();
}

// A summary unit of one closed superblock reads UNCORRECTABLE. GC must then find the victim's valid
// units by a scan of the map, count it in SUMMARY_SCANS and lose nothing.
void t_summary_uncorrectable(Env& e) {
  small_pool(e);
  boot(e);
  Watch w(e);
  Rng rng(e.opt.seed);
  e.host.qd = 64;
  // Summary unit 1 (unit 0 with one page) of every closed data superblock is made unreadable until a
  // GC read meets one. The marks of the other superblocks are then dropped, so one victim alone
  // scans
  unsigned k = e.geom.pages > 1 ? 1 : 0;
  std::map<unsigned, uint32_t> marks;  // superblock, PUA
  int victim = -1;
  unsigned hits = 0;
  w.extra = [&](const NandOp& op, uint64_t) {
    if (op.kind == kNkErase) {
      auto it = marks.find(op.pua.block);
      if (it != marks.end()) {
        e.faults.uncorrectable_at.erase(it->second);
        marks.erase(it);
      }
      return;
    }
    if (op.kind == kNkProgram && victim < 0 && w.sb[op.pua.block].data && !marks.count(op.pua.block)) {
      auto it = w.sb[op.pua.block].summary_units.find(k);
      if (it != w.sb[op.pua.block].summary_units.end()) {
        marks[op.pua.block] = it->second;
        e.faults.uncorrectable_at.insert(it->second);
      }
      return;
    }
    if (op.kind != kNkRead || !e.faults.uncorrectable_at.count(op.pua.encode())) return;
    hits++;
    if (victim >= 0) return;
    victim = int(op.pua.block);
    w.erased.erase(op.pua.block);
    for (auto it = marks.begin(); it != marks.end();) {
      if (it->first == op.pua.block) {
        ++it;
        continue;
      }
      e.faults.uncorrectable_at.erase(it->second);
      it = marks.erase(it);
    }
    g_check.note(strf("summary unit %u of superblock %d at %s read UNCORRECTABLE", k, victim, op.pua.str().c_str()));
  };
  write_until_gc(e, rng);
  for (uint64_t n = 0; victim < 0; n += 128) {
    require(n < 6 * e.ref.ns_size(1), "GC read no marked summary unit");
    write_random(e, 128, rng);
  }
  collect(e, w, {unsigned(victim)}, rng, 8, "after the uncorrectable summary");
  e.drain(2000000);
  uint64_t scans = summary_scans(e), lost = counter(e, BFT_CNT_GC_LOST, "GC_LOST");
  printf("MEASURE summary uncorrectable: superblock %d, %u reads of the marked unit, SUMMARY_SCANS %llu, GC_LOST %llu\n",
         victim, hits, (unsigned long long)scans, (unsigned long long)lost);
  require(scans == 1, strf("SUMMARY_SCANS is %llu after one victim whose summary read UNCORRECTABLE",
                           (unsigned long long)scans));
  require(lost == 0, strf("GC_LOST is %llu; only a summary unit was unreadable", (unsigned long long)lost));
  for (auto& kv : marks) e.faults.uncorrectable_at.erase(kv.second);
  marks.clear();
  read_all(e);
  e.audit("end");
}

// ---------------------------------------------------------------------------
// Spare-low and write-protect
// ---------------------------------------------------------------------------

struct CapView {
  uint32_t status, limit, floor, active, io, irq;
};

CapView cap_view(Env& e) {
  return {reg(e, BFT_REG_CAP_STATUS, "CAP_STATUS"), reg(e, BFT_REG_CAP_LIMIT, "CAP_LIMIT"),
          reg(e, BFT_REG_CAP_FLOOR, "CAP_FLOOR"),   reg(e, BFT_REG_ACTIVE_UNITS, "ACTIVE_UNITS"),
          reg(e, BFT_REG_IO_ENABLE, "IO_ENABLE"),   reg(e, BFT_REG_IRQ_STATUS, "IRQ_STATUS")};
}

// USER_OVER is decided against the limit of the moment when USER_CAPACITY changes, and kept while
// grown bad blocks lower the limit
struct UserOver {
  uint64_t capacity = ~0ull;
  bool over = false;
  bool at(uint64_t user_capacity, uint64_t limit) {
    if (user_capacity != capacity) {
      capacity = user_capacity;
      over = user_capacity > limit;
    }
    return over;
  }
};

// The capacity registers, the level interrupts and HOST_ENABLE against the rule for `bad` grown bad
// blocks, after the 512 cycles a pass may take
void check_levels(Env& e, UserOver& rule, unsigned bad, const std::string& when) {
  const uint32_t level_irqs = BFT_IRQ_CAP_USER | BFT_IRQ_SPARE_LOW | BFT_IRQ_WRITE_PROTECT;
  e.run(1100);
  reg_write(e, BFT_REG_IRQ_STATUS, level_irqs, "IRQ_STATUS");
  e.run(16);
  Levels l = levels(e.geom, e.geom.dies, bad, BFT_REG_MJ_RECLAIM_RESET, kTightHigh, kTightReserve);
  uint64_t active = e.ref.active_units();
  bool user_over = rule.at(e.opt.user_capacity, l.limit), spare_low = active > l.limit, protect = active > l.floor;
  uint32_t want = BFT_CAP_VALID | (user_over ? BFT_CAP_USER_OVER : 0) | (spare_low ? BFT_CAP_SPARE_LOW : 0) |
                  (protect ? BFT_CAP_WRITE_PROTECT : 0);
  uint32_t want_irq = (user_over ? BFT_IRQ_CAP_USER : 0) | (spare_low ? BFT_IRQ_SPARE_LOW : 0) |
                      (protect ? BFT_IRQ_WRITE_PROTECT : 0);
  CapView v = cap_view(e);
  g_check.note(strf("%s: %u grown bad blocks, CAP_LIMIT %u CAP_FLOOR %u ACTIVE_UNITS %u CAP_STATUS 0x%x (rule: %llu, "
                    "%llu, %llu, 0x%x)",
                    when.c_str(), bad, v.limit, v.floor, v.active, v.status, (unsigned long long)l.limit,
                    (unsigned long long)l.floor, (unsigned long long)active, want));
  if (v.limit != l.limit || v.floor != l.floor || v.active != active) {
    unsigned table_bad = 0;
    for (unsigned b = 1; b < e.geom.blocks; b++) table_bad += e.fw.sb_entry(b).bad;
    throw TestFail(strf("%s: CAP_LIMIT %u, CAP_FLOOR %u and ACTIVE_UNITS %u; the capacity rule with %u grown bad "
                        "blocks gives %llu, %llu and %llu (the superblock table shows %u bad blocks)",
                        when.c_str(), v.limit, v.floor, v.active, bad, (unsigned long long)l.limit,
                        (unsigned long long)l.floor, (unsigned long long)active, table_bad));
  }
  require(v.status == want, strf("%s: CAP_STATUS reads 0x%x, expected 0x%x", when.c_str(), v.status, want));
  require((v.irq & level_irqs) == want_irq,
          strf("%s: the level interrupts read 0x%x in IRQ_STATUS after a clear, expected 0x%x", when.c_str(),
               v.irq & level_irqs, want_irq));
  require(bool(v.io & BFT_IO_ENABLE_HOST) == !user_over,
          strf("%s: IO_ENABLE reads 0x%x with USER_CAPACITY %llu and CAP_LIMIT %llu", when.c_str(), v.io,
               (unsigned long long)e.opt.user_capacity, (unsigned long long)l.limit));
  require(want_irq == 0 || e.irq_level, strf("%s: irq is low with level sources 0x%x unmasked", when.c_str(), want_irq));
}

// Commands that must be refused with WRITE_PROTECT, and READs, FLUSH and CHECKPOINT that must work
void check_protected(Env& e, Rng& rng, const std::string& when) {
  uint32_t size = uint32_t(e.ref.ns_size(1));
  std::vector<CmdPtr> refused;
  for (unsigned i = 0; i < 24; i++) {
    Cmd c;
    c.opc = i % 4 == 3 ? kOpcTrim : kOpcWrite;
    c.ns = 1;
    c.count = 1 + unsigned(rng.below(8));
    c.lba = uint32_t(rng.below(size - c.count + 1));
    c.force_expect = int(kStWriteProtect);
    refused.push_back(e.host.submit(c));
  }
  // Write-protect is checked ahead of the range and namespace checks
  Cmd past;
  past.opc = kOpcWrite;
  past.ns = 1;
  past.lba = size;
  past.force_expect = int(kStWriteProtect);
  refused.push_back(e.host.submit(past));
  Cmd inactive;
  inactive.opc = kOpcTrim;
  inactive.ns = 3;
  inactive.count = 8;
  inactive.force_expect = int(kStWriteProtect);
  refused.push_back(e.host.submit(inactive));
  auto f = e.host.flush();
  e.drain(1000000);
  require(f->status == kStOk, strf("%s: FLUSH completed with status %u while write-protected", when.c_str(), f->status));
  for (auto& c : refused)
    require(c->done && c->status == kStWriteProtect,
            strf("%s: %s ns %u lba 0x%x completed with status %u, expected WRITE_PROTECT", when.c_str(),
                 c->opc == kOpcWrite ? "WRITE" : "TRIM", c->ns, c->lba, c->status));
  read_all(e);
  uint16_t s = e.fw.cfg_send(kCfgCheckpoint);
  uint64_t first = e.fw.cfg_wait(s, false, 1000000);
  uint64_t second = e.fw.cfg_wait(s, true, 3000000);
  require(Firmware::cfgc_status(first) == kCfgsOk && Firmware::cfgc_status(second) == kCfgsOk,
          strf("%s: CHECKPOINT completed with statuses %u and %u while write-protected", when.c_str(),
               Firmware::cfgc_status(first), Firmware::cfgc_status(second)));
}

// Grown bad blocks, alternately from program and erase failures, on a drive whose USER_CAPACITY and
// namespace sit at the capacity limit. The first takes the limit below both: SPARE_LOW rises and host
// commands go on, since USER_OVER is only decided when USER_CAPACITY changes. The fifth takes
// CAP_FLOOR below the namespace, and WRITEs and TRIMs are then refused while everything else goes on,
// across a power cycle, until a shrink brings the namespace back inside the rule.
void t_spare_write_protect(Env& e) {
  const unsigned kFails = 5;
  small_pool(e);
  boot(e);
  Rng rng(e.opt.seed), frng(e.opt.seed * 5 + 3);
  e.host.qd = 48;
  Levels l0 = levels(e.geom, e.geom.dies, 0, BFT_REG_MJ_RECLAIM_RESET, kTightHigh, kTightReserve);
  Levels l4 = levels(e.geom, e.geom.dies, kFails - 1, BFT_REG_MJ_RECLAIM_RESET, kTightHigh, kTightReserve);
  Levels l5 = levels(e.geom, e.geom.dies, kFails, BFT_REG_MJ_RECLAIM_RESET, kTightHigh, kTightReserve);
  uint64_t size = e.ref.ns_size(1);
  require(size == l0.limit && l4.floor >= size && l5.floor < size,
          strf("namespace of %llu units: the case needs it at the limit %llu, inside the floor %llu with %u grown bad "
               "blocks and outside %llu with %u",
               (unsigned long long)size, (unsigned long long)l0.limit, (unsigned long long)l4.floor, kFails - 1,
               (unsigned long long)l5.floor, kFails));
  UserOver over;
  check_levels(e, over, 0, "after boot");
  fill_range(e, 0, uint32_t(e.ref.ns_size(1)));

  std::set<unsigned> failed_sbs;
  bool want_erase = false, armed = false;
  unsigned injected = 0, last_sb = 0;
  uint64_t fired_at = 0;
  auto pick = [&](const NandOp& op, unsigned& plane) {
    if (!armed || op.pua.block == 0 || failed_sbs.count(op.pua.block)) return false;
    std::vector<unsigned> planes;
    for (unsigned p = 0; p < 4; p++)
      if ((op.pmask >> p) & 1) planes.push_back(p);
    if (planes.empty()) return false;
    plane = planes[frng.below(planes.size())];
    failed_sbs.insert(op.pua.block);
    last_sb = op.pua.block;
    armed = false;
    injected++;
    fired_at = e.cycle;
    return true;
  };
  e.faults.program_hook = [&](const NandOp& op, unsigned& plane) {
    if (want_erase) return false;
    // Host data only: no summary, map/journal or GC units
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

  // WRITEs accepted once the floor is crossed may see either answer within the pass time, never before
  std::string early;
  auto on_done = [&](Cmd& c) {
    if (c.status == kStWriteProtect && (!fired_at || c.t_accept < fired_at) && early.empty())
      early = strf("WRITE ns %u lba 0x%x accepted at cycle %llu completed WRITE_PROTECT before the failure that "
                   "crosses the floor (cycle %llu)",
                   c.ns, c.lba, (unsigned long long)c.t_accept, (unsigned long long)fired_at);
  };
  for (unsigned i = 1; i <= kFails; i++) {
    want_erase = (i % 2) == 0;
    armed = true;
    fired_at = 0;
    bool last = i == kFails;
    write_random(e, 12 * size, rng, 1, [&] { return !armed; }, last ? int(kStWriteProtect) : -1, on_done);
    require(!armed, strf("no %s took failure %u in %llu writes", want_erase ? "erase" : "host program", i,
                         (unsigned long long)(12 * size)));
    uint64_t t1 = e.cycle;
    while (counter(e, BFT_CNT_GROWN_BAD, "GROWN_BAD") < i) {
      if (e.cycle - t1 > 200000) {
        Firmware::SbEntry x = e.fw.sb_entry(last_sb);
        throw TestFail(strf("GROWN_BAD stays at %llu for 200,000 cycles after failure %u (%s on superblock %u): "
                            "PROGRAM_FAILS %llu and ERASE_FAILS %llu against %llu and %llu returned by the NAND "
                            "model, superblock %u in state %u with %u bad blocks",
                            (unsigned long long)counter(e, BFT_CNT_GROWN_BAD, "GROWN_BAD"), i,
                            want_erase ? "ERASE_FAIL" : "PROGRAM_FAIL", last_sb,
                            (unsigned long long)counter(e, BFT_CNT_PROGRAM_FAILS, "PROGRAM_FAILS"),
                            (unsigned long long)counter(e, BFT_CNT_ERASE_FAILS, "ERASE_FAILS"),
                            (unsigned long long)e.nand.stats.program_fails,
                            (unsigned long long)e.nand.stats.erase_fails, last_sb, x.state, x.bad) +
                       "\n" + e.hang_report() + sbt_dump(e));
      }
      e.run(256);
    }
    check_levels(e, over, i, strf("grown bad block %u", i));
    e.drain(2000000);
  }
  e.faults.program_hook = nullptr;
  e.faults.erase_hook = nullptr;
  require(injected == kFails, strf("%u failures injected, expected %u", injected, kFails));
  require(early.empty(), early);

  check_protected(e, rng, "write-protected");
  check_levels(e, over, kFails, "after the refused commands");

  // Across a power cycle
  cut_recover(e, "write-protected");
  check_levels(e, over, kFails, "after REPLAY");
  check_protected(e, rng, "write-protected after REPLAY");

  // A shrink back inside the rule ends both conditions
  uint64_t c = e.fw.cfg(kCfgNsResize, 1, uint32_t(l5.limit));
  require(Firmware::cfgc_status(c) == kCfgsOk,
          strf("NS_RESIZE of namespace 1 to %llu units while write-protected completed with status %u",
               (unsigned long long)l5.limit, Firmware::cfgc_status(c)));
  check_levels(e, over, kFails, "after the shrink");
  write_random(e, 2 * l5.limit, rng);
  auto f = e.host.flush();
  e.wait_done(f, 2000000);
  e.drain(2000000);
  printf("MEASURE spare: namespace %llu units, CAP_LIMIT %llu to %llu and CAP_FLOOR %llu to %llu over %u grown bad "
         "blocks, write-protect from the %u-th\n",
         (unsigned long long)size, (unsigned long long)l0.limit, (unsigned long long)l5.limit,
         (unsigned long long)l0.floor, (unsigned long long)l5.floor, kFails, kFails);
  read_all(e);
  e.audit("end");
}

}  // namespace

const std::vector<TestDef>& summary_tests() {
  static const std::vector<TestDef> tests = {
      {"dr25_open_cut_summary", "host and GC superblocks open at a cut: REPLAY writes their summaries, GC scans none",
       t_dr25_open_cut_summary},
      {"p2l_open_cut", "host and GC superblocks open at a cut: each rebuilt P2L area against the models",
       t_p2l_open_cut},
      {"dr24_summary_fail", "a summary program fails: written again, GC of its superblock scans nothing",
       t_dr24_summary_fail},
      {"dr24_retire_summaries", "DIE_RETIRE of the die that holds summaries, then the die unreadable across a cut",
       t_dr24_retire_summaries},
      {"summary_uncorrectable", "a summary unit reads UNCORRECTABLE: the victim is found by a map scan, data intact",
       t_summary_uncorrectable},
      {"spare_write_protect", "grown bad blocks at the capacity limit: spare-low, then write-protect and its end",
       t_spare_write_protect},
  };
  return tests;
}

}  // namespace bft
