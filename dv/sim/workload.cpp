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

}  // namespace bft
