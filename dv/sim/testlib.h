// Helpers shared by the directed top-level tests
#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "bft_regs.h"
#include "harness.h"

namespace bft {

void require(bool cond, const std::string& msg);

// APB access that fails the test on an error response
uint32_t reg(Env& e, uint32_t addr, const char* name);
uint64_t counter(Env& e, uint32_t off, const char* name);

// The tightest legal pool: 19 pool superblocks of 512 units (256 with two pages), GC_TUNE low 4,
// high 5, reserve 2 sent at boot, and namespace 1 as large as the capacity rule allows, exactly
// the minimum spare. With retire_dies, room is kept for that many DIE_RETIREs; with bad_blocks, for
// that many grown bad blocks. Returns the capacity.
constexpr unsigned kPoolBlocks = 20;
constexpr unsigned kTightLow = 4, kTightHigh = 5, kTightReserve = 2;
uint64_t small_pool(Env& e, unsigned pages = 4, unsigned retire_dies = 0, unsigned bad_blocks = 0);

// A pool of the given shape at the tightest GC_TUNE, with namespace 1 and the user capacity at
// 1/share of the capacity rule's limit. Boots, checks CAP_LIMIT against the rule and returns it.
uint64_t share_pool(Env& e, unsigned dies, unsigned planes, unsigned blocks, unsigned pages, unsigned share);

uint32_t tune_word(unsigned low, unsigned high, unsigned reserve);
void gc_tune(Env& e, unsigned low, unsigned high, unsigned reserve, unsigned policy = 0);

// Sequential writes of LBAs [from, to) of namespace 1 in 16-unit commands, then FLUSH
void fill_range(Env& e, uint32_t from, uint32_t to);

// Strict READ of LBAs [0, to) of namespace 1 (all of it by default) against the reference model
void read_all(Env& e, uint64_t to = 0);

// FLUSH, then every command complete and every write handle released
void quiesce(Env& e);

// Runs until no NAND operation was seen for `quiet` cycles, or for at most `limit` cycles. GC and
// checkpoint rounds go on for a while after the host stops, and an audit that sees NAND work
// repeats itself.
void wait_nand_quiet(Env& e, uint64_t quiet = 4000, uint64_t limit = 150000);

// NAND operations that carry GC buffer handles
bool gc_read(Env& e, const NandOp& op);
bool gc_program(Env& e, const NandOp& op);

// Helpers of the summary tests. They sit in a namespace of their own because other test files keep
// local helpers of the same names.
namespace summary_lib {

// The P2L region holds 16 areas of 4,096 units, and summary unit k is programmed from unit k of one
constexpr uint32_t kP2lAreaUnits = 16 * 4096;

// What the NAND ports show of each superblock since its last erase. A unit programmed from the P2L
// region is a summary unit, and a host or GC buffer handle marks a data superblock.
struct Watch {
  struct Sb {
    bool data = false, gc = false, summary = false;
    std::map<unsigned, uint32_t> summary_units;  // summary unit index, PUA
  };
  Env& e;
  uint32_t p2l_base = 0;
  std::vector<Sb> sb;
  std::set<unsigned> erased;  // superblocks with an ERASE since the last clear
  std::function<void(const NandOp&, uint64_t)> extra;

  explicit Watch(Env& env) : e(env), sb(env.geom.blocks) {
    p2l_base = reg(e, BFT_REG_P2L_BASE, "P2L_BASE") & 0x0FFFFFFFu;
    e.on_nand_op = [this](const NandOp& op, uint64_t now) {
      see(op);
      if (extra) extra(op, now);
    };
  }
  ~Watch() { e.on_nand_op = nullptr; }

  bool summary_ref(const std::pair<bool, uint32_t>& r) const {
    return r.first && r.second - p2l_base < kP2lAreaUnits;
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
    if (op.pua.block >= sb.size()) return;
    Sb& s = sb[op.pua.block];
    if (op.kind == kNkErase) {
      s = Sb();
      erased.insert(op.pua.block);
      return;
    }
    if (op.kind != kNkProgram || op.pua.block == 0) return;
    for (size_t i = 0; i < op.refs.size(); i++) {
      const auto& r = op.refs[i];
      if (!r.first) {
        if (r.second == e.fw.pad_handle) continue;
        s.data = true;
        if (e.ch[0]->is_gc_handle(r.second)) s.gc = true;
      } else if (summary_ref(r)) {
        s.summary = true;
        Pua p = op.pua;
        p.plane = plane_of_beat(op.pmask, i);
        p.unit = unsigned(i % 4);
        s.summary_units[(r.second - p2l_base) & 4095] = p.encode();
      }
    }
  }

  // Units of superblock b that hold the latest data of their LBA
  unsigned live(unsigned b) const {
    unsigned n = 0;
    for (unsigned d = 0; d < e.geom.dies; d++)
      for (unsigned p = 0; p < e.geom.planes; p++) {
        const Nand::Block* blk = e.nand.find_block(d, p, b);
        if (!blk) continue;
        for (unsigned pg = 0; pg < blk->pages.size() && pg < blk->next_page; pg++)
          for (unsigned u = 0; u < 4; u++) {
            const Data& x = blk->pages[pg][u];
            if (x.kind != Data::kToken) continue;
            const TokenInfo* ti = e.ref.token_info(x.token);
            if (ti && e.ref.ns_active(ti->ns) && e.ref.latest(ti->ns, ti->lba) == x.token) n++;
          }
      }
    return n;
  }

  // Every summary unit of b is on NAND: a whole summary, one unit a page
  bool summary_done(unsigned b) const {
    const Sb& s = sb[b];
    if (!s.summary || s.summary_units.size() < e.geom.pages) return false;
    for (auto& kv : s.summary_units)
      if (e.nand.unit(Pua::decode(kv.second)).kind != Data::kBlob) return false;
    return true;
  }

  // For stall reports: superblock:content/summary units/live units, h host, g GC
  std::string report() const {
    std::string out = "\n  seen at the NAND ports (content/summary units/live):";
    for (unsigned b = 1; b < sb.size(); b++) {
      const Sb& s = sb[b];
      if (!s.data && !s.summary) continue;
      out += strf(" %u:%s/%zu/%u", b, !s.data ? "-" : s.gc ? "g" : "h", s.summary_units.size(), live(b));
    }
    return out;
  }

  // Superblocks with live units on NAND and a valid count in the table. A GC copy whose CAS lost, or
  // whose flip was not durable at a cut, holds a latest token too but counts nothing.
  std::set<unsigned> live_blocks() const {
    std::set<unsigned> out;
    for (unsigned b = 1; b < sb.size(); b++)
      if (live(b) && e.fw.sb_entry(b).valid > 0) out.insert(b);
    return out;
  }

  // Data superblocks with live data and no whole summary on NAND
  std::set<unsigned> open_with_data() const {
    std::set<unsigned> out;
    for (unsigned b = 1; b < sb.size(); b++)
      if (sb[b].data && !summary_done(b) && live(b)) out.insert(b);
    return out;
  }

  // Data superblocks with live data and a whole summary on NAND
  std::set<unsigned> closed_with_data() const {
    std::set<unsigned> out;
    for (unsigned b = 1; b < sb.size(); b++)
      if (sb[b].data && summary_done(b) && live(b)) out.insert(b);
    return out;
  }
};

// Superblock table through the debug window, for stall reports: sb:state/valid/erases
std::string sbt_dump(Env& e);
std::string list(const std::set<unsigned>& s);

// A map scan can hold the host at the pool floor for a while, so an erase or a finished scan since
// the last call counts as progress
bool gc_moved(Env& e, uint64_t& mark);

// Random single-unit writes over namespace 1 on `streams` streams, with a stall watchdog, for `units` or
// until stop holds. WRITEs may be given a second allowed status and a completion callback.
void write_random(Env& e, uint64_t units, Rng& rng, unsigned streams = 1, const std::function<bool()>& stop = nullptr,
                  int alt_expect = -1, const std::function<void(Cmd&)>& on_done = nullptr);
void write_until_gc(Env& e, Rng& rng, unsigned streams = 1);

// Random writes until every superblock of `want` has been erased since the watch was cleared
void collect(Env& e, Watch& w, const std::set<unsigned>& want, Rng& rng, unsigned fills, const std::string& what);

// Cut now and REPLAY, again if a cut lands inside it
void cut_recover(Env& e, const std::string& label);

// Counter checks that let the test run on to its reads and audit, so one run shows every fault. The
// first failure of the harness ends a run at its next cycle, so these are kept aside until the end.
void expect(bool cond, const std::string& msg);
void end_deferred();

uint64_t summary_scans(Env& e);
uint64_t summary_writes(Env& e);

}  // namespace summary_lib

}  // namespace bft
