// Host workloads, directed tests and measurements
#pragma once

#include <functional>
#include <string>
#include <vector>

#include "harness.h"

namespace bft {

extern std::string g_target;

struct TestDef {
  const char* name;
  const char* what;
  std::function<void(Env&)> run;
};

const std::vector<TestDef>& all_tests();
const std::vector<TestDef>& more_tests();
const std::vector<TestDef>& wl_tests();
const std::vector<TestDef>& mj_tests();
const std::vector<TestDef>& cover_tests();
const std::vector<TestDef>& summary_tests();
const std::vector<TestDef>& summary2_tests();
const std::vector<TestDef>& gcnet_tests();
const std::vector<TestDef>& badmap_tests();
const std::vector<TestDef>& mjret_tests();
const std::vector<TestDef>& limit_tests();
const std::vector<TestDef>& pfail_tests();
const std::vector<TestDef>& pfopen_tests();
const std::vector<TestDef>& smap_tests();
const std::vector<TestDef>& gcpad_tests();
const std::vector<TestDef>& pace_tests();
const std::vector<TestDef>& gcbase_tests();
const std::vector<TestDef>& pfrand_tests();
const std::vector<TestDef>& limsweep_tests();
const std::vector<TestDef>& gcprio_tests();
const std::vector<TestDef>& mjlost_tests();
bool known_workload(const std::string& name);

// Runs a workload to its op count or fill target, then drains; returns host units written
uint64_t run_workload(Env& e, const std::string& name, uint64_t ops, uint64_t units,
                      std::vector<uint32_t>* written = nullptr, uint64_t mark_units = 0,
                      const std::function<void()>& at_mark = nullptr);

void boot(Env& e);
void print_reports(Env& e, const std::vector<std::string>& reports, const std::string& target);
double percentile(std::vector<uint32_t> v, double p);

}  // namespace bft
