// bressay_sim: command line of the Bressay-FTL testbench
#include <algorithm>
#include <chrono>
#include <cstdlib>
#include <cstring>

#include "Vbft_top.h"
#include "bft_regs.h"
#include "verilated.h"
#include "reconfig.h"
#include "workload.h"

using namespace bft;

namespace bft {
extern std::string g_target;
uint64_t model_units_after(Env& e, const std::string& name, uint64_t units, GcModel& gc, uint64_t warm);
GcModelConfig wa_model_config(Env& e, uint64_t ns_units);
void run_wa(Env& e, const Options& o, uint64_t units);
}

namespace {

void usage() {
  printf(
      "usage: bressay_sim [options]\n"
      "  --geom small|default     geometry programmed through APB (small: 8 dies, 4 planes, 128 blocks, 16 pages)\n"
      "  --workload NAME          randwrite, randread, mixed70, seqwrite, seqread, overwrite-hot, trim-mix\n"
      "  --fills N                write N times the namespace size\n"
      "  --ops N                  number of commands\n"
      "  --qd N                   commands in flight\n"
      "  --seed N\n"
      "  --report LIST            wa, latency, throughput, counters (comma list)\n"
      "  --reconfig-every N       a random config operation every N cycles under mixed 70/30 traffic\n"
      "  --powercuts N            N power cuts at random points, each followed by REPLAY and the recovery check\n"
      "  --cut-every N            mean cycles between power cuts (60,000)\n"
      "  --cycles N               length of a --reconfig-every run without power cuts (400,000)\n"
      "  --gc-policy greedy|cb    GC policy of a --report wa run and of its model\n"
      "  --test NAME              run a directed test (see --list)\n"
      "  --list                   list the directed tests\n"
      "  --max-cycles N           cycle watchdog\n"
      "  --ddr-latency N          DDR read latency in cycles\n"
      "  --backpressure P         random backpressure percent on m_cpl, m_axi and the channel ports\n"
      "  --trace                  write an FST trace (build with SIM_TRACE=1)\n"
      "  --ns-units N, --user-capacity N, --group-timeout N, --bad-blocks N, --blocks N,\n"
      "  --flush-every N, --t-prog N, --t-read N, --t-erase N, --t-xfer N, --no-audit, --tag NAME,\n"
      "  --model-only             with --report wa, run the GC model alone\n"
      "  --fast-nand              tR 500, tPROG 2,000, tBERS 5,000 and a 16-cycle transfer\n"
      "  --quick-nand             tR 100, tPROG 400, tBERS 1,000 and a 4-cycle transfer\n");
}

uint64_t num(const char* s) { return strtoull(s, nullptr, 0); }

std::vector<std::string> split(const std::string& s) {
  std::vector<std::string> out;
  size_t p = 0;
  while (p <= s.size()) {
    size_t q = s.find(',', p);
    if (q == std::string::npos) q = s.size();
    if (q > p) out.push_back(s.substr(p, q - p));
    p = q + 1;
  }
  return out;
}

std::string one_line(const std::string& s) {
  std::string o = s.substr(0, s.find('\n'));
  return o;
}

}  // namespace

int main(int argc, char** argv) {
  Options o;
  bool model_only = false;
  for (int i = 1; i < argc; i++) {
    std::string a = argv[i];
    auto val = [&]() -> const char* {
      if (i + 1 >= argc) {
        fprintf(stderr, "bressay_sim: %s needs a value\n", a.c_str());
        exit(2);
      }
      return argv[++i];
    };
    if (a == "--geom") o.geom = val();
    else if (a == "--workload") o.workload = val();
    else if (a == "--fills") o.fills = atof(val());
    else if (a == "--ops") o.ops = num(val());
    else if (a == "--qd") o.qd = unsigned(num(val()));
    else if (a == "--seed") o.seed = num(val());
    else if (a == "--report") o.report = split(val());
    else if (a == "--reconfig-every") o.reconfig_every = num(val());
    else if (a == "--powercuts") o.powercuts = num(val());
    else if (a == "--cut-every") o.cut_every = num(val());
    else if (a == "--cycles") o.run_cycles = num(val());
    else if (a == "--gc-policy") {
      std::string p = val();
      if (p != "greedy" && p != "cb") {
        fprintf(stderr, "bressay_sim: --gc-policy is greedy or cb\n");
        return 2;
      }
      o.gc_policy = p == "cb";
    }
    else if (a == "--test") o.test = val();
    else if (a == "--list") o.list = true;
    else if (a == "--max-cycles") o.max_cycles = num(val());
    else if (a == "--ddr-latency") o.ddr_latency = unsigned(num(val()));
    else if (a == "--backpressure") o.backpressure = unsigned(num(val()));
    else if (a == "--trace") o.trace = true;
    else if (a == "--ns-units") o.ns_units = num(val());
    else if (a == "--user-capacity") o.user_capacity = num(val());
    else if (a == "--group-timeout") o.group_timeout = unsigned(num(val()));
    else if (a == "--bad-blocks") o.bad_blocks = unsigned(num(val()));
    else if (a == "--blocks") o.blocks = unsigned(num(val()));
    else if (a == "--flush-every") o.flush_every = unsigned(num(val()));
    else if (a == "--t-prog") o.timing.t_prog = num(val());
    else if (a == "--t-read") o.timing.t_read = num(val());
    else if (a == "--t-erase") o.timing.t_erase = num(val());
    else if (a == "--t-xfer") o.timing.t_xfer = num(val());
    else if (a == "--no-audit") o.audit = false;
    else if (a == "--log-ports") o.log_ports = true;
    else if (a == "--fast-nand") {
      // A quarter of the default array times, for functional runs
      o.timing.t_read = 500;
      o.timing.t_prog = 2000;
      o.timing.t_erase = 5000;
      o.timing.t_xfer = 16;
    }
    else if (a == "--quick-nand") {
      // A twentieth of the default times, still slower than the block's own pipeline
      o.timing.t_read = 100;
      o.timing.t_prog = 400;
      o.timing.t_erase = 1000;
      o.timing.t_xfer = 4;
    }
    else if (a == "--boot-wait") o.boot_wait = unsigned(num(val()));
    else if (a == "--model-only") model_only = true;
    else if (a == "--tag") g_target = val();
    else if (a == "-h" || a == "--help") {
      usage();
      return 0;
    } else if (a[0] == '+') {
      continue;  // simulator plusargs
    } else {
      fprintf(stderr, "bressay_sim: unknown option %s\n", a.c_str());
      usage();
      return 2;
    }
  }

  if (o.list) {
    for (auto& t : all_tests()) printf("%-22s %s\n", t.name, t.what);
    return 0;
  }
  if (o.geom != "small" && o.geom != "default") {
    fprintf(stderr, "bressay_sim: --geom must be small or default\n");
    return 2;
  }
  bool ns_given = false, cap_given = false, watchdog_given = false;
  for (int i = 1; i < argc; i++) {
    ns_given |= !strcmp(argv[i], "--ns-units");
    cap_given |= !strcmp(argv[i], "--user-capacity");
    watchdog_given |= !strcmp(argv[i], "--max-cycles");
  }
  // A power-cut run lasts about a REPLAY (up to a million cycles at the default NAND times) and a
  // gap per cut, so its watchdog scales with the cuts
  if (o.test.empty() && !watchdog_given && (o.powercuts || o.reconfig_every))
    o.max_cycles = std::max<uint64_t>(o.max_cycles, (o.powercuts + 1) * (1500000 + 2 * o.cut_every) + 2 * o.run_cycles);
  bool wa_run = false;
  for (auto& r : o.report) wa_run |= r == "wa";
  // The WA run's GC_TUNE goes before NS_CREATE, because the namespace is legal only at its levels
  if (wa_run) {
    o.boot_gc_tune = 6 | (8 << 8) | (4 << 16);
    o.boot_gc_policy = o.gc_policy;
  }
  if (wa_run && !ns_given && !cap_given) {
    // The product's user share of raw capacity, 7.68 TB of 9.9 TB
    uint64_t raw = o.geom == "default" ? 64ull * 4 * 1024 * 2304 * 4 : 8ull * 4 * 128 * 16 * 4;
    o.user_capacity = o.ns_units = (raw * 768 / 990) & ~uint64_t(1023);
  } else if (o.geom == "default" && !cap_given) {
    o.user_capacity = 0x100000;
  } else if ((o.reconfig_every || o.powercuts) && !cap_given) {
    // As large as the capacity rule allows at every GC_TUNE the run sends
    Geometry g;
    o.user_capacity = reconfig_capacity(g);
  }
  if ((o.reconfig_every || o.powercuts) && o.test.empty() && o.workload != "mixed70") {
    fprintf(stderr, "bressay_sim: --reconfig-every and --powercuts run the mixed70 workload\n");
    return 2;
  }
  if (o.backpressure > 90) o.backpressure = 90;

  Verilated::commandArgs(argc, argv);
  std::string name = o.test.empty() ? "workload/" + (o.workload.empty() ? std::string("none") : o.workload)
                                    : "top/" + o.test;
  const TestDef* test = nullptr;
  if (!o.test.empty()) {
    for (auto& t : all_tests())
      if (o.test == t.name) test = &t;
    if (!test) {
      fprintf(stderr, "bressay_sim: no test named %s (see --list)\n", o.test.c_str());
      return 2;
    }
  } else if (o.workload.empty() || !known_workload(o.workload)) {
    fprintf(stderr, "bressay_sim: give --test NAME or --workload NAME (known: randwrite, randread, mixed70, "
                    "seqwrite, seqread, overwrite-hot, trim-mix)\n");
    return 2;
  }

  std::string reason;
  int rc = 0;
  uint64_t cycles = 0;
  auto wall0 = std::chrono::steady_clock::now();
  try {
    Env e(o);
    struct Count {
      Env& e;
      uint64_t& c;
      ~Count() { c = e.cycle; }
    } count{e, cycles};
    if (test) {
      test->run(e);
    } else if (model_only) {
      // The GC model alone, on the workload the block would see
      name = "model/" + o.workload;
      e.ref.ns_create(1, o.ns_units);
      GcModel model(wa_model_config(e, o.ns_units));
      uint64_t units = o.fills > 0 ? uint64_t(o.fills * double(o.ns_units)) : (o.ops ? o.ops : 2000);
      model_units_after(e, o.workload, units, model, o.ns_units);
      printf("REPORT wa model %.4f over %llu host units, %.4f after the first fill (%llu relocated), %u data "
             "superblocks, namespace %llu units, reserve %u, %s (%s)\n",
             model.wa(), (unsigned long long)model.host_units(), model.wa_since_mark(),
             (unsigned long long)model.relocated(), model.usable_sbs(), (unsigned long long)o.ns_units, 4u,
             o.gc_policy ? "cost-benefit" : "greedy", g_target.c_str());
    } else if (o.reconfig_every || o.powercuts) {
      boot(e);
      ReconfigPlan p;
      p.reconfig_every = o.reconfig_every;
      p.powercuts = o.powercuts;
      p.cut_every = o.cut_every;
      if (o.run_cycles) p.cycles = o.run_cycles;
      p.qd = o.qd > 32 ? o.qd : 64;
      if (o.flush_every) p.flush_every = o.flush_every;
      ReconfigRun run(p);
      run.run(e);
      if (o.audit) e.audit("end of run");
      run.report(e, g_target);
      print_reports(e, o.report, g_target);
      for (auto& f : commit_faults(e, 50000)) g_check.fail("reconfig", f);
    } else {
      boot(e);
      bool want_wa = false;
      for (auto& r : o.report) want_wa |= r == "wa";
      uint64_t units = o.fills > 0 ? uint64_t(o.fills * double(e.ref.ns_size(1))) : 0;
      uint64_t ops = units ? 0 : (o.ops ? o.ops : 2000);
      if (want_wa) {
        run_wa(e, o, units ? units : ops);
      } else {
        std::vector<uint32_t> written;
        run_workload(e, o.workload, ops, units, &written);
        if (o.audit) e.audit("end of workload");
        print_reports(e, o.report, g_target);
      }
    }
  } catch (TestFail& f) {
    reason = f.what();
    fprintf(stderr, "FAIL %s\n", reason.c_str());
  } catch (std::exception& x) {
    reason = std::string("exception: ") + x.what();
  } catch (PowerCutNow&) {
    reason = "a scheduled power cut fired outside a run that handles it";
  }
  if (reason.empty() && g_check.failed()) reason = g_check.first();
  double wall = std::chrono::duration<double>(std::chrono::steady_clock::now() - wall0).count();
  fprintf(stderr, "%llu cycles in %.1f s (%.0f cycles/s)\n", (unsigned long long)cycles, wall,
          wall > 0 ? double(cycles) / wall : 0.0);
  if (!reason.empty()) {
    printf("RESULT %s FAIL %s\n", name.c_str(), one_line(reason).c_str());
    rc = 1;
  } else {
    printf("RESULT %s PASS\n", name.c_str());
  }
  fflush(stdout);
  return rc;
}
