// NAND array model and the eight channel controllers behind m_nand and s_nstat
#pragma once

#include <deque>
#include <functional>
#include <set>
#include <unordered_map>
#include <vector>

#include "bufmgr.h"
#include "common.h"
#include "ddr.h"

namespace bft {

struct NandTiming {
  uint64_t t_read = 2000;
  uint64_t t_prog = 8000;
  uint64_t t_erase = 20000;
  uint64_t t_xfer = 64;
};

// One operation as the channel controller received it
struct NandOp {
  unsigned kind = 0;
  unsigned opid = 0;
  unsigned die = 0;
  Pua pua;
  unsigned pmask = 0;
  std::vector<std::pair<bool, uint32_t>> refs;  // (DDR reference, value)
  std::vector<Data> data;                       // program source, taken as the beats arrive
  uint64_t header_at = 0;    // cycle of the header beat
  uint64_t accepted_at = 0;  // cycle of the last beat
  uint64_t done_at = 0;
  uint64_t remaining = 0;
  bool started = false;
  bool side = false;  // a READ, or a PROGRAM during a suspended ERASE, sent inside a SUSPEND window
  unsigned status = 0;
  unsigned fail_plane = 0;
  uint64_t serial = 0;
};

class Nand {
 public:
  struct Block {
    std::vector<std::array<Data, 4>> pages;
    unsigned next_page = 0;
    unsigned erases = 0;
    bool factory_bad = false;
    bool grown_bad = false;
    // First page written after another plane of the same die and block failed a program. The
    // block then takes group programs without the failed plane, and the allocator places their
    // units again, so these pages hold copies that nothing references. Cleared by an erase.
    int stripped_from = -1;
  };

  explicit Nand(const Geometry& g) : geom_(g) {}
  void set_geometry(const Geometry& g) { geom_ = g; }
  const Geometry& geometry() const { return geom_; }

  Block& block(unsigned die, unsigned plane, unsigned blk);
  const Block* find_block(unsigned die, unsigned plane, unsigned blk) const;
  Data unit(const Pua& p) const;
  void set_unit(const Pua& p, const Data& d);
  void erase(unsigned die, unsigned plane, unsigned blk);
  unsigned copies(uint64_t token) const {
    auto it = copies_.find(token);
    return it == copies_.end() ? 0 : it->second;
  }
  bool is_bad(unsigned die, unsigned plane, unsigned blk) const;
  void mark_factory_bad(unsigned die, unsigned plane, unsigned blk) {
    block(die, plane, blk).factory_bad = true;
  }
  std::vector<std::array<unsigned, 3>> factory_bad_list() const;

  // Every programmed unit, for the journal scan
  template <typename F>
  void for_each_unit(F f) const {
    for (auto& kv : blocks_) {
      unsigned die = kv.first >> 12, plane = (kv.first >> 10) & 3, blk = kv.first & 0x3FF;
      for (unsigned pg = 0; pg < kv.second.pages.size() && pg < kv.second.next_page; pg++)
        for (unsigned u = 0; u < 4; u++) {
          Pua p;
          p.die = die;
          p.plane = plane;
          p.block = blk;
          p.page = pg;
          p.unit = u;
          f(p, kv.second.pages[pg][u]);
        }
    }
  }

  uint32_t life = 0;

  // Fences of failed planes: once the status of a PROGRAM_FAIL on plane p of a NAND block has been
  // taken, no later PROGRAM with p in its mask may reach that NAND block until it is erased. A
  // power cut clears them, because a block whose BAD_BLOCK record was not durable is used again.
  struct Fence {
    uint64_t taken_at = 0;
    unsigned page = 0, opid = 0;
  };
  void fence(unsigned die, unsigned plane, unsigned blk, const Fence& f) { fences_[key(die, plane, blk)] = f; }
  const Fence* fence_of(unsigned die, unsigned plane, unsigned blk) const {
    auto it = fences_.find(key(die, plane, blk));
    return it == fences_.end() ? nullptr : &it->second;
  }
  void clear_fences() { fences_.clear(); }
  // A test that wants to see every fault of a run keeps these until its end instead of stopping
  bool defer_fence_faults = false;
  std::vector<std::string> fence_faults;
  uint64_t fence_fault_count = 0;
  void fence_fault(const std::string& where, const std::string& what);

  // In-flight programs per block number, to catch an erase of an open superblock
  std::unordered_map<unsigned, unsigned> programs_in_flight;

  struct Stats {
    uint64_t program_ops = 0, erase_ops = 0, read_ops = 0;
    uint64_t units_programmed = 0, units_from_handle = 0, units_from_ddr = 0;
    uint64_t units_pad = 0, units_journal = 0, units_gc = 0;
    uint64_t program_fails = 0, erase_fails = 0, uncorrectable = 0, erased_reads = 0;
    uint64_t suspends = 0;
    uint64_t register_hits = 0, suspended_programs = 0;
  } stats;

 private:
  static uint32_t key(unsigned die, unsigned plane, unsigned blk) {
    return (die << 12) | (plane << 10) | blk;
  }
  void count(const Data& d, int delta);
  Geometry geom_;
  std::unordered_map<uint32_t, Block> blocks_;
  std::unordered_map<uint64_t, unsigned> copies_;
  std::unordered_map<uint32_t, Fence> fences_;
};

// Failures to inject, by rate and by test hooks that see each operation
struct FaultPlan {
  double program_fail_rate = 0;
  double erase_fail_rate = 0;
  double uncorrectable_rate = 0;
  std::set<uint32_t> uncorrectable_at;  // PUAs
  uint64_t unreadable_dies = 0;         // every READ of these dies is UNCORRECTABLE
  std::function<bool(const NandOp&, unsigned& plane)> program_hook;
  std::function<bool(const NandOp&, unsigned& plane)> erase_hook;
  // Extra cycles an operation takes, to hold one program or read in flight
  std::function<uint64_t(const NandOp&)> delay_hook;
  // Testbench fault: may replace what a READ returns, while the stored unit stays as programmed
  std::function<void(const NandOp&, Data&)> read_hook;
};

class ChannelCtrl {
 public:
  ChannelCtrl(unsigned channel, Nand& nand, BufferManager& bufs, Ddr& ddr, const NandTiming& t,
              FaultPlan& faults, uint64_t seed);
  void set_backpressure(unsigned p) { backpressure_ = p; }
  void set_pad_handle(uint32_t h) { pad_handle_ = h; }
  void set_gc_pool(uint32_t base, uint32_t count) {
    gc_base_ = base;
    gc_count_ = count;
  }
  bool is_gc_handle(uint32_t h) const { return h - gc_base_ < gc_count_; }
  void set_journal_magic(uint32_t m) { journal_magic_ = m; }
  bool log = false;
  bool log_ddr_changes = true;
  bool late_ddr_data = false;  // take DDR sources at the end of the program instead of at the beat
  uint64_t ddr_changed = 0;

  void drive(bool& nand_ready, bool& nstat_valid, uint32_t& nstat_data);
  void edge(bool nand_valid, uint64_t nand_data, bool nand_ready, bool nstat_valid,
            bool nstat_ready, uint64_t now);
  void power_loss();
  bool idle() const;
  unsigned busy_dies() const;
  std::string describe(uint64_t now) const;

  // Called for every erase before it runs, with the block's content still there
  std::function<void(unsigned die, unsigned plane, unsigned blk)> on_erase;
  // Called for every READ header seen, for latency figures
  std::function<void(const NandOp&, uint64_t now)> on_read_header;
  std::function<void(const NandOp&, uint64_t now)> on_program_done;
  // Called for every READ, PROGRAM and ERASE once its beats are in, before it runs
  std::function<void(const NandOp&, uint64_t now)> on_op;

 private:
  struct Die {
    bool main_busy = false;  // READ, PROGRAM or ERASE issued, status not yet taken
    bool main_running = false;
    NandOp main;
    bool suspended = false;
    bool window = false;  // between SUSPEND and RESUME
    bool resume_pending = false;
    std::deque<NandOp> reads;   // side operations sent during a suspend
    std::deque<NandOp> queued;  // operations sent too early, kept so the run goes on
    unsigned reads_outstanding = 0;  // side operations whose status is not taken yet
    // Page register: the page the last array operation read, if it was a read
    bool page_valid = false;
    unsigned page_block = 0, page_page = 0, page_plane = 0;
  };
  void accept_op(NandOp& op, uint64_t now);
  void start(Die& d, NandOp& op, uint64_t now);
  void finish(Die& d, NandOp& op, uint64_t now);
  void do_read(NandOp& op);
  void do_program(NandOp& op);
  void do_erase(NandOp& op);
  void status(const NandOp& op);
  Die& die_state(unsigned die) { return dies_[die / 8]; }

  unsigned channel_;
  Nand& nand_;
  BufferManager& bufs_;
  Ddr& ddr_;
  NandTiming t_;
  FaultPlan& faults_;
  Rng rng_;
  unsigned backpressure_ = 0;
  uint32_t pad_handle_ = 0;
  uint32_t gc_base_ = 0xC0000000u, gc_count_ = 64;
  uint32_t journal_magic_ = 0;
  Die dies_[8];
  uint64_t bus_free_at_ = 0;
  uint64_t serial_ = 0;

  // Beat parser
  bool in_op_ = false;
  NandOp cur_;
  unsigned beats_left_ = 0;

  // Statuses waiting for s_nstat, each with the die and whether it ends a suspend read
  struct Status {
    uint32_t word;
    unsigned die;
    bool suspend_read;
    NandOp op;
  };
  std::deque<Status> stq_;
  bool st_held_ = false;
  bool ready_ = false;
};

}  // namespace bft
