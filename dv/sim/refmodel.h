// Transaction-level reference model of the host-visible map, and the GC model for WA
#pragma once

#include <map>
#include <unordered_map>
#include <vector>

#include "common.h"

namespace bft {

// Host data tokens: every written unit gets a fresh token that names its LBA
struct TokenInfo {
  unsigned ns = 0;
  uint32_t lba = 0;
  uint64_t write_seq = 0;  // acceptance number of the WRITE, 0 until accepted
  unsigned gen = 0;        // incarnation of the namespace when the token was made
};

constexpr uint64_t kTokenTag = 0xD000000000000000ull;
constexpr uint64_t kTokenTagMask = 0xF000000000000000ull;
constexpr uint64_t kPadToken = 0x9AD09AD09AD09AD0ull;

class RefModel {
 public:
  RefModel() { reset(); }
  void reset();

  // Namespaces. ns_active and ns_size give the widest view: a pending create or grow is already
  // counted, a pending shrink or delete not yet.
  void ns_create(unsigned ns, uint64_t size);
  bool ns_active(unsigned ns) const { return ns < 32 && ns_[ns].active; }
  uint64_t ns_size(unsigned ns) const { return ns_[ns].size; }
  unsigned ns_gen(unsigned ns) const { return gens_[ns]; }

  // Config operations between s_cfg acceptance and completion. The commit lies somewhere in that
  // window, so a command of the namespace accepted there may see either configuration.
  // Expected status of the operation; UNSPECIFIED when the specification gives no status.
  static constexpr unsigned kUnspecified = 99;
  unsigned cfg_expect(unsigned op, unsigned ns, uint64_t arg, uint64_t capacity) const;
  void cfg_begin(unsigned op, unsigned ns, uint64_t arg);
  // Completion (ok) or a cut resolved by probing (took_new)
  void cfg_end(unsigned ns, bool took_new);
  bool cfg_pending(unsigned ns) const { return ns < 32 && ns_[ns].pend.op != 0; }
  unsigned cfg_pending_op(unsigned ns) const { return ns_[ns].pend.op; }
  uint64_t pend_old_size(unsigned ns) const { return ns_[ns].pend.old_size; }
  uint64_t pend_new_size(unsigned ns) const { return ns_[ns].pend.new_size; }
  bool pend_old_active(unsigned ns) const { return ns_[ns].pend.old_active; }
  bool pend_new_active(unsigned ns) const { return ns_[ns].pend.new_active; }
  uint64_t active_units() const;
  // Status under the configuration before (first) and after (second) a pending operation
  void expect_pair(unsigned opc, unsigned ns, uint32_t lba, uint32_t count, unsigned& before,
                   unsigned& after) const;
  // Remove the effect of an accepted command that the block rejected in the other epoch
  void retract(unsigned ns, uint32_t lba, uint32_t count, uint64_t seq);
  // After a recovery: the value read back becomes the only, durable version of the LBA
  void rebase(unsigned ns, uint32_t lba, uint64_t token);
  void finish_rebase();
  // Every LBA with history, for the recovery check
  template <typename F>
  void for_each_history(F f) const {
    for (unsigned n = 0; n < 32; n++)
      if (ns_[n].active)
        for (auto& kv : ns_[n].lbas) f(n, kv.first);
  }

  // Host data
  uint64_t new_token(unsigned ns, uint32_t lba);
  const TokenInfo* token_info(uint64_t token) const;
  static bool is_host_token(uint64_t t) { return (t & kTokenTagMask) == kTokenTag; }

  // Status expected for a descriptor at acceptance, duplicate tags aside
  unsigned expect_status(unsigned opc, unsigned ns, uint32_t lba, uint32_t count) const;

  // Apply an accepted command; returns its acceptance number
  uint64_t accept_write(unsigned ns, uint32_t lba, const std::vector<uint64_t>& tokens);
  uint64_t accept_trim(unsigned ns, uint32_t lba, uint32_t count);
  uint64_t accept_read(unsigned ns, uint32_t lba, uint32_t count, std::vector<uint64_t>& expect);
  uint64_t accept_flush();
  void flush_done(uint64_t seq);
  uint64_t last_flushed_seq() const { return flushed_seq_; }

  // Latest token (0 for ZERO) and the token current at an acceptance number
  uint64_t latest(unsigned ns, uint32_t lba) const;
  uint64_t at(unsigned ns, uint32_t lba, uint64_t seq) const;
  // True if token is the version current at seq or any later version of its LBA
  bool at_or_after(unsigned ns, uint32_t lba, uint64_t seq, uint64_t token) const;

  template <typename F>
  void for_each_lba(F f) const {
    for (unsigned n = 0; n < 32; n++)
      for (auto& kv : ns_[n].lbas) f(n, kv.first, kv.second.back().token);
  }
  uint64_t live_lbas() const;

 private:
  struct Version {
    uint64_t seq;
    uint64_t token;
  };
  struct Pend {
    unsigned op = 0;
    bool old_active = false, new_active = false;
    uint64_t old_size = 0, new_size = 0;
  };
  struct Ns {
    bool active = false;
    uint64_t size = 0;
    Pend pend;
    std::unordered_map<uint32_t, std::vector<Version>> lbas;
  };
  static unsigned status_in(unsigned opc, bool active, uint64_t size, uint32_t lba, uint32_t count);
  void drop_from(unsigned ns, uint64_t size);
  Ns ns_[32];
  uint64_t seq_ = 0;
  uint64_t flushed_seq_ = 0;
  std::vector<TokenInfo> tokens_;
  unsigned gens_[32] = {};
};

// Greedy page-mapped FTL with the block's geometry, for the WA target
struct GcModelConfig {
  Geometry geom;
  std::vector<std::array<unsigned, 3>> bad;  // die, plane, block
  unsigned reserve = 4;                      // free superblocks that GC keeps
  unsigned policy = 0;                       // 0 greedy, 1 cost-benefit
  uint64_t ns_units = 0;
  uint64_t seed = 1;
};

class GcModel {
 public:
  explicit GcModel(const GcModelConfig& c);
  void host_write(uint32_t lba);
  double wa() const { return host_units_ ? double(nand_units_) / double(host_units_) : 0; }
  void mark() {
    mark_host_ = host_units_;
    mark_nand_ = nand_units_;
    mark_relocated_ = relocated_;
    mark_victims_ = victims_;
    mark_free_sum_ = free_sum_;
  }
  double wa_since_mark() const {
    return host_units_ > mark_host_ ? double(nand_units_ - mark_nand_) / double(host_units_ - mark_host_) : 0;
  }
  uint64_t host_units() const { return host_units_; }
  uint64_t nand_units() const { return nand_units_; }
  uint64_t relocated() const { return relocated_; }
  unsigned usable_sbs() const { return unsigned(cap_.size()) - 1; }
  // Since the mark: victims, units relocated and the mean free superblocks seen by a host write
  uint64_t victims_since_mark() const { return victims_ - mark_victims_; }
  uint64_t relocated_since_mark() const { return relocated_ - mark_relocated_; }
  double mean_free_since_mark() const {
    return host_units_ > mark_host_ ? double(free_sum_ - mark_free_sum_) / double(host_units_ - mark_host_) : 0;
  }

 private:
  void program(uint32_t lba, bool gc);
  void open_next(int& sb, unsigned& fill);
  void collect();
  GcModelConfig c_;
  std::vector<uint32_t> cap_;                    // units per superblock
  std::vector<uint32_t> valid_;                  // valid units per superblock
  std::vector<std::vector<uint32_t>> contents_;  // LBA per unit, or ~0
  std::vector<uint64_t> closed_at_;
  std::vector<uint32_t> l2p_sb_, l2p_idx_;
  std::vector<int> free_;
  int host_sb_ = -1, gc_sb_ = -1;
  unsigned host_fill_ = 0, gc_fill_ = 0;
  uint64_t host_units_ = 0, nand_units_ = 0, relocated_ = 0, clock_ = 0;
  uint64_t mark_host_ = 0, mark_nand_ = 0;
  uint64_t victims_ = 0, free_sum_ = 0;
  uint64_t mark_relocated_ = 0, mark_victims_ = 0, mark_free_sum_ = 0;
};

}  // namespace bft
