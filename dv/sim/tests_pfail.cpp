// Top-level tests of program failures: no program after a failure status, bad-block records, retirement
#include <algorithm>
#include <map>
#include <set>

#include "bft_regs.h"
#include "jformat.h"
#include "testlib.h"
#include "workload.h"

namespace bft {

namespace {

// What the NAND ports show around injected program failures. A failed block is (die, plane, block).
// Its die stays busy until the status is taken, so every later PROGRAM there comes after the status.
struct FailWatch {
  Env& e;
  std::map<std::array<unsigned, 3>, uint64_t> failed;  // block, serial of the failing program
  std::vector<std::string> late;                       // programs that reached a failed block
  std::map<std::pair<unsigned, unsigned>, unsigned> bad_records;  // BAD_BLOCK records per (superblock, index)
  std::set<uint32_t> journal_seqs;
  unsigned empty_masks = 0;

  explicit FailWatch(Env& env) : e(env) {
    e.on_nand_op = [this](const NandOp& op, uint64_t now) { see(op, now); };
  }
  ~FailWatch() { e.on_nand_op = nullptr; }

  void fail(const NandOp& op, unsigned plane) { failed[{op.die, plane, op.pua.block}] = op.serial; }

  void see(const NandOp& op, uint64_t now) {
    if (op.kind == kNkErase) {
      for (unsigned p = 0; p < 4; p++)
        if ((op.pmask >> p) & 1) failed.erase({op.die, p, op.pua.block});
      return;
    }
    if (op.kind != kNkProgram) return;
    if (op.pmask == 0) empty_masks++;
    for (unsigned p = 0; p < 4; p++) {
      if (!((op.pmask >> p) & 1)) continue;
      auto it = failed.find({op.die, p, op.pua.block});
      if (it == failed.end() || it->second == op.serial) continue;
      if (late.size() < 8)
        late.push_back(strf("cycle %llu PROGRAM %s mask %x", (unsigned long long)now, op.pua.str().c_str(), op.pmask));
      else
        late.back() = "...";
    }
    for (auto& d : op.data) {
      if (d.kind != Data::kBlob || !d.blob || !is_journal_unit(*d.blob)) continue;
      JournalUnit u;
      if (!parse_journal_unit(*d.blob, u) || !journal_seqs.insert(u.seq).second) continue;
      for (auto r : u.records) {
        JournalRecord j = decode_record(r);
        if (!j.mapset && j.type == kRecBadBlock) bad_records[{j.sb, unsigned(r >> 10) & 0xFF}]++;
      }
    }
  }

  // Faults are kept until the end of the run, so one run shows all of them
  std::vector<std::string> faults;
  void expect(bool cond, const std::string& msg) {
    if (!cond) faults.push_back(msg);
  }

  void check() {
    std::string all;
    for (auto& s : late) all += "\n  " + s;
    expect(late.empty(), strf("PROGRAMs reached a block after its PROGRAM_FAIL status:%s", all.c_str()));
    expect(empty_masks == 0, strf("%u PROGRAMs with an empty plane mask", empty_masks));
    for (auto& kv : bad_records)
      expect(kv.second == 1, strf("block %u of superblock %u has %u BAD_BLOCK records, expected 1", kv.first.second,
                                  kv.first.first, kv.second));
  }

  void end() {
    std::string all;
    for (auto& s : faults) all += (all.empty() ? "" : "; ") + s;
    require(faults.empty(), all);
  }
};

bool host_program(Env& e, const NandOp& op) {
  if (op.kind != kNkProgram || op.refs.empty()) return false;
  bool data = false;
  for (auto& r : op.refs) {
    if (r.first || e.ch[0]->is_gc_handle(r.second)) return false;
    if (r.second != e.fw.pad_handle) data = true;
  }
  return data;
}

// Random WRITEs of 1 to `most` units over namespace 1, until `units` or stop
void writes(Env& e, Rng& rng, uint64_t units, unsigned most, const std::function<bool()>& stop = nullptr) {
  uint32_t size = uint32_t(e.ref.ns_size(1));
  uint64_t n = 0, t0 = e.cycle, last = e.host.stats.cmds;
  while (n < units && !(stop && stop())) {
    if (e.host.pending() == 0 && e.host.in_flight() < e.host.qd) {
      unsigned count = most == 4 ? 4 : 1 + unsigned(rng.below(most));
      uint32_t lba = uint32_t(rng.below(size - count + 1));
      e.host.write(1, lba, count);
      n += count;
    }
    e.tick();
    if (e.host.stats.cmds != last) {
      last = e.host.stats.cmds;
      t0 = e.cycle;
    }
    require(e.cycle - t0 < 300000, strf("WRITEs stalled for 300,000 cycles after %llu units", (unsigned long long)n));
  }
}

void finish(Env& e, FailWatch& w, uint64_t grown) {
  e.faults.program_hook = nullptr;
  auto f = e.host.flush();
  e.wait_done(f, 2000000);
  e.drain(2000000);
  w.check();
  uint64_t g = counter(e, BFT_CNT_GROWN_BAD, "GROWN_BAD");
  w.expect(g == grown, strf("GROWN_BAD %llu, expected %llu", (unsigned long long)g, (unsigned long long)grown));
  read_all(e);
  e.audit("end");
}

// Small pool at the limit, random 4-unit WRITEs, a PROGRAM_FAIL on a page-2 host program of a data
// superblock, then one on a page-2 GC program
void t_pfail_stripe(Env& e) {
  small_pool(e, 4, 0, 2);
  boot(e);
  FailWatch w(e);
  Rng rng(e.opt.seed);
  e.host.qd = 32;
  unsigned want = 0, fired = 0;  // want 1: host, 2: GC
  e.faults.program_hook = [&](const NandOp& op, unsigned& plane) {
    if (!want || op.pua.page != 2) return false;
    if (want == 1 ? !host_program(e, op) : !gc_program(e, op)) return false;
    std::vector<unsigned> planes;
    for (unsigned p = 0; p < 4; p++)
      if ((op.pmask >> p) & 1) planes.push_back(p);
    plane = planes[rng.below(planes.size())];
    w.fail(op, plane);
    g_check.note(strf("PROGRAM_FAIL injected at %s plane %u (%s)", op.pua.str().c_str(), plane,
                      want == 1 ? "host" : "GC"));
    want = 0;
    fired++;
    return true;
  };
  writes(e, rng, e.ref.ns_size(1) / 2, 4);
  want = 1;
  writes(e, rng, 4 * e.ref.ns_size(1), 4, [&] { return want == 0; });
  require(fired == 1, "no page-2 host program took the failure");
  writes(e, rng, e.ref.ns_size(1) / 2, 4);
  want = 2;
  writes(e, rng, 16 * e.ref.ns_size(1), 4, [&] { return want == 0; });
  require(fired == 2, "no page-2 GC program took the failure");
  writes(e, rng, e.ref.ns_size(1) / 2, 4);
  finish(e, w, 2);
  w.end();
}

// 4 dies of one plane, 64 blocks, 16 pages: one failure at a host page from 2 to 12 leaves its die
// without a good plane in that superblock
void t_pfail_die(Env& e) {
  e.geom.dies = 4;
  e.geom.planes = 1;
  e.geom.blocks = 64;
  e.geom.pages = 16;
  e.opt.blocks = 64;
  e.nand.set_geometry(e.geom);
  uint64_t cap = capacity_limit(e.geom, e.geom.dies, 1, BFT_REG_MJ_RECLAIM_RESET, kTightLow, kTightHigh,
                                kTightReserve);
  e.opt.user_capacity = cap;
  e.opt.ns_units = cap / 2;
  e.opt.boot_gc_tune = tune_word(kTightLow, kTightHigh, kTightReserve);
  boot(e);
  FailWatch w(e);
  Rng rng(e.opt.seed);
  e.host.qd = 32;
  unsigned page = 2 + unsigned(rng.below(11));
  bool want = false;
  e.faults.program_hook = [&](const NandOp& op, unsigned& plane) {
    if (!want || op.pua.page != page || !host_program(e, op)) return false;
    plane = 0;
    w.fail(op, plane);
    g_check.note(strf("PROGRAM_FAIL injected at %s", op.pua.str().c_str()));
    want = false;
    return true;
  };
  writes(e, rng, 500, 8);
  want = true;
  writes(e, rng, 4 * e.ref.ns_size(1), 8, [&] { return !want; });
  require(!want, strf("no host program of page %u took the failure", page));
  writes(e, rng, 2000, 8);
  finish(e, w, 1);
  w.end();
}

// 2 dies of one plane: both blocks of one data superblock fail, so it has no good block left and
// must be retired, and CAP_LIMIT falls by one pool superblock
void t_pfail_retire(Env& e) {
  share_pool(e, 2, 1, 96, 16, 2);
  FailWatch w(e);
  Rng rng(e.opt.seed);
  e.host.qd = 32;
  unsigned stage = 0, sb = 0, first_die = 0, first_page = 0;
  e.faults.program_hook = [&](const NandOp& op, unsigned& plane) {
    if (stage == 0 || stage == 3 || op.pua.page < 2 || op.pua.page > 13 - 2 * (stage == 1) || !host_program(e, op))
      return false;
    if (stage == 2 && (op.pua.block != sb || op.die == first_die || op.pua.page < first_page + 2)) return false;
    plane = 0;
    w.fail(op, plane);
    g_check.note(strf("PROGRAM_FAIL injected at %s", op.pua.str().c_str()));
    if (stage == 1) {
      sb = op.pua.block;
      first_die = op.die;
      first_page = op.pua.page;
    }
    stage++;
    return true;
  };
  writes(e, rng, 600, 8);
  stage = 1;
  writes(e, rng, 4 * e.ref.ns_size(1), 8, [&] { return stage == 2; });
  require(stage == 2, "no host program took the first failure");
  writes(e, rng, 4 * e.ref.ns_size(1), 8, [&] { return stage == 3; });
  require(stage == 3, strf("no host program on the other die of superblock %u took the second failure two pages later", sb));
  // The superblock still holds data, so it is retired once priority GC has emptied it. The writes
  // stop at the retirement or after half the namespace.
  uint64_t retired = 0;
  writes(e, rng, e.ref.ns_size(1) / 2, 8, [&] {
    if ((e.cycle & 1023) == 0) retired = counter(e, BFT_CNT_SB_RETIRED, "SB_RETIRED");
    return retired != 0;
  });
  finish(e, w, 2);
  retired = counter(e, BFT_CNT_SB_RETIRED, "SB_RETIRED");
  w.expect(retired == 1, strf("SB_RETIRED %llu, expected 1", (unsigned long long)retired));
  Firmware::SbEntry x = e.fw.sb_entry(sb);
  w.expect(x.state == 5, strf("superblock %u is in state %u, expected RETIRED (5)", sb, x.state));
  Geometry g = e.geom;
  g.blocks -= 1;
  uint64_t want_limit = capacity_limit(g, g.dies, 0, BFT_REG_MJ_RECLAIM_RESET, kTightLow, kTightHigh, kTightReserve);
  uint64_t limit = reg(e, BFT_REG_CAP_LIMIT, "CAP_LIMIT");
  w.expect(limit == want_limit, strf("CAP_LIMIT %llu with superblock %u retired, the rule gives %llu",
                                     (unsigned long long)limit, sb, (unsigned long long)want_limit));
  w.end();
}

}  // namespace

const std::vector<TestDef>& pfail_tests() {
  static const std::vector<TestDef> tests = {
      {"pfail_stripe", "page-2 PROGRAM_FAIL on a host and a GC superblock at the limit: no later PROGRAM reaches "
                       "the failed block, one BAD_BLOCK record each",
       t_pfail_stripe},
      {"pfail_die", "PROGRAM_FAIL on a die of one plane: the die is skipped, summary pages included, GROWN_BAD 1",
       t_pfail_die},
      {"pfail_retire", "both blocks of a superblock fail: it is retired, SB_RETIRED 1, CAP_LIMIT by the rule",
       t_pfail_retire},
  };
  return tests;
}

}  // namespace bft
