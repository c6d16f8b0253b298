// Durability check: the map rebuilt from the newest root and the journal on NAND against the flushed state
#include <map>

#include "harness.h"
#include "jformat.h"

namespace bft {

namespace {

// Loading a checkpoint reads every map page it names, so the image of the last root is kept while
// every unit it was read from still holds the same content
struct CheckpointCache {
  BlobPtr root;
  CheckpointImage image;
};

CheckpointCache checkpoint_cache;

const CheckpointImage& checkpoint_of(const RootFound& root, const UnitReader& read) {
  CheckpointCache& c = checkpoint_cache;
  bool same = c.root == root.blob;
  for (size_t i = 0; same && i < c.image.named.size(); i++) {
    Data d = read(Pua::decode(c.image.named[i].first));
    same = d.kind == Data::kBlob && d.blob == c.image.named[i].second;
  }
  if (!same) {
    c.root = root.blob;
    c.image = CheckpointImage();
    load_checkpoint(root.root, read, c.image);
  }
  return c.image;
}

}  // namespace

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

  // Checkpoint named by the newest root, whatever power cycle wrote its pages
  UnitReader read = [this](const Pua& p) { return nand.unit(p); };
  RootFound root = newest_root(nand.geometry(), read);
  std::unordered_map<uint32_t, uint32_t> map;
  const CheckpointImage* image = nullptr;
  uint32_t expect_seq = 0;
  uint64_t records = 0;
  unsigned walked = 0;
  if (root.valid) {
    image = &checkpoint_of(root, read);
    for (auto& m : image->problems) complain("checkpoint of root " + std::to_string(root.root.sequence) + ": " + m);
    map = image->map;

    // Journal walk from the root's CKPT_START
    JournalWalk walk;
    walk_journal(nand.geometry(), root.root, read, map, walk);
    for (auto& m : walk.problems) complain(m);
    for (auto& u : walk.units)
      if (nand.unit(u.second).life != nand.life)
        g_check.note(strf("%s: the walk took journal unit %u at %s, written before the last power cut", where.c_str(),
                          u.first.seq, u.second.str().c_str()));
    expect_seq = walk.next_seq;
    records = walk.records;
    walked = unsigned(walk.units.size());
    size_t beyond = 0;
    for (auto& kv : units)
      if (int32_t(kv.first - expect_seq) >= 0) beyond++;
    if (beyond)
      g_check.note(strf("%s: %zu journal units beyond the durable prefix ending at unit %u", where.c_str(), beyond,
                        expect_seq));
    g_check.note(strf("%s: root %u at %s (life %u, roots on %u candidates), %u directory units and %u map pages, "
                      "journal from unit %u record %u at %s over %u superblocks, %u positions skipped, ends at %s",
                      where.c_str(), root.root.sequence, root.at.str().c_str(), root.life, root.blocks_with_root,
                      image->directories, image->pages, root.root.start_seq, root.root.start_record,
                      Pua::decode(root.root.start_pua).str().c_str(), walk.superblocks, walk.skipped,
                      walk.end.c_str()));
  } else {
    // No root yet: contiguous prefix from the first unit after the format
    g_check.note(strf("%s: no valid root, journal from unit 0", where.c_str()));
    uint32_t next_first = 0;
    for (auto it = units.find(0); it != units.end() && it->first == expect_seq; ++it, ++expect_seq) {
      const JournalUnit& u = it->second.first;
      if (expect_seq && u.first != next_first)
        complain(strf("journal unit %u starts at record %u, expected %u", u.seq, u.first, next_first));
      next_first = u.first + u.count;
      records += u.count;
      apply_journal_unit(u, map);
    }
    walked = expect_seq;
    if (units.size() > expect_seq)
      g_check.note(strf("%s: %zu journal units beyond the durable prefix of %u", where.c_str(),
                        units.size() - expect_seq, expect_seq));
  }

  // Map entries of the rebuilt map, by LBA
  std::map<std::pair<unsigned, uint32_t>, uint64_t> durable;
  for (auto& kv : map) {
    uint32_t gmi = kv.first, v = kv.second;
    const char* source = "journal";
    if (image) {
      auto c = image->map.find(gmi);
      if (c != image->map.end() && c->second == v) source = "checkpoint";
    }
    if (map_is_special(v)) {
      complain(strf("%s sets GMI 0x%x to special value 0x%08x", source, gmi, v));
      continue;
    }
    Pua p = Pua::decode(v);
    Data d = nand.unit(p);
    const TokenInfo* ti = d.kind == Data::kToken ? ref.token_info(d.token) : nullptr;
    if (!ti) {
      complain(strf("%s maps GMI 0x%x to %s, which holds %s", source, gmi, p.str().c_str(), d.str().c_str()));
      continue;
    }
    if ((ti->lba & 0xFFFFF) != (gmi & 0xFFFFF)) {
      complain(strf("%s maps GMI 0x%x to %s, which holds ns %u lba 0x%x", source, gmi, p.str().c_str(), ti->ns,
                    ti->lba));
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
        // Say where the flushed data sits and whether any journal unit or the checkpoint names it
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
        if (image) {
          auto c = image->map.find(gmi_of);
          g_check.note(strf("  checkpoint of root %u holds 0x%08x for GMI 0x%x", root.root.sequence,
                            c == image->map.end() ? kMapUnmapped : c->second, gmi_of));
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
  g_check.note(strf("%s: %u journal units, %llu records, %zu mapped LBAs, %s", where.c_str(), walked,
                    (unsigned long long)records, durable.size(), ok ? "flushed state holds" : "FAILED"));
  return ok;
}

}  // namespace bft
