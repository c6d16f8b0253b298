// Shared types of the Bressay-FTL testbench models
#pragma once

#include <array>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

namespace bft {

// Field positions of the interface specification
constexpr unsigned kOpcRead = 1;
constexpr unsigned kOpcWrite = 2;
constexpr unsigned kOpcTrim = 3;
constexpr unsigned kOpcFlush = 4;

constexpr unsigned kCplDone = 1;
constexpr unsigned kCplUnit = 2;
constexpr unsigned kCplRelease = 3;

constexpr unsigned kStOk = 0;
constexpr unsigned kStBadOpcode = 1;
constexpr unsigned kStNsInactive = 2;
constexpr unsigned kStLbaRange = 3;
constexpr unsigned kStBadCount = 4;
constexpr unsigned kStDupTag = 5;
constexpr unsigned kStFatal = 7;

constexpr unsigned kRuNand = 0;
constexpr unsigned kRuHit = 1;
constexpr unsigned kRuZero = 2;
constexpr unsigned kRuMedia = 3;

constexpr unsigned kNkRead = 1;
constexpr unsigned kNkProgram = 2;
constexpr unsigned kNkErase = 3;
constexpr unsigned kNkSuspend = 4;
constexpr unsigned kNkResume = 5;
constexpr unsigned kNkData = 8;

constexpr unsigned kNsOk = 0;
constexpr unsigned kNsProgramFail = 1;
constexpr unsigned kNsEraseFail = 2;
constexpr unsigned kNsUncorrectable = 3;
constexpr unsigned kNsErased = 4;

constexpr unsigned kCfgNsCreate = 1;
constexpr unsigned kCfgNsResize = 2;
constexpr unsigned kCfgNsDelete = 3;
constexpr unsigned kCfgGcTune = 4;
constexpr unsigned kCfgDieRetire = 5;
constexpr unsigned kCfgStreamMap = 6;
constexpr unsigned kCfgCheckpoint = 7;
constexpr unsigned kCfgReplay = 8;

constexpr unsigned kCfgsOk = 0;
constexpr unsigned kCfgsBadOp = 1;
constexpr unsigned kCfgsBadArg = 2;
constexpr unsigned kCfgsNoCapacity = 3;
constexpr unsigned kCfgsUnsupported = 4;
constexpr unsigned kCfgsBadState = 5;
constexpr unsigned kCfgsFatal = 6;
constexpr unsigned kCfgsBusy = 7;

constexpr uint32_t kMapUnmapped = 0xFFFFFFFFu;
constexpr uint32_t kMapLost = 0xFFFFFFFEu;
constexpr unsigned kUnitBytes = 4096;
constexpr unsigned kExtentShift = 20;

inline bool map_is_special(uint32_t v) { return ((v >> 2) & 0xFFF) == 0xFFF; }
inline bool map_is_bufres(uint32_t v) { return map_is_special(v) && (v >> 24) == 0; }

struct Pua {
  unsigned die = 0, plane = 0, block = 0, page = 0, unit = 0;
  static Pua decode(uint32_t v) {
    Pua p;
    p.die = (v >> 26) & 0x3F;
    p.plane = (v >> 24) & 0x3;
    p.block = (v >> 14) & 0x3FF;
    p.page = (v >> 2) & 0xFFF;
    p.unit = v & 0x3;
    return p;
  }
  uint32_t encode() const {
    return (uint32_t(die) << 26) | (uint32_t(plane) << 24) | (uint32_t(block) << 14) |
           (uint32_t(page) << 2) | uint32_t(unit);
  }
  std::string str() const;
};

struct Geometry {
  unsigned dies = 8, planes = 4, blocks = 128, pages = 16;
  uint64_t units_per_sb() const { return uint64_t(dies) * planes * pages * 4; }
  uint64_t raw_units() const { return units_per_sb() * blocks; }
  unsigned channel_of(unsigned die) const { return die % 8; }
};

// Deterministic generator, independent of the C++ library so runs repeat everywhere
class Rng {
 public:
  explicit Rng(uint64_t seed = 1) { reseed(seed); }
  void reseed(uint64_t seed) {
    state_ = seed * 0x9E3779B97F4A7C15ull + 0x632BE59BD9B4E019ull;
    for (int i = 0; i < 4; i++) next();
  }
  uint64_t next() {
    uint64_t z = (state_ += 0x9E3779B97F4A7C15ull);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
  }
  uint64_t below(uint64_t n) { return n ? next() % n : 0; }
  bool percent(unsigned p) { return below(100) < p; }
  bool chance(double p) { return (next() >> 11) * (1.0 / 9007199254740992.0) < p; }

 private:
  uint64_t state_;
};

inline uint64_t mix64(uint64_t z) {
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

using Blob = std::array<uint8_t, kUnitBytes>;
using BlobPtr = std::shared_ptr<const Blob>;

// Content of a NAND unit or a buffer: a host token or a 4 KiB image
struct Data {
  enum Kind : uint8_t { kNone, kErased, kToken, kBlob, kCorrupt, kMedia };
  Kind kind = kNone;
  uint32_t life = 0;  // power cycle in which a NAND unit was programmed
  uint64_t token = 0;
  BlobPtr blob;
  static Data none() { return Data(); }
  static Data erased() {
    Data d;
    d.kind = kErased;
    return d;
  }
  static Data of_token(uint64_t t) {
    Data d;
    d.kind = kToken;
    d.token = t;
    return d;
  }
  static Data of_blob(BlobPtr b) {
    Data d;
    d.kind = kBlob;
    d.blob = std::move(b);
    return d;
  }
  static Data corrupt() {
    Data d;
    d.kind = kCorrupt;
    return d;
  }
  static Data media() {
    Data d;
    d.kind = kMedia;
    return d;
  }
  // A token moved to DDR is stored as its 8 bytes followed by zeros
  BlobPtr as_blob() const;
  bool same(const Data& o) const;
  std::string str() const;
};

// Failures seen by any model; a test passes only when this stays empty
class Checker {
 public:
  void fail(const std::string& where, const std::string& what);
  void note(const std::string& what);
  bool failed() const { return count_ > 0; }
  uint64_t count() const { return count_; }
  const std::string& first() const { return first_; }
  void set_cycle(const uint64_t* cycle) { cycle_ = cycle; }
  void set_quiet(bool q) { quiet_ = q; }
  void reset() {
    count_ = 0;
    first_.clear();
  }
  uint64_t now() const { return cycle_ ? *cycle_ : 0; }

 private:
  uint64_t count_ = 0;
  std::string first_;
  const uint64_t* cycle_ = nullptr;
  bool quiet_ = false;
};

extern Checker g_check;

std::string strf(const char* fmt, ...) __attribute__((format(printf, 1, 2)));

}  // namespace bft
