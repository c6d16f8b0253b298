// Program failures on several blocks of one die under multi-stream host writes
#include <algorithm>
#include <array>
#include <map>
#include <set>

#include "bft_regs.h"
#include "testlib.h"
#include "workload.h"

namespace bft {

namespace {

constexpr unsigned kStWriteProtect = 6;

using Block = std::array<unsigned, 3>;  // die, plane, block

struct Case {
  const char* name;
  unsigned dies, planes, blocks, pages;
  unsigned share;  // namespace at 1/share of the capacity limit
  unsigned qd, streams;
  unsigned min_units, max_units;
  unsigned first_page, last_page;  // data programs of these pages may fail
  unsigned percent;
  unsigned prog_min, prog_max;  // tPROG range, or 0 for the harness time
  uint64_t write_cycles;
  unsigned flush_every;  // a FLUSH after every n-th WRITE, or 0
  uint64_t die_gap;      // cycles after a failure before the same die may fail again, or 0
};

// Fails data programs of the chosen pages at a random plane of their mask. A failed block keeps
// failing, as worn NAND does, so a PROGRAM that still reaches it gets a second PROGRAM_FAIL.
struct Injector {
  Env& e;
  const Case& c;
  Rng rng;
  bool active = true;
  std::set<Block> failed;  // not erased since
  std::map<unsigned, std::vector<std::pair<uint64_t, unsigned>>> per_die;  // cycle, block
  std::map<unsigned, uint64_t> last_fail;                                  // per die
  unsigned injected = 0, repeats = 0;

  Injector(Env& env, const Case& cs, uint64_t seed) : e(env), c(cs), rng(seed) {
    e.faults.program_hook = [this](const NandOp& op, unsigned& plane) { return hook(op, plane); };
    e.on_nand_op = [this](const NandOp& op, uint64_t) { see(op); };
  }
  ~Injector() {
    e.faults.program_hook = nullptr;
    e.on_nand_op = nullptr;
  }

  bool data(const NandOp& op) const {
    for (auto& r : op.refs)
      if (!r.first && r.second != e.fw.pad_handle) return true;
    return false;
  }

  bool hook(const NandOp& op, unsigned& plane) {
    if (op.pua.block == 0) return false;
    for (unsigned p = 0; p < 4; p++) {
      if (((op.pmask >> p) & 1) && failed.count({op.die, p, op.pua.block})) {
        plane = p;
        repeats++;
        g_check.note(strf("PROGRAM_FAIL again at %s plane %u mask %x", op.pua.str().c_str(), p, op.pmask));
        return true;
      }
    }
    if (!active || op.pua.page < c.first_page || op.pua.page > c.last_page || !data(op)) return false;
    if (c.die_gap && last_fail.count(op.die) && e.cycle - last_fail[op.die] < c.die_gap) return false;
    if (!rng.percent(c.percent)) return false;
    std::vector<unsigned> planes;
    for (unsigned p = 0; p < 4; p++)
      if ((op.pmask >> p) & 1) planes.push_back(p);
    if (planes.empty()) return false;
    plane = planes[rng.below(planes.size())];
    failed.insert({op.die, plane, op.pua.block});
    per_die[op.die].push_back({e.cycle, op.pua.block});
    last_fail[op.die] = e.cycle;
    injected++;
    g_check.note(strf("injected PROGRAM_FAIL at %s plane %u mask %x (op %04x)", op.pua.str().c_str(), plane,
                      op.pmask, op.opid));
    return true;
  }

  void see(const NandOp& op) {
    if (op.kind != kNkErase) return;
    for (unsigned p = 0; p < 4; p++)
      if ((op.pmask >> p) & 1) failed.erase({op.die, p, op.pua.block});
  }

  // Closest pair of failures in two blocks of one die, for the summary
  std::string closest() const {
    uint64_t best = ~uint64_t(0);
    std::string out = "none";
    for (auto& kv : per_die) {
      auto& v = kv.second;
      for (size_t i = 1; i < v.size(); i++)
        for (size_t j = 0; j < i; j++)
          if (v[i].second != v[j].second && v[i].first - v[j].first < best) {
            best = v[i].first - v[j].first;
            out = strf("die %u blocks %u and %u, %llu cycles apart", kv.first, v[j].second, v[i].second,
                       (unsigned long long)best);
          }
    }
    return out;
  }
};

// Random WRITEs of namespace 1 on the case's streams for a bounded time. Once enough blocks have
// failed the capacity rule write-protects the namespace, so a WRITE may complete WRITE_PROTECT.
void write_phase(Env& e, const Case& c, Rng& rng) {
  uint64_t size = e.ref.ns_size(1);
  uint64_t end = e.cycle + c.write_cycles, last = e.cycle;
  size_t done = e.host.stats.latency.size();
  uint64_t protect = 0;
  auto on_done = [&](Cmd& cmd) { protect += cmd.status == kStWriteProtect; };
  uint64_t writes = 0;
  while (e.cycle < end) {
    if (e.host.pending() == 0 && e.host.in_flight() < e.host.qd && c.flush_every && writes == c.flush_every) {
      e.host.flush();
      writes = 0;
    } else if (e.host.pending() == 0 && e.host.in_flight() < e.host.qd) {
      writes++;
      Cmd w;
      w.opc = kOpcWrite;
      w.ns = 1;
      w.count = c.min_units + unsigned(rng.below(c.max_units - c.min_units + 1));
      w.lba = uint32_t(rng.below(size - w.count + 1));
      w.stream = unsigned(rng.below(c.streams));
      w.alt_expect = int(kStWriteProtect);
      w.on_done = on_done;
      e.host.submit(w);
    }
    e.tick();
    if (e.host.stats.latency.size() != done) {
      done = e.host.stats.latency.size();
      last = e.cycle;
    }
    if (e.cycle - last > 200000)
      throw TestFail(strf("host writes stalled for 200,000 cycles (FREE_SBS %u)\n", e.fw.read(BFT_REG_FREE_SBS)) +
                     e.hang_report() + summary_lib::sbt_dump(e));
  }
  g_check.note(strf("write phase done: %llu units written, %llu WRITEs completed WRITE_PROTECT",
                    (unsigned long long)e.host.stats.units_written, (unsigned long long)protect));
}

std::string fence_report(Env& e) {
  const Nand& n = e.nand;
  if (!n.fence_fault_count) return "";
  std::string s = strf("%llu PROGRAMs reached a failed plane after its PROGRAM_FAIL status was taken, first: ",
                       (unsigned long long)n.fence_fault_count);
  for (size_t i = 0; i < n.fence_faults.size(); i++) s += (i ? "\n  " : "") + n.fence_faults[i];
  return s;
}

// Boot, writes with failures, FLUSH, READ of every LBA, PAD_UNITS against the NAND model, audit.
// Every fault of the run is reported, the fence faults first.
void run_case(Env& e, const Case& c) {
  share_pool(e, c.dies, c.planes, c.blocks, c.pages, c.share);
  e.host.qd = c.qd;
  e.nand.defer_fence_faults = true;
  e.audit_pad_units = false;
  Rng host_rng(e.opt.seed), delay_rng(e.opt.seed * 13 + 5);
  struct Unhook {
    Env& e;
    ~Unhook() { e.faults.delay_hook = nullptr; }
  } unhook{e};
  if (c.prog_min) {
    require(e.opt.timing.t_prog <= c.prog_min,
            strf("tPROG %llu of the harness is above the case's %u (run with --t-prog %u)",
                 (unsigned long long)e.opt.timing.t_prog, c.prog_min, c.prog_min));
    e.faults.delay_hook = [&](const NandOp& op) -> uint64_t {
      if (op.kind != kNkProgram) return 0;
      return c.prog_min + delay_rng.below(c.prog_max - c.prog_min + 1) - e.opt.timing.t_prog;
    };
  }
  Injector inj(e, c, e.opt.seed * 29 + 11);

  std::vector<std::string> faults;
  std::string pads = "not read";
  try {
    write_phase(e, c, host_rng);
    inj.active = false;
    quiesce(e);
    read_all(e);
    wait_nand_quiet(e);
    bool compared = false;
    std::string pad = e.pad_units_fault(200000, compared);
    pads = strf("PAD_UNITS %llu, padding units on NAND %llu",
                (unsigned long long)counter(e, BFT_CNT_PAD_UNITS, "PAD_UNITS"),
                (unsigned long long)(e.nand.stats.units_pad - e.pad_units_base));
    if (!compared) faults.push_back("PAD_UNITS was not compared: the NAND ports never stayed quiet");
    if (!pad.empty()) faults.push_back(pad);
    e.audit("end");
  } catch (TestFail& f) {
    faults.push_back(f.what());
  }
  printf("MEASURE %s: %u PROGRAM_FAILs injected, %u repeated on failed blocks, closest pair on one die: %s; %llu "
         "PROGRAMs to a failed plane after its status; %s\n",
         c.name, inj.injected, inj.repeats, inj.closest().c_str(), (unsigned long long)e.nand.fence_fault_count,
         pads.c_str());
  std::string all = fence_report(e);
  for (auto& f : faults) all += (all.empty() ? "" : "\n  then: ") + f;
  require(all.empty(), all);
}

// 8 dies of 4 planes, 4 pages, namespace at the capacity limit: about half of the data programs
// of page 2, the page before the last, fail, so open superblocks of several streams lose blocks
// of one die close together
void t_pfmulti_page2(Env& e) {
  static const Case c = {"pfmulti_page2", 8, 4, 24, 4, 1, 64, 4, 4, 4, 2, 2, 50, 300, 600, 150000, 0, 0};
  run_case(e, c);
}

// 2 dies of 1 plane, 16 pages, namespace at half the capacity limit: data programs of pages 2 to
// 13 fail at a rate that fails two blocks of one die within a few programs
void t_pfmulti_plane1(Env& e) {
  static const Case c = {"pfmulti_plane1", 2, 1, 96, 16, 2, 32, 4, 1, 8, 2, 13, 10, 0, 0, 150000, 0, 0};
  run_case(e, c);
}

// As pfmulti_plane1 with a FLUSH after every fourth WRITE, so queued groups carry padding, and no
// failure on a die within 30,000 cycles of the one before, so each failed block is the only one of its die
void t_pfmulti_pad(Env& e) {
  static const Case c = {"pfmulti_pad", 2, 1, 96, 16, 2, 32, 4, 1, 8, 2, 13, 10, 0, 0, 150000, 4, 30000};
  run_case(e, c);
}

}  // namespace

const std::vector<TestDef>& pfmulti_tests() {
  static const std::vector<TestDef> tests = {
      {"pfmulti_page2", "PROGRAM_FAIL on half the data programs of page 2 of 4, 8 dies of 4 planes at the capacity "
                        "limit, 4-unit WRITEs on four streams: no PROGRAM reaches a failed plane, PAD_UNITS exact",
       t_pfmulti_page2},
      {"pfmulti_plane1", "PROGRAM_FAIL on data programs of pages 2 to 13, 2 dies of 1 plane, WRITEs of 1 to 8 units "
                         "on four streams: no PROGRAM reaches a failed block, PAD_UNITS exact",
       t_pfmulti_plane1},
      {"pfmulti_pad", "PROGRAM_FAIL on data programs of pages 2 to 13, one block of a die at a time, 2 dies of 1 "
                      "plane, a FLUSH after every fourth WRITE: PAD_UNITS counts only the padding programmed",
       t_pfmulti_pad},
  };
  return tests;
}

}  // namespace bft
