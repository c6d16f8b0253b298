// Reconfiguration and power-cut runs
#pragma once

#include <string>
#include <vector>

#include "harness.h"

namespace bft {

struct Traffic {
  Rng rng{1};
  bool enabled = true;
  uint64_t issued = 0;
  unsigned flush_every = 256;
  unsigned trim_pct = 1;
  uint64_t region = 8192;
  struct Done {
    uint64_t accept;
    uint32_t latency;
  };
  std::vector<Done> done;
  void step(Env& e);
};

struct ReconfigPlan {
  uint64_t reconfig_every = 0;
  uint64_t powercuts = 0;
  uint64_t cut_every = 60000;
  uint64_t cycles = 400000;  // run length without cuts
  unsigned qd = 64;
  unsigned flush_every = 256;
  unsigned trim_pct = 1;
  bool checkpoints = true;  // CHECKPOINT among the random operations
};

class ReconfigRun {
 public:
  explicit ReconfigRun(const ReconfigPlan& p) : plan(p) {}
  void run(Env& e);
  void report(Env& e, const std::string& target) const;

  ReconfigPlan plan;
  Traffic traffic;
  Rng rng{1};
  std::vector<CfgPtr> posted;
  uint64_t replay_cuts = 0;

 private:
  void cut_and_recover(Env& e);
  void next_cut_plan(Env& e);
  uint64_t cut_due = ~0ull;
  unsigned cut_kind = 0;
  bool gc_cut_armed = false;
};

CfgPtr random_config(Env& e, Rng& rng, bool checkpoint);
std::vector<std::string> commit_faults(const Env& e, uint64_t limit);

// USER_CAPACITY of the runs: the capacity limit at the highest GC_TUNE level that random_config
// sends (high 22), so that every GC_TUNE it sends is legal
uint64_t reconfig_capacity(const Geometry& g);
std::string op_label(unsigned op);

}  // namespace bft
