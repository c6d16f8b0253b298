// Host workloads and reports
#include "workload.h"

#include <algorithm>

#include "bft_regs.h"

namespace bft {

namespace {

const char* kWorkloads[] = {"randwrite", "randread", "mixed70",  "seqwrite",
                            "seqread",   "overwrite-hot", "trim-mix"};

class Generator {
 public:
  Generator(Env& e, const std::string& name) : e_(e), name_(name), rng_(e.opt.seed * 31 + 17) {
    ns_ = e.ref.ns_size(1);
    region_ = std::min<uint64_t>(ns_, 8192);
  }

  bool needs_prefill() const { return name_ == "randread" || name_ == "seqread"; }
  uint64_t prefill_units() const { return std::min<uint64_t>(ns_, 2048); }

  Cmd next() {
    Cmd c;
    c.ns = 1;
    unsigned pick = unsigned(rng_.below(100));
    if (name_ == "randwrite") {
      write(c, rng_.below(ns_), 1);
    } else if (name_ == "randread") {
      read(c, rng_.below(prefill_units()), 1);
    } else if (name_ == "mixed70") {
      if (pick < 70)
        read(c, rng_.below(region_), 1);
      else
        write(c, rng_.below(region_), 1);
    } else if (name_ == "seqwrite") {
      if (seq_ + 32 > ns_) seq_ = 0;
      write(c, seq_, 32);
      seq_ += 32;
    } else if (name_ == "seqread") {
      if (seq_ + 32 > prefill_units()) seq_ = 0;
      read(c, seq_, 32);
      seq_ += 32;
    } else if (name_ == "overwrite-hot") {
      uint32_t n = 1 + uint32_t(rng_.below(4));
      uint32_t l = uint32_t(rng_.below(64 - n + 1));
      if (pick < 80)
        write(c, l, n);
      else
        read(c, l, n);
      c.stream = unsigned(rng_.below(4));
    } else if (name_ == "trim-mix") {
      uint32_t n = 1 + uint32_t(rng_.below(8));
      uint64_t l = rng_.below(region_ - 512);
      if (pick < 45) {
        write(c, l, n);
      } else if (pick < 75) {
        read(c, l, n);
      } else if (pick < 90) {
        c.opc = kOpcTrim;
        c.lba = uint32_t(l);
        c.count = 1 + uint32_t(rng_.below(512));
      } else if (pick < 91 && ns_ >= 65536) {
        c.opc = kOpcTrim;
        c.lba = 0;
        c.count = 65536;
      } else {
        c.opc = kOpcFlush;
      }
    }
    return c;
  }

 private:
  void write(Cmd& c, uint64_t lba, uint32_t n) {
    c.opc = kOpcWrite;
    c.lba = uint32_t(std::min<uint64_t>(lba, ns_ - n));
    c.count = n;
  }
  void read(Cmd& c, uint64_t lba, uint32_t n) {
    c.opc = kOpcRead;
    c.lba = uint32_t(std::min<uint64_t>(lba, ns_ - n));
    c.count = n;
  }
  Env& e_;
  std::string name_;
  Rng rng_;
  uint64_t ns_, region_;
  uint64_t seq_ = 0;
};

}  // namespace

bool known_workload(const std::string& name) {
  for (auto w : kWorkloads)
    if (name == w) return true;
  return false;
}

uint64_t run_workload(Env& e, const std::string& name, uint64_t ops, uint64_t units,
                      std::vector<uint32_t>* written, uint64_t mark_units, const std::function<void()>& at_mark) {
  Generator g(e, name);
  if (g.needs_prefill()) {
    for (uint64_t l = 0; l < g.prefill_units(); l += 32) {
      e.host.write(1, uint32_t(l), 32);
      e.run_until([&] { return e.host.pending() == 0; }, 200000, "prefill acceptance");
    }
  }
  uint64_t issued = 0, submitted_units = 0;
  uint64_t last_done = e.host.stats.units_written + e.host.stats.units_read, last_progress = e.cycle;
  auto more = [&] { return (ops && issued < ops) || (units && submitted_units < units); };
  while (more()) {
    // Stall watchdog, so a stuck run ends long before its cycle limit
    uint64_t done = e.host.stats.units_written + e.host.stats.units_read;
    if (done != last_done) {
      last_done = done;
      last_progress = e.cycle;
    } else if (e.cycle - last_progress > 2000000) {
      throw TestFail(strf("%s: no host unit completed for 2,000,000 cycles after %llu units submitted (FREE_SBS %u, "
                          "GC_VICTIMS %llu, GC_RELOCATED %llu, GC_ERASES %llu, PACE_STALLS %llu)\n",
                          name.c_str(), (unsigned long long)submitted_units, e.fw.read(BFT_REG_FREE_SBS),
                          (unsigned long long)e.fw.counter(BFT_CNT_GC_VICTIMS),
                          (unsigned long long)e.fw.counter(BFT_CNT_GC_RELOCATED),
                          (unsigned long long)e.fw.counter(BFT_CNT_GC_ERASES),
                          (unsigned long long)e.fw.counter(BFT_CNT_PACE_STALLS)) +
                     e.hang_report());
    }
    if (e.host.pending() == 0 && e.host.in_flight() < e.host.qd) {
      Cmd c = g.next();
      if (c.opc == kOpcWrite) {
        submitted_units += c.count;
        if (written)
          for (uint32_t i = 0; i < c.count; i++) written->push_back(c.lba + i);
      }
      e.host.submit(c);
      issued++;
      if (at_mark && mark_units && submitted_units >= mark_units) {
        at_mark();
        mark_units = 0;
      }
      if (e.opt.flush_every && issued % e.opt.flush_every == 0) e.host.flush();
    }
    e.tick();
  }
  e.drain(2000000);
  return submitted_units;
}

void boot(Env& e) {
  e.fw.reset_apply(16);
  e.fw.bring_up();
}

double percentile(std::vector<uint32_t> v, double p) {
  if (v.empty()) return 0;
  std::sort(v.begin(), v.end());
  size_t i = size_t(p * double(v.size() - 1) + 0.5);
  return v[std::min(i, v.size() - 1)];
}

void print_reports(Env& e, const std::vector<std::string>& reports, const std::string& target) {
  for (auto& r : reports) {
    if (r == "latency") {
      auto& l = e.host.stats.latency;
      printf("REPORT latency commands %zu p50 %.0f p99 %.0f p99.9 %.0f max %.0f cycles (%s)\n", l.size(),
             percentile(l, 0.5), percentile(l, 0.99), percentile(l, 0.999), percentile(l, 1.0), target.c_str());
    } else if (r == "throughput") {
      auto& s = e.host.stats;
      double span = double(s.last_accept - s.first_accept + 1);
      printf("REPORT throughput %llu commands accepted over %.0f cycles, %.2f cycles per command, "
             "%.3f units written and %.3f units read per kilocycle (%s)\n",
             (unsigned long long)s.accepted, span, s.accepted ? span / double(s.accepted) : 0.0,
             1000.0 * double(s.units_written) / double(e.cycle), 1000.0 * double(s.units_read) / double(e.cycle),
             target.c_str());
    } else if (r == "counters") {
      static const std::pair<const char*, uint32_t> names[] = {
          {"CMD_READ", BFT_CNT_CMD_READ},       {"CMD_WRITE", BFT_CNT_CMD_WRITE},
          {"CMD_TRIM", BFT_CNT_CMD_TRIM},       {"CMD_FLUSH", BFT_CNT_CMD_FLUSH},
          {"UNITS_READ", BFT_CNT_UNITS_READ},   {"UNITS_WRITTEN", BFT_CNT_UNITS_WRITTEN},
          {"NAND_READS", BFT_CNT_NAND_READS},   {"PROGRAMS", BFT_CNT_PROGRAMS},
          {"ERASES", BFT_CNT_ERASES},           {"MAP_HITS", BFT_CNT_MAP_HITS},
          {"MAP_MISSES", BFT_CNT_MAP_MISSES},   {"ERRORS", BFT_CNT_ERRORS},
          {"DUP_TAGS", BFT_CNT_DUP_TAGS},       {"PROGRAM_FAILS", BFT_CNT_PROGRAM_FAILS},
          {"ERASE_FAILS", BFT_CNT_ERASE_FAILS}, {"FLIPS_OK", BFT_CNT_FLIPS_OK},
          {"FLIPS_DEAD", BFT_CNT_FLIPS_DEAD},   {"PAD_UNITS", BFT_CNT_PAD_UNITS},
          {"JRNL_UNITS", BFT_CNT_JRNL_UNITS},   {"TRIMS_DONE", BFT_CNT_TRIMS_DONE},
          {"MAP_WRITEBACKS", BFT_CNT_MAP_WRITEBACKS}, {"SUSPENDS", BFT_CNT_SUSPENDS},
          {"TRIM_SEGMENTS", BFT_CNT_TRIM_SEGMENTS},   {"JRNL_RECORDS", BFT_CNT_JRNL_RECORDS}};
      for (auto& n : names)
        printf("REPORT counter %-15s %llu\n", n.first, (unsigned long long)e.fw.counter(n.second));
      auto& ns = e.nand.stats;
      printf("REPORT model nand programs %llu units %llu (handle %llu, ddr %llu, pad %llu, journal %llu) "
             "reads %llu (page register %llu) erases %llu suspends %llu (programs inside %llu)\n",
             (unsigned long long)ns.program_ops, (unsigned long long)ns.units_programmed,
             (unsigned long long)ns.units_from_handle, (unsigned long long)ns.units_from_ddr,
             (unsigned long long)ns.units_pad, (unsigned long long)ns.units_journal,
             (unsigned long long)ns.read_ops, (unsigned long long)ns.register_hits, (unsigned long long)ns.erase_ops,
             (unsigned long long)ns.suspends, (unsigned long long)ns.suspended_programs);
      printf("REPORT model host units written %llu read %llu outcomes nand %llu hit %llu zero %llu media %llu\n",
             (unsigned long long)e.host.stats.units_written, (unsigned long long)e.host.stats.units_read,
             (unsigned long long)e.host.stats.outcome[0], (unsigned long long)e.host.stats.outcome[1],
             (unsigned long long)e.host.stats.outcome[2], (unsigned long long)e.host.stats.outcome[3]);
    }
  }
}

}  // namespace bft

namespace bft {

// Feeds the GC model the writes the workload will issue, without the block
uint64_t model_units_after(Env& e, const std::string& name, uint64_t amount, GcModel& gc, uint64_t warm) {
  Generator g(e, name);
  uint64_t units = 0, ops = 0, after = 0;
  while (units < amount && ops < 100000000) {
    Cmd c = g.next();
    ops++;
    if (c.opc != kOpcWrite) {
      if (units == 0 && ops > amount) break;
      continue;
    }
    for (uint32_t i = 0; i < c.count; i++) {
      if (units == warm) gc.mark();
      gc.host_write(c.lba + i);
      if (units >= warm) after++;
      units++;
    }
  }
  return after;
}

}  // namespace bft

namespace bft {

GcModelConfig wa_model_config(Env& e, uint64_t ns_units) {
  GcModelConfig mc;
  mc.geom = e.geom;
  mc.bad = e.nand.factory_bad_list();
  mc.reserve = 4;
  mc.policy = e.opt.gc_policy;
  mc.ns_units = ns_units;
  mc.seed = e.opt.seed;
  return mc;
}

// Write amplification of the block against the GC model on the same write sequence. Every unit the
// NAND model programs counts: host data, relocations, padding, journal, checkpoint, summaries and roots.
void run_wa(Env& e, const Options& o, uint64_t units) {
  const char* policy = o.gc_policy ? "cost-benefit" : "greedy";
  // GC_TUNE low 6, high 8, reserve 4: the model keeps the same reserve and collects only when it must
  const uint32_t tune = 6 | (8 << 8) | (4 << 16);
  CfgPtr c = e.fw.cfg_post(kCfgGcTune, 0, tune, o.gc_policy, 0, false);
  e.run_until([&] { return c->accepted; }, 200000, "s_cfg to accept GC_TUNE");
  uint64_t st = Firmware::cfgc_status(e.fw.cfg_wait(c->seq));
  GcModel model(wa_model_config(e, e.ref.ns_size(1)));
  uint64_t warm = e.ref.ns_size(1);
  uint64_t model_after = model_units_after(e, o.workload, units, model, warm);
  printf("REPORT wa model %.4f over %llu host units, %.4f after the first fill (%llu relocated), %u data "
         "superblocks, namespace %llu units, reserve 4, %s (%s)\n",
         model.wa(), (unsigned long long)model.host_units(), model.wa_since_mark(),
         (unsigned long long)model.relocated(), model.usable_sbs(), (unsigned long long)warm, policy,
         g_target.c_str());
  if (st != kCfgsOk)
    throw TestFail(strf("WA not measurable: GC_TUNE completed with status %llu%s", (unsigned long long)st,
                        st == kCfgsUnsupported ? " (GC not built)" : ""));
  // Superblocks that hold no host or GC data (free, taken and still empty, or map/journal), from the
  // programs and erases the NAND model sees, sampled every 4,096 cycles over the second fill
  std::vector<uint64_t> from_handle(e.geom.blocks, 0), from_ddr(e.geom.blocks, 0);
  uint64_t held_sum = 0, mj_sum = 0, samples = 0;
  bool window = false;
  e.on_nand_op = [&](const NandOp& op, uint64_t) {
    if (op.pua.block >= e.geom.blocks) return;
    if (op.kind == kNkErase) {
      from_handle[op.pua.block] = 0;
      from_ddr[op.pua.block] = 0;
    } else if (op.kind == kNkProgram) {
      for (auto& r : op.refs) (r.first ? from_ddr : from_handle)[op.pua.block]++;
    }
  };
  e.on_tick = [&] {
    if (!window || (e.cycle & 4095)) return;
    samples++;
    for (unsigned sb = 1; sb < e.geom.blocks; sb++) {
      if (from_handle[sb] == 0 && from_ddr[sb] == 0)
        held_sum++;
      else if (from_ddr[sb] > from_handle[sb]) {
        held_sum++;
        mj_sum++;
      }
    }
  };
  Nand::Stats at;
  uint64_t host_at = 0, victims_at = 0, relocated_at = 0;
  run_workload(e, o.workload, 0, units, nullptr, warm, [&] {
    at = e.nand.stats;
    host_at = e.host.stats.units_written;
    victims_at = e.fw.counter(BFT_CNT_GC_VICTIMS);
    relocated_at = e.fw.counter(BFT_CNT_GC_RELOCATED);
    window = true;
  });
  window = false;
  e.on_tick = nullptr;
  e.on_nand_op = nullptr;
  uint64_t victims_win = e.fw.counter(BFT_CNT_GC_VICTIMS) - victims_at;
  uint64_t relocated_win = e.fw.counter(BFT_CNT_GC_RELOCATED) - relocated_at;
  if (o.audit) e.audit("end of workload");
  const Nand::Stats& s = e.nand.stats;
  double host = double(e.host.stats.units_written);
  double wa_all = double(s.units_programmed) / host;
  double host_win = host - double(host_at);
  double prog_win = double(s.units_programmed - at.units_programmed);
  double wa_win = host_win > 0 ? prog_win / host_win : 0;
  uint64_t other_ddr = s.units_from_ddr - s.units_journal;
  printf("REPORT wa rtl %.4f over %llu host units, %.4f after the first fill; programmed %llu units: host and "
         "relocation handles %llu (GC %llu, padding %llu), journal %llu, checkpoint, summary and root %llu (%s)\n",
         wa_all, (unsigned long long)e.host.stats.units_written, wa_win, (unsigned long long)s.units_programmed,
         (unsigned long long)s.units_from_handle, (unsigned long long)s.units_gc, (unsigned long long)s.units_pad,
         (unsigned long long)s.units_journal, (unsigned long long)other_ddr, g_target.c_str());
  uint64_t win_ddr = (s.units_from_ddr - at.units_from_ddr) - (s.units_journal - at.units_journal);
  printf("REPORT wa window rtl host %.0f programmed %.0f relocated %llu padding %llu journal %llu checkpoint, summary "
         "and root %llu victims %llu relocated per victim %.1f held out %.2f (map/journal %.2f) (%s)\n",
         host_win, prog_win, (unsigned long long)(s.units_gc - at.units_gc),
         (unsigned long long)(s.units_pad - at.units_pad), (unsigned long long)(s.units_journal - at.units_journal),
         (unsigned long long)win_ddr, (unsigned long long)victims_win,
         victims_win ? double(relocated_win) / double(victims_win) : 0.0,
         samples ? double(held_sum) / double(samples) : 0.0, samples ? double(mj_sum) / double(samples) : 0.0,
         g_target.c_str());
  printf("REPORT wa window model host %llu relocated %llu victims %llu relocated per victim %.1f free %.2f (%s)\n",
         (unsigned long long)model_after, (unsigned long long)model.relocated_since_mark(),
         (unsigned long long)model.victims_since_mark(),
         model.victims_since_mark() ? double(model.relocated_since_mark()) / double(model.victims_since_mark()) : 0.0,
         model.mean_free_since_mark(), g_target.c_str());
  double ratio = model.wa_since_mark() > 0 ? wa_win / model.wa_since_mark() : 0;
  printf("MEASURE WA after the first fill, %s = %.4f, model %.4f, ratio %.3f, target at most 1.10 (make %s)\n", policy,
         wa_win, model.wa_since_mark(), ratio, g_target.c_str());
  if (!(ratio > 0 && ratio <= 1.10))
    throw TestFail(strf("WA %.4f is %.3f times the model's %.4f, target at most 1.10", wa_win, ratio,
                        model.wa_since_mark()));
}

}  // namespace bft
