// Reference model of the host front end, written from the specification
#pragma once
#include <cstdint>
#include <map>
#include <vector>

namespace ref {

// codes from the shared definitions
enum { OPC_READ = 1, OPC_WRITE = 2, OPC_TRIM = 3, OPC_FLUSH = 4 };
enum { ST_OK = 0, ST_BAD_OPCODE = 1, ST_NS_INACTIVE = 2, ST_LBA_RANGE = 3, ST_BAD_COUNT = 4,
       ST_DUP_TAG = 5, ST_WRITE_PROTECT = 6, ST_FATAL = 7 };
enum { RU_NAND = 0, RU_HIT = 1, RU_ZERO = 2, RU_MEDIA = 3 };
enum { CPLT_DONE = 1, CPLT_UNIT = 2, CPLT_RELEASE = 3 };
constexpr uint32_t EXTENT_SHIFT = 20;
constexpr uint32_t MAX_XFER = 256;

// namespace table of one bank: size in units and its extents
struct Namespace {
  bool active = false;
  uint64_t size = 0;
  std::vector<uint32_t> extents;
};

struct NsTable {
  Namespace ns[32];
  uint32_t gmi(int n, uint32_t lba) const {
    return (ns[n].extents[lba >> EXTENT_SHIFT] << EXTENT_SHIFT) | (lba & ((1u << EXTENT_SHIFT) - 1));
  }
};

// value a host read must observe for one unit
enum ValKind { V_UNMAPPED, V_LOST, V_WRITTEN, V_NAND };
struct Val {
  ValKind kind = V_UNMAPPED;
  uint32_t token = 0;
};

// Host-visible map state, updated in acceptance order
class HostMap {
 public:
  std::map<uint32_t, Val> map;

  Val get(uint32_t g) const {
    auto it = map.find(g);
    return it == map.end() ? Val{} : it->second;
  }
  void write(uint32_t g, uint32_t token) { map[g] = Val{V_WRITTEN, token}; }
  void trim(uint32_t first, uint32_t count) {
    map.erase(map.lower_bound(first), map.lower_bound(first + count));
  }
};

// Status of a command at acceptance: tag, fatal, opcode, write-protect and count first, then
// the namespace and range of the epoch it was accepted in
inline int decode_status(int opc, uint32_t cnt_minus1, bool dup, bool fatal, bool protect = false) {
  if (dup) return ST_DUP_TAG;
  if (fatal) return ST_FATAL;
  if (opc < OPC_READ || opc > OPC_FLUSH) return ST_BAD_OPCODE;
  if (protect && (opc == OPC_WRITE || opc == OPC_TRIM)) return ST_WRITE_PROTECT;
  if ((opc == OPC_READ || opc == OPC_WRITE) && cnt_minus1 + 1 > MAX_XFER) return ST_BAD_COUNT;
  return ST_OK;
}

inline int range_status(const NsTable& t, int n, uint32_t lba, uint32_t cnt_minus1) {
  uint64_t last = uint64_t(lba) + cnt_minus1;
  if (last > 0xFFFFFFFFull) return ST_LBA_RANGE;
  if (!t.ns[n].active) return ST_NS_INACTIVE;
  if (last >= t.ns[n].size) return ST_LBA_RANGE;
  return ST_OK;
}

// GMI pieces of a range: one contiguous piece per extent touched
inline std::vector<std::pair<uint32_t, uint32_t>> pieces(const NsTable& t, int n, uint32_t lba,
                                                         uint32_t count) {
  std::vector<std::pair<uint32_t, uint32_t>> out;
  uint64_t l = lba, end = uint64_t(lba) + count;
  while (l < end) {
    uint64_t ext_end = ((l >> EXTENT_SHIFT) + 1) << EXTENT_SHIFT;
    uint64_t stop = ext_end < end ? ext_end : end;
    out.push_back({t.gmi(n, uint32_t(l)), uint32_t(stop - l)});
    l = stop;
  }
  return out;
}

}  // namespace ref
