// Top-level tests of a map/journal superblock that loses every block before its middle page
#include <functional>
#include <set>

#include "bft_regs.h"
#include "jformat.h"
#include "testlib.h"
#include "workload.h"

namespace bft {

namespace {

constexpr unsigned kStateOpen = 2;
constexpr unsigned kStateRetired = 5;
constexpr unsigned kStateMapj = 7;

// Reset GC_TUNE levels of the interface specification
constexpr unsigned kResetHigh = 12, kResetReserve = 3;

// Map page staging of the checkpoint area, in DDR units from CKPT_BASE
constexpr uint32_t kMapStagingUnits = 64;

// True once every period cycles. APB accesses advance the clock, so a test of the cycle number alone
// can step over the cycle it waits for.
struct Every {
  uint64_t period, next = 0;
  bool due(uint64_t now) {
    if (now < next) return false;
    next = now + period;
    return true;
  }
};

// What the two failed programs must carry
enum Target { kJournalUnits, kMapPages };

const char* target_name(Target t) { return t == kJournalUnits ? "journal units" : "checkpoint map pages"; }

// Two dies of one plane, so a superblock has two blocks and 16 pages, at the reset GC_TUNE, with
// USER_CAPACITY at the capacity limit and namespace 1 of half of it
void configure(Env& e) {
  e.geom.dies = 2;
  e.geom.planes = 1;
  e.geom.blocks = 96;
  e.geom.pages = 16;
  e.opt.blocks = 96;
  e.nand.set_geometry(e.geom);
  Levels l = capacity_levels(e.geom, e.geom.dies, 0, BFT_REG_MJ_RECLAIM_RESET, kResetHigh, kResetReserve);
  e.opt.user_capacity = l.limit;
  e.opt.ns_units = l.limit / 2;
  e.opt.boot_gc_tune = 0;
}

// Injects the two failures and watches the NAND ports. A failed block keeps failing, as worn NAND
// does, so a PROGRAM that still reaches it fails again.
struct MjLoss {
  Env& e;
  Target target;
  Rng rng;
  uint32_t jrnl_base = 0, ckpt_base = 0;
  unsigned from_page = 1;

  // Failures
  unsigned stage = 0;  // failures injected
  bool missed = false;
  std::string miss;
  int sb = -1;
  unsigned die[2] = {0, 0}, page[2] = {0, 0};
  uint64_t at[2] = {0, 0};
  std::set<std::pair<unsigned, unsigned>> failed;  // die, block
  unsigned skipped = 0;

  // Observations
  std::vector<std::string> faults;
  unsigned erase_faults = 0, late_programs = 0;
  uint64_t last_nand = 0, longest_idle = 0, longest_idle_end = 0;
  uint64_t marked_at = 0;
  std::function<void(Cmd&)> harness_flush_check;

  MjLoss(Env& env, Target t, uint64_t seed) : e(env), target(t), rng(seed) {
    jrnl_base = reg(e, BFT_REG_JRNL_BASE, "JRNL_BASE") & 0x0FFFFFFFu;
    ckpt_base = reg(e, BFT_REG_CKPT_BASE, "CKPT_BASE") & 0x0FFFFFFFu;
    from_page = 1 + unsigned(rng.below(4));
    last_nand = e.cycle;
    e.faults.program_hook = [this](const NandOp& op, unsigned& plane) { return hook(op, plane); };
    e.on_nand_op = [this](const NandOp& op, uint64_t now) { see(op, now); };
    harness_flush_check = e.host.on_flush_done;
    e.host.on_flush_done = [this](Cmd&) { after_flush(); };
  }
  ~MjLoss() {
    e.faults.program_hook = nullptr;
    e.on_nand_op = nullptr;
    e.host.on_flush_done = harness_flush_check;
  }

  void expect(bool cond, const std::string& msg) {
    if (cond) return;
    g_check.note("deferred failure: " + msg);
    faults.push_back(msg);
  }

  // Every unit but padding from DDR, at least one from the journal ring or the checkpoint area.
  // Summaries come from the P2L area below them, and block 0 holds only roots.
  bool mj_program(const NandOp& op) const {
    if (op.kind != kNkProgram || op.pua.block == 0 || op.refs.empty()) return false;
    bool mj = false;
    for (auto& r : op.refs) {
      if (!r.first && r.second != e.fw.pad_handle) return false;
      mj |= r.first && r.second >= jrnl_base;
    }
    return mj;
  }

  static unsigned journal_units(const NandOp& op) {
    unsigned n = 0;
    for (auto& d : op.data)
      if (d.kind == Data::kBlob && d.blob && is_journal_unit(*d.blob)) n++;
    return n;
  }

  unsigned map_pages(const NandOp& op) const {
    unsigned n = 0;
    for (auto& r : op.refs)
      if (r.first && r.second - ckpt_base < kMapStagingUnits) n++;
    return n;
  }

  bool wanted(const NandOp& op) const {
    return target == kJournalUnits ? journal_units(op) > 0 : map_pages(op) > 0 && journal_units(op) == 0;
  }

  std::string content(const NandOp& op) const {
    return strf("%u journal units, %u map pages, %zu units", journal_units(op), map_pages(op), op.refs.size());
  }

  bool done() const { return stage >= 2; }

  bool hook(const NandOp& op, unsigned& plane) {
    for (unsigned p = 0; p < 4; p++)
      if ((op.pmask >> p) & 1) {
        plane = p;
        break;
      }
    if (failed.count({op.die, op.pua.block})) {
      if (late_programs++ < 4)
        expect(false, strf("cycle %llu: PROGRAM %s reached a block after its PROGRAM_FAIL status",
                           (unsigned long long)e.cycle, op.pua.str().c_str()));
      return true;
    }
    if (missed || stage >= 2 || !mj_program(op)) return false;
    if (stage == 0) {
      if (op.pua.page < from_page || op.pua.page > 6 || !wanted(op)) return false;
      sb = int(op.pua.block);
    } else {
      if (int(op.pua.block) != sb) return false;
      if (op.die == die[0]) return false;
      if (op.pua.page >= e.geom.pages / 2) {
        missed = true;
        miss = strf("the map/journal stream reached page %u of superblock %d on die %u before a program of %s "
                    "came there after the first failure",
                    op.pua.page, sb, op.die, target_name(target));
        g_check.note(miss);
        return false;
      }
      if (!wanted(op)) {
        skipped++;
        g_check.note(strf("map/journal PROGRAM %s (%s) passed: not the kind to fail", op.pua.str().c_str(),
                          content(op).c_str()));
        return false;
      }
    }
    die[stage] = op.die;
    page[stage] = op.pua.page;
    at[stage] = e.cycle;
    failed.insert({op.die, op.pua.block});
    g_check.note(strf("injected PROGRAM_FAIL %u of 2 at %s (%s), map/journal superblock %d", stage + 1,
                      op.pua.str().c_str(), content(op).c_str(), sb));
    stage++;
    return true;
  }

  // An ERASE must never take the only copy of an LBA's latest data. Every WRITE is flushed before
  // the cut, so this holds during REPLAY too, where the harness leaves it to the recovery check.
  void see(const NandOp& op, uint64_t now) {
    if (now > last_nand + 1 && e.host.in_flight() && now - last_nand > longest_idle) {
      longest_idle = now - last_nand;
      longest_idle_end = now;
    }
    last_nand = now;
    if (op.kind != kNkErase) return;
    for (unsigned p = 0; p < 4; p++) {
      if (!((op.pmask >> p) & 1)) continue;
      failed.erase({op.die, op.pua.block});
      const Nand::Block* b = e.nand.find_block(op.die, p, op.pua.block);
      if (!b) continue;
      unsigned pages = b->stripped_from >= 0 ? unsigned(b->stripped_from) : b->next_page;
      for (unsigned pg = 0; pg < b->pages.size() && pg < b->next_page && pg < pages; pg++)
        for (unsigned u = 0; u < 4; u++) {
          const Data& d = b->pages[pg][u];
          if (d.kind != Data::kToken) continue;
          const TokenInfo* ti = e.ref.token_info(d.token);
          if (!ti || !e.ref.ns_active(ti->ns) || e.ref.latest(ti->ns, ti->lba) != d.token) continue;
          if (e.nand.copies(d.token) > 1) continue;
          if (erase_faults++ < 4)
            expect(false, strf("cycle %llu: ERASE d%u/p%u/b%u %s takes the only copy of the latest data of ns %u "
                               "lba 0x%x (page %u unit %u)",
                               (unsigned long long)now, op.die, p, op.pua.block,
                               e.fw.replay_done ? "with I/O enabled" : "while REPLAY runs", ti->ns, ti->lba, pg, u));
          pg = pages;
          break;
        }
    }
  }

  // The durability check of every FLUSH, kept aside so that the run goes on to the cut and REPLAY.
  // Only its first failure is kept, and later FLUSHes are not checked again until the cut.
  bool flush_failed = false;
  void after_flush() {
    if (!e.durability_enabled || flush_failed) return;
    bool clean = !g_check.failed();
    std::string label = strf("flush %llu", (unsigned long long)e.durability_checks);
    if (e.durability_check(label) || !clean) return;
    std::string first = g_check.first();
    g_check.reset();
    flush_failed = true;
    expect(false, "FLUSH completed with flushed data that the journal on NAND does not recover: " + first);
  }

  std::string where() const {
    std::string s = strf("superblock %d", sb);
    for (unsigned i = 0; i < stage; i++)
      s += strf(", d%u page %u at cycle %llu", die[i], page[i], (unsigned long long)at[i]);
    return s;
  }

  void report(const std::string& test) const {
    printf("MEASURE %s: failures %s, %u programs passed over, longest stretch with commands in flight and no NAND "
           "operation %llu cycles (ending at cycle %llu)\n",
           test.c_str(), where().c_str(), skipped, (unsigned long long)longest_idle,
           (unsigned long long)longest_idle_end);
  }

  void end(const std::string& test) {
    report(test);
    std::string all;
    for (auto& s : faults) all += (all.empty() ? "" : "; ") + s;
    require(faults.empty(), all);
  }

  // A failure that ends the run early, with the faults kept aside before it
  [[noreturn]] void fail(const std::string& test, const TestFail& f) const {
    report(test);
    std::string all;
    for (auto& m : faults) all += "; " + m;
    throw TestFail(std::string(f.what()) + all);
  }
};

// Random WRITEs of 1 to 8 units on streams 0 to 3 with a FLUSH after every sixth, and CHECKPOINTs one
// at a time when asked
struct Traffic {
  Env& e;
  MjLoss& loss;
  Rng rng;
  unsigned since_flush = 0;
  uint64_t writes = 0;
  bool checkpoints = false;
  CfgPtr round;
  uint64_t round_posted = 0;
  std::function<void(CfgOp&, uint64_t posted)> on_round;
  Every poll{64};

  Traffic(Env& env, MjLoss& l, uint64_t seed) : e(env), loss(l), rng(seed) {}

  void step() {
    if (e.host.pending() || e.host.in_flight() >= e.host.qd) return;
    if (since_flush == 6) {
      e.host.flush();
      since_flush = 0;
      return;
    }
    uint32_t size = uint32_t(e.ref.ns_size(1));
    uint32_t n = 1 + uint32_t(rng.below(8));
    e.host.write(1, uint32_t(rng.below(size - n + 1)), n, unsigned(rng.below(4)));
    since_flush++;
    writes++;
  }

  void rounds() {
    if (round && round->second_done) {
      g_check.note(strf("CHECKPOINT sequence %u has its root", round->seq));
      if (on_round) on_round(*round, round_posted);
      round = nullptr;
    }
    if (checkpoints && !round && e.fw.cfg_idle()) {
      round = e.fw.cfg_post(kCfgCheckpoint);
      round_posted = e.cycle;
      g_check.note(strf("CHECKPOINT sequence %u posted", round->seq));
    }
  }

  void run(const std::function<bool()>& stop, uint64_t limit, const std::string& what) {
    uint64_t t0 = e.cycle, last = 0, last_move = e.cycle;
    while (!stop()) {
      step();
      e.tick();
      if (poll.due(e.cycle)) {
        if (!e.fw.live_ops.empty() || round) e.fw.poll_completions();
        rounds();
      }
      uint64_t progress = e.host.stats.units_written + e.host.stats.flushes;
      if (progress != last) {
        last = progress;
        last_move = e.cycle;
      }
      if (e.cycle - last_move > 400000)
        throw TestFail(strf("host traffic stalled for 400,000 cycles during %s (FREE_SBS %u)\n", what.c_str(),
                            e.fw.read(BFT_REG_FREE_SBS)) +
                       e.hang_report() + summary_lib::sbt_dump(e));
      require(e.cycle - t0 < limit,
              strf("%s did not end within %llu cycles (%s)", what.c_str(), (unsigned long long)limit,
                   loss.where().c_str()));
    }
  }

  // Every command completed, and every CHECKPOINT with its root when asked
  void finish(bool rounds_done = true) {
    checkpoints = false;
    auto f = e.host.flush();
    e.wait_done(f, 2000000);
    e.drain(2000000);
    if (!rounds_done) return;
    e.run_until(
        [&] {
          if (poll.due(e.cycle)) {
            e.fw.poll_completions();
            rounds();
          }
          return !round && e.fw.cfg_idle();
        },
        2000000, "the last CHECKPOINT's root");
  }
};

// Capacity levels by the rule for the failures injected: the superblock that lost both blocks is
// counted with them while it is in the pool, and left out once it is RETIRED
struct LevelCheck {
  Env& e;
  MjLoss& loss;
  bool restored = false;  // RETIRED before the cut, so REPLAY restores it and SB_RETIRED leaves it out

  void check(const std::string& when, bool want_retired) {
    // The bad-map recount and a whole pass, with the host idle
    e.run(2 * (e.geom.blocks + 8) + 1100);
    Firmware::SbEntry x = e.fw.sb_entry(unsigned(loss.sb));
    bool retired = x.state == kStateRetired;
    std::string table;
    for (unsigned s = 1; s < e.geom.blocks; s++) {
      if (int(s) == loss.sb) continue;
      Firmware::SbEntry y = e.fw.sb_entry(s);
      if (y.state == kStateRetired || y.bad)
        table += strf(" superblock %u in state %u with %u bad blocks;", s, y.state, y.bad);
    }
    loss.expect(table.empty(), when + ": no other block failed, but" + table);
    if (!retired)
      loss.expect(x.bad == 2, strf("%s: superblock %d, both of whose blocks failed, is in state %u with %u bad blocks",
                                   when.c_str(), loss.sb, x.state, x.bad));
    if (want_retired)
      loss.expect(retired, strf("%s: superblock %d has no good block and was released, but is in state %u, not "
                                "RETIRED",
                                when.c_str(), loss.sb, x.state));

    Geometry g = e.geom;
    unsigned bad = 2;
    if (retired) {
      g.blocks--;
      bad = 0;
    }
    Levels l = capacity_levels(g, g.dies, bad, BFT_REG_MJ_RECLAIM_RESET, kResetHigh, kResetReserve);
    uint64_t active = e.ref.active_units();
    uint64_t sb_retired = counter(e, BFT_CNT_SB_RETIRED, "SB_RETIRED");
    uint64_t grown = counter(e, BFT_CNT_GROWN_BAD, "GROWN_BAD");
    uint32_t limit = reg(e, BFT_REG_CAP_LIMIT, "CAP_LIMIT"), floor = reg(e, BFT_REG_CAP_FLOOR, "CAP_FLOOR");
    uint32_t status = reg(e, BFT_REG_CAP_STATUS, "CAP_STATUS");
    uint32_t want_status = BFT_CAP_VALID | (active > l.limit ? BFT_CAP_SPARE_LOW : 0) |
                           (active > l.floor ? BFT_CAP_WRITE_PROTECT : 0);
    std::string seen = strf("superblock %d state %u bad %u, SB_RETIRED %llu, GROWN_BAD %llu, CAP_LIMIT %u, CAP_FLOOR "
                            "%u, CAP_STATUS 0x%x",
                            loss.sb, x.state, x.bad, (unsigned long long)sb_retired, (unsigned long long)grown, limit,
                            floor, status);
    g_check.note(strf("%s: %s; the rule gives CAP_LIMIT %llu and CAP_FLOOR %llu", when.c_str(), seen.c_str(),
                      (unsigned long long)l.limit, (unsigned long long)l.floor));
    uint64_t want_count = retired && !restored ? 1 : 0;
    loss.expect(sb_retired == want_count,
                strf("%s: %s; expected SB_RETIRED %llu", when.c_str(), seen.c_str(), (unsigned long long)want_count));
    loss.expect(limit == l.limit && floor == l.floor,
                strf("%s: %s; the capacity rule with superblock %d %s gives CAP_LIMIT %llu and CAP_FLOOR %llu",
                     when.c_str(), seen.c_str(), loss.sb,
                     retired ? "retired" : "in the pool with two bad blocks", (unsigned long long)l.limit,
                     (unsigned long long)l.floor));
    loss.expect(status == want_status, strf("%s: %s; expected CAP_STATUS 0x%x", when.c_str(), seen.c_str(),
                                            want_status));
  }
};

// The bad-map row of superblock sb in the newest root's SBT snapshot names both failed blocks bad
void check_root_row(Env& e, MjLoss& loss, const std::string& when) {
  UnitReader read = [&e](const Pua& p) { return e.nand.unit(p); };
  RootFound root = newest_root(e.nand.geometry(), read);
  if (!root.valid) {
    loss.expect(false, when + ": no valid root on the root candidates");
    return;
  }
  uint32_t pua = root.root.bad[unsigned(loss.sb) >> 7];
  Data d = e.nand.unit(Pua::decode(pua));
  if (pua == kMapUnmapped || d.kind != Data::kBlob || !d.blob) {
    loss.expect(false, strf("%s: root %u names bad-map unit 0x%08x, which holds %s", when.c_str(),
                            root.root.sequence, pua, d.str().c_str()));
    return;
  }
  unsigned row = 32 * (unsigned(loss.sb) & 127);
  std::string bits;
  for (unsigned i = 0; i < 2; i++) {
    unsigned bit = 4 * loss.die[i];
    if (!(((*d.blob)[row + bit / 8] >> (bit % 8)) & 1)) bits += strf(" d%u/p0", loss.die[i]);
  }
  g_check.note(strf("%s: root %u at %s, bad-map row of superblock %d %s", when.c_str(), root.root.sequence,
                    root.at.str().c_str(), loss.sb, bits.empty() ? "names both failed blocks" : "misses some"));
  loss.expect(bits.empty(), strf("%s: the bad-map row of superblock %d in root %u (unit %s) shows block%s good",
                                 when.c_str(), loss.sb, root.root.sequence, Pua::decode(pua).str().c_str(),
                                 bits.c_str()));
}

// The two failures under traffic, CHECKPOINT rounds going on after them only when asked for
void fail_both(Env& e, MjLoss& loss, Traffic& traffic, bool rounds_after) {
  g_check.note(strf("first failure at page %u to 6 of the open map/journal superblock, on %s", loss.from_page,
                    target_name(loss.target)));
  traffic.checkpoints = loss.target == kMapPages;
  traffic.run([&] { return loss.done() || loss.missed; }, 1500000, "the two map/journal failures");
  require(!loss.missed, loss.miss + ": the case was not reached, pick another seed");
  traffic.checkpoints = rounds_after;

  // GROWN_BAD shows both marks
  Every every{1024};
  traffic.run(
      [&] {
        if (!every.due(e.cycle)) return false;
        if (counter(e, BFT_CNT_GROWN_BAD, "GROWN_BAD") >= 2) loss.marked_at = e.cycle;
        return loss.marked_at != 0;
      },
      400000, "GROWN_BAD to count both failed blocks");
  g_check.note("GROWN_BAD counts both failed blocks");
}

// The case: failures on the map/journal stream, 20 to 400 more WRITEs, all flushed, a cut, REPLAY,
// a READ of every LBA and the audit
void lost_run(Env& e, Target target, const std::string& test) {
  configure(e);
  boot(e);
  e.host.qd = 32;
  Rng rng(e.opt.seed * 13 + 5);
  MjLoss loss(e, target, e.opt.seed * 7 + 1);
  Traffic traffic(e, loss, e.opt.seed);
  uint64_t cap = reg(e, BFT_REG_CAP_LIMIT, "CAP_LIMIT");
  require(cap == e.opt.user_capacity, strf("CAP_LIMIT %llu after boot, the rule gives %llu", (unsigned long long)cap,
                                           (unsigned long long)e.opt.user_capacity));

  // CHECKPOINT rounds bring map pages to the stream. None starts after the failures, and the cut
  // does not wait for the root of the round that they hit.
  try {
    fail_both(e, loss, traffic, false);
    uint64_t more = 20 + rng.below(381), until = traffic.writes + more;
    traffic.run([&] { return traffic.writes >= until; }, 2000000, "the WRITEs after the failures");
    traffic.finish(false);
    g_check.note(strf("%llu WRITEs after the failures, all flushed", (unsigned long long)more));

    bool retired_before = e.fw.sb_entry(unsigned(loss.sb)).state == kStateRetired;
    g_check.note(strf("power cut at cycle %llu, superblock %d %s", (unsigned long long)e.cycle, loss.sb,
                      retired_before ? "RETIRED" : "not retired"));
    summary_lib::cut_recover(e, "map/journal superblock with no good block");
    read_all(e);
    e.audit("end");

    // The bad blocks and the capacity levels as REPLAY restored them, and the next root
    LevelCheck levels{e, loss, retired_before};
    levels.check("after REPLAY", false);
    uint16_t s = e.fw.cfg_send(kCfgCheckpoint);
    e.fw.cfg_wait(s, true, 2000000);
    if (e.fw.sb_entry(unsigned(loss.sb)).state != kStateRetired) check_root_row(e, loss, "CHECKPOINT after REPLAY");
  } catch (TestFail& f) {
    loss.fail(test, f);
  }
  loss.end(test);
}

void t_mjlost_journal(Env& e) { lost_run(e, kJournalUnits, "mjlost_journal"); }

void t_mjlost_ckpt(Env& e) { lost_run(e, kMapPages, "mjlost_ckpt"); }

// SB_RETIRED, the capacity levels and the bad-map rows of the roots while the superblock that lost
// both blocks on checkpoint map pages is held by the map/journal stream, and once the stream has
// released it and GC has taken it
void t_mjlost_regs(Env& e) {
  configure(e);
  boot(e);
  e.host.qd = 32;
  MjLoss loss(e, kMapPages, e.opt.seed * 7 + 1);
  Traffic traffic(e, loss, e.opt.seed);
  LevelCheck levels{e, loss, false};

  // Every root of a round asked for after both blocks were marked bad names them bad
  unsigned rows = 0;
  traffic.on_round = [&](CfgOp&, uint64_t posted) {
    if (!loss.marked_at || posted <= loss.marked_at) return;
    rows++;
    check_root_row(e, loss, strf("CHECKPOINT posted at cycle %llu", (unsigned long long)posted));
  };

  try {
    fail_both(e, loss, traffic, false);
    traffic.finish();
    levels.check("after the failures", false);

    // Writes and CHECKPOINT rounds until the stream has filled another superblock and two roots have
    // followed, so the oldest MAPJ superblock beyond MJ_RECLAIM is released
    traffic.checkpoints = true;
    unsigned state = kStateMapj;
    Every every{4096};
    traffic.run(
        [&] {
          if (!every.due(e.cycle)) return false;
          state = e.fw.sb_entry(unsigned(loss.sb)).state;
          return state != kStateMapj && state != kStateOpen;
        },
        2500000, strf("the release of map/journal superblock %d", loss.sb));
    g_check.note(strf("superblock %d left the map/journal stream in state %u", loss.sb, state));

    // A superblock with a failed program is collected whatever the GC levels, and a GC erase that
    // finds no good block retires it
    uint64_t until = e.host.stats.units_written + e.ref.ns_size(1) / 2;
    traffic.run(
        [&] {
          if (!every.due(e.cycle)) return false;
          return e.fw.sb_entry(unsigned(loss.sb)).state == kStateRetired || e.host.stats.units_written >= until;
        },
        3000000, strf("the retirement of superblock %d", loss.sb));
    traffic.finish();
    loss.expect(rows > 0, "no CHECKPOINT round ran after both blocks were marked bad");
    levels.check("after the release", true);
    read_all(e);
    e.audit("end");
  } catch (TestFail& f) {
    loss.fail("mjlost_regs", f);
  }
  loss.end("mjlost_regs");
}

}  // namespace

const std::vector<TestDef>& mjlost_tests() {
  static const std::vector<TestDef> tests = {
      {"mjlost_journal", "PROGRAM_FAIL on journal units of both blocks of the open map/journal superblock before "
                         "its middle page, more flushed WRITEs, power cut and REPLAY",
       t_mjlost_journal},
      {"mjlost_ckpt", "PROGRAM_FAIL on checkpoint map pages of both blocks of the open map/journal superblock before "
                      "its middle page, more flushed WRITEs, power cut and REPLAY",
       t_mjlost_ckpt},
      {"mjlost_regs", "SB_RETIRED, the capacity levels and the roots' bad-map rows while a map/journal superblock "
                      "with no good block is held and after it is released",
       t_mjlost_regs},
  };
  return tests;
}

}  // namespace bft
