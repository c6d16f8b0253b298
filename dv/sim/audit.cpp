// Invariant audit at quiescent points, through the debug window and the DDR model
#include <algorithm>
#include <set>

#include "bft_regs.h"
#include "harness.h"

namespace bft {

bool Env::audit(const std::string& label) {
  std::string where = "audit " + label;
  audits++;
  drain();

  // Background work (GC, the unmap of a removed range) may still move entries after the host is idle.
  // An attempt counts only if no NAND operation ran while it read the table; count mismatches alone are
  // retried a few times in case an unmap is still running.
  // Removed ranges are unmapped in the background; wait until every one is released
  if (fw.unmaps_known && fw.unmaps_expected) {
    uint64_t t0 = cycle;
    while (fw.counter(BFT_CNT_UNMAPS_DONE) < fw.unmaps_expected) {
      if (cycle - t0 > 600000) {
        g_check.fail(where, strf("UNMAPS_DONE stays below the %llu shrinks and deletes completed",
                                 (unsigned long long)fw.unmaps_expected));
        break;
      }
      run(2000);
    }
  }
  std::vector<std::string> msgs;
  size_t mapped = 0;
  for (unsigned attempt = 0;; attempt++) {
    uint64_t ops0 = nand.stats.program_ops + nand.stats.erase_ops + nand.stats.read_ops;
    // Write back every dirty segment so the DDR copy of the L2P is whole
    fw.clean_all();
    msgs.clear();
    bool data_fault = false;
    auto complain = [&](const std::string& m) { msgs.push_back(m); };
    auto fault = [&](const std::string& m) {
      data_fault = true;
      msgs.push_back(m);
    };
    // Counts are read before and after the map so that a relocation landing in between is seen as movement
    std::vector<uint32_t> counts_before(geom.blocks, 0);
    for (unsigned sb = 0; sb < geom.blocks; sb++) counts_before[sb] = fw.sb_entry(sb).valid;
    std::vector<uint64_t> refs(geom.blocks, 0);
    std::unordered_map<uint32_t, uint32_t> seen;  // PUA -> GMI
    std::set<std::pair<unsigned, uint32_t>> found;
    uint64_t base = uint64_t(fw.l2p_base) << 12;
    learn_extents(fault);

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
            if (latest) fault(strf("ns %u lba 0x%x (GMI 0x%x) is UNMAPPED, latest is %s", n, lba, gmi, want.c_str()));
            continue;
          }
          if (map_is_bufres(v)) {
            fault(strf("GMI 0x%x holds BUFRES(%u) with no command in flight", gmi, ((v >> 12) & 0xFFC) | (v & 3)));
            continue;
          }
          if (v == kMapLost || map_is_special(v)) {
            fault(strf("GMI 0x%x holds special value 0x%08x", gmi, v));
            continue;
          }
          Pua p = Pua::decode(v);
          if (p.die >= geom.dies || p.plane >= geom.planes || p.block >= geom.blocks || p.page >= geom.pages ||
              p.block == 0) {
            fault(strf("ns %u lba 0x%x (GMI 0x%x) maps to 0x%08x (%s), outside the data area", n, lba, gmi, v,
                       p.str().c_str()));
            continue;
          }
          if ((retired_dies >> p.die) & 1)
            fault(strf("ns %u lba 0x%x (GMI 0x%x) maps to %s on retired die %u", n, lba, gmi, p.str().c_str(), p.die));
          auto dup = seen.find(v);
          if (dup != seen.end()) {
            fault(strf("unit %s is referenced by GMI 0x%x and GMI 0x%x", p.str().c_str(), dup->second, gmi));
            continue;
          }
          seen[v] = gmi;
          refs[p.block]++;
          Data d = nand.unit(p);
          const TokenInfo* ti = d.kind == Data::kToken ? ref.token_info(d.token) : nullptr;
          if (!ti || ti->ns != n || ti->lba != lba) {
            fault(strf("ns %u lba 0x%x (GMI 0x%x) maps to %s, which holds %s", n, lba, gmi, p.str().c_str(),
                       ti ? strf("ns %u lba 0x%x", ti->ns, ti->lba).c_str() : d.str().c_str()));
            continue;
          }
          if (latest != d.token)
            fault(strf("ns %u lba 0x%x maps to %s holding token %016llx, latest is %s", n, lba, p.str().c_str(),
                       (unsigned long long)d.token, want.c_str()));
          found.insert({n, lba});
        }
      }
    }

    // Every LBA with data must be reachable
    ref.for_each_lba([&](unsigned ns, uint32_t lba, uint64_t token) {
      if (token && !found.count({ns, lba}))
        fault(strf("ns %u lba 0x%x holds token %016llx but no map entry points to it", ns, lba,
                   (unsigned long long)token));
    });

    // Valid counts against the references
    bool counts_moved = false;
    for (unsigned sb = 0; sb < geom.blocks; sb++) {
      Firmware::SbEntry e = fw.sb_entry(sb);
      counts_moved |= e.valid != counts_before[sb];
      if (e.valid != refs[sb])
        complain(strf("superblock %u valid count %u, map references %llu", sb, e.valid, (unsigned long long)refs[sb]));
    }
    mapped = seen.size();
    uint64_t ops1 = nand.stats.program_ops + nand.stats.erase_ops + nand.stats.read_ops;
    bool moved = ops1 != ops0 || counts_moved;
    if (moved && attempt >= 5 && !msgs.empty())
      msgs.insert(msgs.begin(), "background work (NAND operations or valid-count changes) never stopped through six "
                                "audit attempts, so the count comparison below may be torn");
    if (msgs.empty() && !moved) break;
    if (attempt >= 5 || (!moved && (data_fault || attempt >= 3))) break;
    g_check.note(strf("%s: %s, audit repeated", where.c_str(),
                      moved ? "NAND operations or count changes ran during the audit"
                            : "valid counts differ while work may be pending"));
    run(moved ? 20000 : 40000);
  }
  if (msgs.empty() && audit_pad_units) {
    bool compared = false;
    std::string pad = pad_units_fault(40000, compared);
    if (!pad.empty()) msgs.push_back(pad);
    if (!compared) g_check.note(where + ": PAD_UNITS not compared, the NAND ports never stayed quiet");
  }
  unsigned shown = 0;
  for (auto& m : msgs)
    if (shown++ < 20) g_check.fail(where, m);
  bool ok = msgs.empty();
  g_check.note(strf("audit %s: %zu mapped units, %llu live LBAs, %s", label.c_str(), mapped,
                    (unsigned long long)ref.live_lbas(), ok ? "clean" : "FAILED"));
  return ok;
}

std::string Env::pad_units_fault(uint64_t limit, bool& compared) {
  auto idle = [&] {
    for (auto& c : ch)
      if (!c->idle()) return false;
    return true;
  };
  compared = false;
  uint64_t got = fw.counter(BFT_CNT_PAD_UNITS);
  uint64_t want = nand.stats.units_pad - pad_units_base;
  if (got == want) {
    compared = true;
    return "";
  }

  // The counter may see a pad unit a little before its PROGRAM reaches the port, so a mismatch
  // stands only from a stretch with the ports idle, no PROGRAM and a steady counter
  uint64_t t0 = cycle;
  while (cycle - t0 < limit) {
    uint64_t programs = nand.stats.program_ops;
    bool idle_before = idle();
    uint64_t before = fw.counter(BFT_CNT_PAD_UNITS);
    run(4096);
    got = fw.counter(BFT_CNT_PAD_UNITS);
    want = nand.stats.units_pad - pad_units_base;
    if (got == want) {
      compared = true;
      return "";
    }
    if (idle_before && idle() && programs == nand.stats.program_ops && before == got) {
      compared = true;
      return strf("PAD_UNITS %llu, the channel controllers took %llu padding units from the pad handle since the "
                  "last reset or COUNTER_CLEAR",
                  (unsigned long long)got, (unsigned long long)want);
    }
  }
  return "";
}

unsigned Env::extent_of(unsigned ns, uint32_t lba_extent) const {
  auto it = extent_map.find({ns, lba_extent});
  return it == extent_map.end() ? ~0u : it->second;
}

}  // namespace bft
