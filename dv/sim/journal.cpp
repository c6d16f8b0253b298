// Durability check: the map rebuilt from the journal on NAND against the flushed state
#include <map>

#include "harness.h"
#include "jformat.h"

namespace bft {

bool Env::durability_check(const std::string& label) {
  uint64_t before = g_check.count();
  std::string where = "durability " + label;
  unsigned messages = 0;
  auto complain = [&](const std::string& m) {
    if (messages++ < 20) g_check.fail(where, m);
  };
  durability_checks++;

  // Journal units of this power cycle, by sequence
  std::map<uint32_t, std::pair<JournalUnit, Pua>> units;
  nand.for_each_unit([&](const Pua& p, const Data& d) {
    if (d.kind != Data::kBlob || d.life != nand.life || !is_journal_unit(*d.blob)) return;
    JournalUnit u;
    std::string why;
    if (!parse_journal_unit(*d.blob, u, &why)) {
      complain(strf("journal unit at %s has a bad header: %s", p.str().c_str(), why.c_str()));
      return;
    }
    auto it = units.find(u.seq);
    if (it == units.end()) {
      units[u.seq] = {u, p};
    } else if (it->second.first.records != u.records || it->second.first.first != u.first) {
      complain(strf("journal units at %s and %s both carry sequence %u with different records",
                    it->second.second.str().c_str(), p.str().c_str(), u.seq));
    }
  });

  // Contiguous prefix from the first unit after the format
  std::unordered_map<uint32_t, uint32_t> map;
  uint32_t expect_seq = 0;
  uint32_t next_first = 0;
  uint64_t records = 0;
  for (auto it = units.find(0); it != units.end() && it->first == expect_seq; ++it, ++expect_seq) {
    const JournalUnit& u = it->second.first;
    if (expect_seq && u.first != next_first)
      complain(strf("journal unit %u starts at record %u, expected %u", u.seq, u.first, next_first));
    next_first = u.first + u.count;
    records += u.count;
    apply_journal_unit(u, map);
  }
  if (units.size() > expect_seq)
    g_check.note(strf("%s: %zu journal units beyond the durable prefix of %u", where.c_str(),
                      units.size() - expect_seq, expect_seq));

  // Map entries of the prefix, by LBA
  std::map<std::pair<unsigned, uint32_t>, uint64_t> durable;
  for (auto& kv : map) {
    uint32_t gmi = kv.first, v = kv.second;
    if (map_is_special(v)) {
      complain(strf("journal sets GMI 0x%x to special value 0x%08x", gmi, v));
      continue;
    }
    Pua p = Pua::decode(v);
    Data d = nand.unit(p);
    const TokenInfo* ti = d.kind == Data::kToken ? ref.token_info(d.token) : nullptr;
    if (!ti) {
      complain(strf("journal maps GMI 0x%x to %s, which holds %s", gmi, p.str().c_str(), d.str().c_str()));
      continue;
    }
    if ((ti->lba & 0xFFFFF) != (gmi & 0xFFFFF)) {
      complain(strf("journal maps GMI 0x%x to %s, which holds ns %u lba 0x%x", gmi, p.str().c_str(), ti->ns, ti->lba));
      continue;
    }
    auto key = std::make_pair(ti->ns, ti->lba >> kExtentShift);
    auto em = extent_map.find(key);
    if (em == extent_map.end())
      extent_map[key] = gmi >> kExtentShift;
    else if (em->second != (gmi >> kExtentShift))
      complain(strf("ns %u extent %u found at GMI extents %u and %u", key.first, key.second, em->second,
                    gmi >> kExtentShift));
    durable[{ti->ns, ti->lba}] = d.token;
  }

  // Every LBA must hold its flushed version or a later one
  uint64_t flushed = ref.last_flushed_seq();
  ref.for_each_lba([&](unsigned ns, uint32_t lba, uint64_t) {
    auto it = durable.find({ns, lba});
    uint64_t t = it == durable.end() ? 0 : it->second;
    if (!ref.at_or_after(ns, lba, flushed, t)) {
      uint64_t want = ref.at(ns, lba, flushed);
      if (messages == 0) {
        // Say where the flushed data sits and whether any journal unit names it
        std::string where_data = "not on NAND", named = "no journal record names it";
        uint32_t pua = 0;
        nand.for_each_unit([&](const Pua& p, const Data& d) {
          if (d.kind == Data::kToken && d.token == want) {
            where_data = "on NAND at " + p.str();
            pua = p.encode();
          }
        });
        for (auto& kv : units)
          for (size_t i = 0; i < kv.second.first.records.size(); i++) {
            JournalRecord j = decode_record(kv.second.first.records[i]);
            if (j.mapset && j.value == pua && pua)
              named = strf("journal unit %u record %zu sets GMI 0x%x to it", kv.first, i, j.gmi);
          }
        uint32_t gmi_of = uint32_t(extent_of(ns, lba >> kExtentShift)) << kExtentShift | (lba & 0xFFFFF);
        for (auto& kv : units)
          for (size_t i = 0; i < kv.second.first.records.size(); i++) {
            uint64_t r = kv.second.first.records[i];
            JournalRecord j = decode_record(r);
            bool hits = j.mapset ? j.gmi == gmi_of
                                 : j.type == kRecTrim && (gmi_of >> 6) == j.segment && (gmi_of & 63) >= j.first &&
                                       (gmi_of & 63) <= j.last;
            if (hits)
              g_check.note(strf("  unit %u record %zu: %016llx", kv.first, i, (unsigned long long)r));
          }
        g_check.note(strf("%s: flushed data of ns %u lba 0x%x is %s, %s; prefix ends before unit %u of %zu",
                          where.c_str(), ns, lba, where_data.c_str(), named.c_str(), expect_seq, units.size()));
      }
      complain(strf("ns %u lba 0x%x: journal gives %s, flushed version is %s", ns, lba,
                    t ? strf("token %016llx", (unsigned long long)t).c_str() : "UNMAPPED",
                    want ? strf("token %016llx", (unsigned long long)want).c_str() : "ZERO"));
    }
  });

  bool ok = g_check.count() == before;
  g_check.note(strf("%s: %u journal units, %llu records, %zu mapped LBAs, %s", where.c_str(), expect_seq,
                    (unsigned long long)records, durable.size(), ok ? "flushed state holds" : "FAILED"));
  return ok;
}

}  // namespace bft
