// Journal unit and record layouts of the NAND-resident formats
#pragma once

#include <functional>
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
  uint32_t round = 0;     // CKPT_START
  uint32_t pua = 0;       // SB_CLOSE and SUMMARY_SET: PUA of summary unit 0
  bool names_sb = false;  // CKPT_START carries the latest NEXT_MAP_SB superblock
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
  kRecCkptStart = 8,
  kRecSummarySet = 9
};

bool is_journal_unit(const Blob& b);
// False when the header is malformed; why says what is wrong
bool parse_journal_unit(const Blob& b, JournalUnit& u, std::string* why = nullptr);
JournalRecord decode_record(uint64_t r);
// Applies records from..count-1 of a unit to a GMI -> value map; UNMAPPED entries are removed
void apply_journal_unit(const JournalUnit& u, std::unordered_map<uint32_t, uint32_t>& map, unsigned from = 0);
BlobPtr make_journal_unit(uint32_t seq, uint32_t first, const std::vector<uint64_t>& records, unsigned flags = 0);

}  // namespace bft

namespace bft {

constexpr uint32_t kRootMagic = 0x52544642u;
constexpr uint32_t kRootVersion = 3;
// a version 2 root names no bad-map units and is still taken by REPLAY
constexpr uint32_t kRootVersionOld = 2;
// bytes of a root unit that the root defines, its CRC included
constexpr unsigned kRootBytes = 100;
constexpr unsigned kRootBytesOld = 68;

// CRC-32 of IEEE 802.3, reflected, initial and final value 0xFFFFFFFF
uint32_t crc32_ieee(const uint8_t* p, size_t n);
// Checks a 16 KiB root page made of four units; returns an empty string when it is good
std::string check_root_page(const std::vector<BlobPtr>& units, uint32_t* sequence);

struct Root {
  uint32_t sequence = 0;
  uint32_t start_pua = 0;  // journal unit that holds CKPT_START
  uint32_t start_seq = 0;
  uint32_t start_record = 0;
  uint32_t round = 0;
  uint32_t extents = 0;
  uint32_t index[2] = {0, 0};
  uint32_t sbt[3] = {0, 0, 0};  // unit 2 holds the summary addresses
  uint32_t config[2] = {0, 0};
  uint32_t flags = 0;
  uint32_t bad[8] = {~0u, ~0u, ~0u, ~0u, ~0u, ~0u, ~0u, ~0u};  // bad-map units, UNMAPPED in a version 2 root
};

Root parse_root(const Blob& b);
// Root unit with its CRC; bytes 68 on are zero
BlobPtr make_root_unit(const Root& r);

// NAND content as REPLAY reads it, whatever power cycle programmed it
using UnitReader = std::function<Data(const Pua&)>;
bool unit_erased(const Data& d);
// What the channel controller reports as ERASED: never programmed since the block's erase
bool unit_never_programmed(const Data& d);
bool unit_unreadable(const Data& d);

struct RootFound {
  bool valid = false;
  Root root;
  Pua at;  // plane 0, unit 0 of the root page
  uint32_t life = 0;
  BlobPtr blob;
  unsigned blocks_with_root = 0;
};

// Newest valid root over the candidates (block 0, plane 0 of dies 0 to 3)
RootFound newest_root(const Geometry& g, const UnitReader& read);

struct CheckpointImage {
  std::unordered_map<uint32_t, uint32_t> map;  // entries other than UNMAPPED
  unsigned directories = 0, pages = 0;
  std::vector<std::pair<uint32_t, BlobPtr>> named;  // every unit read, to tell when the image is stale
  std::vector<std::string> problems;
};

// Index units, directory units and map pages that a root names
void load_checkpoint(const Root& r, const UnitReader& read, CheckpointImage& out);

struct JournalWalk {
  std::vector<std::pair<JournalUnit, Pua>> units;  // accepted, in walk order
  uint32_t next_seq = 0;
  uint64_t records = 0;  // applied
  unsigned superblocks = 0;
  unsigned skipped = 0;  // readable positions that were not the next journal unit
  std::string end;
  std::vector<std::string> problems;
};

// Journal walk of the formats, from the root's CKPT_START unit, applied over map
void walk_journal(const Geometry& g, const Root& r, const UnitReader& read, std::unordered_map<uint32_t, uint32_t>& map,
                  JournalWalk& w);

}  // namespace bft
