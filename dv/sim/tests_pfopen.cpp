// Top-level tests of program failures that reach the superblock the allocator is filling
#include <set>

#include "bft_regs.h"
#include "jformat.h"
#include "testlib.h"
#include "workload.h"

namespace bft {

namespace {

// Two dies of one plane and a host load light enough that the allocator stays close to the
// programs, so both blocks of the superblock it fills fail while it is still open. It closes
// after the group being built, with its summary written on the journal stream, priority GC
// empties it once the pool runs low, and the GC erase retires it. Its data stays readable
// throughout, and CAP_LIMIT follows the capacity rule with one pool superblock less.
void t_pfail_open_retire(Env& e) {
  share_pool(e, 2, 1, 24, 16, 2);

  // PROGRAMs with an empty mask, and the summary address of every SB_CLOSE record
  unsigned empty_masks = 0;
  std::set<uint32_t> journal_seqs;
  std::map<unsigned, uint32_t> close_pua;
  e.on_nand_op = [&](const NandOp& op, uint64_t) {
    if (op.kind != kNkProgram) return;
    if (op.pmask == 0) empty_masks++;
    for (auto& d : op.data) {
      if (d.kind != Data::kBlob || !d.blob || !is_journal_unit(*d.blob)) continue;
      JournalUnit u;
      if (!parse_journal_unit(*d.blob, u) || !journal_seqs.insert(u.seq).second) continue;
      for (auto r : u.records) {
        JournalRecord j = decode_record(r);
        if (!j.mapset && j.type == kRecSbClose) close_pua[j.sb] = j.pua;
      }
    }
  };

  // The first failure takes a host program of page 2 to 5, the second one the other die of
  // the same superblock a page later, while the allocator still places data there.
  Rng rng(e.opt.seed);
  unsigned stage = 0, sb = 0, first_die = 0, first_page = 0;
  e.faults.program_hook = [&](const NandOp& op, unsigned& plane) {
    if (stage != 1 && stage != 2) return false;
    if (op.refs.empty() || op.refs[0].first || e.ch[0]->is_gc_handle(op.refs[0].second)) return false;
    if (stage == 1 && (op.pua.page < 2 || op.pua.page > 5)) return false;
    if (stage == 2 && (op.pua.block != sb || op.die == first_die || op.pua.page <= first_page)) return false;
    plane = 0;
    g_check.note(strf("PROGRAM_FAIL injected at %s", op.pua.str().c_str()));
    if (stage == 1) {
      sb = op.pua.block;
      first_die = op.die;
      first_page = op.pua.page;
    }
    stage++;
    return true;
  };

  uint32_t size = uint32_t(e.ref.ns_size(1));
  // WRITEs of 1 to 8 units, at most one every `gap` cycles
  auto write_until = [&](unsigned qd, uint64_t gap, uint64_t units, const std::function<bool()>& stop) {
    e.host.qd = qd;
    uint64_t n = 0, t0 = e.cycle, last = e.host.stats.cmds, next = e.cycle;
    while (n < units && !stop()) {
      if (e.host.pending() == 0 && e.host.in_flight() < e.host.qd && e.cycle >= next) {
        unsigned count = 1 + unsigned(rng.below(8));
        e.host.write(1, uint32_t(rng.below(size - count + 1)), count);
        n += count;
        next = e.cycle + gap;
      }
      e.tick();
      if (e.host.stats.cmds != last) {
        last = e.host.stats.cmds;
        t0 = e.cycle;
      }
      require(e.cycle - t0 < 300000, strf("WRITEs stalled for 300,000 cycles after %llu units", (unsigned long long)n));
    }
  };

  // Two dies program a page of four units in 400 cycles each, so one WRITE of 4.5 units on
  // average every 400 cycles keeps the die queues short and the allocator's cursor a group or
  // two ahead of the programs.
  write_until(8, 0, 400, [] { return false; });
  e.drain(2000000);
  stage = 1;
  write_until(1, 400, 4 * size, [&] { return stage == 3; });
  require(stage == 3, strf("the host programs of superblock %u did not take both failures", sb));
  e.faults.program_hook = nullptr;

  // fill until GC has emptied and retired the superblock
  uint64_t retired = 0;
  write_until(32, 0, 6 * size, [&] {
    if ((e.cycle & 1023) == 0) retired = counter(e, BFT_CNT_SB_RETIRED, "SB_RETIRED");
    return retired != 0;
  });
  auto f = e.host.flush();
  e.wait_done(f, 2000000);
  e.drain(2000000);
  e.on_nand_op = nullptr;

  std::string faults;
  auto expect = [&](bool cond, const std::string& msg) {
    if (!cond) faults += (faults.empty() ? "" : "; ") + msg;
  };
  expect(empty_masks == 0, strf("%u PROGRAMs with an empty plane mask", empty_masks));
  // No good position was left for the summary, so it was written on the journal stream.
  auto cp = close_pua.find(sb);
  expect(cp != close_pua.end(), strf("no SB_CLOSE record for superblock %u", sb));
  if (cp != close_pua.end())
    expect(cp->second != 0xFFFFFFFFu && ((cp->second >> 14) & 0x3FF) != sb,
           strf("superblock %u closed with summary address %08x", sb, cp->second));
  retired = counter(e, BFT_CNT_SB_RETIRED, "SB_RETIRED");
  expect(retired == 1, strf("SB_RETIRED %llu, expected 1", (unsigned long long)retired));
  Firmware::SbEntry x = e.fw.sb_entry(sb);
  expect(x.state == 5, strf("superblock %u is in state %u, expected RETIRED (5)", sb, x.state));
  Geometry g = e.geom;
  g.blocks -= 1;
  uint64_t want_limit = capacity_limit(g, g.dies, 0, BFT_REG_MJ_RECLAIM_RESET, kTightLow, kTightHigh, kTightReserve);
  uint64_t limit = reg(e, BFT_REG_CAP_LIMIT, "CAP_LIMIT");
  expect(limit == want_limit, strf("CAP_LIMIT %llu with superblock %u retired, the rule gives %llu",
                                   (unsigned long long)limit, sb, (unsigned long long)want_limit));
  read_all(e);
  e.audit("end");
  require(faults.empty(), faults);
}

}  // namespace

const std::vector<TestDef>& pfopen_tests() {
  static const std::vector<TestDef> tests = {
      {"pfail_open_retire", "both blocks of the superblock being filled fail: no PROGRAM with an empty mask, the "
                            "superblock closes, GC empties it and it is retired, CAP_LIMIT by the rule",
       t_pfail_open_retire},
  };
  return tests;
}

}  // namespace bft
