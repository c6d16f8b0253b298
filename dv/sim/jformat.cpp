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
  return j;
}

void apply_journal_unit(const JournalUnit& u, std::unordered_map<uint32_t, uint32_t>& map) {
  for (uint64_t r : u.records) {
    JournalRecord j = decode_record(r);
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
  for (unsigned i = 1; i < 4; i++)
    if (memcmp(units[i]->data(), r, 64)) return strf("unit %u differs from unit 0 in bytes 0 to 63", i);
  uint32_t magic, version, seq, crc;
  memcpy(&magic, r, 4);
  memcpy(&version, r + 4, 4);
  memcpy(&seq, r + 8, 4);
  memcpy(&crc, r + 60, 4);
  if (magic != kRootMagic) return strf("magic 0x%08x", magic);
  if (version != 1) return strf("version %u", version);
  uint32_t want = crc32_ieee(r, 60);
  if (want != crc) return strf("CRC 0x%08x, computed 0x%08x", crc, want);
  if (sequence) *sequence = seq;
  return "";
}

}  // namespace bft
