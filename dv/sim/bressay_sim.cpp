// bressay_sim: command line of the Bressay-FTL testbench
#include <algorithm>
#include <chrono>
#include <cstdlib>
#include <cstring>
#include <deque>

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
}

namespace {

constexpr unsigned kSbStateVictim = 6;
constexpr uint32_t kJournalMagic = 0x4A524E4Cu;
constexpr uint64_t kSampleMask = 4095;

// What the NAND ports showed of one superblock since its last erase
struct SbSeen {
  uint32_t host = 0, gc = 0, pad = 0, ddr = 0;
  uint32_t window_pad = 0;
  bool victim = false;
  uint32_t units() const { return host + gc + pad + ddr; }
  bool data() const { return host + gc > 0; }
};

// Second-fill figures of the block that the NAND model and APB give
struct WaWindow {
  uint64_t summary = 0, checkpoint = 0, root = 0;
  uint64_t pad_host = 0, pad_gc = 0, pad_mj = 0;
  uint64_t victims = 0, valid_sum = 0, valid_reads = 0;
  uint64_t samples = 0;
  double free_sum = 0, empty_sum = 0, mj_sum = 0, room_sum = 0, victim_sum = 0;
  double mean(double sum) const { return samples ? sum / double(samples) : 0.0; }
};

// Padding goes to the stream of the superblock it sits in
void settle_pads(SbSeen& s, WaWindow& w) {
  if (!s.window_pad) return;
  if (s.gc)
    w.pad_gc += s.window_pad;
  else if (s.host)
    w.pad_host += s.window_pad;
  else
    w.pad_mj += s.window_pad;
  s.window_pad = 0;
}

// Write amplification of the block against the GC model on the same write sequence. Every unit that
// the NAND model programs counts: host data, relocations, padding, journal, checkpoint, summaries and
// roots. Over the second fill the run also splits the units by kind, samples the superblocks that
// hold no garbage, and reads the valid count of every victim when its first read reaches the NAND.
void measure_wa(Env& e, const Options& o, uint64_t units) {
  const char* policy = o.gc_policy ? "cost-benefit" : "greedy";
  // GC_TUNE low 6, high 8, reserve 4: the model keeps the same reserve and collects only when it must
  const unsigned reserve = 4;
  const uint32_t tune = 6 | (8 << 8) | (reserve << 16);
  CfgPtr c = e.fw.cfg_post(kCfgGcTune, 0, tune, o.gc_policy, 0, false);
  e.run_until([&] { return c->accepted; }, 200000, "s_cfg to accept GC_TUNE");
  uint64_t st = Firmware::cfgc_status(e.fw.cfg_wait(c->seq));
  GcModelConfig mc = wa_model_config(e, e.ref.ns_size(1));
  mc.reserve = reserve;
  mc.policy = o.gc_policy;
  GcModel model(mc);
  uint64_t warm = e.ref.ns_size(1);
  uint64_t model_after = model_units_after(e, o.workload, units, model, warm);
  printf("REPORT wa model %.4f over %llu host units, %.4f over the second fill (%llu relocated), %u data "
         "superblocks, namespace %llu units, reserve %u, %s (%s)\n",
         model.wa(), (unsigned long long)model.host_units(), model.wa_since_mark(),
         (unsigned long long)model.relocated(), model.usable_sbs(), (unsigned long long)warm, reserve, policy,
         g_target.c_str());
  if (st != kCfgsOk)
    throw TestFail(strf("WA not measurable: GC_TUNE completed with status %llu%s", (unsigned long long)st,
                        st == kCfgsUnsupported ? " (GC not built)" : ""));

  // Good units of each superblock
  const unsigned blocks = e.geom.blocks;
  std::vector<uint32_t> capacity(blocks, e.geom.dies * e.geom.planes * e.geom.pages * 4);
  for (auto& b : e.nand.factory_bad_list())
    if (b[2] < blocks) capacity[b[2]] -= e.geom.pages * 4;

  std::vector<SbSeen> seen(blocks);
  std::deque<unsigned> valid_due;
  WaWindow w;
  bool window = false, busy = false;
  e.on_nand_op = [&](const NandOp& op, uint64_t) {
    unsigned sb = op.pua.block;
    if (sb >= blocks) return;
    SbSeen& s = seen[sb];
    if (op.kind == kNkErase) {
      settle_pads(s, w);
      s = SbSeen();
    } else if (op.kind == kNkProgram) {
      for (size_t i = 0; i < op.refs.size(); i++) {
        auto& r = op.refs[i];
        if (r.first) {
          bool journal = false;
          if (op.data[i].kind == Data::kBlob) {
            uint32_t m;
            memcpy(&m, op.data[i].blob->data(), 4);
            journal = m == kJournalMagic;
          }
          if (window && !journal) {
            if (sb == 0)
              w.root++;
            else if (s.data())
              w.summary++;
            else
              w.checkpoint++;
          }
          s.ddr++;
        } else if (r.second == e.fw.pad_handle) {
          s.pad++;
          if (window) s.window_pad++;
        } else if (e.ch[0]->is_gc_handle(r.second)) {
          s.gc++;
        } else {
          s.host++;
        }
      }
    } else if (op.kind == kNkRead && sb != 0 && s.data() && !s.victim && !op.refs.empty() &&
               (op.refs[0].first || e.ch[0]->is_gc_handle(op.refs[0].second))) {
      // A summary read into DDR staging or a relocation read: GC has chosen this superblock
      s.victim = true;
      if (window) {
        w.victims++;
        valid_due.push_back(sb);
      }
    }
  };
  // APB reads from inside a tick run further ticks, which must not sample again
  e.on_tick = [&] {
    if (!window || busy) return;
    busy = true;
    while (!valid_due.empty()) {
      Firmware::SbEntry x = e.fw.sb_entry(valid_due.front());
      valid_due.pop_front();
      if (x.state == kSbStateVictim) {
        w.valid_sum += x.valid;
        w.valid_reads++;
      }
    }
    if ((e.cycle & kSampleMask) == 0) {
      w.samples++;
      w.free_sum += e.fw.read(BFT_REG_FREE_SBS) & BFT_REG_FREE_SBS_MASK;
      for (unsigned sb = 1; sb < blocks; sb++) {
        const SbSeen& s = seen[sb];
        if (!capacity[sb]) continue;
        if (!s.units())
          w.empty_sum += 1;
        else if (!s.data())
          w.mj_sum += 1;
        else if (s.victim)
          w.victim_sum += 1;
        else if (s.units() < capacity[sb])
          w.room_sum += double(capacity[sb] - s.units()) / double(capacity[sb]);
      }
    }
    busy = false;
  };

  Nand::Stats at;
  uint64_t host_at = 0, victims_at = 0, relocated_at = 0, cas_fails_at = 0, live_at = 0;
  run_workload(e, o.workload, 0, units, nullptr, warm, [&] {
    at = e.nand.stats;
    live_at = e.ref.live_lbas();
    host_at = e.host.stats.units_written;
    victims_at = e.fw.counter(BFT_CNT_GC_VICTIMS);
    relocated_at = e.fw.counter(BFT_CNT_GC_RELOCATED);
    cas_fails_at = e.fw.counter(BFT_CNT_GC_CAS_FAILS);
    window = true;
  });
  // The figures end with the writes, so the pads and map writes of the closing audit are not counted
  window = false;
  e.on_tick = nullptr;
  e.on_nand_op = nullptr;
  const Nand::Stats s = e.nand.stats;
  for (auto& x : seen) settle_pads(x, w);
  uint64_t victims_win = e.fw.counter(BFT_CNT_GC_VICTIMS) - victims_at;
  uint64_t relocated_win = e.fw.counter(BFT_CNT_GC_RELOCATED) - relocated_at;
  uint64_t cas_fails_win = e.fw.counter(BFT_CNT_GC_CAS_FAILS) - cas_fails_at;
  if (o.audit) e.audit("end of workload");

  double host = double(e.host.stats.units_written);
  double wa_all = double(s.units_programmed) / host;
  double host_win = host - double(host_at);
  double prog_win = double(s.units_programmed - at.units_programmed);
  double wa_win = host_win > 0 ? prog_win / host_win : 0;
  uint64_t other_ddr = s.units_from_ddr - s.units_journal;
  printf("REPORT wa rtl %.4f over %llu host units, %.4f over the second fill; programmed %llu units: host and "
         "relocation handles %llu (GC %llu, padding %llu), journal %llu, checkpoint, summary and root %llu (%s)\n",
         wa_all, (unsigned long long)e.host.stats.units_written, wa_win, (unsigned long long)s.units_programmed,
         (unsigned long long)s.units_from_handle, (unsigned long long)s.units_gc, (unsigned long long)s.units_pad,
         (unsigned long long)s.units_journal, (unsigned long long)other_ddr, g_target.c_str());
  // A fill is a namespace's worth of units, so random writes leave about 1/e of the LBAs unwritten
  printf("REPORT wa window starts with %llu of %llu LBAs written, %llu host units acknowledged (%s)\n",
         (unsigned long long)live_at, (unsigned long long)warm, (unsigned long long)host_at, g_target.c_str());
  // Host data programmed in the window also takes the units still buffered when it opened
  uint64_t host_data_win = (s.units_from_handle - s.units_gc - s.units_pad) -
                           (at.units_from_handle - at.units_gc - at.units_pad);
  printf("REPORT wa window rtl host %.0f programmed %.0f host data %llu relocated %llu padding %llu (host %llu, GC "
         "%llu, map/journal %llu) journal %llu summary %llu checkpoint %llu root %llu (%s)\n",
         host_win, prog_win, (unsigned long long)host_data_win, (unsigned long long)(s.units_gc - at.units_gc),
         (unsigned long long)(s.units_pad - at.units_pad), (unsigned long long)w.pad_host,
         (unsigned long long)w.pad_gc, (unsigned long long)w.pad_mj,
         (unsigned long long)(s.units_journal - at.units_journal), (unsigned long long)w.summary,
         (unsigned long long)w.checkpoint, (unsigned long long)w.root, g_target.c_str());
  printf("REPORT wa victims rtl %llu (GC_VICTIMS %llu) valid at the first read %.1f (%llu read) relocated per "
         "victim %.1f, CAS failures %llu (%s)\n",
         (unsigned long long)w.victims, (unsigned long long)victims_win,
         w.valid_reads ? double(w.valid_sum) / double(w.valid_reads) : 0.0, (unsigned long long)w.valid_reads,
         victims_win ? double(relocated_win) / double(victims_win) : 0.0, (unsigned long long)cas_fails_win,
         g_target.c_str());
  printf("REPORT wa held rtl mean over %llu samples: FREE_SBS %.2f, empty %.2f, map/journal %.2f, room in open "
         "data superblocks %.2f, victims %.2f (%s)\n",
         (unsigned long long)w.samples, w.mean(w.free_sum), w.mean(w.empty_sum), w.mean(w.mj_sum),
         w.mean(w.room_sum), w.mean(w.victim_sum), g_target.c_str());
  printf("REPORT wa window model host %llu relocated %llu victims %llu relocated per victim %.1f free %.2f (%s)\n",
         (unsigned long long)model_after, (unsigned long long)model.relocated_since_mark(),
         (unsigned long long)model.victims_since_mark(),
         model.victims_since_mark() ? double(model.relocated_since_mark()) / double(model.victims_since_mark()) : 0.0,
         model.mean_free_since_mark(), g_target.c_str());
  double ratio = model.wa_since_mark() > 0 ? wa_win / model.wa_since_mark() : 0;
  printf("MEASURE WA over the second fill, geometry %s, %s, reserve %u, seed %llu = %.4f, model %.4f, ratio %.3f, "
         "target at most 1.10 (make %s)\n",
         o.geom.c_str(), policy, reserve, (unsigned long long)o.seed, wa_win, model.wa_since_mark(), ratio,
         g_target.c_str());
  if (!(ratio > 0 && ratio <= 1.10))
    throw TestFail(strf("WA %.4f is %.3f times the model's %.4f, target at most 1.10", wa_win, ratio,
                        model.wa_since_mark()));
}

}  // namespace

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
      "  --model-reserve N        the GC model's reserve in a --model-only run (4)\n"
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
  unsigned model_reserve = 4;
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
    else if (a == "--model-reserve") model_reserve = unsigned(num(val()));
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
      GcModelConfig mc = wa_model_config(e, o.ns_units);
      mc.reserve = model_reserve;
      GcModel model(mc);
      uint64_t units = o.fills > 0 ? uint64_t(o.fills * double(o.ns_units)) : (o.ops ? o.ops : 2000);
      model_units_after(e, o.workload, units, model, o.ns_units);
      printf("REPORT wa model %.4f over %llu host units, %.4f over the second fill (%llu relocated), %u data "
             "superblocks, namespace %llu units, reserve %u, %s (%s)\n",
             model.wa(), (unsigned long long)model.host_units(), model.wa_since_mark(),
             (unsigned long long)model.relocated(), model.usable_sbs(), (unsigned long long)o.ns_units, mc.reserve,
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
        measure_wa(e, o, units ? units : ops);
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
