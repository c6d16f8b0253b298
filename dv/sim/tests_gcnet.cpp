// Top-level tests of a victim whose summary misses units
#include <map>
#include <set>

#include "bft_regs.h"
#include "testlib.h"
#include "workload.h"

namespace bft {

namespace {

// The P2L region holds 16 areas of 4,096 units, and summary unit k is programmed from unit k of one
constexpr uint32_t kP2lAreaUnits = 16 * 4096;

// Summary units of each data superblock as the NAND ports saw them programmed, and the superblocks
// erased since
struct SummaryWatch {
  Env& e;
  uint32_t p2l_base = 0;
  std::vector<std::map<uint32_t, unsigned>> units;  // per superblock: PUA, summary unit index
  std::set<unsigned> erased;

  explicit SummaryWatch(Env& env) : e(env), units(env.geom.blocks) {
    p2l_base = reg(e, BFT_REG_P2L_BASE, "P2L_BASE") & 0x0FFFFFFFu;
  }

  // Plane of beat i of a PROGRAM: four beats per plane of the mask, planes ascending
  static unsigned plane_of_beat(unsigned pmask, size_t i) {
    unsigned n = unsigned(i / 4);
    for (unsigned p = 0; p < 4; p++)
      if ((pmask >> p) & 1) {
        if (n == 0) return p;
        n--;
      }
    return 0;
  }

  void see(const NandOp& op) {
    if (op.pua.block >= units.size() || op.pua.block == 0) return;
    if (op.kind == kNkErase) {
      units[op.pua.block].clear();
      erased.insert(op.pua.block);
      return;
    }
    if (op.kind != kNkProgram) return;
    for (size_t i = 0; i < op.refs.size(); i++) {
      const auto& r = op.refs[i];
      if (!r.first || r.second - p2l_base >= kP2lAreaUnits) continue;
      Pua p = op.pua;
      p.plane = plane_of_beat(op.pmask, i);
      p.unit = unsigned(i % 4);
      units[op.pua.block][p.encode()] = (r.second - p2l_base) & 4095;
    }
  }

  // Units of superblock b on page `page` that hold the latest data of their LBA
  unsigned live_on_page(unsigned b, unsigned page) const {
    unsigned n = 0;
    for (unsigned d = 0; d < e.geom.dies; d++)
      for (unsigned p = 0; p < e.geom.planes; p++) {
        const Nand::Block* blk = e.nand.find_block(d, p, b);
        if (!blk || page >= blk->pages.size() || page >= blk->next_page) continue;
        for (unsigned u = 0; u < 4; u++) {
          const Data& x = blk->pages[page][u];
          if (x.kind != Data::kToken) continue;
          const TokenInfo* ti = e.ref.token_info(x.token);
          if (ti && e.ref.ns_active(ti->ns) && e.ref.latest(ti->ns, ti->lba) == x.token) n++;
        }
      }
    return n;
  }
};

// Random single-unit writes over namespace 1, failing when the host stands still for 200,000 cycles
void write_random(Env& e, uint64_t units, Rng& rng) {
  uint64_t n = 0, last = e.host.stats.units_written, last_cycle = e.cycle;
  uint32_t size = uint32_t(e.ref.ns_size(1));
  while (n < units) {
    if (e.host.pending() == 0 && e.host.in_flight() < e.host.qd) {
      e.host.write(1, uint32_t(rng.below(size)), 1);
      n++;
    }
    e.tick();
    if (e.host.stats.units_written != last) {
      last = e.host.stats.units_written;
      last_cycle = e.cycle;
    }
    if (e.cycle - last_cycle > 200000)
      throw TestFail(strf("host writes stalled for 200,000 cycles after %llu units (FREE_SBS %u, GC_VICTIMS %llu, "
                          "GC_ERASES %llu, SUMMARY_SCANS %llu)\n",
                          (unsigned long long)e.host.stats.units_written, e.fw.read(BFT_REG_FREE_SBS),
                          (unsigned long long)e.fw.counter(BFT_CNT_GC_VICTIMS),
                          (unsigned long long)e.fw.counter(BFT_CNT_GC_ERASES),
                          (unsigned long long)e.fw.counter(BFT_CNT_SUMMARY_SCANS)) +
                     e.hang_report());
  }
}

// The summary units of odd pages of one closed superblock read as erased, so its summary lists
// only the units of even pages. The victim is the first superblock whose summary GC reads while it
// holds at least four live units on each kind of page. GC must relocate what the summary lists, find the rest
// by one map scan and lose nothing.
void t_gc_summary_missing(Env& e) {
  small_pool(e);
  boot(e);
  SummaryWatch w(e);
  e.on_nand_op = [&w](const NandOp& op, uint64_t) { w.see(op); };
  Rng rng(e.opt.seed);
  e.host.qd = 64;
  uint64_t scans_before = counter(e, BFT_CNT_SUMMARY_SCANS, "SUMMARY_SCANS");
  int victim = -1;
  unsigned missed = 0, listed = 0, corrupted_reads = 0;

  e.faults.read_hook = [&](const NandOp& op, Data& d) {
    if (op.refs.empty() || !op.refs[0].first || op.pua.block >= w.units.size()) return;
    const auto& sum = w.units[op.pua.block];
    auto it = sum.find(op.pua.encode());
    if (it == sum.end()) return;
    if (victim < 0) {
      unsigned odd = 0, even = 0;
      for (unsigned pg = 0; pg < e.geom.pages; pg++)
        (pg & 1 ? odd : even) += w.live_on_page(op.pua.block, pg);
      if (odd < 4 || even < 4) return;
      victim = int(op.pua.block);
      missed = odd;
      listed = even;
      w.erased.erase(op.pua.block);
      g_check.note(strf("summary of superblock %d: the odd pages (%u live units) read as erased, the even pages "
                        "(%u live units) as programmed",
                        victim, odd, even));
    }
    if (int(op.pua.block) != victim || !(it->second & 1)) return;
    d = Data::erased();
    corrupted_reads++;
  };

  uint64_t limit = 12 * e.ref.ns_size(1), n = 0;
  while (victim < 0 || !w.erased.count(unsigned(victim))) {
    require(n < limit, victim < 0 ? std::string("GC read no summary of a superblock with live units on odd and "
                                                "even pages")
                                  : strf("superblock %d was not collected in %llu random writes", victim,
                                         (unsigned long long)n));
    write_random(e, 128, rng);
    n += 128;
  }
  e.faults.read_hook = nullptr;
  e.drain(2000000);
  e.on_nand_op = nullptr;

  uint64_t scans = counter(e, BFT_CNT_SUMMARY_SCANS, "SUMMARY_SCANS") - scans_before;
  uint64_t lost = counter(e, BFT_CNT_GC_LOST, "GC_LOST");
  printf("MEASURE gc summary missing: superblock %d, %u live units unlisted, %u listed, %u corrupted summary reads, "
         "SUMMARY_SCANS +%llu, GC_LOST %llu\n",
         victim, missed, listed, corrupted_reads, (unsigned long long)scans, (unsigned long long)lost);
  require(corrupted_reads > 0, "no summary read of the victim was corrupted");
  require(scans == 1, strf("SUMMARY_SCANS rose by %llu while one victim's summary missed units",
                           (unsigned long long)scans));
  require(lost == 0, strf("GC_LOST is %llu; no unit was unreadable", (unsigned long long)lost));
  read_all(e);
  e.audit("end");
}

}  // namespace

const std::vector<TestDef>& gcnet_tests() {
  static const std::vector<TestDef> tests = {
      {"gc_summary_missing", "a summary lists only some of its units: GC finds the rest by one map scan",
       t_gc_summary_missing},
  };
  return tests;
}

}  // namespace bft
