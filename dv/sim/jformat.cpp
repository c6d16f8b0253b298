// Journal unit and record decoding
#include "jformat.h"

#include <cstring>

namespace bft {

namespace {
template <typename T>
T le(const Blob& b, unsigned off) {
  T v;
  memcpy(&v, b.data() + off, sizeof v);
  return v;
}
}  // namespace

bool is_journal_unit(const Blob& b) { return le<uint32_t>(b, 0) == kJournalMagic; }

bool parse_journal_unit(const Blob& b, JournalUnit& u, std::string* why) {
  if (!is_journal_unit(b)) {
    if (why) *why = "no magic";
    return false;
  }
  u.seq = le<uint32_t>(b, 4);
  u.count = le<uint16_t>(b, 8);
  u.flags = le<uint16_t>(b, 10);
  u.first = le<uint32_t>(b, 12);
  if (u.count < 1 || u.count > kJournalMaxRecords) {
    if (why) *why = strf("record count %u", u.count);
    return false;
  }
  if (u.flags & ~1u) {
    if (why) *why = strf("flags 0x%x", u.flags);
    return false;
  }
  u.records.resize(u.count);
  for (unsigned i = 0; i < u.count; i++) u.records[i] = le<uint64_t>(b, 16 + 8 * i);
  return true;
}

JournalRecord decode_record(uint64_t r) {
  JournalRecord j;
  j.mapset = (r >> 63) & 1;
  if (j.mapset) {
    j.gmi = uint32_t(r >> 32) & 0x7FFFFFFF;
    j.value = uint32_t(r);
    return j;
  }
  j.type = unsigned(r >> 58) & 0x1F;
  j.segment = uint32_t(r >> 33) & 0x1FFFFFF;
  j.first = unsigned(r >> 6) & 0x3F;
  j.last = unsigned(r) & 0x3F;
  j.sb = unsigned(r) & 0x3FF;
  j.round = uint32_t(r >> 10);
  j.pua = uint32_t(r >> 10);
  j.names_sb = (r >> 42) & 1;
  return j;
}

void apply_journal_unit(const JournalUnit& u, std::unordered_map<uint32_t, uint32_t>& map, unsigned from) {
  for (size_t i = from; i < u.records.size(); i++) {
    JournalRecord j = decode_record(u.records[i]);
    if (j.mapset) {
      if (j.value == kMapUnmapped)
        map.erase(j.gmi);
      else
        map[j.gmi] = j.value;
    } else if (j.type == kRecTrim) {
      for (unsigned e = j.first; e <= j.last; e++) map.erase((j.segment << 6) | e);
    }
  }
}

BlobPtr make_journal_unit(uint32_t seq, uint32_t first, const std::vector<uint64_t>& records, unsigned flags) {
  auto b = std::make_shared<Blob>();
  b->fill(0);
  uint32_t magic = kJournalMagic;
  uint16_t count = uint16_t(records.size()), fl = uint16_t(flags);
  memcpy(b->data(), &magic, 4);
  memcpy(b->data() + 4, &seq, 4);
  memcpy(b->data() + 8, &count, 2);
  memcpy(b->data() + 10, &fl, 2);
  memcpy(b->data() + 12, &first, 4);
  for (size_t i = 0; i < records.size() && i < kJournalMaxRecords; i++) memcpy(b->data() + 16 + 8 * i, &records[i], 8);
  return b;
}

}  // namespace bft

namespace bft {

uint32_t crc32_ieee(const uint8_t* p, size_t n) {
  uint32_t c = 0xFFFFFFFFu;
  for (size_t i = 0; i < n; i++) {
    c ^= p[i];
    for (int k = 0; k < 8; k++) c = (c >> 1) ^ (0xEDB88320u & (0u - (c & 1)));
  }
  return c ^ 0xFFFFFFFFu;
}

std::string check_root_page(const std::vector<BlobPtr>& units, uint32_t* sequence) {
  if (units.size() != 4) return "a root page needs four units";
  const uint8_t* r = units[0]->data();
  uint32_t magic, version, seq, crc;
  memcpy(&magic, r, 4);
  memcpy(&version, r + 4, 4);
  memcpy(&seq, r + 8, 4);
  if (magic != kRootMagic) return strf("magic 0x%08x", magic);
  if (version != kRootVersion && version != kRootVersionOld) return strf("version %u", version);
  unsigned bytes = version == kRootVersion ? kRootBytes : kRootBytesOld;
  for (unsigned i = 1; i < 4; i++)
    if (memcmp(units[i]->data(), r, bytes)) return strf("unit %u differs from unit 0 in bytes 0 to %u", i, bytes - 1);
  memcpy(&crc, r + bytes - 4, 4);
  uint32_t want = crc32_ieee(r, bytes - 4);
  if (want != crc) return strf("CRC 0x%08x, computed 0x%08x", crc, want);
  if (sequence) *sequence = seq;
  return "";
}

}  // namespace bft

namespace bft {

namespace {

uint32_t word(const Blob& b, unsigned i) {
  uint32_t v;
  memcpy(&v, b.data() + 4 * i, 4);
  return v;
}

constexpr size_t kMaxProblems = 20;

void problem(std::vector<std::string>& list, const std::string& m) {
  if (list.size() < kMaxProblems) list.push_back(m);
}

}  // namespace

Root parse_root(const Blob& b) {
  Root r;
  r.sequence = word(b, 2);
  r.start_pua = word(b, 3);
  r.start_seq = word(b, 4);
  r.start_record = word(b, 5);
  r.round = word(b, 6);
  r.extents = word(b, 7);
  for (unsigned i = 0; i < 2; i++) {
    r.index[i] = word(b, 8 + i);
    r.sbt[i] = word(b, 10 + i);
    r.config[i] = word(b, 12 + i);
  }
  r.flags = word(b, 14);
  r.sbt[2] = word(b, 15);
  if (word(b, 1) == kRootVersion)
    for (unsigned i = 0; i < 8; i++) r.bad[i] = word(b, 16 + i);
  return r;
}

BlobPtr make_root_unit(const Root& r) {
  auto b = std::make_shared<Blob>();
  b->fill(0);
  uint32_t w[25] = {kRootMagic,  kRootVersion, r.sequence, r.start_pua, r.start_seq, r.start_record,
                    r.round,     r.extents,    r.index[0], r.index[1],  r.sbt[0],    r.sbt[1],
                    r.config[0], r.config[1],  r.flags,    r.sbt[2]};
  for (unsigned i = 0; i < 8; i++) w[16 + i] = r.bad[i];
  memcpy(b->data(), w, sizeof w);
  w[24] = crc32_ieee(b->data(), kRootBytes - 4);
  memcpy(b->data() + kRootBytes - 4, &w[24], 4);
  return b;
}

bool unit_erased(const Data& d) {
  if (d.kind == Data::kErased || d.kind == Data::kNone) return true;
  if (d.kind != Data::kBlob) return false;
  for (unsigned i = 0; i < 32; i++)
    if ((*d.blob)[i] != 0xFF) return false;
  return true;
}

bool unit_never_programmed(const Data& d) { return d.kind == Data::kErased; }

bool unit_unreadable(const Data& d) { return d.kind == Data::kCorrupt || d.kind == Data::kMedia; }

RootFound newest_root(const Geometry& g, const UnitReader& read) {
  RootFound best;
  for (unsigned die = 0; die < 4 && die < g.dies; die++) {
    Pua p;
    p.die = die;

    // First erased page, then down to the newest valid root below it
    unsigned top = g.pages;
    for (unsigned pg = 0; pg < g.pages; pg++) {
      p.page = pg;
      if (unit_erased(read(p))) {
        top = pg;
        break;
      }
    }
    for (unsigned pg = top; pg-- > 0;) {
      p.page = pg;
      std::vector<BlobPtr> units;
      uint32_t life = 0;
      for (unsigned u = 0; u < 4; u++) {
        Pua q = p;
        q.unit = u;
        Data d = read(q);
        if (d.kind != Data::kBlob) break;
        if (u == 0) life = d.life;
        units.push_back(d.blob);
      }
      uint32_t seq = 0;
      if (units.size() != 4 || !check_root_page(units, &seq).empty()) continue;
      best.blocks_with_root++;
      if (!best.valid || int32_t(seq - best.root.sequence) > 0) {
        best.valid = true;
        best.root = parse_root(*units[0]);
        best.at = p;
        best.life = life;
        best.blob = units[0];
      }
      break;
    }
  }
  return best;
}

void load_checkpoint(const Root& r, const UnitReader& read, CheckpointImage& out) {
  auto fetch = [&](uint32_t pua, const std::string& what) -> BlobPtr {
    Pua p = Pua::decode(pua);
    Data d = read(p);
    // Checked by kind: an index unit of UNMAPPED words reads as ones like an erased unit
    if (d.kind != Data::kBlob) {
      problem(out.problems, strf("%s at %s holds %s", what.c_str(), p.str().c_str(), d.str().c_str()));
      return nullptr;
    }
    out.named.push_back({pua, d.blob});
    return d.blob;
  };

  for (unsigned half = 0; half < 2; half++) {
    if (map_is_special(r.index[half])) {
      problem(out.problems, strf("root %u names no index unit %u (0x%08x)", r.sequence, half, r.index[half]));
      continue;
    }
    BlobPtr index = fetch(r.index[half], strf("index unit %u", half));
    if (!index) continue;
    for (unsigned i = 0; i < 1024; i++) {
      unsigned extent = 1024 * half + i;
      if (extent >= r.extents) break;
      uint32_t at = word(*index, i);
      if (at == kMapUnmapped) continue;
      if (map_is_special(at)) {
        problem(out.problems, strf("index unit %u word %u holds special value 0x%08x", half, i, at));
        continue;
      }
      BlobPtr dir = fetch(at, strf("directory unit %u", extent));
      if (!dir) continue;
      out.directories++;

      // Map pages of the extent
      for (unsigned j = 0; j < 1024; j++) {
        uint32_t page_at = word(*dir, j);
        if (page_at == kMapUnmapped) continue;
        if (map_is_special(page_at)) {
          problem(out.problems, strf("directory unit %u word %u holds special value 0x%08x", extent, j, page_at));
          continue;
        }
        uint32_t base = (extent << kExtentShift) | (j << 10);
        BlobPtr page = fetch(page_at, strf("map page of GMI 0x%x", base));
        if (!page) continue;
        out.pages++;
        for (unsigned e = 0; e < 1024; e++) {
          uint32_t v = word(*page, e);
          if (v == kMapUnmapped) continue;
          if (map_is_bufres(v))
            problem(out.problems, strf("map page at %s holds BUFRES 0x%08x for GMI 0x%x",
                                       Pua::decode(page_at).str().c_str(), v, base | e));
          out.map[base | e] = v;
        }
      }
    }
  }
}

void walk_journal(const Geometry& g, const Root& r, const UnitReader& read, std::unordered_map<uint32_t, uint32_t>& map,
                  JournalWalk& w) {
  Pua start = Pua::decode(r.start_pua);
  unsigned stripe = 4 * g.planes * g.dies;
  w.next_seq = r.start_seq;
  if (start.die >= g.dies || start.plane >= g.planes || start.block >= g.blocks || start.page >= g.pages) {
    problem(w.problems, strf("root %u names CKPT_START unit %s outside the geometry", r.sequence, start.str().c_str()));
    w.end = "no start";
    return;
  }

  // The unit that holds CKPT_START, and the record it starts from
  Data first = read(start);
  JournalUnit u;
  if (first.kind != Data::kBlob || !parse_journal_unit(*first.blob, u) || u.seq != r.start_seq) {
    problem(w.problems, strf("root %u names %s as journal unit %u with CKPT_START, which holds %s", r.sequence,
                             start.str().c_str(), r.start_seq,
                             first.kind == Data::kBlob && is_journal_unit(*first.blob)
                                 ? strf("journal unit %u", u.seq).c_str()
                                 : first.str().c_str()));
    w.end = "no start";
    return;
  }
  int next_sb = -1;
  unsigned from = r.start_record - u.first;
  if (from >= u.count) {
    problem(w.problems, strf("root %u names record %u, which is not in journal unit %u (records %u to %u)", r.sequence,
                             r.start_record, u.seq, u.first, u.first + u.count - 1));
    from = 0;
  } else {
    JournalRecord j = decode_record(u.records[from]);
    if (j.mapset || j.type != kRecCkptStart || j.round != r.round)
      problem(w.problems, strf("record %u of journal unit %u is %016llx, not the CKPT_START of round %u", r.start_record,
                               u.seq, (unsigned long long)u.records[from], r.round));
    else if (j.names_sb)
      next_sb = int(j.sb);
  }
  w.superblocks = 1;

  unsigned sb = start.block, page = start.page;
  unsigned pos = (start.die * g.planes + start.plane) * 4 + start.unit;
  unsigned erased_run = 0;
  uint32_t next_first = 0;
  Pua p = start;
  Data d = first;
  for (;;) {
    // Accept the unit in hand
    if (!w.units.empty() && u.first != next_first)
      problem(w.problems, strf("journal unit %u starts at record %u, expected %u", u.seq, u.first, next_first));
    next_first = u.first + u.count;
    for (unsigned i = from; i < u.count; i++) {
      JournalRecord j = decode_record(u.records[i]);
      if (!j.mapset && j.type == kRecNextMapSb) next_sb = int(j.sb);
    }
    apply_journal_unit(u, map, from);
    w.records += u.count - from;
    w.units.push_back({u, p});
    w.next_seq = u.seq + 1;
    from = 0;

    // Next position holding the next journal unit
    bool found = false;
    while (!found) {
      if (++pos == stripe) {
        pos = 0;
        page++;
      }
      if (page == g.pages) {
        if (next_sb < 0 || unsigned(next_sb) == sb) {
          w.end = strf("end of superblock %u with no successor", sb);
          return;
        }
        if (w.superblocks >= g.blocks) {
          problem(w.problems, strf("journal walk went through %u superblocks", w.superblocks));
          w.end = "loop";
          return;
        }
        sb = unsigned(next_sb);
        page = 0;
        w.superblocks++;
      }
      p.die = pos / (4 * g.planes);
      p.plane = (pos / 4) % g.planes;
      p.unit = pos % 4;
      p.block = sb;
      p.page = page;
      d = read(p);
      if (unit_never_programmed(d)) {
        if (++erased_run >= stripe) {
          w.end = strf("a stripe of erased units ending at %s", p.str().c_str());
          return;
        }
        continue;
      }
      erased_run = 0;
      if (d.kind == Data::kBlob && parse_journal_unit(*d.blob, u) && u.seq == w.next_seq)
        found = true;
      else
        w.skipped++;
    }
  }
}

}  // namespace bft
