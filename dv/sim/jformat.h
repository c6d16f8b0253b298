// Journal unit and record layouts of the NAND-resident formats
#pragma once

#include <unordered_map>
#include <vector>

#include "common.h"

namespace bft {

constexpr uint32_t kJournalMagic = 0x4A524E4Cu;
constexpr unsigned kJournalMaxRecords = 510;

struct JournalUnit {
  uint32_t seq = 0;
  unsigned count = 0;
  unsigned flags = 0;
  uint32_t first = 0;
  std::vector<uint64_t> records;
};

struct JournalRecord {
  bool mapset = false;
  uint32_t gmi = 0;
  uint32_t value = 0;
  unsigned type = 0;
  uint32_t segment = 0;
  unsigned first = 0, last = 0;
  unsigned sb = 0;
};

enum : unsigned {
  kRecPad = 0,
  kRecTrim = 1,
  kRecSbOpen = 2,
  kRecSbClose = 3,
  kRecSbErase = 4,
  kRecBadBlock = 5,
  kRecConfig = 6,
  kRecNextMapSb = 7,
  kRecCkptStart = 8
};

bool is_journal_unit(const Blob& b);
// False when the header is malformed; why says what is wrong
bool parse_journal_unit(const Blob& b, JournalUnit& u, std::string* why = nullptr);
JournalRecord decode_record(uint64_t r);
// Applies one unit's records to a GMI -> value map; UNMAPPED entries are removed
void apply_journal_unit(const JournalUnit& u, std::unordered_map<uint32_t, uint32_t>& map);

}  // namespace bft

namespace bft {

constexpr uint32_t kRootMagic = 0x52544642u;

// CRC-32 of IEEE 802.3, reflected, initial and final value 0xFFFFFFFF
uint32_t crc32_ieee(const uint8_t* p, size_t n);
// Checks a 16 KiB root page made of four units; returns an empty string when it is good
std::string check_root_page(const std::vector<BlobPtr>& units, uint32_t* sequence);

}  // namespace bft
