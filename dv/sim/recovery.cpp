// Power-cut recovery: REPLAY after a cut, the configuration each interrupted commit took, and the
// durability rule checked on every LBA the reference model knows
#include <algorithm>

#include "bft_regs.h"
#include "harness.h"

namespace bft {

void Env::learn_extents(const std::function<void(const std::string&)>& complain) {
  // Learn where each namespace extent sits from the entries that point at their own data. Map space
  // outside the namespaces is never filled, so only matching entries count there.
  uint64_t base = uint64_t(fw.l2p_base) << 12;
  unsigned extents = 0;
  for (unsigned n = 0; n < 32; n++)
    if (ref.ns_active(n)) extents += unsigned((ref.ns_size(n) + (1u << kExtentShift) - 1) >> kExtentShift);
  unsigned covered = unsigned((opt.user_capacity + (1u << kExtentShift) - 1) >> kExtentShift);
  unsigned scan = std::min(2048u, std::max(extents, covered) + 2);
  for (uint32_t x = 0; x < scan; x++)
    for (uint32_t off = 0; off < (1u << kExtentShift); off++) {
      uint64_t addr = base + 4ull * ((uint64_t(x) << kExtentShift) | off);
      if ((off & 1023) == 0 && !ddr.has_page(addr)) {
        off += 1023;
        continue;
      }
      uint32_t v = ddr.read32(addr);
      if (v == kMapUnmapped || map_is_special(v)) continue;
      Pua q = Pua::decode(v);
      if (q.die >= geom.dies || q.plane >= geom.planes || q.block >= geom.blocks || q.page >= geom.pages) continue;
      Data d = nand.unit(q);
      const TokenInfo* ti = d.kind == Data::kToken ? ref.token_info(d.token) : nullptr;
      if (!ti || (ti->lba & 0xFFFFF) != off || !ref.ns_active(ti->ns) || ti->gen != ref.ns_gen(ti->ns)) continue;
      auto key = std::make_pair(ti->ns, ti->lba >> kExtentShift);
      auto em = extent_map.find(key);
      if (em == extent_map.end()) {
        for (auto& kv : extent_map)
          if (kv.second == x)
            complain(strf("GMI extent %u holds data of ns %u extent %u and ns %u extent %u", x, kv.first.first,
                          kv.first.second, key.first, key.second));
        extent_map[key] = x;
      } else if (em->second != x) {
        complain(strf("ns %u extent %u found at GMI extents %u and %u", key.first, key.second, em->second, x));
      }
    }
}

bool Env::recovery_check(const std::string& label) {
  uint64_t before = g_check.count();
  std::string where = "recovery " + label;
  unsigned messages = 0;
  auto complain = [&](const std::string& m) {
    if (messages++ < 20) g_check.fail(where, m);
  };
  drain();
  fw.clean_all();
  learn_extents(complain);

  uint64_t base = uint64_t(fw.l2p_base) << 12;
  uint64_t flushed = ref.last_flushed_seq();
  std::vector<std::pair<unsigned, uint32_t>> unknown;
  std::map<std::pair<unsigned, uint32_t>, uint64_t> got;
  uint64_t checked = 0, older = 0;
  ref.for_each_history([&](unsigned ns, uint32_t lba) {
    auto em = extent_map.find({ns, lba >> kExtentShift});
    if (em == extent_map.end()) {
      unknown.push_back({ns, lba});
      return;
    }
    uint32_t gmi = (em->second << kExtentShift) | (lba & 0xFFFFF);
    uint32_t v = ddr.read32(base + 4ull * gmi);
    uint64_t token = 0;
    if (v != kMapUnmapped) {
      if (map_is_special(v)) {
        complain(strf("ns %u lba 0x%x (GMI 0x%x) holds special value 0x%08x after REPLAY", ns, lba, gmi, v));
        return;
      }
      Pua p = Pua::decode(v);
      Data d = nand.unit(p);
      const TokenInfo* ti = d.kind == Data::kToken ? ref.token_info(d.token) : nullptr;
      if (!ti || ti->ns != ns || ti->lba != lba || ti->gen != ref.ns_gen(ns)) {
        complain(strf("ns %u lba 0x%x (GMI 0x%x) maps to %s, which holds %s", ns, lba, gmi, p.str().c_str(),
                      ti ? strf("ns %u lba 0x%x", ti->ns, ti->lba).c_str() : d.str().c_str()));
        return;
      }
      token = d.token;
    }
    got[{ns, lba}] = token;
  });

  // Extents with no mapped data left: read them through the block
  if (!unknown.empty()) {
    std::sort(unknown.begin(), unknown.end());
    if (unknown.size() > 4096) {
      g_check.note(strf("%s: %zu LBAs in extents with no mapped data, reading the first 4,096", where.c_str(),
                        unknown.size()));
      unknown.resize(4096);
    }
    std::vector<CmdPtr> reads;
    for (size_t i = 0; i < unknown.size();) {
      size_t j = i + 1;
      while (j < unknown.size() && j - i < 256 && unknown[j].first == unknown[i].first &&
             unknown[j].second == unknown[j - 1].second + 1)
        j++;
      Cmd c;
      c.opc = kOpcRead;
      c.ns = unknown[i].first;
      c.lba = unknown[i].second;
      c.count = uint32_t(j - i);
      c.lenient = true;
      reads.push_back(host.submit(c));
      i = j;
    }
    run_until(
        [&] {
          for (auto& c : reads)
            if (!c->done) return false;
          return true;
        },
        4000000, "recovery reads of extents with no mapped data");
    for (auto& c : reads) {
      if (c->status != kStOk) {
        complain(strf("READ ns %u lba 0x%x n %u after REPLAY completed with status %u", c->ns, c->lba, c->count,
                      c->status));
        continue;
      }
      for (uint32_t i = 0; i < c->count; i++) {
        uint64_t t = i < c->seen.size() ? c->seen[i] : ~1ull;
        if (t == ~0ull || t == ~1ull) {
          complain(strf("READ ns %u lba 0x%x after REPLAY gave no data (%s)", c->ns, c->lba + i,
                        t == ~0ull ? "MEDIA" : "unknown buffer"));
          continue;
        }
        const TokenInfo* ti = t ? ref.token_info(t) : nullptr;
        if (t && (!ti || ti->ns != c->ns || ti->lba != c->lba + i)) {
          complain(strf("READ ns %u lba 0x%x after REPLAY returned data of another LBA", c->ns, c->lba + i));
          continue;
        }
        got[{c->ns, c->lba + i}] = t;
      }
    }
  }

  // The rule: the version current at the last completed FLUSH or any later accepted one
  for (auto& kv : got) {
    unsigned ns = kv.first.first;
    uint32_t lba = kv.first.second;
    uint64_t t = kv.second;
    checked++;
    if (!ref.at_or_after(ns, lba, flushed, t)) {
      uint64_t want = ref.at(ns, lba, flushed);
      complain(strf("ns %u lba 0x%x after REPLAY holds %s; the flushed version is %s", ns, lba,
                    t ? strf("token %016llx", (unsigned long long)t).c_str() : "ZERO",
                    want ? strf("token %016llx", (unsigned long long)want).c_str() : "ZERO"));
    } else if (t != ref.latest(ns, lba)) {
      older++;
    }
  }
  bool ok = g_check.count() == before;
  g_check.note(strf("%s: %llu LBAs checked, %llu hold an older acknowledged version, %s", where.c_str(),
                    (unsigned long long)checked, (unsigned long long)older, ok ? "durability holds" : "FAILED"));

  // What came back is now the only, durable version
  for (auto& kv : got) ref.rebase(kv.first.first, kv.first.second, kv.second);
  ref.finish_rebase();
  durability_enabled = durability_after_replay;
  durability_after_replay = false;
  return ok;
}

namespace {

// A READ whose status tells which configuration a namespace has
CmdPtr probe(Env& e, unsigned ns, uint32_t lba) {
  Cmd c;
  c.opc = kOpcRead;
  c.ns = ns;
  c.lba = lba;
  c.count = 1;
  c.lenient = true;
  return e.host.submit(c);
}

}  // namespace

bool Env::recover(const std::string& label, bool allow_format, uint64_t replay_cut, bool reset_released) {
  if (!reset_released) {
    run(8 + rng.below(24));
    set_reset(false);
  }
  if (replay_cut) cut_at_ = cycle + replay_cut;
  uint64_t t0 = cycle;
  fw.bring_up(false, true);
  cut_at_ = 0;
  replay_cycles_last = cycle - t0;
  recoveries++;

  // Which configuration did each interrupted operation take: both are allowed, a mix is not
  std::vector<std::pair<CfgPtr, CmdPtr>> probes;
  for (auto& c : fw.cut_ops) {
    if (!c->model || !ref.cfg_pending(c->ns)) continue;
    uint32_t lba = 0;
    if (c->op == kCfgNsResize) lba = uint32_t(std::min(ref.pend_old_size(c->ns), ref.pend_new_size(c->ns)));
    probes.push_back({c, probe(*this, c->ns, lba)});
  }
  // Namespaces the model holds with no interrupted operation must have survived
  std::vector<std::pair<unsigned, CmdPtr>> alive;
  for (unsigned n = 0; n < 32; n++)
    if (ref.ns_active(n) && !ref.cfg_pending(n)) alive.push_back({n, probe(*this, n, 0)});
  drain();

  unsigned lost = 0;
  for (auto& a : alive)
    if (a.second->status == kStNsInactive) lost++;
  if (lost && lost == alive.size()) {
    fw.cut_ops.clear();
    if (allow_format) {
      g_check.note(strf("recovery %s: REPLAY formatted the drive", label.c_str()));
      ref.reset();
      durability_enabled = true;
      durability_after_replay = false;
      fw.ns_create(1, opt.ns_units);
      return false;
    }
    g_check.fail("recovery " + label,
                 strf("REPLAY lost every namespace (%u active before the cut): it formatted instead of rebuilding "
                      "from the root",
                      lost));
    throw TestFail("REPLAY formatted the drive after a power cut");
  }
  for (auto& a : alive)
    if (a.second->status != kStOk)
      g_check.fail("recovery " + label,
                   strf("namespace %u, whose configuration was durable, probes with status %u after REPLAY", a.first,
                        a.second->status));

  for (auto& p : probes) {
    const CfgOp& c = *p.first;
    unsigned st = p.second->status;
    bool took_new = false;
    switch (c.op) {
      case kCfgNsCreate:
        took_new = st == kStOk;
        break;
      case kCfgNsDelete:
        took_new = st == kStNsInactive;
        break;
      default:
        took_new = ref.pend_new_size(c.ns) > ref.pend_old_size(c.ns) ? st == kStOk : st == kStLbaRange;
    }
    g_check.note(strf("recovery %s: interrupted operation %u of ns %u took the %s configuration", label.c_str(), c.op,
                      c.ns, took_new ? "new" : "old"));
    ref.cfg_end(c.ns, took_new);
    for (auto it = extent_map.begin(); it != extent_map.end();)
      it = it->first.first == c.ns ? extent_map.erase(it) : std::next(it);
  }
  fw.cut_ops.clear();

  bool ok = recovery_check(label);

  // Sizes after the rebase: the last LBA reads, the one past it is out of range
  for (unsigned n = 0; n < 32; n++) {
    if (!ref.ns_active(n)) continue;
    uint64_t size = ref.ns_size(n);
    host.read(n, uint32_t(size - 1), 1);
    if (size < 0xFFFFFFFFull) host.read(n, uint32_t(size), 1);
  }
  for (unsigned n = 1; n < 8; n++)
    if (!ref.ns_active(n)) host.read(n, 0, 1);
  drain();
  return ok;
}

}  // namespace bft