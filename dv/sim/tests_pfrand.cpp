// Random top-level stress of program failures under mixed host traffic
#include <algorithm>
#include <array>
#include <map>
#include <set>

#include "bft_regs.h"
#include "jformat.h"
#include "testlib.h"
#include "workload.h"

namespace bft {

namespace {

using Block = std::array<unsigned, 3>;  // die, plane, block

std::string name(const Block& b) { return strf("d%u/p%u/b%u", b[0], b[1], b[2]); }

constexpr unsigned kStWriteProtect = 6;

// What a PROGRAM carries, from the references of its data beats
enum : unsigned { kHost = 1, kGc = 2, kMapJournal = 4, kSummary = 8, kAnyKind = 15 };

std::string kind_name(unsigned k) {
  std::string s;
  if (k & kHost) s += "+host";
  if (k & kGc) s += "+GC";
  if (k & kMapJournal) s += "+map/journal";
  if (k & kSummary) s += "+summary";
  return s.empty() ? std::string("pad") : s.substr(1);
}

// Where a failure goes relative to the one before it
enum Relation : unsigned { kFree, kSameDie, kSameSuperblock, kAtOnce };
const char* relation_name(unsigned r) {
  static const char* names[] = {"anywhere", "on the same die", "in the same superblock", "on another die at once"};
  return names[r];
}

struct Event {
  unsigned kind;
  Relation relation;
};

struct Setup {
  unsigned low, high, reserve, policy;
};

// Injects the failures of a plan and watches the NAND ports for what the specification forbids
// around them. A failed block keeps failing, as worn NAND does, so a PROGRAM that still reaches it
// gets a second PROGRAM_FAIL.
struct Stress {
  Env& e;
  Setup setup;
  Rng rng;
  uint32_t p2l_base = 0;

  // Plan
  std::vector<Event> plan;
  size_t next = 0;
  bool armed = false;
  uint64_t armed_at = 0, arm_after = ~uint64_t(0);
  bool relaxed_kind = false, relaxed_relation = false;
  Block previous = {0, 0, 0};
  uint64_t previous_at = 0;
  uint64_t at_once_window = 0;

  // Failed blocks: every one that failed, and those not erased since, with the failing serial
  std::set<Block> failed_ever;
  std::map<Block, uint64_t> failed;
  std::set<Block> counted;  // distinct failures since the counters were last reset
  unsigned repeats = 0;
  std::map<unsigned, unsigned> fired_kinds;
  std::map<unsigned, unsigned> fired_relations;
  std::map<unsigned, unsigned> programs_in_flight;  // per die

  // Port observations
  std::vector<std::string> late;
  unsigned late_count = 0, late_total = 0;
  unsigned empty_masks = 0, empty_total = 0;
  std::string first_empty;
  std::vector<std::string> bad_erases;
  std::map<Block, unsigned> records;  // BAD_BLOCK records per block
  std::map<Block, unsigned> reported_records;
  std::set<uint32_t> journal_seqs;
  std::set<unsigned> restored;  // retired superblocks that REPLAY restored

  std::vector<std::string> faults;
  uint64_t program_fails_base = 0;

  Stress(Env& env, const Setup& s, uint64_t seed) : e(env), setup(s), rng(seed) {
    p2l_base = reg(e, BFT_REG_P2L_BASE, "P2L_BASE") & 0x0FFFFFFFu;
    at_once_window = 2 * (e.opt.timing.t_prog + 16 * e.opt.timing.t_xfer);
    e.on_nand_op = [this](const NandOp& op, uint64_t now) { see(op, now); };
    e.faults.program_hook = [this](const NandOp& op, unsigned& plane) { return hook(op, plane); };
  }
  ~Stress() {
    e.on_nand_op = nullptr;
    e.faults.program_hook = nullptr;
  }

  unsigned kinds(const NandOp& op) const {
    unsigned k = 0;
    for (auto& r : op.refs) {
      if (!r.first) {
        if (r.second != e.fw.pad_handle) k |= e.ch[0]->is_gc_handle(r.second) ? kGc : kHost;
      } else {
        k |= r.second - p2l_base < summary_lib::kP2lAreaUnits ? kSummary : kMapJournal;
      }
    }
    return k;
  }

  // Pool superblocks whose every block in service has failed
  std::set<unsigned> all_bad() const {
    std::map<unsigned, unsigned> per_sb;
    for (auto& b : failed_ever) per_sb[b[2]]++;
    std::set<unsigned> out;
    for (auto& kv : per_sb)
      if (kv.second == e.geom.dies * e.geom.planes) out.insert(kv.first);
    return out;
  }

  // Capacity levels with the failures so far and `extra` more, all-bad superblocks retired
  Levels levels(unsigned extra, bool retire) const {
    std::set<unsigned> gone = retire ? all_bad() : std::set<unsigned>();
    unsigned bad = extra;
    for (auto& b : failed_ever)
      if (!gone.count(b[2])) bad++;
    Geometry g = e.geom;
    g.blocks -= unsigned(gone.size());
    return capacity_levels(g, g.dies, bad, BFT_REG_MJ_RECLAIM_RESET, setup.high, setup.reserve);
  }

  // The next failure is injected only while one more bad block keeps the active size within the
  // floor, unless the test means to cross it. The failure that crosses it ends the plan.
  bool allow_protect = false;
  uint64_t crossed_at = 0;
  bool room_for_one_more() const { return allow_protect || e.ref.active_units() <= levels(1, false).floor; }

  void arm_next(uint64_t delay) {
    armed = false;
    relaxed_kind = relaxed_relation = false;
    if (next >= plan.size()) return;
    arm_after = e.cycle + delay;
  }

  // GC programs come only once GC has started, so a GC failure waits for that before its budget runs
  bool waiting_for_gc() const { return plan[next].kind == kGc && e.nand.stats.units_gc == 0; }

  // Called every cycle of traffic: arms the next event and relaxes one that finds no program
  void step() {
    if (next >= plan.size()) return;
    if (!armed) {
      if (e.cycle < arm_after) return;
      if (!room_for_one_more()) {
        g_check.note(strf("failure %zu of %zu left out: one more bad block would take the active size past CAP_FLOOR",
                          next + 1, plan.size()));
        next = plan.size();
        return;
      }
      armed = true;
      armed_at = e.cycle;
      return;
    }
    if (waiting_for_gc()) armed_at = e.cycle;
    uint64_t waited = e.cycle - armed_at;
    const uint64_t budget = 45000;
    // A summary is programmed only when a superblock closes, so it gets the whole budget
    if (!relaxed_kind && waited > (plan[next].kind == kSummary ? budget : budget * 2 / 3)) {
      relaxed_kind = true;
      g_check.note(strf("failure %zu: no %s program came %s in %llu cycles, any kind taken", next + 1,
                        kind_name(plan[next].kind).c_str(), relation_name(plan[next].relation),
                        (unsigned long long)waited));
    }
    if (!relaxed_relation && waited > budget) {
      relaxed_relation = true;
      g_check.note(strf("failure %zu: no program came %s in %llu cycles, taken anywhere", next + 1,
                        relation_name(plan[next].relation), (unsigned long long)waited));
    }
    require(waited < 4 * budget, strf("failure %zu of the plan found no program to fail in %llu cycles", next + 1,
                                      (unsigned long long)waited));
  }

  bool done() const { return next >= plan.size(); }

  bool hook(const NandOp& op, unsigned& plane) {
    if (programs_in_flight[op.die]) programs_in_flight[op.die]--;
    if (op.pua.block == 0) return false;
    for (unsigned p = 0; p < 4; p++) {
      if (!((op.pmask >> p) & 1) || !failed.count({op.die, p, op.pua.block})) continue;
      plane = p;
      repeats++;
      g_check.note(strf("PROGRAM_FAIL again at %s plane %u, a block that failed before", op.pua.str().c_str(), p));
      return true;
    }
    if (!armed) return false;
    const Event& ev = plan[next];
    unsigned k = kinds(op);
    Relation rel = relaxed_relation ? kFree : ev.relation;
    // Failures at once: the second program was in flight on another die when the first failed
    if (rel == kAtOnce && e.cycle - previous_at > at_once_window) {
      g_check.note(strf("failure %zu: no program that was in flight on another die at the failure before, taken "
                        "anywhere",
                        next + 1));
      relaxed_relation = true;
      rel = kFree;
    }
    if (rel == kAtOnce && (op.die == previous[0] || op.accepted_at > previous_at)) return false;
    // A relation to the failure before takes any kind of program
    unsigned any = kHost | kGc | kMapJournal | kSummary;
    unsigned want = relaxed_kind || rel != kFree ? any : ev.kind;
    if (!(k & want)) return false;
    if (rel == kSameDie && op.die != previous[0]) return false;
    if (rel == kSameSuperblock && op.pua.block != previous[2]) return false;
    // Data programs are many, so they are taken at a random one of them
    if (rel == kFree && (want & (kHost | kGc)) == want && !rng.percent(30)) return false;
    // The first of a pair at once prefers a data program while another die is programming
    if ((rel == kFree || rel == kSameDie) && !relaxed_kind && (want & (kHost | kGc)) && next + 1 < plan.size() &&
        plan[next + 1].relation == kAtOnce) {
      unsigned others = 0;
      for (auto& kv : programs_in_flight)
        if (kv.first != op.die) others += kv.second;
      if (!others) return false;
    }
    std::vector<unsigned> planes;
    for (unsigned p = 0; p < 4; p++)
      if (((op.pmask >> p) & 1) && !failed_ever.count({op.die, p, op.pua.block})) planes.push_back(p);
    if (planes.empty()) return false;
    plane = planes[rng.below(planes.size())];
    Block b = {op.die, plane, op.pua.block};
    failed[b] = op.serial;
    failed_ever.insert(b);
    counted.insert(b);
    fired_kinds[k]++;
    fired_relations[rel]++;
    std::string what = strf("cycle %llu PROGRAM_FAIL at %s plane %u (%s, %s%s)", (unsigned long long)e.cycle,
                            op.pua.str().c_str(), plane, kind_name(k).c_str(), relation_name(rel),
                            rel == ev.relation ? "" : ", relaxed");
    g_check.note("injected " + what);
    previous = b;
    previous_at = e.cycle;
    next++;
    if (!crossed_at && e.ref.active_units() > levels(0, false).floor) {
      crossed_at = e.cycle;
      next = plan.size();
      g_check.note("the active size is now above CAP_FLOOR by the rule");
    }
    // A failure at once or in the same superblock follows straight away, the others after some traffic
    arm_next(4000 + rng.below(20000));
    if (next < plan.size() && plan[next].relation != kFree && plan[next].relation != kSameDie) {
      if (room_for_one_more()) {
        armed = true;
        armed_at = e.cycle;
      } else {
        g_check.note(strf("failure %zu of %zu left out: one more bad block would take the active size past CAP_FLOOR",
                          next + 1, plan.size()));
        next = plan.size();
      }
    }
    return true;
  }

  void see(const NandOp& op, uint64_t now) {
    if (op.kind == kNkErase) {
      for (unsigned p = 0; p < 4; p++) {
        if (!((op.pmask >> p) & 1)) continue;
        auto it = failed.find({op.die, p, op.pua.block});
        if (it == failed.end()) continue;
        if (bad_erases.size() < 4)
          bad_erases.push_back(strf("cycle %llu ERASE %s mask %x", (unsigned long long)now, op.pua.str().c_str(),
                                    op.pmask));
        failed.erase(it);
      }
      return;
    }
    if (op.kind != kNkProgram) return;
    programs_in_flight[op.die]++;
    if (op.pmask == 0) empty_total++;
    if (op.pmask == 0 && empty_masks++ == 0)
      first_empty = strf("cycle %llu PROGRAM %s (%s, %zu data beats)", (unsigned long long)now, op.pua.str().c_str(),
                         kind_name(kinds(op)).c_str(), op.refs.size());
    for (unsigned p = 0; p < 4; p++) {
      if (!((op.pmask >> p) & 1)) continue;
      auto it = failed.find({op.die, p, op.pua.block});
      if (it == failed.end() || it->second == op.serial) continue;
      late_total++;
      if (late_count++ < 6)
        late.push_back(strf("cycle %llu PROGRAM %s mask %x (%s)", (unsigned long long)now, op.pua.str().c_str(),
                            op.pmask, kind_name(kinds(op)).c_str()));
    }
    for (auto& d : op.data) {
      if (d.kind != Data::kBlob || !d.blob || !is_journal_unit(*d.blob)) continue;
      JournalUnit u;
      if (!parse_journal_unit(*d.blob, u) || !journal_seqs.insert(u.seq).second) continue;
      for (auto r : u.records) {
        JournalRecord j = decode_record(r);
        if (j.mapset || j.type != kRecBadBlock) continue;
        unsigned index = unsigned(r >> 10) & 0xFF;
        records[{index / 4, index % 4, j.sb}]++;
      }
    }
  }

  void expect(bool cond, const std::string& msg) {
    if (cond) return;
    g_check.note("deferred failure: " + msg);
    faults.push_back(msg);
  }

  // Host traffic of every command type, or WRITEs alone. The mix changes every 8,192 cycles between
  // the two, because a FLUSH or a READ now and then is enough to keep the die queues short, and a
  // PROGRAM queued behind a failing one is what the failure must stop.
  bool writes_only = false, burst = false;
  void traffic_step(Rng& host_rng) {
    if ((e.cycle & 8191) == 0) burst = host_rng.percent(50);
    if (e.host.pending() || e.host.in_flight() >= e.host.qd) return;
    uint64_t size = e.ref.ns_size(1);
    unsigned pick = writes_only || burst ? 50 : unsigned(host_rng.below(100));
    uint32_t n = 1 + uint32_t(host_rng.below(8));
    uint32_t l = uint32_t(host_rng.below(size - n + 1));
    if (pick < 2)
      e.host.flush();
    else if (pick < 5)
      e.host.trim(1, l, n);
    else if (pick < 70)
      e.host.write(1, l, n, unsigned(host_rng.below(4)));
    else
      e.host.read(1, l, n);
  }

  // Writes over half the namespace, with no failure armed
  void warm_up(Rng& host_rng) {
    writes_only = true;
    uint64_t units = e.host.stats.units_written + e.ref.ns_size(1) / 2;
    traffic(host_rng, [&] { return e.host.stats.units_written >= units; }, 3000000, "warm-up");
    writes_only = false;
  }

  void traffic(Rng& host_rng, const std::function<bool()>& stop, uint64_t limit, const std::string& what) {
    uint64_t t0 = e.cycle, last = 0, last_move = e.cycle;
    while (!stop()) {
      traffic_step(host_rng);
      e.tick();
      step();
      uint64_t progress = e.host.stats.units_written + e.host.stats.units_read + e.host.stats.flushes;
      if (progress != last) {
        last = progress;
        last_move = e.cycle;
      }
      if (e.cycle - last_move > 300000)
        throw TestFail(strf("host traffic stalled for 300,000 cycles during %s (FREE_SBS %u)\n", what.c_str(),
                            e.fw.read(BFT_REG_FREE_SBS)) +
                       e.hang_report() + summary_lib::sbt_dump(e));
      require(e.cycle - t0 < limit, strf("%s did not end within %llu cycles", what.c_str(), (unsigned long long)limit));
    }
  }

  // Runs the plan under traffic, then `tail` more cycles of traffic
  void run_plan(Rng& host_rng, uint64_t tail, const std::string& what) {
    arm_next(2000);
    traffic(host_rng, [&] { return done(); }, 6000000, what);
    uint64_t end = e.cycle + tail;
    traffic(host_rng, [&] { return e.cycle >= end; }, tail + 1, what + " tail");
    g_check.note(what + " done");
  }

  // Superblocks left with no good block are retired once GC has emptied them, so writes go on
  // until SB_RETIRED reaches them or half the namespace is written again. SB_RETIRED counts from
  // reset and leaves out what REPLAY restored.
  size_t want_retired() const {
    size_t n = 0;
    for (unsigned sb : all_bad()) n += !restored.count(sb);
    return n;
  }

  void wait_retired(Rng& host_rng) {
    uint64_t want = want_retired();
    if (!want) return;
    uint64_t units = e.host.stats.units_written + e.ref.ns_size(1) / 2, retired = 0;
    traffic(host_rng,
            [&] {
              if ((e.cycle & 1023) == 0) retired = counter(e, BFT_CNT_SB_RETIRED, "SB_RETIRED");
              return retired >= want || e.host.stats.units_written >= units;
            },
            6000000, "the retirement of superblocks left with no good block");
  }

  // After REPLAY: the retired superblocks it restored
  void after_replay() {
    programs_in_flight.clear();
    journal_seqs.clear();
    counted.clear();
    program_fails_base = e.nand.stats.program_fails;
    for (unsigned sb : all_bad())
      if (e.fw.sb_entry(sb).state == 5) restored.insert(sb);
  }

  void settle() { wait_nand_quiet(e); }

  void quiesce() { bft::quiesce(e); }

  // Port, counter, table and capacity checks at a quiescent point. Counters count from the last
  // reset, so only the failures since then are `counted`.
  void check(const std::string& when) {
    // Port faults are reported once, at the first check after them
    std::string all;
    for (auto& s : late) all += "\n  " + s;
    if (late_count > late.size()) all += strf("\n  ... %u in all", late_count);
    expect(late.empty(), strf("%s: PROGRAMs reached a block after its PROGRAM_FAIL status:%s", when.c_str(),
                              all.c_str()));
    expect(empty_masks == 0,
           strf("%s: %u PROGRAMs with an empty plane mask, first %s", when.c_str(), empty_masks, first_empty.c_str()));
    all.clear();
    for (auto& s : bad_erases) all += "\n  " + s;
    expect(bad_erases.empty(), strf("%s: ERASEs reached a block marked bad:%s", when.c_str(), all.c_str()));
    late.clear();
    late_count = empty_masks = 0;
    bad_erases.clear();
    for (auto& b : failed_ever) {
      unsigned n = records.count(b) ? records[b] : 0;
      if (n != 1 && reported_records[b] != n)
        expect(false, strf("%s: failed block %s has %u BAD_BLOCK records, expected exactly 1", when.c_str(),
                           name(b).c_str(), n));
      reported_records[b] = n;
    }
    for (auto& kv : records)
      expect(failed_ever.count(kv.first), strf("%s: %u BAD_BLOCK records name block %s, which never failed",
                                               when.c_str(), kv.second, name(kv.first).c_str()));

    uint64_t grown = counter(e, BFT_CNT_GROWN_BAD, "GROWN_BAD");
    expect(grown == counted.size(), strf("%s: GROWN_BAD %llu, %zu distinct blocks failed", when.c_str(),
                                         (unsigned long long)grown, counted.size()));
    uint64_t fails = counter(e, BFT_CNT_PROGRAM_FAILS, "PROGRAM_FAILS");
    uint64_t statuses = e.nand.stats.program_fails - program_fails_base;
    expect(fails == statuses, strf("%s: PROGRAM_FAILS %llu, the channel controllers returned %llu PROGRAM_FAIL "
                                   "statuses",
                                   when.c_str(), (unsigned long long)fails, (unsigned long long)statuses));

    // Retirement and the bad maps of the table
    std::set<unsigned> gone = all_bad();
    uint64_t retired = counter(e, BFT_CNT_SB_RETIRED, "SB_RETIRED");
    std::map<unsigned, unsigned> per_sb;
    for (auto& b : failed_ever) per_sb[b[2]]++;
    std::string wrong;
    for (unsigned sb = 1; sb < e.geom.blocks; sb++) {
      Firmware::SbEntry x = e.fw.sb_entry(sb);
      if (gone.count(sb)) {
        if (x.state != 5) wrong += strf(" superblock %u has no good block but is in state %u;", sb, x.state);
        continue;
      }
      unsigned n = per_sb.count(sb) ? per_sb[sb] : 0;
      if (x.bad != n) wrong += strf(" superblock %u has %u bad blocks, expected %u;", sb, x.bad, n);
    }
    expect(wrong.empty(), when + ":" + wrong);
    expect(retired == want_retired(),
           strf("%s: SB_RETIRED %llu, %zu superblocks were left with no good block (%s), %zu of them restored by "
                "REPLAY",
                when.c_str(), (unsigned long long)retired, gone.size(), summary_lib::list(gone).c_str(),
                restored.size()));

    // Capacity levels, after the bad-map recount and a pass
    e.run(2 * (e.geom.blocks + 8) + 1100);
    const uint32_t level_irqs = BFT_IRQ_SPARE_LOW | BFT_IRQ_WRITE_PROTECT;
    e.fw.write(BFT_REG_IRQ_STATUS, level_irqs);
    e.run(16);
    Levels l = levels(0, true);
    Levels kept = levels(0, false);
    uint64_t active = e.ref.active_units();
    uint32_t limit = reg(e, BFT_REG_CAP_LIMIT, "CAP_LIMIT"), floor = reg(e, BFT_REG_CAP_FLOOR, "CAP_FLOOR");
    uint32_t units = reg(e, BFT_REG_ACTIVE_UNITS, "ACTIVE_UNITS"), status = reg(e, BFT_REG_CAP_STATUS, "CAP_STATUS");
    uint32_t irq = reg(e, BFT_REG_IRQ_STATUS, "IRQ_STATUS") & level_irqs;
    bool spare_low = active > l.limit, protect = active > l.floor;
    uint32_t want = BFT_CAP_VALID | (spare_low ? BFT_CAP_SPARE_LOW : 0) | (protect ? BFT_CAP_WRITE_PROTECT : 0);
    uint32_t want_irq = (spare_low ? BFT_IRQ_SPARE_LOW : 0) | (protect ? BFT_IRQ_WRITE_PROTECT : 0);
    std::string seen = strf("CAP_LIMIT %u CAP_FLOOR %u ACTIVE_UNITS %u CAP_STATUS 0x%x level interrupts 0x%x", limit,
                            floor, units, status, irq);
    g_check.note(strf("%s: %zu failed blocks, %zu superblocks with no good block, %s (rule: %llu, %llu, %llu, 0x%x)",
                      when.c_str(), failed_ever.size(), gone.size(), seen.c_str(), (unsigned long long)l.limit,
                      (unsigned long long)l.floor, (unsigned long long)active, want));
    expect(limit == l.limit && floor == l.floor && units == active,
           strf("%s: %s; the capacity rule with %zu bad blocks and %zu superblocks retired gives CAP_LIMIT %llu, "
                "CAP_FLOOR %llu and ACTIVE_UNITS %llu (with none retired: %llu, %llu)",
                when.c_str(), seen.c_str(), failed_ever.size(), gone.size(), (unsigned long long)l.limit,
                (unsigned long long)l.floor, (unsigned long long)active, (unsigned long long)kept.limit,
                (unsigned long long)kept.floor));
    expect(status == want && irq == want_irq,
           strf("%s: %s; expected CAP_STATUS 0x%x and level interrupts 0x%x", when.c_str(), seen.c_str(), want,
                want_irq));
  }

  void summary(const std::string& test) {
    std::string kinds_seen, relations_seen;
    for (auto& kv : fired_kinds) kinds_seen += strf(" %s %u;", kind_name(kv.first).c_str(), kv.second);
    for (auto& kv : fired_relations) relations_seen += strf(" %s %u;", relation_name(kv.first), kv.second);
    std::set<unsigned> sbs;
    for (auto& b : failed_ever) sbs.insert(b[2]);
    printf("MEASURE %s: %zu blocks failed on %zu superblocks (%zu with no good block), %u repeat failures; kinds:%s "
           "placed:%s %u late PROGRAMs, %u empty plane masks, SUMMARY_SCANS %llu, SUMMARY_WRITES %llu\n",
           test.c_str(), failed_ever.size(), sbs.size(), all_bad().size(), repeats, kinds_seen.c_str(),
           relations_seen.c_str(), late_total, empty_total, (unsigned long long)e.fw.counter(BFT_CNT_SUMMARY_SCANS),
           (unsigned long long)e.fw.counter(BFT_CNT_SUMMARY_WRITES));
  }

  void end() {
    std::string all;
    for (auto& s : faults) all += (all.empty() ? "" : "; ") + s;
    require(faults.empty(), all);
  }
};

// A plan of `count` failures: the kinds in a random order, and after the first a random relation to
// the failure before
std::vector<Event> make_plan(Rng& rng, unsigned count, const std::vector<unsigned>& kinds, unsigned related_pct) {
  std::vector<unsigned> order = kinds;
  std::vector<Event> plan;
  for (unsigned i = 0; i < count; i++) {
    if (i % order.size() == 0)
      for (size_t j = order.size() - 1; j > 0; j--) std::swap(order[j], order[rng.below(j + 1)]);
    // GC starts only once the pool runs low, so a GC failure does not open a plan
    if (i == 0 && order[0] == kGc) std::swap(order[0], order[order.size() - 1]);
    Event ev{order[i % order.size()], kFree};
    if (i > 0 && rng.percent(related_pct)) ev.relation = Relation(1 + rng.below(3));
    plan.push_back(ev);
  }
  return plan;
}

std::string plan_text(const std::vector<Event>& plan) {
  std::string s;
  for (auto& ev : plan) s += strf("%s%s %s", s.empty() ? "" : ", ", kind_name(ev.kind).c_str(), relation_name(ev.relation));
  return s;
}

// Geometry, GC_TUNE and a namespace `below` units under the capacity limit
void configure(Env& e, unsigned dies, unsigned planes, unsigned blocks, unsigned pages, const Setup& s,
               uint64_t below) {
  e.geom.dies = dies;
  e.geom.planes = planes;
  e.geom.blocks = blocks;
  e.geom.pages = pages;
  e.opt.blocks = blocks;
  e.nand.set_geometry(e.geom);
  uint64_t cap = capacity_levels(e.geom, dies, 0, BFT_REG_MJ_RECLAIM_RESET, s.high, s.reserve).limit;
  require(cap > below, strf("no namespace fits: capacity limit %llu", (unsigned long long)cap));
  e.opt.user_capacity = cap;
  e.opt.ns_units = cap - below;
  e.opt.boot_gc_tune = tune_word(s.low, s.high, s.reserve);
  e.opt.boot_gc_policy = s.policy;
  g_check.note(strf("geometry %u dies, %u planes, %u blocks, %u pages; GC_TUNE %u/%u/%u %s; CAP_LIMIT %llu, "
                    "namespace %llu",
                    dies, planes, blocks, pages, s.low, s.high, s.reserve, s.policy ? "cost-benefit" : "greedy",
                    (unsigned long long)cap, (unsigned long long)e.opt.ns_units));
}

// One run: boot, warm-up, the plan under traffic, retirement, checks, READ of everything, audit
void stress_run(Env& e, const std::string& test, const Setup& s, unsigned count, const std::vector<unsigned>& kinds,
                unsigned related_pct, const std::vector<Event>& forced = {},
                const std::function<void(Stress&)>& after = nullptr) {
  boot(e);
  e.host.qd = 48;
  Rng host_rng(e.opt.seed), plan_rng(e.opt.seed * 31 + 7);
  Stress st(e, s, e.opt.seed * 17 + 3);
  st.plan = forced.empty() ? make_plan(plan_rng, count, kinds, related_pct) : forced;
  g_check.note("plan: " + plan_text(st.plan));
  st.warm_up(host_rng);
  st.run_plan(host_rng, 10000, "the failure plan");
  st.quiesce();
  st.wait_retired(host_rng);
  st.quiesce();
  st.check("end");
  read_all(e);
  st.settle();
  e.audit("end");
  if (after) after(st);
  st.summary(test);
  st.end();
}

// Failures of host programs under single-unit WRITEs until the rule puts the active size above
// CAP_FLOOR. A WRITE accepted before that failure must complete OK, later ones may be refused. Then
// WRITEs and TRIMs complete WRITE_PROTECT while READs and FLUSH are served.
void protect_phase(Stress& st) {
  Env& e = st.e;
  Rng rng(e.opt.seed * 41 + 9);
  uint64_t size = e.ref.ns_size(1);
  st.allow_protect = true;
  st.plan = make_plan(rng, 8, {kHost}, 0);
  st.next = 0;
  st.arm_next(2000);
  std::string early;
  auto on_done = [&](Cmd& c) {
    if (c.status == kStWriteProtect && (!st.crossed_at || c.t_accept < st.crossed_at) && early.empty())
      early = strf("WRITE lba 0x%x accepted at cycle %llu completed WRITE_PROTECT before the failure that takes the "
                   "active size above CAP_FLOOR (cycle %llu)",
                   c.lba, (unsigned long long)c.t_accept, (unsigned long long)st.crossed_at);
  };
  summary_lib::write_random(e, 20 * size, rng, 1,
                            [&] {
                              st.step();
                              return st.crossed_at && e.cycle > st.crossed_at + 4000;
                            },
                            int(kStWriteProtect), on_done);
  require(st.crossed_at, "no host program failure took the active size above CAP_FLOOR");
  st.quiesce();
  st.check("write-protected");
  st.expect(early.empty(), early);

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
  st.expect(f->status == kStOk, strf("FLUSH completed with status %u while write-protected", f->status));
  read_all(e);
  e.audit("write-protected");
}

// Small pool of 4-plane dies at the capacity limit, greedy: a grown bad block sets spare-low, and
// host program failures at the end take the namespace past the write-protect floor
void t_pfrand_pool(Env& e) {
  Setup s{kTightLow, kTightHigh, kTightReserve, 0};
  configure(e, 8, 4, kPoolBlocks, 4, s, 0);
  stress_run(e, "pfrand_pool", s, 4, {kHost, kGc, kMapJournal, kSummary}, 60, {}, protect_phase);
}

// Two dies of one plane, cost-benefit: a superblock has two blocks, so the second failure, in the
// superblock of the first, leaves it with no good block. The pool is too large for GC to start in
// the run, so no GC program is failed.
void t_pfrand_plane1(Env& e) {
  Setup s{kTightLow, kTightHigh, kTightReserve, 1};
  configure(e, 2, 1, 24, 32, s, 456);
  Rng rng(e.opt.seed * 5 + 1);
  std::vector<unsigned> kinds = {kHost, kMapJournal, kSummary};
  std::vector<Event> plan = make_plan(rng, 3, kinds, 50);
  plan[1].relation = kSameSuperblock;
  stress_run(e, "pfrand_plane1", s, 3, kinds, 50, plan);
}

// Superblocks of the small geometry's size (8 dies, 4 planes, 16 pages) on 20 blocks, greedy. GC
// starts only after some 14 superblocks of writes, later than the run goes, so no GC program is failed.
void t_pfrand_wide(Env& e) {
  Setup s{kTightLow, kTightHigh, kTightReserve, 0};
  configure(e, 8, 4, 20, 16, s, 128);
  stress_run(e, "pfrand_wide", s, 6, {kHost, kMapJournal, kSummary}, 60);
}

// Failures, a FLUSH, more traffic and a power cut; after REPLAY the bad maps and the capacity levels
// hold, and failures go on under traffic
void t_pfrand_cut(Env& e) {
  Setup s{kTightLow, kTightHigh, kTightReserve, 1};
  configure(e, 4, 2, 24, 8, s, 64);
  boot(e);
  e.host.qd = 48;
  Rng host_rng(e.opt.seed), plan_rng(e.opt.seed * 31 + 7);
  std::vector<unsigned> kinds = {kHost, kGc, kMapJournal, kSummary};
  Stress st(e, s, e.opt.seed * 17 + 3);
  st.plan = make_plan(plan_rng, 3, kinds, 60);
  g_check.note("plan before the cut: " + plan_text(st.plan));
  st.warm_up(host_rng);
  st.run_plan(host_rng, 10000, "the failures before the cut");

  // Every BAD_BLOCK record is durable once a FLUSH after the failures completes
  st.quiesce();
  st.wait_retired(host_rng);
  st.quiesce();
  st.check("before the cut");
  uint64_t cut_at = e.cycle + 2000 + host_rng.below(30000);
  st.traffic(host_rng, [&] { return e.cycle >= cut_at; }, 100000, "traffic before the cut");
  g_check.note(strf("power cut at cycle %llu with %zu commands in flight", (unsigned long long)e.cycle,
                    e.host.in_flight()));
  summary_lib::cut_recover(e, "cut after program failures");
  st.after_replay();
  st.settle();
  e.audit("after REPLAY");
  st.check("after REPLAY");

  // More failures after REPLAY
  st.plan = make_plan(plan_rng, 2, kinds, 50);
  st.next = 0;
  g_check.note("plan after the cut: " + plan_text(st.plan));
  st.run_plan(host_rng, 10000, "the failures after the cut");
  st.quiesce();
  st.wait_retired(host_rng);
  st.quiesce();
  st.check("end");
  read_all(e);
  st.settle();
  e.audit("end");
  st.summary("pfrand_cut");
  st.end();
}

}  // namespace

const std::vector<TestDef>& pfrand_tests() {
  static const std::vector<TestDef> tests = {
      {"pfrand_pool", "random PROGRAM_FAILs on host, GC, map/journal and summary programs, small 4-plane pool at the "
                      "capacity limit, greedy",
       t_pfrand_pool},
      {"pfrand_plane1", "random PROGRAM_FAILs on dies of one plane with a superblock left with no good block, "
                        "cost-benefit",
       t_pfrand_plane1},
      {"pfrand_wide", "random PROGRAM_FAILs on superblocks of 2,048 units, greedy", t_pfrand_wide},
      {"pfrand_cut", "random PROGRAM_FAILs, power cut and REPLAY, more failures, bad maps and capacity levels",
       t_pfrand_cut},
  };
  return tests;
}

}  // namespace bft
