// Mixed traffic over every namespace with config commits and power cuts at random points
#include <algorithm>

#include "bft_regs.h"
#include "reconfig.h"

namespace bft {

namespace {

const char* op_name(unsigned op) {
  static const char* n[] = {"?",         "NS_CREATE", "NS_RESIZE",  "NS_DELETE", "GC_TUNE",
                            "DIE_RETIRE", "STREAM_MAP", "CHECKPOINT", "REPLAY"};
  return op <= 8 ? n[op] : "?";
}

bool is_gc_read(const Env& e, const NandOp& op) {
  if (op.kind != kNkRead || op.refs.empty()) return false;
  return op.refs[0].first || e.ch[0]->is_gc_handle(op.refs[0].second);
}

}  // namespace

std::string op_label(unsigned op) { return op_name(op); }

// Host side: 70% single-unit READs, 30% single-unit WRITEs, over every namespace the model knows,
// with a tenth of the commands near the end of a namespace, where a resize moves the boundary
void Traffic::step(Env& e) {
  if (!enabled || e.host.pending() || e.host.in_flight() >= e.host.qd) return;
  std::vector<unsigned> live;
  for (unsigned n = 0; n < 32; n++)
    if (e.ref.ns_active(n)) live.push_back(n);
  if (live.empty()) return;
  issued++;
  if (flush_every && issued % flush_every == 0) {
    e.host.flush();
    return;
  }
  unsigned ns = live[rng.below(live.size())];
  uint64_t size = e.ref.ns_size(ns);
  uint64_t lba;
  if (rng.percent(10)) {
    uint64_t edge = size;
    if (e.ref.cfg_pending(ns)) edge = std::min(e.ref.pend_old_size(ns), e.ref.pend_new_size(ns));
    if (!edge) edge = size;
    uint64_t span = std::min<uint64_t>(edge, 512);
    lba = edge - 1 - rng.below(span);
    if (rng.percent(30) && edge + 64 <= size) lba = edge + rng.below(64);
  } else {
    lba = rng.below(std::min<uint64_t>(size, region));
  }
  Cmd c;
  c.ns = ns;
  c.lba = uint32_t(lba);
  c.count = 1;
  unsigned pick = unsigned(rng.below(100));
  if (pick < trim_pct) {
    c.opc = kOpcTrim;
    c.count = uint32_t(std::min<uint64_t>(1 + rng.below(64), size - lba));
  } else if (pick < 70) {
    c.opc = kOpcRead;
  } else {
    c.opc = kOpcWrite;
    c.stream = unsigned(rng.below(4));
  }
  auto* self = this;
  c.on_done = [self](Cmd& d) {
    if (d.status == kStOk) self->done.push_back({d.t_accept, uint32_t(d.t_done - d.t_accept)});
  };
  e.host.submit(c);
}

CfgPtr random_config(Env& e, Rng& rng, bool cuts_allowed_checkpoint) {
  std::vector<unsigned> inactive, active;
  e.fw.refresh_unmaps();
  for (unsigned n = 1; n < 8; n++) {
    // A namespace whose removed range is not yet released would wait or answer BUSY
    if (e.ref.cfg_pending(n) || e.fw.unmap_pending(n)) continue;
    (e.ref.ns_active(n) ? active : inactive).push_back(n);
  }
  uint64_t cap = e.opt.user_capacity;
  uint64_t used = e.ref.active_units();
  for (int tries = 0; tries < 8; tries++) {
    unsigned kind = unsigned(rng.below(cuts_allowed_checkpoint ? 7 : 6));
    switch (kind) {
      case 0:  // create
        if (inactive.empty() || used + 0x1000 > cap) break;
        return e.fw.cfg_post(kCfgNsCreate, inactive[rng.below(inactive.size())], uint32_t(0x1000 + rng.below(0xF000)));
      case 1: {  // grow
        if (active.empty()) break;
        unsigned n = active[rng.below(active.size())];
        uint64_t add = 0x400 + rng.below(0x8000);
        if (used + add > cap) break;
        return e.fw.cfg_post(kCfgNsResize, n, uint32_t(e.ref.ns_size(n) + add));
      }
      case 2: {  // shrink
        if (active.empty()) break;
        unsigned n = active[rng.below(active.size())];
        uint64_t size = e.ref.ns_size(n);
        uint64_t floor = n == 1 ? 0x2000 : 0x400;
        if (size <= floor + 0x100) break;
        return e.fw.cfg_post(kCfgNsResize, n, uint32_t(floor + rng.below(size - floor)));
      }
      case 3: {  // delete
        std::vector<unsigned> others;
        for (unsigned n : active)
          if (n != 1) others.push_back(n);
        if (others.empty()) break;
        return e.fw.cfg_post(kCfgNsDelete, others[rng.below(others.size())]);
      }
      case 4: {  // GC_TUNE, valid values, reserve at least 4
        unsigned reserve = 4 + unsigned(rng.below(3));
        unsigned low = reserve + 2 + unsigned(rng.below(6));
        unsigned high = low + 2 + unsigned(rng.below(8));
        return e.fw.cfg_post(kCfgGcTune, 0, low | (high << 8) | (reserve << 16), uint32_t(rng.below(2)));
      }
      case 5:
        return e.fw.cfg_post(kCfgStreamMap, 0, uint32_t(rng.below(16)), uint32_t(rng.below(4)));
      default:
        return e.fw.cfg_post(kCfgCheckpoint);
    }
  }
  return e.fw.cfg_post(kCfgStreamMap, 0, uint32_t(rng.below(16)), uint32_t(rng.below(4)));
}

void ReconfigRun::cut_and_recover(Env& e) {
  unsigned kind_after = unsigned(rng.below(5));
  e.power_cut();
  uint64_t replay_cut = 0;
  // One cut in five lands in the REPLAY that follows, and so counts as a cut of its own
  if (kind_after == 0 && e.cuts < plan.powercuts) replay_cut = 200 + rng.below(std::max<uint64_t>(e.replay_cycles_last, 20000));
  for (;;) {
    try {
      e.recover(strf("cut %llu", (unsigned long long)e.cuts), false, replay_cut);
      break;
    } catch (PowerCutNow&) {
      g_check.note(strf("power cut %llu lands in REPLAY", (unsigned long long)e.cuts + 1));
      replay_cuts++;
      e.power_cut();
      replay_cut = 0;
    }
  }
  if (g_check.failed()) throw TestFail(g_check.first());
  // The invariants after every recovery, not only at the end of the run
  e.audit(strf("after cut %llu", (unsigned long long)e.cuts));
  if (g_check.failed()) throw TestFail(g_check.first());
  next_cut_plan(e);
}

void ReconfigRun::next_cut_plan(Env& e) {
  cut_kind = unsigned(rng.below(4));
  uint64_t gap = plan.cut_every / 2 + rng.below(plan.cut_every);
  cut_due = e.cycle + gap;
  gc_cut_armed = false;
}

void ReconfigRun::run(Env& e) {
  traffic.rng.reseed(e.opt.seed * 1009 + 7);
  traffic.flush_every = plan.flush_every;
  traffic.trim_pct = plan.trim_pct;
  e.host.qd = plan.qd;
  rng.reseed(e.opt.seed * 4111 + 3);
  e.fw.verbose = false;
  next_cut_plan(e);
  uint64_t next_cfg = plan.reconfig_every ? e.cycle + plan.reconfig_every : ~0ull;
  uint64_t start = e.cycle;
  e.on_nand_op = [&](const NandOp& op, uint64_t now) {
    if (gc_cut_armed && is_gc_read(e, op) && !e.scheduled_cut()) {
      e.schedule_cut(now + 1 + rng.below(6000));
      gc_cut_armed = false;
      g_check.note("power cut scheduled while GC reads its victim");
    }
  };
  auto finished = [&] {
    if (plan.powercuts) return e.cuts >= plan.powercuts;
    return e.cycle - start >= plan.cycles;
  };
  while (!finished()) {
    try {
      while (!finished()) {
        traffic.step(e);
        e.tick();
        if (!e.fw.live_ops.empty() && (e.cycle & 63) == 0) e.fw.poll_completions();
        if (e.cycle >= next_cfg && e.fw.cfg_idle()) {
          CfgPtr c = random_config(e, rng, plan.checkpoints);
          g_check.note(strf("posting %s ns %u arg 0x%x", op_name(c->op), c->ns, c->a0));
          posted.push_back(c);
          next_cfg = e.cycle + plan.reconfig_every;
        }
        if (plan.powercuts && e.cycle >= cut_due && !e.scheduled_cut()) {
          switch (cut_kind) {
            case 0:  // anywhere
              e.schedule_cut(e.cycle + 1 + rng.below(plan.cut_every / 2));
              break;
            case 1:  // in a commit
              if (e.fw.cfg_idle()) posted.push_back(random_config(e, rng, false));
              e.schedule_cut(e.cycle + 1 + rng.below(30000));
              break;
            case 2:  // in a checkpoint round
              if (e.fw.cfg_idle()) posted.push_back(e.fw.cfg_post(kCfgCheckpoint));
              e.schedule_cut(e.cycle + 1 + rng.below(80000));
              break;
            default:  // while GC reads a victim, or anywhere if GC stays idle
              gc_cut_armed = true;
              e.schedule_cut(e.cycle + plan.cut_every);
          }
          cut_due = ~0ull;
        }
        if (g_check.failed()) throw TestFail(g_check.first());
      }
    } catch (PowerCutNow&) {
      cut_and_recover(e);
      next_cfg = plan.reconfig_every ? e.cycle + plan.reconfig_every : ~0ull;
    }
  }
  e.on_nand_op = nullptr;
  traffic.enabled = false;
  e.run_until(
      [&] {
        if ((e.cycle & 63) == 0 && !e.fw.live_ops.empty()) e.fw.poll_completions();
        return e.fw.cfg_idle();
      },
      400000, "the last config operation to complete");
  e.drain(2000000);
}

void ReconfigRun::report(Env& e, const std::string& target) const {
  unsigned counts[16] = {}, statuses[16][8] = {};
  uint64_t worst[16] = {};
  for (auto& c : e.fw.done_ops) {
    if (c->op >= 16) continue;
    counts[c->op]++;
    statuses[c->op][c->status() & 7]++;
    if (c->status() == kCfgsOk) worst[c->op] = std::max(worst[c->op], c->t_done - c->t_accept);
  }
  for (unsigned op = 1; op < 9; op++) {
    if (!counts[op]) continue;
    printf("REPORT reconfig %-10s %u completed (OK %u, UNSUPPORTED %u, other errors %u), longest OK commit %llu "
           "cycles (%s)\n",
           op_name(op), counts[op], statuses[op][kCfgsOk], statuses[op][kCfgsUnsupported],
           counts[op] - statuses[op][kCfgsOk] - statuses[op][kCfgsUnsupported], (unsigned long long)worst[op],
           target.c_str());
  }
  printf("REPORT reconfig %llu commands took the other epoch, %llu power cuts (%llu in REPLAY), %llu recoveries "
         "(%s)\n",
         (unsigned long long)e.host.epoch_alt, (unsigned long long)e.cuts, (unsigned long long)replay_cuts,
         (unsigned long long)e.recoveries, target.c_str());
}

// Commit cycles of every operation that completed OK, and UNSUPPORTED ones named
uint64_t reconfig_capacity(const Geometry& g) {
  return capacity_limit(g, g.dies, 0, BFT_REG_MJ_RECLAIM_RESET, 13, 22, 6) & ~uint64_t(0xFFF);
}

std::vector<std::string> commit_faults(const Env& e, uint64_t limit) {
  std::vector<std::string> out;
  for (auto& c : e.fw.done_ops) {
    if (c->op == kCfgReplay) continue;
    if (c->status() == kCfgsUnsupported)
      out.push_back(strf("%s completes UNSUPPORTED (not built)", op_name(c->op)));
    else if (c->status() == kCfgsOk && c->t_done - c->t_accept > limit)
      out.push_back(strf("%s sequence %u took %llu cycles to commit, over %llu", op_name(c->op), c->seq,
                         (unsigned long long)(c->t_done - c->t_accept), (unsigned long long)limit));
  }
  return out;
}

}  // namespace bft
