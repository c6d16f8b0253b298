// Invariant audit at quiescent points, through the debug window and the DDR model
#include <algorithm>
#include <set>

#include "bft_regs.h"
#include "harness.h"

namespace bft {

bool Env::audit(const std::string& label) {
  uint64_t before = g_check.count();
  std::string where = "audit " + label;
  audits++;
  drain();

  // Write back every dirty segment so the DDR copy of the L2P is whole
  fw.clean_all();

  std::vector<uint64_t> refs(geom.blocks, 0);
  std::unordered_map<uint32_t, uint32_t> seen;  // PUA -> GMI
  std::set<std::pair<unsigned, uint32_t>> found;
  uint64_t base = uint64_t(fw.l2p_base) << 12;
  unsigned messages = 0;
  auto complain = [&](const std::string& m) {
    if (messages++ < 20) g_check.fail(where, m);
  };

  // Learn where each namespace extent sits from the entries that point at their own data. Map space
  // outside the namespaces is never filled, so only matching entries count there.
  unsigned extents = 0;
  for (unsigned n = 0; n < 32; n++)
    if (ref.ns_active(n)) extents += unsigned((ref.ns_size(n) + (1u << kExtentShift) - 1) >> kExtentShift);
  for (uint32_t x = 0; x < extents + 2; x++)
    for (uint32_t off = 0; off < (1u << kExtentShift); off++) {
      uint32_t gmi = (x << kExtentShift) | off;
      uint32_t v = ddr.read32(base + 4ull * gmi);
      if (v == kMapUnmapped || map_is_special(v)) continue;
      Pua q = Pua::decode(v);
      if (q.die >= geom.dies || q.plane >= geom.planes || q.block >= geom.blocks || q.page >= geom.pages) continue;
      Data d = nand.unit(q);
      const TokenInfo* ti = d.kind == Data::kToken ? ref.token_info(d.token) : nullptr;
      if (!ti || (ti->lba & 0xFFFFF) != off || !ref.ns_active(ti->ns)) continue;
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

  // Every entry of every namespace, strictly
  for (unsigned n = 0; n < 32; n++) {
    if (!ref.ns_active(n)) continue;
    uint64_t size = ref.ns_size(n);
    for (uint32_t lx = 0; (uint64_t(lx) << kExtentShift) < size; lx++) {
      auto em = extent_map.find({n, lx});
      if (em == extent_map.end()) continue;
      uint32_t count = uint32_t(std::min<uint64_t>(1u << kExtentShift, size - (uint64_t(lx) << kExtentShift)));
      for (uint32_t off = 0; off < count; off++) {
        uint32_t gmi = (em->second << kExtentShift) | off;
        uint32_t lba = (lx << kExtentShift) | off;
        uint32_t v = ddr.read32(base + 4ull * gmi);
        uint64_t latest = ref.latest(n, lba);
        std::string want = latest ? strf("token %016llx", (unsigned long long)latest) : std::string("ZERO");
        if (v == kMapUnmapped) {
          if (latest) complain(strf("ns %u lba 0x%x (GMI 0x%x) is UNMAPPED, latest is %s", n, lba, gmi, want.c_str()));
          continue;
        }
        if (map_is_bufres(v)) {
          complain(strf("GMI 0x%x holds BUFRES(%u) with no command in flight", gmi, ((v >> 12) & 0xFFC) | (v & 3)));
          continue;
        }
        if (v == kMapLost || map_is_special(v)) {
          complain(strf("GMI 0x%x holds special value 0x%08x", gmi, v));
          continue;
        }
        Pua p = Pua::decode(v);
        if (p.die >= geom.dies || p.plane >= geom.planes || p.block >= geom.blocks || p.page >= geom.pages ||
            p.block == 0) {
          complain(strf("ns %u lba 0x%x (GMI 0x%x) maps to 0x%08x (%s), outside the data area", n, lba, gmi, v,
                        p.str().c_str()));
          continue;
        }
        auto dup = seen.find(v);
        if (dup != seen.end()) {
          complain(strf("unit %s is referenced by GMI 0x%x and GMI 0x%x", p.str().c_str(), dup->second, gmi));
          continue;
        }
        seen[v] = gmi;
        refs[p.block]++;
        Data d = nand.unit(p);
        const TokenInfo* ti = d.kind == Data::kToken ? ref.token_info(d.token) : nullptr;
        if (!ti || ti->ns != n || ti->lba != lba) {
          complain(strf("ns %u lba 0x%x (GMI 0x%x) maps to %s, which holds %s", n, lba, gmi, p.str().c_str(),
                        ti ? strf("ns %u lba 0x%x", ti->ns, ti->lba).c_str() : d.str().c_str()));
          continue;
        }
        if (latest != d.token)
          complain(strf("ns %u lba 0x%x maps to %s holding token %016llx, latest is %s", n, lba, p.str().c_str(),
                        (unsigned long long)d.token, want.c_str()));
        found.insert({n, lba});
      }
    }
  }

  // Every LBA with data must be reachable
  ref.for_each_lba([&](unsigned ns, uint32_t lba, uint64_t token) {
    if (token && !found.count({ns, lba}))
      complain(strf("ns %u lba 0x%x holds token %016llx but no map entry points to it", ns, lba,
                    (unsigned long long)token));
  });

  // Valid counts against the references
  for (unsigned sb = 0; sb < geom.blocks; sb++) {
    Firmware::SbEntry e = fw.sb_entry(sb);
    if (e.valid != refs[sb])
      complain(strf("superblock %u valid count %u, map references %llu", sb, e.valid, (unsigned long long)refs[sb]));
  }

  bool ok = g_check.count() == before;
  g_check.note(strf("audit %s: %zu mapped units, %llu live LBAs, %s", label.c_str(), seen.size(),
                    (unsigned long long)ref.live_lbas(), ok ? "clean" : "FAILED"));
  return ok;
}

unsigned Env::extent_of(unsigned ns, uint32_t lba_extent) const {
  auto it = extent_map.find({ns, lba_extent});
  return it == extent_map.end() ? ~0u : it->second;
}

}  // namespace bft
