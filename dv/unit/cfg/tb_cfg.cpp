// Unit testbench of bft_cfg against a transaction-level model of the config queue
#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vbft_cfg.h"
#include "Vbft_cfg___024root.h"
#include "verilated.h"

namespace {

// codes of the specification
enum Op : uint8_t {
  OP_NS_CREATE = 1,
  OP_NS_RESIZE = 2,
  OP_NS_DELETE = 3,
  OP_GC_TUNE = 4,
  OP_DIE_RETIRE = 5,
  OP_STREAM_MAP = 6,
  OP_CHECKPOINT = 7,
  OP_REPLAY = 8,
  OP_UNMAPPED = 9
};
enum CfgStatus : uint8_t {
  CS_OK = 0,
  CS_BAD_OP = 1,
  CS_BAD_ARG = 2,
  CS_NO_CAPACITY = 3,
  CS_UNSUPPORTED = 4,
  CS_BAD_STATE = 5,
  CS_FATAL = 6,
  CS_BUSY = 7
};
enum XlatStatus : uint8_t { XS_OK = 0, XS_NS_INACTIVE = 2, XS_LBA_RANGE = 3 };
constexpr int kExtents = 2048;
constexpr int kNamespaces = 32;
constexpr int kRecConfig = 6;
constexpr int kPagesPerExtent = 1024;
constexpr uint32_t kSnapUnmap = 2080;
constexpr uint32_t kSnapGc = 2112;
constexpr uint32_t kSnapRetired = 2113;
constexpr uint32_t kSnapSmap = 2114;
// stream s on host open superblock s mod 4
constexpr uint32_t kSmapReset = 0xE4E4E4E4u;

struct Namespace {
  bool active = false;
  uint32_t size = 0;
  uint32_t end = 0;  // unmapping range [size, end) when not zero
  int base = 0;      // first entry in the packed extent table
  std::vector<int> extents;  // live extents, then those of the unmapping range
};

struct Gc {
  uint8_t low = 8;
  uint8_t high = 12;
  uint8_t reserve = 3;
  uint8_t policy = 0;
};

struct Config {
  Namespace ns[kNamespaces];
  std::vector<int> table = std::vector<int>(kExtents, -1);  // packed extent table
  int used = 0;
  Gc gc;
};

uint32_t extents_of(uint32_t size) { return uint32_t((uint64_t(size) + 0xFFFFFu) >> 20); }

// map pages of the last extent that a namespace of size units needs
int last_pages(uint32_t size) {
  uint32_t rem = size & 0xFFFFFu;
  if (rem == 0) return kPagesPerExtent;
  return int((rem + 1023) >> 10);
}

// map pages of extent j (of n) that a namespace of size units needs
int pages_needed(uint32_t size, size_t j, size_t n) {
  if (j + 1 < n) return kPagesPerExtent;
  return last_pages(size);
}

struct Desc {
  uint8_t op;
  uint16_t seq;
  uint8_t ns;
  uint32_t arg0;
  uint32_t arg1;
  uint32_t arg2;
};

struct Completion {
  uint16_t seq;
  uint8_t op;
  uint8_t status;
  bool second;
  uint32_t info;
  bool check_info;
  bool needs_durable;  // target known only at the commit or checkpoint start
  bool deferred = false;  // a DIE_RETIRE, completed when durable and drained
  uint32_t target = 0;
  bool target_known = false;
};

struct Commit {
  uint64_t record;
  std::shared_ptr<Config> config;
  bool smap;
  uint8_t stream;
  uint8_t slot;
  uint16_t seq;
  std::vector<std::pair<int, int>> pages;  // extent, map pages its namespace needs
  bool retire = false;
  uint32_t die = 0;
};

struct XlatCheck {
  uint64_t due;
  uint8_t status;
  uint32_t gmi_first;
  uint32_t gmi_last;
};

// one piece of a namespace unmap: GMI and units
struct Piece {
  uint32_t gmi;
  uint32_t count;
};

// the pieces that unmap the range [size, end) of a namespace, one per extent
std::vector<Piece> unmap_pieces(const Namespace &n) {
  std::vector<Piece> out;
  uint64_t lba = n.size;
  while (lba < n.end) {
    uint64_t stop = std::min<uint64_t>(n.end, ((lba >> 20) + 1) << 20);
    out.push_back({(uint32_t(n.extents[lba >> 20]) << 20) | uint32_t(lba & 0xFFFFF),
                   uint32_t(stop - lba)});
    lba = stop;
  }
  return out;
}

// the release of a finished unmap: extents past the live ones go free
void release(Config &c, int ns, std::vector<bool> *free_ext, int *free_count) {
  Namespace &n = c.ns[ns];
  size_t live = n.active ? extents_of(n.size) : 0;
  int count = int(n.extents.size());
  for (size_t j = live; j < n.extents.size(); j++) {
    if (free_ext) (*free_ext)[n.extents[j]] = true;
    if (free_count) (*free_count)++;
  }
  if (n.base + count == c.used) c.used = n.base + int(live);
  n.extents.resize(live);
  n.end = 0;
  if (!n.active) {
    n.base = 0;
    n.size = 0;
  }
}

// packs every list but that of namespace skip from entry 0 in namespace order
void compact(Config &c, int skip) {
  std::vector<int> table(kExtents, -1);
  int out = 0;
  for (int n = 0; n < kNamespaces; n++) {
    Namespace &x = c.ns[n];
    if (n == skip || x.extents.empty()) continue;
    x.base = out;
    for (int e : x.extents) table[out++] = e;
  }
  c.table = table;
  c.used = out;
}

// reference model: processes operations in queue order
class Model {
 public:
  std::shared_ptr<Config> committed = std::make_shared<Config>();
  std::vector<bool> free_ext = std::vector<bool>(kExtents, true);
  int free_count = kExtents;
  uint64_t total = 0;
  bool io_enable = false;
  bool fatal = false;
  uint8_t epoch = 0;
  uint32_t capacity = 0x78000000u;
  uint64_t compactions = 0;

  // capacity rule inputs: geometry, MJ_RECLAIM, pool counts and the retired dies
  int geom_dies = 64, geom_planes = 4, geom_blocks = 1024, geom_pages = 2304;
  int mj_reclaim = 1;
  int64_t pool_bad = 0, pool_retired = 0;
  uint64_t rule_mask = 0;

  // while REPLAY runs the rule keeps the losses of its start: bad blocks, retired superblocks and
  // retired dies
  bool replaying = false;
  int64_t held_bad = 0, held_retired = 0;
  uint64_t held_mask = 0;
  void replay_begin() {
    replaying = true;
    held_bad = pool_bad;
    held_retired = pool_retired;
    held_mask = rule_mask;
  }
  int64_t bad_now() const { return replaying ? held_bad : pool_bad; }
  int64_t retired_now() const { return replaying ? held_retired : pool_retired; }
  uint64_t mask_now() const { return replaying ? held_mask : rule_mask; }

  // the capacity limit of the interface specification, for GC levels hi and rs and
  // the retired dies in mask
  int64_t rule(unsigned hi, unsigned rs, uint64_t mask) const {
    int retired = 0;
    for (int d = 0; d < geom_dies; d++) retired += (mask >> d) & 1;
    int64_t k = int64_t(geom_dies - retired) * geom_planes;
    int64_t n = k * geom_pages * 4, dunits = n - geom_pages, g = n / 16;
    int64_t pool = geom_blocks - 1 - retired_now();
    int64_t u = (pool * k - bad_now()) * geom_pages * 4 - pool * geom_pages;
    int64_t h = std::max<int64_t>(hi, std::max<int64_t>(int64_t(rs) + 3, 5));
    int64_t held = 10 + mj_reclaim + h, data = pool - held;
    int64_t lim = u - held * dunits - data * g;
    return (data <= 0 || lim < 0) ? 0 : lim;
  }
  int64_t rule_floor() const {
    const Gc &c = committed->gc;
    int retired = 0;
    for (int d = 0; d < geom_dies; d++) retired += (mask_now() >> d) & 1;
    int64_t k = int64_t(geom_dies - retired) * geom_planes;
    int64_t n = k * geom_pages * 4, dunits = n - geom_pages, g = n / 16;
    int64_t pool = geom_blocks - 1 - retired_now();
    int64_t u = (pool * k - bad_now()) * geom_pages * 4 - pool * geom_pages;
    int64_t h = std::max<int64_t>(c.high, std::max<int64_t>(int64_t(c.reserve) + 3, 5));
    int64_t held = 10 + mj_reclaim + h, data = pool - held;
    int64_t lim = u - held * dunits - data * (g / 4);
    return (data <= 0 || lim < 0) ? 0 : lim;
  }
  int64_t rule_now() const { return rule(committed->gc.high, committed->gc.reserve, mask_now()); }

  // USER_OVER is set only by the limit that follows a firmware change (a register of the rule, or
  // new levels from a GC_TUNE of the queue) and cleared by any later limit that covers
  // USER_CAPACITY. Pool counts, retired dies and whatever REPLAY restores only clear it. The model
  // decides in the cycle of the change; the tests leave the inputs still until the unit's next pass.
  bool user_over = false;
  bool over_pending = true;
  bool tune_written = false;
  std::array<int64_t, 6> over_settings{};

  void watch_settings() {
    std::array<int64_t, 6> now = {int64_t(capacity & 0x7FFFFFFFu), geom_dies, geom_planes,
                                  geom_blocks, geom_pages, mj_reclaim};
    if (now != over_settings || tune_written) {
      over_settings = now;
      over_pending = true;
      tune_written = false;
    }
    bool above = int64_t(capacity & 0x7FFFFFFFu) > rule_now();
    if (over_pending) user_over = above;
    else if (!above) user_over = false;
    over_pending = false;
  }
  bool over_now() const { return user_over; }

  // DIE_RETIRE: what the check in bft_wl answers, the drain and the completion slot
  int dies = 8;
  uint64_t ret_mask = 0;
  uint64_t nocap_mask = 0;
  bool drain_run = false;
  bool retire_wait = false;
  uint8_t chk_status = CS_OK;

  Model() { reset(); }

  void reset() {
    committed = std::make_shared<Config>();
    std::fill(free_ext.begin(), free_ext.end(), true);
    free_count = kExtents;
    total = 0;
    io_enable = false;
    fatal = false;
    epoch = 0;
    ret_mask = 0;
    drain_run = false;
    retire_wait = false;
    user_over = false;
    over_pending = true;
    tune_written = false;
    replaying = false;
  }

  int take_free() {
    for (int e = 0; e < kExtents; e++) {
      if (free_ext[e]) {
        free_ext[e] = false;
        free_count--;
        return e;
      }
    }
    return -1;
  }

  // the effect of a committing namespace or tuning operation; returns false
  // with the status when it is refused
  bool apply(const Desc &d, bool replay, uint8_t &status, Commit &m) {
    const Namespace &old = committed->ns[d.ns & 31];
    auto next = std::make_shared<Config>(*committed);
    Namespace &n = next->ns[d.ns & 31];
    status = CS_OK;
    bool io = io_enable || replay;
    uint32_t arg = 0;
    switch (d.op) {
      case OP_NS_CREATE: {
        uint32_t need = extents_of(d.arg0);
        if (!io) status = CS_BAD_STATE;
        else if (old.end != 0 && !old.active) status = CS_BUSY;
        else if (old.active || d.arg0 == 0) status = CS_BAD_ARG;
        else if (total + d.arg0 > capacity || need > uint32_t(free_count) ||
                 (!replay && int64_t(total + d.arg0) > rule_now()))
          status = CS_NO_CAPACITY;
        if (status != CS_OK) return false;
        if (next->used + int(need) > kExtents) {
          compact(*next, d.ns & 31);
          compactions++;
        }
        n = Namespace();
        n.active = true;
        n.size = d.arg0;
        n.base = next->used;
        for (uint32_t j = 0; j < need; j++) {
          int e = take_free();
          n.extents.push_back(e);
          next->table[next->used++] = e;
          m.pages.push_back({e, pages_needed(d.arg0, j, need)});
        }
        total += d.arg0;
        arg = d.arg0 & 0x7FFFFFFFu;
        break;
      }
      case OP_NS_RESIZE: {
        if (!io) status = CS_BAD_STATE;
        else if (old.end != 0) status = CS_BUSY;
        else if (!old.active || d.arg0 == 0) status = CS_BAD_ARG;
        if (status != CS_OK) return false;
        if (d.arg0 < old.size) {
          n.end = old.size;
          n.size = d.arg0;
          total -= old.size - d.arg0;
        } else {
          uint32_t want = extents_of(d.arg0);
          uint32_t count = uint32_t(old.extents.size());
          uint32_t add = want - count;
          bool relocate = add > 0 && old.base + int(count) != next->used;
          if (total - old.size + d.arg0 > capacity || add > uint32_t(free_count) ||
              (!replay && int64_t(total - old.size + d.arg0) > rule_now())) {
            status = CS_NO_CAPACITY;
            return false;
          }
          if (add > 0 && next->used + int(add) + (relocate ? int(count) : 0) > kExtents) {
            // the table is packed again with this namespace's list at its end
            compact(*next, d.ns & 31);
            compactions++;
            relocate = true;
          }
          m.pages.push_back({old.extents.back(), add > 0 ? kPagesPerExtent : last_pages(d.arg0)});
          if (relocate) {
            n.base = next->used;
            for (uint32_t j = 0; j < count; j++) next->table[next->used++] = old.extents[j];
          }
          for (uint32_t j = 0; j < add; j++) {
            int e = take_free();
            n.extents.push_back(e);
            next->table[n.base + int(count + j)] = e;
            m.pages.push_back({e, pages_needed(d.arg0, count + j, want)});
          }
          if (add > 0) next->used = n.base + int(want);
          n.size = d.arg0;
          total = total - old.size + d.arg0;
        }
        arg = d.arg0 & 0x7FFFFFFFu;
        break;
      }
      case OP_NS_DELETE: {
        if (!io) status = CS_BAD_STATE;
        else if (old.end != 0) status = CS_BUSY;
        else if (!old.active) status = CS_BAD_ARG;
        if (status != CS_OK) return false;
        n.end = old.size;
        n.size = 0;
        n.active = false;
        total -= old.size;
        break;
      }
      case OP_GC_TUNE: {
        uint8_t lo = uint8_t(d.arg0), hi = uint8_t(d.arg0 >> 8), rs = uint8_t(d.arg0 >> 16);
        if (!io) status = CS_BAD_STATE;
        else if (lo >= hi || rs >= lo || d.arg1 > 1) status = CS_BAD_ARG;
        else if (!replay && int64_t(capacity) > rule(hi, rs, rule_mask)) status = CS_NO_CAPACITY;
        if (status != CS_OK) return false;
        if (!replay && (hi != committed->gc.high || rs != committed->gc.reserve)) tune_written = true;
        next->gc = {lo, hi, rs, uint8_t(d.arg1)};
        arg = (d.arg0 & 0xFFFFFFu) | ((d.arg1 & 1u) << 24);
        break;
      }
      case OP_STREAM_MAP: {
        if (!io) status = CS_BAD_STATE;
        else if (d.arg0 >= 16 || d.arg1 >= 4) status = CS_BAD_ARG;
        if (status != CS_OK) return false;
        m.smap = true;
        m.stream = uint8_t(d.arg0);
        m.slot = uint8_t(d.arg1);
        arg = ((d.arg0 & 15u) << 2) | (d.arg1 & 3u);
        break;
      }
      case OP_DIE_RETIRE: {
        // checked by bft_wl before the commit, so only its effect is modelled here
        m.retire = true;
        m.die = d.arg0 & 63u;
        ret_mask |= 1ull << m.die;
        arg = d.arg0 & 63u;
        break;
      }
      default:
        status = CS_BAD_OP;
        return false;
    }
    epoch++;
    m.record = record(d, arg);
    m.config = next;
    m.seq = d.seq;
    committed = next;
    return true;
  }

  // returns the completion; pushes a commit when the operation commits
  Completion process(const Desc &d, std::deque<Commit> &commits, uint8_t replay_status) {
    Completion c{d.seq, d.op, CS_OK, false, 0, true, false};
    if (fatal) {
      c.status = CS_FATAL;
      c.check_info = false;
      return c;
    }
    switch (d.op) {
      case OP_NS_CREATE:
      case OP_NS_RESIZE:
      case OP_NS_DELETE:
      case OP_GC_TUNE:
      case OP_STREAM_MAP: {
        Commit m{0, nullptr, false, 0, 0, d.seq, {}};
        uint8_t st;
        if (apply(d, false, st, m)) {
          commits.push_back(m);
          c.info = epoch;
          c.needs_durable = true;
        }
        c.status = st;
        break;
      }
      case OP_CHECKPOINT:
        if (!io_enable) {
          c.status = CS_BAD_STATE;
        } else {
          c.check_info = false;
          c.needs_durable = true;
        }
        break;
      case OP_REPLAY:
        if (io_enable) {
          c.status = CS_BAD_STATE;
        } else {
          c.status = replay_status;
          if (replay_status == CS_OK) io_enable = true;
        }
        break;
      case OP_DIE_RETIRE: {
        if (!io_enable) {
          c.status = CS_BAD_STATE;
          break;
        }
        uint32_t die = d.arg0;
        if (die >= uint32_t(dies)) chk_status = CS_BAD_ARG;
        else if ((ret_mask >> die) & 1) chk_status = CS_BAD_STATE;
        else if ((nocap_mask >> die) & 1) chk_status = CS_NO_CAPACITY;
        else if (drain_run) chk_status = CS_BUSY;
        else chk_status = CS_OK;
        c.status = (chk_status == CS_OK && retire_wait) ? uint8_t(CS_BUSY) : chk_status;
        if (c.status == CS_OK &&
            int64_t(capacity) > rule(committed->gc.high, committed->gc.reserve,
                                     rule_mask | (1ull << (die & 63))))
          c.status = CS_NO_CAPACITY;
        if (c.status != CS_OK) break;
        Commit m{0, nullptr, false, 0, 0, d.seq, {}};
        uint8_t st;
        apply(d, true, st, m);
        commits.push_back(m);
        c.info = epoch;
        c.deferred = true;
        drain_run = true;
        retire_wait = true;
        break;
      }
      default:
        c.status = CS_BAD_OP;
        break;
    }
    return c;
  }

  uint64_t record(const Desc &d, uint32_t arg) const {
    return (uint64_t(kRecConfig) << 58) | (uint64_t(d.op & 15u) << 54) |
           (uint64_t(uint8_t(epoch)) << 46) | (uint64_t(d.ns & 31u) << 41) |
           (uint64_t(d.seq & 0x3FFu) << 31) | uint64_t(arg & 0x7FFFFFFFu);
  }
};

// expected translation of one request against a configuration
void translate(const Config &cfg, uint8_t ns, uint32_t first, uint32_t last, XlatCheck &x) {
  const Namespace &n = cfg.ns[ns];
  if (!n.active) {
    x.status = XS_NS_INACTIVE;
  } else if (last >= n.size || last < first) {
    x.status = XS_LBA_RANGE;
  } else {
    x.status = XS_OK;
    x.gmi_first = (uint32_t(n.extents[first >> 20]) << 20) | (first & 0xFFFFFu);
    x.gmi_last = (uint32_t(n.extents[last >> 20]) << 20) | (last & 0xFFFFFu);
  }
}

// a snapshot load or a replayed record for the replay engine port
struct Load {
  bool crep;
  uint32_t addr;
  uint64_t data;
  uint8_t epoch;
};

class Tb {
 public:
  explicit Tb(uint64_t seed) : rng(seed) {
    errors_before = Verilated::threadContextp()->errorCount();
    dut = std::make_unique<Vbft_cfg>();
    idle_inputs();
    set_capacity(0x78000000u);
  }

  // knobs
  double p_cfg_valid = 0.6;
  double p_rec_ready = 0.5;
  double p_cfgc_ready = 0.5;
  double p_xlat = 0.7;
  double p_old_bank = 0.7;
  double p_durable = 0.3;
  double p_append = 0.2;
  double p_start_same_cycle = 0.3;
  bool hold_durable = false;
  uint8_t replay_status = CS_OK;
  double p_fill_ready = 0.5;
  uint32_t fill_latency_max = 64;
  double p_fill_slow = 0.02;  // a fill that takes thousands of cycles
  double p_csnap = 0.3;
  double p_old_wait = 0.0;  // the front end holds an old-bank command after a flip
  double p_nsq_ready = 0.5;
  uint32_t nsdone_latency_max = 200;
  bool quiet_release = false;  // finish an unmap only while no operation is queued
  bool hold_unmaps = false;   // answer no unmap piece
  bool rpl_hold = false;      // the replay responder waits before its done

  std::string error;
  uint64_t cycle = 0;
  uint64_t completions = 0;
  uint64_t xlat_checked = 0;
  uint64_t commits_seen = 0;
  uint64_t old_bank_checked = 0;
  uint64_t fills = 0;
  uint64_t fill_pages = 0;
  uint64_t csnap_answers = 0;
  uint64_t csnap_max_wait = 0;
  uint64_t pieces = 0;
  uint64_t piece_units = 0;
  uint64_t releases = 0;
  uint64_t loads = 0;
  uint64_t commit_events = 0;
  std::vector<uint8_t> statuses_seen = std::vector<uint8_t>(16, 0);

  bool ok() {
    if (error.empty() && Verilated::threadContextp()->errorCount() != errors_before)
      fail("assertion failed");
    return error.empty();
  }

  void fail(const std::string &why) {
    if (error.empty()) error = "cycle " + std::to_string(cycle) + ": " + why;
  }

  void drive_geometry() {
    dut->reg_geom_dies = model.geom_dies;
    dut->reg_geom_planes = model.geom_planes;
    dut->reg_geom_blocks = model.geom_blocks;
    dut->reg_geom_pages = model.geom_pages;
    dut->reg_mj_reclaim = model.mj_reclaim;
    dut->pool_bad_blocks = uint32_t(model.pool_bad);
    dut->pool_retired = uint32_t(model.pool_retired);
  }

  void set_geometry(int dies, int planes, int blocks, int pages) {
    model.geom_dies = dies;
    model.geom_planes = planes;
    model.geom_blocks = blocks;
    model.geom_pages = pages;
    drive_geometry();
  }

  void set_capacity(uint32_t cap) {
    model.capacity = cap;
    dut->reg_user_capacity = cap & 0x7FFFFFFFu;
  }

  void set_counts(uint32_t base) {
    append = base;
    durable = base;
    durable_prev = base;
  }

  void send(const Desc &d) { to_send.push_back(d); }

  // queue a descriptor and its expected outcome
  void op(uint8_t op, uint8_t ns, uint32_t a0, uint32_t a1 = 0) {
    Desc d{op, next_seq++, ns, a0, a1, uint32_t(rng())};
    send(d);
  }

  void gc_tune(uint8_t lo, uint8_t hi, uint8_t rs, uint32_t policy) {
    op(OP_GC_TUNE, 0, uint32_t(lo) | (uint32_t(hi) << 8) | (uint32_t(rs) << 16), policy);
  }

  // an operation already committed and waiting for durability completes FATAL too
  void raise_fatal() {
    dut->mapc_fatal = 1;
    model.fatal = true;
    for (Completion &c : expected) {
      if (c.needs_durable && c.status == CS_OK) {
        c.status = CS_FATAL;
        c.check_info = false;
      }
    }
  }

  // reset with the DUT and the environment, checking the outputs held low
  void reset(int cycles) {
    dut->rst_n = 0;
    idle_inputs();
    for (int i = 0; i < cycles; i++) {
      tick_raw();
      if (dut->s_cfg_ready) fail("s_cfg_ready during reset");
      if (dut->cld_ready || dut->crep_ready) fail("replay ports ready during reset");
    }
    dut->rst_n = 1;
    model.reset();
    model.capacity = dut->reg_user_capacity;
    to_send.clear();
    accepted.clear();
    expected.clear();
    commits.clear();
    replay_flips.clear();
    xlat_pipe.clear();
    seconds.clear();
    loads_left.clear();
    cur = model.committed;
    prev = cur;
    snap_alt = nullptr;
    bank = false;
    epoch = 0;
    flip_cycle = 0;
    old_wait_until = 0;
    have_flip = false;
    sending = false;
    rpl_state = 0;
    ckpt_state = 0;
    durable_target_valid = false;
    smap_expect_cycle = 0;
    smap_expect = false;
    cfgc_holding = false;
    io_enable_model = false;
    io_enable_next = false;
    root_pending = false;
    fill_open = false;
    cs_valid = false;
    cs_gap = 0;
    un_ns = -1;
    un_dues.clear();
    rel_expect = -1;
    rel_wait = false;
    release_hold = false;
    load_valid = false;
    load_open = false;
    chk_pending = false;
    ret_due = ~0ull;
    ret_load_due = ~0ull;
    mask_now = 0;
    mask_before = 0;
    smap_now = kSmapReset;
    smap_before = kSmapReset;
    restore_on = false;
    drain_started = false;
    drained = false;
    retire_target_pending = false;
    retires.clear();
    clear_marks();
    set_counts(append);
  }

  bool idle() const {
    return to_send.empty() && !sending && accepted.empty() && expected.empty() && commits.empty() &&
           seconds.empty() && retires.empty() && !chk_pending && ckpt_state == 0 && !fill_open && loads_left.empty() && !load_valid &&
           !load_open && replay_flips.empty();
  }

  // idle and no namespace left unmapping
  bool settled() const {
    if (!idle() || un_ns >= 0 || rel_expect >= 0 || rel_wait) return false;
    for (int n = 0; n < kNamespaces; n++)
      if (cur->ns[n].end != 0) return false;
    return true;
  }

  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles && ok(); i++) step();
  }

  bool run_until_idle(uint64_t limit) {
    for (uint64_t i = 0; i < limit && ok(); i++) {
      if (idle()) return true;
      step();
    }
    if (!idle() && ok()) fail("did not finish: " + std::to_string(expected.size()) +
                              " completions outstanding");
    return idle();
  }

  bool loads_done() const {
    return loads_left.empty() && !load_valid && !load_open && replay_flips.empty() && !fill_open;
  }

  void run_until_loaded(uint64_t limit) {
    for (uint64_t i = 0; i < limit && ok() && !loads_done(); i++) step();
    if (!loads_done() && ok()) fail("replay port work did not finish");
  }

  bool run_until_settled(uint64_t limit) {
    for (uint64_t i = 0; i < limit && ok(); i++) {
      if (settled()) return true;
      step();
    }
    if (!settled() && ok()) fail("unmaps did not finish");
    return settled();
  }

  // replay engine port: snapshot loads and replayed records, in order
  void load(uint32_t addr, uint64_t data, uint8_t ep) { loads_left.push_back({false, addr, data, ep}); }
  void replay_record(uint64_t rec) { loads_left.push_back({true, 0, rec, 0}); }

  // the model side of a snapshot load of a whole configuration
  void expect_snapshot(const Config &c, uint8_t ep) {
    auto next = std::make_shared<Config>(c);
    model.committed = next;
    std::fill(model.free_ext.begin(), model.free_ext.end(), true);
    model.free_count = kExtents;
    model.total = 0;
    for (int n = 0; n < kNamespaces; n++) {
      for (int e : c.ns[n].extents) {
        model.free_ext[e] = false;
        model.free_count--;
      }
      if (c.ns[n].active) model.total += c.ns[n].size;
    }
    model.epoch = ep;
    cur = next;
    prev = next;
    epoch = ep;
  }

  // the model side of a replayed record; returns the record
  uint64_t expect_replay(const Desc &d, uint8_t ep) {
    Commit m{0, nullptr, false, 0, 0, d.seq, {}};
    uint8_t st;
    if (d.op == OP_UNMAPPED) {
      auto next = std::make_shared<Config>(*model.committed);
      uint32_t kept = next->ns[d.ns].active ? next->ns[d.ns].size : 0;
      release(*next, d.ns, &model.free_ext, &model.free_count);
      model.committed = next;
      pending_release_configs.push_back(next);
      return (uint64_t(kRecConfig) << 58) | (uint64_t(OP_UNMAPPED) << 54) |
             (uint64_t(model.epoch) << 46) | (uint64_t(d.ns & 31u) << 41) | kept;
    }
    if (!model.apply(d, true, st, m)) {
      fail("replayed record refused by the model");
      return 0;
    }
    model.epoch = ep;
    m.record = (m.record & ~(0xFFull << 46)) | (uint64_t(ep) << 46);
    replay_flips.push_back({m, ep});
    return m.record;
  }

  std::mt19937_64 rng;
  Model model;
  std::unique_ptr<Vbft_cfg> dut;
  std::shared_ptr<Config> cur;

 private:
  int errors_before = 0;
  std::deque<Desc> to_send;
  std::deque<Desc> accepted;  // in the queue, not yet taken by the unit
  std::deque<Completion> expected;
  std::deque<Commit> commits;
  std::deque<std::pair<Commit, uint8_t>> replay_flips;
  std::deque<std::shared_ptr<Config>> pending_release_configs;
  std::deque<XlatCheck> xlat_pipe;
  std::deque<std::pair<uint16_t, uint32_t>> seconds;  // seq, root info
  std::shared_ptr<Config> prev;
  std::shared_ptr<Config> snap_alt;  // the configuration before a release in progress
  bool bank = false;
  uint8_t epoch = 0;
  uint64_t flip_cycle = 0;
  uint64_t old_wait_until = 0;
  bool have_flip = false;
  bool sending = false;
  uint16_t next_seq = 1;
  uint32_t append = 0;
  uint32_t durable = 0;
  uint32_t durable_prev = 0;
  bool durable_target_valid = false;
  uint32_t durable_target = 0;
  bool target_pending = false;
  bool smap_expect = false;
  uint64_t smap_expect_cycle = 0;
  uint8_t smap_stream = 0;
  uint8_t smap_slot = 0;
  bool cfgc_holding = false;

  // replay and checkpoint responders
  int rpl_state = 0;
  uint64_t rpl_due = 0;
  int ckpt_state = 0;
  uint64_t ckpt_due = 0;
  uint32_t ckpt_count = 0;
  uint16_t ckpt_seq = 0;
  uint64_t root_due = 0;
  bool root_pending = false;
  uint16_t root_seq = 0;
  uint32_t root_after = 0;

  // journal fill responder and the clean marks it produces
  bool fill_open = false;
  uint64_t fill_due = 0;
  int fill_extent = 0;
  int fill_end = 0;
  std::vector<int> mark = std::vector<int>(kExtents, 0);
  std::vector<int> mark_before = std::vector<int>(kExtents, 0);
  std::vector<uint64_t> mark_at = std::vector<uint64_t>(kExtents, 0);

  // config snapshot requester
  bool cs_valid = false;
  uint32_t cs_addr = 0;
  int cs_gap = 0;
  uint64_t cs_since = 0;

  // trim engine model for namespace unmaps
  int un_ns = -1;
  std::vector<Piece> un_pieces;
  size_t un_index = 0;
  std::deque<uint64_t> un_dues;
  int rel_expect = -1;   // namespace whose release record is due
  bool rel_wait = false; // its record went in, the release event is due
  uint32_t rel_target = 0;
  bool release_hold = false;

  // DIE_RETIRE: check responder, commit pulses, drain and the deferred completion
  bool chk_pending = false;
  uint64_t chk_due = 0;
  uint64_t ret_due = ~0ull;
  bool ret_live = false;
  uint32_t ret_die = 0;
  uint64_t ret_load_due = ~0ull;
  uint64_t ret_load_mask = 0;
  uint64_t mask_now = 0;
  uint64_t mask_before = 0;
  uint64_t mask_at = 0;
  // committed stream map, and its restore as 16 writes after a snapshot load
  uint32_t smap_now = kSmapReset;
  uint32_t smap_before = kSmapReset;
  uint64_t smap_at = 0;
  bool restore_on = false;
  uint64_t restore_start = 0;
  unsigned restore_next = 0;
  uint64_t restore_writes = 0;
  bool drain_started = false;
  uint64_t drain_due = 0;
  bool drained = false;
  bool retire_target_pending = false;
  std::deque<Completion> retires;

 public:
  bool drain_allow = true;
  uint64_t retire_completions = 0;
  uint64_t ret_commits = 0;
  uint64_t ret_loads = 0;
  uint64_t mask() const { return mask_now; }
  uint32_t smap() const { return smap_now; }
  uint64_t restores() const { return restore_writes; }

 private:
  // replay engine port
  std::deque<Load> loads_left;
  bool load_valid = false;
  bool load_open = false;
  Load load_cur{};

  void clear_marks() {
    std::fill(mark.begin(), mark.end(), 0);
    std::fill(mark_before.begin(), mark_before.end(), 0);
  }

  bool coin(double p) { return std::uniform_real_distribution<double>(0, 1)(rng) < p; }
  uint32_t range(uint32_t lo, uint32_t hi) {
    return std::uniform_int_distribution<uint32_t>(lo, hi)(rng);
  }

  void idle_inputs() {
    dut->s_cfg_valid = 0;
    dut->xlat_valid = 0;
    dut->cfgrec_ready = 0;
    dut->cfgc_ready = 0;
    dut->rpl_req_ready = 0;
    dut->rpl_done_valid = 0;
    dut->ckpt_req_ready = 0;
    dut->ckpt_start_valid = 0;
    dut->ckpt_root_valid = 0;
    dut->mapc_fatal = 0;
    dut->xfill_ready = 0;
    dut->xfill_done = 0;
    dut->csnap_valid = 0;
    dut->csnap_addr = 0;
    dut->cld_valid = 0;
    dut->crep_valid = 0;
    dut->nsq_ready = 0;
    dut->nsdone_valid = 0;
    dut->xlat_old_wait = 0;
    dut->ret_chk_done = 0;
    dut->ret_chk_status = 0;
    dut->retired_mask = 0;
    dut->drain_done = 0;
    model.rule_mask = 0;
    drive_geometry();
  }


  void tick_raw() {
    dut->clk = 0;
    dut->eval();
    dut->clk = 1;
    dut->eval();
    cycle++;
  }

  void put_desc(const Desc &d) {
    dut->s_cfg_data[0] = uint32_t(d.op) | (uint32_t(d.seq) << 8) | (uint32_t(d.ns & 31u) << 24);
    dut->s_cfg_data[1] = d.arg0;
    dut->s_cfg_data[2] = d.arg1;
    dut->s_cfg_data[3] = d.arg2;
  }

  bool ops_quiet() const {
    return to_send.empty() && !sending && accepted.empty() && expected.empty() && commits.empty();
  }

  // one clock cycle: drive, sample, check, clock
  void step() {
    // config queue
    if (!sending && !to_send.empty() && !release_hold && coin(p_cfg_valid)) {
      sending = true;
      put_desc(to_send.front());
    }
    dut->s_cfg_valid = sending;

    // journal, completion FIFO and responders
    dut->cfgrec_ready = coin(p_rec_ready);
    dut->cfgc_ready = coin(p_cfgc_ready);
    dut->jrnl_append_count = append;
    dut->jrnl_durable_count = durable;
    dut->rpl_req_ready = coin(0.5);
    dut->rpl_done_valid = (rpl_state == 2 && cycle >= rpl_due && !rpl_hold && !load_valid &&
                           !load_open && loads_left.empty());
    dut->rpl_done_status = replay_status;
    dut->ckpt_req_ready = coin(0.5);
    bool start_now = (ckpt_state == 2 && cycle >= ckpt_due);
    bool root_now = root_pending && cycle >= root_due && int32_t(durable - root_after) >= 0;
    dut->ckpt_root_valid = root_now;
    dut->ckpt_root_info = 0xA5000000u | root_seq;

    // DIE_RETIRE check answer and the end of the drain
    bool chk_now = chk_pending && cycle >= chk_due;
    dut->ret_chk_done = chk_now;
    dut->ret_chk_status = chk_now ? model.chk_status : uint8_t(range(0, 15));
    bool drain_now = drain_started && drain_allow && cycle >= drain_due;
    dut->drain_done = drain_now;
    dut->retired_mask = mask_now;

    // fill responder: one fill at a time, done after a random latency
    bool fill_done_now = fill_open && cycle >= fill_due;
    dut->xfill_ready = !fill_open && coin(p_fill_ready);
    dut->xfill_done = fill_done_now;

    // trim model: pieces taken at random, done in order after a latency; the
    // last piece of a namespace is finished only while no operation is queued
    dut->nsq_ready = !hold_unmaps && coin(p_nsq_ready);
    bool nsdone_now = false;
    if (!un_dues.empty() && cycle >= un_dues.front()) {
      bool last = (un_dues.size() == 1) && un_ns >= 0 && un_index == un_pieces.size();
      nsdone_now = !last || !quiet_release || ops_quiet();
    }
    dut->nsdone_valid = nsdone_now;

    // replay engine port
    if (!load_valid && !load_open && !loads_left.empty()) {
      load_cur = loads_left.front();
      loads_left.pop_front();
      load_valid = true;
    }
    dut->cld_valid = load_valid && !load_cur.crep;
    dut->crep_valid = load_valid && load_cur.crep;
    dut->cld_addr = load_cur.addr;
    dut->cld_data = load_cur.data;
    dut->cld_epoch = load_cur.epoch;
    dut->crep_data = load_cur.data;

    // snapshot requester: valid held until done, low for 1 to 3 cycles after
    if (!cs_valid && cs_gap == 0 && coin(p_csnap)) {
      cs_valid = true;
      cs_since = cycle;
      uint32_t k = range(0, 25);
      if (k < 7) cs_addr = range(0, 31);
      else if (k < 19) cs_addr = 32 + range(0, kExtents - 1);
      else if (k < 21) cs_addr = kSnapUnmap + range(0, 31);
      else if (k < 22) cs_addr = kSnapGc;
      else if (k < 23) cs_addr = kSnapRetired;
      else if (k < 24) cs_addr = kSnapSmap;
      else cs_addr = range(32 + kExtents, 4095);
    }
    if (cs_gap > 0) cs_gap--;
    dut->csnap_valid = cs_valid;
    dut->csnap_addr = cs_valid ? cs_addr : range(0, 4095);

    // translation request
    bool xv = coin(p_xlat);
    // the old bank stays usable through F+2, or longer while the front end
    // reports an old-bank command not yet translated
    bool old_wait = have_flip && cycle > flip_cycle && cycle <= old_wait_until;
    dut->xlat_old_wait = old_wait;
    uint64_t window_end = std::max(flip_cycle + 2, old_wait_until + 1);
    bool in_window = have_flip && cycle > flip_cycle && cycle <= window_end;
    bool xb = bank;
    if (in_window && coin(p_old_bank)) xb = !bank;
    const Config &view = (xb == bank) ? *cur : *prev;
    uint8_t ns = uint8_t(range(0, 31));
    if (coin(0.8)) {
      for (int probe = 0; probe < 32 && !view.ns[ns].active; probe++) ns = uint8_t((ns + 1) & 31);
    }
    uint32_t first;
    uint32_t last;
    pick_range(view.ns[ns], first, last);
    dut->xlat_valid = xv;
    dut->xlat_bank = xb;
    dut->xlat_ns = ns;
    dut->xlat_lba_first = first;
    dut->xlat_lba_last = last;

    dut->clk = 0;
    dut->eval();

    // checkpoint start may arrive in the cycle of the request handshake
    bool ckpt_fire = dut->ckpt_req_valid && dut->ckpt_req_ready;
    if (ckpt_fire && ckpt_state == 0 && coin(p_start_same_cycle)) start_now = true;
    if (start_now) ckpt_count = append;
    dut->ckpt_start_valid = start_now;
    dut->ckpt_start_count = ckpt_count;
    dut->eval();

    sample(xv, xb, ns, first, last, start_now, root_now, ckpt_fire);
    sample_retire(chk_now, drain_now);
    sample_clean(fill_done_now);
    sample_unmap(nsdone_now);
    sample_loads();

    dut->clk = 1;
    dut->eval();
    cycle++;
    model.watch_settings();
  }

  void pick_range(const Namespace &n, uint32_t &first, uint32_t &last) {
    uint32_t kind = range(0, 9);
    uint32_t size = n.active ? n.size : 0x100000u;
    if (kind < 7 && size > 0) {
      first = uint32_t(std::uniform_int_distribution<uint64_t>(0, size - 1)(rng));
      uint32_t span = range(0, 255);
      if (kind == 6) span = range(0, 65535);
      uint64_t l = uint64_t(first) + span;
      last = (l >= size) ? size - 1 : uint32_t(l);
    } else if (kind == 7) {
      first = uint32_t(std::uniform_int_distribution<uint64_t>(0, size)(rng));
      last = size + range(0, 300);
    } else if (kind == 8) {
      last = uint32_t(std::uniform_int_distribution<uint64_t>(0, size - 1)(rng));
      first = last + range(1, 100);
    } else {
      first = uint32_t(rng());
      last = uint32_t(rng());
    }
  }

  // apply a release to every configuration the testbench holds
  void apply_release(int n) {
    auto rel = [&](std::shared_ptr<Config> &c) {
      if (!c) return;
      auto next = std::make_shared<Config>(*c);
      release(*next, n, nullptr, nullptr);
      c = next;
    };
    snap_alt = cur;
    rel(cur);
    rel(prev);
    for (Commit &m : commits) rel(m.config);
    auto next = std::make_shared<Config>(*model.committed);
    release(*next, n, &model.free_ext, &model.free_count);
    model.committed = next;
  }

  void sample(bool xv, bool xb, uint8_t ns, uint32_t first, uint32_t last, bool start_now,
              bool root_now, bool ckpt_fire) {
    // a flip by a replayed record shows only on the bank
    if (bool(dut->cfg_bank) != bank && !replay_flips.empty()) {
      auto &rf = replay_flips.front();
      if (fill_open) fail("replayed commit with a fill outstanding");
      for (const auto &pg : rf.first.pages) {
        if (mark[pg.first] < pg.second) fail("replayed commit with an extent not clean");
      }
      prev = cur;
      cur = rf.first.config;
      bank = !bank;
      epoch = rf.second;
      flip_cycle = cycle - 1;
      have_flip = true;
      if (rf.first.smap) {
        smap_expect = true;
        smap_expect_cycle = cycle;
        smap_stream = rf.first.stream;
        smap_slot = rf.first.slot;
      }
      if (rf.first.retire) {
        ret_due = cycle;
        ret_live = false;
        ret_die = rf.first.die;
      }
      replay_flips.pop_front();
      while (!pending_release_configs.empty()) pending_release_configs.pop_front();
    }

    // epoch and bank follow the model, except while snapshot loads run
    bool loading = load_open || (load_valid && !load_cur.crep) ||
                   (!loads_left.empty() && !loads_left.front().crep);
    if (!loading && dut->cfg_epoch != epoch) fail("cfg_epoch " + std::to_string(dut->cfg_epoch) +
                                      " expected " + std::to_string(epoch));
    if (bool(dut->cfg_bank) != bank) fail("cfg_bank differs from the model");
    if (bool(dut->cfg_io_enable) != io_enable_model) fail("cfg_io_enable differs");

    // committed GC tuning
    const Gc &g = cur->gc;
    if (!loading && (dut->gc_low != g.low || dut->gc_high != g.high ||
                     dut->gc_reserve != g.reserve || dut->gc_policy != g.policy))
      fail("GC tuning outputs differ from the committed values");

    // events
    if (dut->cfg_events & 1) commit_events++;

    // translations due this cycle
    bool due = !xlat_pipe.empty() && xlat_pipe.front().due == cycle;
    if (bool(dut->xlat_rsp_valid) != due) fail("xlat_rsp_valid timing");
    if (due) {
      XlatCheck &x = xlat_pipe.front();
      if (dut->xlat_rsp_valid) {
        if (dut->xlat_rsp_status != x.status) {
          fail("xlat status " + std::to_string(dut->xlat_rsp_status) + " expected " +
               std::to_string(x.status));
        } else if (x.status == XS_OK &&
                   (dut->xlat_rsp_gmi_first != x.gmi_first ||
                    dut->xlat_rsp_gmi_last != x.gmi_last)) {
          char buf[128];
          snprintf(buf, sizeof buf, "xlat gmi %08x/%08x expected %08x/%08x",
                   dut->xlat_rsp_gmi_first, dut->xlat_rsp_gmi_last, x.gmi_first, x.gmi_last);
          fail(buf);
        }
        xlat_checked++;
      }
      xlat_pipe.pop_front();
    }
    if (xv) {
      XlatCheck x{cycle + 2, 0, 0, 0};
      translate((xb == bank) ? *cur : *prev, ns, first, last, x);
      if (xb != bank) old_bank_checked++;
      xlat_pipe.push_back(x);
    }

    // descriptor handshake; the model takes an operation when the unit takes
    // it from its queue, after every release that went before
    if (sending && dut->s_cfg_ready) {
      accepted.push_back(to_send.front());
      to_send.pop_front();
      sending = false;
    }

    // stream map pulse, and the restore writes in the cycles that it leaves free
    bool smap_due = smap_expect && cycle == smap_expect_cycle;
    bool restore_due = !smap_due && restore_on && cycle >= restore_start;
    if (bool(dut->smap_wr_valid) != (smap_due || restore_due)) fail("smap_wr_valid timing");
    if (smap_due) {
      if (dut->smap_wr_stream != smap_stream || dut->smap_wr_slot != smap_slot)
        fail("smap_wr fields");
      smap_expect = false;
      set_smap((smap_now & ~(3u << (2 * smap_stream))) | (uint32_t(smap_slot) << (2 * smap_stream)));
    } else if (restore_due) {
      if (dut->smap_wr_stream != restore_next || dut->smap_wr_slot != ((smap_now >> (2 * restore_next)) & 3u))
        fail("smap_wr fields of the stream map restore");
      restore_writes++;
      if (++restore_next == 16) restore_on = false;
    }

    // journal model: durable trails append
    uint32_t append_next = append;
    if (target_pending) {
      durable_target = append;
      durable_target_valid = true;
      target_pending = false;
    }
    if (rel_target_pending) {
      rel_target = append;
      rel_target_pending = false;
    }
    if (retire_target_pending) {
      for (auto &r : retires) {
        if (!r.target_known) {
          r.target = append;
          r.target_known = true;
          break;
        }
      }
      retire_target_pending = false;
    }

    // config record: a release record of the finished unmap, or the next commit
    if (dut->cfgrec_valid) {
      uint64_t rec = dut->cfgrec_data;
      if (((rec >> 54) & 15) == OP_UNMAPPED) {
        check_release_record(rec);
        if (dut->cfgrec_ready && rel_expect >= 0) {
          rel_expect = -1;
          rel_wait = true;
          append_next += 1;
          rel_target_pending = true;
        }
      } else if (commits.empty()) {
        fail("unexpected config record");
      } else {
        const Commit &m = commits.front();
        if (rec != m.record) {
          char buf[96];
          snprintf(buf, sizeof buf, "record %016llx expected %016llx", (unsigned long long)rec,
                   (unsigned long long)m.record);
          fail(buf);
        }
        if (dut->cfgrec_ready) {
          for (const auto &pg : m.pages) {
            if (mark[pg.first] < pg.second)
              fail("commit with extent " + std::to_string(pg.first) + " clean to page " +
                   std::to_string(mark[pg.first]) + " of " + std::to_string(pg.second));
          }
          if (fill_open) fail("commit with a fill outstanding");
          prev = cur;
          cur = m.config;
          bank = !bank;
          epoch++;
          flip_cycle = cycle;
          have_flip = true;
          old_wait_until = coin(p_old_wait) ? cycle + range(1, 40) : 0;
          if (m.smap) {
            smap_expect = true;
            smap_expect_cycle = cycle + 1;
            smap_stream = m.stream;
            smap_slot = m.slot;
          }
          if (m.retire) {
            ret_due = cycle + 1;
            ret_live = true;
            ret_die = m.die;
            retire_target_pending = true;
          }
          commits.pop_front();
          commits_seen++;
          append_next += 1;
          target_pending = true;  // append count shows the record from the next cycle
        }
      }
    }

    // the release is done once its record is durable
    if (dut->cfg_events & 2) {
      if (!rel_wait) {
        fail("unmap done event without a release record");
      } else if (int32_t(durable_prev - rel_target) < 0) {
        fail("extents released before the release record was durable");
      } else {
        apply_release(rel_ns);
        rel_wait = false;
        release_hold = false;
        releases++;
      }
    } else if (snap_alt && !rel_wait) {
      snap_alt = nullptr;
    }

    // operations taken from the queue this cycle
    bool pop = dut->rootp->bft_cfg__DOT__queue_pop;
    if (pop) {
      if (accepted.empty()) {
        fail("queue pop with no descriptor");
      } else {
        Desc d = accepted.front();
        accepted.pop_front();
        Completion c = model.process(d, commits, replay_status);
        if (c.deferred) retires.push_back(c);
        else expected.push_back(c);
      }
    }

    if (coin(p_append)) append_next += 1;
    durable_prev = durable;
    uint32_t durable_next = durable;
    if (!hold_durable && durable != append && coin(p_durable)) {
      durable_next = durable + std::min<uint32_t>(append - durable, range(1, 3));
    }

    // replay responder
    if (dut->rpl_req_valid && dut->rpl_req_ready) {
      clear_marks();
      if (rpl_state != 0) fail("second replay request");
      rpl_state = 2;
      model.replay_begin();
      rpl_due = cycle + range(3, 40);
    }
    if (rpl_state == 2 && dut->rpl_done_valid) {
      rpl_state = 0;
      model.replaying = false;
      if (replay_status == CS_OK) io_enable_next = true;
    }

    // checkpoint responder
    if (ckpt_fire) {
      if (ckpt_state != 0 || root_pending) fail("checkpoint request while one is open");
      if (!start_now) {
        ckpt_state = 2;
        ckpt_due = cycle + range(1, 20);
      }
    }
    if (start_now) {
      root_after = ckpt_count;
      durable_target = ckpt_count;
      durable_target_valid = true;
      ckpt_state = 0;
      root_pending = true;
      root_due = cycle + range(50, 600);
      root_seq = expected_front_seq();
    }
    if (root_now) {
      root_pending = false;
      seconds.push_back({root_seq, 0xA5000000u | root_seq});
    }

    // completions
    if (dut->cfgc_valid && !cfgc_holding) check_completion(dut->cfgc_data);
    cfgc_holding = dut->cfgc_valid && !dut->cfgc_ready;

    append = append_next;
    durable = durable_next;
    io_enable_model = io_enable_next;
  }

  bool rel_target_pending = false;
  int rel_ns = -1;

  void set_smap(uint32_t m) {
    smap_before = smap_now;
    smap_now = m;
    smap_at = cycle;
  }

  void set_mask(uint64_t m) {
    mask_before = mask_now;
    mask_now = m;
    model.rule_mask = m;
    mask_at = cycle;
  }

  void sample_retire(bool chk_now, bool drain_now) {
    if (dut->ret_chk_valid) {
      if (chk_pending) fail("second DIE_RETIRE check while one is open");
      if (dut->ret_chk_die >= uint32_t(model.dies) && model.chk_status != CS_BAD_ARG)
        fail("DIE_RETIRE check of an unexpected die");
      chk_pending = true;
      chk_due = cycle + range(1, 30);
    }
    if (chk_now) chk_pending = false;

    bool due = cycle == ret_due;
    if (bool(dut->ret_commit) != due) fail("ret_commit timing");
    if (due) {
      if (dut->dret_die != ret_die) fail("dret_die differs from the committed die");
      if (bool(dut->dret_valid) != ret_live) fail("dret_valid on a replayed retire, or missing");
      set_mask(mask_now | (1ull << ret_die));
      ret_commits++;
      if (ret_live) {
        drain_started = true;
        drain_due = cycle + range(5, 3000);
      }
      ret_due = ~0ull;
    } else if (dut->dret_valid) {
      fail("dret_valid without a commit");
    }

    bool load_due = cycle == ret_load_due;
    if (bool(dut->ret_load_valid) != load_due) fail("ret_load_valid timing");
    if (load_due) {
      if (dut->ret_load_mask != ret_load_mask) fail("ret_load_mask differs from the snapshot");
      set_mask(ret_load_mask);
      ret_loads++;
      ret_load_due = ~0ull;
    }

    if (drain_now) {
      drain_started = false;
      drained = true;
      model.drain_run = false;
    }
  }

  void check_release_record(uint64_t rec) {
    if (rel_expect < 0) {
      if (!rel_wait) fail("release record with no unmap finished");
      return;
    }
    const Namespace &n = cur->ns[rel_expect];
    uint64_t want = (uint64_t(kRecConfig) << 58) | (uint64_t(OP_UNMAPPED) << 54) |
                    (uint64_t(epoch) << 46) | (uint64_t(rel_expect) << 41) |
                    (n.active ? (n.size & 0x7FFFFFFFu) : 0);
    if (rec != want) {
      char buf[96];
      snprintf(buf, sizeof buf, "release record %016llx expected %016llx",
               (unsigned long long)rec, (unsigned long long)want);
      fail(buf);
    }
    rel_ns = rel_expect;
  }

  // namespace unmap pieces against the removed ranges of the committed configuration
  void sample_unmap(bool nsdone_now) {
    if (nsdone_now) {
      un_dues.pop_front();
      if (un_dues.empty() && un_ns >= 0 && un_index == un_pieces.size()) {
        rel_expect = un_ns;
        release_hold = true;
        un_ns = -1;
      }
    }
    if (!(dut->nsq_valid && dut->nsq_ready)) return;
    Piece p{uint32_t(dut->nsq_gmi), uint32_t(dut->nsq_count)};
    bool fence = dut->nsq_fence;
    pieces++;
    piece_units += p.count;
    char buf[160];
    if (un_ns < 0) {
      if (!fence) fail("first piece of a namespace unmap without the fence");
      for (int n = 0; n < kNamespaces && un_ns < 0; n++) {
        if (cur->ns[n].end == 0) continue;
        std::vector<Piece> want = unmap_pieces(cur->ns[n]);
        if (!want.empty() && want[0].gmi == p.gmi && want[0].count == p.count) {
          un_ns = n;
          un_pieces = want;
          un_index = 0;
        }
      }
      if (un_ns < 0) {
        snprintf(buf, sizeof buf, "unmap piece gmi %08x count %u matches no removed range", p.gmi,
                 p.count);
        fail(buf);
        return;
      }
    } else {
      if (fence) fail("fence on a later piece of an unmap");
      if (un_index >= un_pieces.size() || un_pieces[un_index].gmi != p.gmi ||
          un_pieces[un_index].count != p.count) {
        snprintf(buf, sizeof buf, "unmap piece gmi %08x count %u out of order", p.gmi, p.count);
        fail(buf);
        return;
      }
    }
    un_index++;
    uint64_t due = cycle + 1 + range(0, nsdone_latency_max);
    if (!un_dues.empty()) due = std::max(due, un_dues.back() + 1);
    un_dues.push_back(due);
  }

  // snapshot loads and replayed records, one at a time
  void sample_loads() {
    if (load_valid) {
      bool fire = load_cur.crep ? dut->crep_ready : dut->cld_ready;
      if (fire) {
        load_valid = false;
        load_open = !load_cur.crep;
        loads++;
        if (!load_cur.crep && load_cur.addr == kSnapRetired) {
          ret_load_due = cycle + 1;
          ret_load_mask = load_cur.data;
        }
        if (!load_cur.crep && load_cur.addr == kSnapSmap) {
          set_smap(uint32_t(load_cur.data));
          restore_on = true;
          restore_start = cycle + 2;
          restore_next = 0;
        }
        if (!load_cur.crep && load_cur.addr >= 32 && load_cur.addr < 32u + kExtents) {
          int i = int(load_cur.addr - 32);
          mark[i] = int((load_cur.data >> 32) & 0x7FF);
          mark_before[i] = mark[i];
        }
      }
    } else if (dut->cld_ready || dut->crep_ready) {
      // ready without a request is allowed; nothing to check
    }
    if (dut->cld_done) {
      if (!load_open) fail("cld_done without a load");
      load_open = false;
    }
  }

  // fills and snapshot answers
  void sample_clean(bool fill_done_now) {
    if (fill_done_now) {
      mark_before[fill_extent] = mark[fill_extent];
      mark_at[fill_extent] = cycle;
      mark[fill_extent] = fill_end;
      fill_open = false;
    }
    if (dut->xfill_valid && dut->xfill_ready) {
      int e = dut->xfill_extent;
      int f = dut->xfill_first;
      int n = dut->xfill_end;
      int want = -1;
      const std::vector<std::pair<int, int>> *pages = nullptr;
      if (!commits.empty()) pages = &commits.front().pages;
      else if (!replay_flips.empty()) pages = &replay_flips.front().first.pages;
      if (pages) {
        for (const auto &pg : *pages)
          if (pg.first == e) want = pg.second;
      }
      if (want < 0) {
        fail("fill of extent " + std::to_string(e) + ", which the operation in progress did not take");
      } else if (f != mark[e] || n != want || f >= n) {
        fail("fill of extent " + std::to_string(e) + " pages " + std::to_string(f) + " to " +
             std::to_string(n) + ", expected " + std::to_string(mark[e]) + " to " +
             std::to_string(want));
      }
      fills++;
      fill_pages += uint64_t(n > f ? n - f : 0);
      fill_open = true;
      fill_extent = e;
      fill_end = n;
      fill_due = cycle + 1 + range(0, fill_latency_max);
      if (coin(p_fill_slow)) fill_due += range(1000, 4000);
    } else if (dut->xfill_valid && fill_open) {
      fail("fill request while one is outstanding");
    }

    if (dut->csnap_done) {
      if (!cs_valid) {
        fail("config snapshot answer without a request");
        return;
      }
      check_csnap(cs_addr, dut->csnap_data);
      csnap_answers++;
      csnap_max_wait = std::max<uint64_t>(csnap_max_wait, cycle - cs_since);
      cs_valid = false;
      cs_gap = 1 + int(range(0, 2));
    }
  }

 public:
  static uint64_t ns_entry(const Config &c, int n) {
    const Namespace &x = c.ns[n];
    if (!x.active && x.end == 0) return 0;
    return (uint64_t(x.active) << 63) | (uint64_t(x.end != 0) << 62) |
           (uint64_t(x.extents.size()) << 44) | (uint64_t(x.base) << 32) | x.size;
  }

 private:
  bool entry_owned(const Config &c, uint32_t i, int &ext) const {
    for (int n = 0; n < kNamespaces; n++) {
      const Namespace &x = c.ns[n];
      if (int(i) >= x.base && int(i) < x.base + int(x.extents.size())) {
        ext = x.extents[i - uint32_t(x.base)];
        return true;
      }
    }
    return false;
  }

  void check_csnap(uint32_t addr, uint64_t v) {
    char buf[160];
    std::vector<const Config *> views = {cur.get(), prev.get()};
    if (snap_alt) views.push_back(snap_alt.get());
    if (addr < 32) {
      for (const Config *c : views)
        if (v == ns_entry(*c, int(addr))) return;
      snprintf(buf, sizeof buf, "config snapshot of namespace %u is %016llx, expected %016llx",
               addr, (unsigned long long)v, (unsigned long long)ns_entry(*cur, int(addr)));
      fail(buf);
      return;
    }
    if (addr >= kSnapUnmap && addr < kSnapUnmap + 32) {
      for (const Config *c : views)
        if (v == c->ns[addr - kSnapUnmap].end) return;
      fail("config snapshot of an unmapping end differs");
      return;
    }
    if (addr == kSnapRetired) {
      bool recent = cycle - mask_at < 4;
      if (v != mask_now && !(recent && v == mask_before)) {
        snprintf(buf, sizeof buf, "config snapshot of the retired mask is %016llx, expected %016llx",
                 (unsigned long long)v, (unsigned long long)mask_now);
        fail(buf);
      }
      return;
    }
    if (addr == kSnapGc) {
      for (const Config *c : views) {
        const Gc &g = c->gc;
        if (v == (uint64_t(g.low) | (uint64_t(g.high) << 8) | (uint64_t(g.reserve) << 16) |
                  (uint64_t(g.policy) << 24)))
          return;
      }
      fail("config snapshot of the GC tuning differs");
      return;
    }
    if (addr == kSnapSmap) {
      bool recent = cycle - smap_at < 4;
      if (v != smap_now && !(recent && v == smap_before)) {
        snprintf(buf, sizeof buf, "config snapshot of the stream map is %016llx, expected %08x",
                 (unsigned long long)v, smap_now);
        fail(buf);
      }
      return;
    }
    if (addr >= 32u + kExtents) {
      if (v != 0) fail("config snapshot past the extent table is not zero");
      return;
    }
    uint32_t i = addr - 32;
    if ((v & ~0x000007FF000007FFull) != 0) fail("config snapshot extent answer has stray bits");
    uint32_t ext = uint32_t(v & 0x7FF);
    int m = int((v >> 32) & 0x7FF);
    int want = -1;
    bool owned = false;
    bool match = false;
    for (const Config *c : views) {
      int e;
      if (entry_owned(*c, i, e)) {
        owned = true;
        want = e;
        if (uint32_t(e) == ext) match = true;
      }
    }
    if (owned && !match) {
      snprintf(buf, sizeof buf, "config snapshot extent entry %u is %u, expected %d", i, ext, want);
      fail(buf);
    }
    // a mark raised in the last few cycles may still read as before
    bool recent = cycle - mark_at[i] < 4;
    if (m != mark[i] && !(recent && m == mark_before[i])) {
      snprintf(buf, sizeof buf, "clean mark of extent %u reads %d, expected %d", i, m, mark[i]);
      fail(buf);
    }
  }

  uint16_t expected_front_seq() const { return expected.empty() ? 0 : expected.front().seq; }

  bool io_enable_model = false;
  bool io_enable_next = false;

  void check_completion(uint64_t v) {
    uint16_t seq = uint16_t(v & 0xFFFF);
    uint8_t op = uint8_t((v >> 16) & 0xFF);
    uint8_t status = uint8_t((v >> 24) & 0xF);
    bool second = (v >> 28) & 1;
    uint32_t info = uint32_t(v >> 32);
    char buf[160];
    if (second) {
      if (seconds.empty() || seconds.front().first != seq || op != OP_CHECKPOINT ||
          status != CS_OK || info != seconds.front().second) {
        snprintf(buf, sizeof buf, "unexpected second completion %016llx",
                 (unsigned long long)v);
        fail(buf);
        return;
      }
      seconds.pop_front();
      completions++;
      return;
    }
    if (op == OP_DIE_RETIRE && !retires.empty() && retires.front().seq == seq &&
        (expected.empty() || expected.front().seq != seq)) {
      const Completion &r = retires.front();
      if (status != CS_OK || info != r.info) {
        snprintf(buf, sizeof buf, "retire completion %016llx, expected status 0 info %u",
                 (unsigned long long)v, r.info);
        fail(buf);
      } else if (!drained) {
        fail("retire completion before the drain was done");
      } else if (!r.target_known || int32_t(durable_prev - r.target) < 0) {
        fail("retire completion before its record was durable");
      }
      retires.pop_front();
      drained = false;
      model.retire_wait = false;
      retire_completions++;
      statuses_seen[status & 15]++;
      completions++;
      return;
    }
    if (expected.empty()) {
      snprintf(buf, sizeof buf, "unexpected completion %016llx", (unsigned long long)v);
      fail(buf);
      return;
    }
    Completion e = expected.front();
    expected.pop_front();
    if (seq != e.seq || op != e.op || status != e.status ||
        (e.check_info && status != CS_FATAL && info != e.info)) {
      snprintf(buf, sizeof buf,
               "completion seq %u op %u status %u info %u, expected seq %u op %u status %u "
               "info %u",
               seq, op, status, info, e.seq, e.op, e.status, e.info);
      fail(buf);
      return;
    }
    statuses_seen[status & 15]++;
    if (e.needs_durable && status == CS_OK) {
      if (!durable_target_valid) {
        fail("completion before its durable target was known");
      } else if (int32_t(durable_prev - durable_target) < 0) {
        fail("completion before the journal was durable");
      }
    }
    durable_target_valid = false;
    completions++;
  }
};

// ---------------------------------------------------------------------------
// tests
// ---------------------------------------------------------------------------

struct Result {
  std::string name;
  bool pass;
  std::string reason;
};

std::vector<Result> results;

void report(const std::string &name, Tb &tb, const std::string &extra = "") {
  bool pass = tb.ok();
  std::string why = pass ? extra : tb.error;
  results.push_back({name, pass, why});
  printf("RESULT cfg/%s %s %s\n", name.c_str(), pass ? "PASS" : "FAIL", why.c_str());
  fflush(stdout);
}

void start(Tb &tb) {
  tb.reset(4);
  tb.op(OP_REPLAY, 0, 0);
  tb.run_until_idle(2000);
}

uint32_t random_size(Tb &tb) {
  uint32_t k = tb.rng() % 10;
  if (k < 3) return 1 + tb.rng() % 5000;
  if (k < 6) return (1 + tb.rng() % 8) << 20;
  if (k < 8) return ((1 + tb.rng() % 80) << 20) + 1;
  return 1 + tb.rng() % 0x20000000u;
}

// an operation in the first cycle after reset, with translations from the first cycle
void test_first_cycle(uint64_t seed) {
  Tb tb(seed);
  tb.p_cfg_valid = 1.0;
  tb.reset(3);
  tb.op(OP_REPLAY, 0, 0);
  tb.run_until_idle(2000);
  tb.op(OP_NS_CREATE, 3, 1000);
  tb.run_until_idle(5000);
  report("first_cycle_after_reset", tb);
}

// REPLAY only while I/O is disabled, and only a successful one enables it
void test_replay_gating(uint64_t seed) {
  Tb tb(seed);
  tb.reset(3);
  tb.op(OP_NS_CREATE, 1, 100);
  tb.op(OP_STREAM_MAP, 0, 1, 1);
  tb.op(OP_CHECKPOINT, 0, 0);
  tb.run_until_idle(2000);
  tb.replay_status = CS_BAD_STATE;
  tb.op(OP_REPLAY, 0, 0);
  tb.run_until_idle(2000);
  tb.replay_status = CS_OK;
  tb.op(OP_REPLAY, 0, 0);
  tb.run_until_idle(2000);
  tb.op(OP_REPLAY, 0, 0);
  tb.op(OP_NS_CREATE, 1, 100);
  tb.run_until_idle(5000);
  report("replay_gating", tb);
}

// random creates to capacity, bad arguments and unknown operations, with translations
void test_create_random(uint64_t seed, uint32_t capacity, const char *name, int ops) {
  Tb tb(seed);
  tb.set_counts(0xFFFFFF00u);
  start(tb);
  tb.set_capacity(capacity);
  for (int i = 0; i < ops && tb.ok(); i++) {
    uint32_t k = tb.rng() % 20;
    uint8_t ns = uint8_t(tb.rng() % 32);
    if (k < 12) tb.op(OP_NS_CREATE, ns, random_size(tb));
    else if (k == 12) tb.op(OP_NS_CREATE, ns, 0);
    else if (k == 13) tb.op(OP_STREAM_MAP, 0, tb.rng() % 20, tb.rng() % 6);
    else if (k == 14) tb.op(uint8_t(2 + tb.rng() % 4), ns, tb.rng());
    else if (k == 15) tb.op(uint8_t(9 + tb.rng() % 200), ns, tb.rng());
    else if (k == 16) tb.op(0, ns, tb.rng());
    else if (k == 17) tb.op(OP_REPLAY, 0, 0);
    else tb.op(OP_NS_CREATE, ns, uint32_t(tb.rng()));
    if (tb.rng() % 4 == 0) tb.run(tb.rng() % 200);
  }
  tb.run_until_idle(400000);
  for (int i = 0; i < 8 && tb.ok(); i++) {
    tb.op(OP_STREAM_MAP, 0, tb.rng() % 16, tb.rng() % 4);
    tb.op(OP_NS_CREATE, uint8_t(tb.rng() % 32), 1 + tb.rng() % 3000);
    tb.run(2500);
  }
  tb.run_until_idle(400000);
  char extra[200];
  snprintf(extra, sizeof extra,
           "%llu completions, %llu commits, %llu translations (%llu old bank), %llu fills",
           (unsigned long long)tb.completions, (unsigned long long)tb.commits_seen,
           (unsigned long long)tb.xlat_checked, (unsigned long long)tb.old_bank_checked,
           (unsigned long long)tb.fills);
  report(name, tb, extra);
}

// extents run out before capacity: sizes of k extents plus one unit
void test_extent_exhaust(uint64_t seed) {
  Tb tb(seed);
  start(tb);
  tb.set_capacity(0x7FFFFFFFu);
  for (int ns = 0; ns < 32 && tb.ok(); ns++) {
    tb.op(OP_NS_CREATE, uint8_t(ns), (65u << 20) + 1);
  }
  tb.run_until_idle(400000);
  tb.op(OP_NS_CREATE, 31, 1);
  tb.run_until_idle(20000);
  report("extent_exhaust", tb, std::to_string(tb.completions) + " completions");
}

// stream map commits and its pulse
void test_stream_map(uint64_t seed) {
  Tb tb(seed);
  start(tb);
  for (int i = 0; i < 40; i++) tb.op(OP_STREAM_MAP, 0, tb.rng() % 17, tb.rng() % 5);
  tb.run_until_idle(100000);
  report("stream_map", tb, std::to_string(tb.commits_seen) + " commits");
}

// epoch and bank flip in the cycle after the record is accepted, under full backpressure
void test_flip_backpressure(uint64_t seed) {
  Tb tb(seed);
  start(tb);
  tb.p_rec_ready = 0.05;
  tb.p_cfgc_ready = 0.05;
  tb.p_cfg_valid = 1.0;
  tb.p_durable = 0.1;
  tb.p_append = 0.02;
  tb.p_xlat = 1.0;
  tb.p_old_bank = 1.0;
  for (int i = 0; i < 30; i++) {
    if (i % 3 == 0) tb.op(OP_STREAM_MAP, 0, i % 16, i % 4);
    else tb.op(OP_NS_CREATE, uint8_t(i), 1 + (tb.rng() % (3u << 20)));
  }
  tb.run_until_idle(400000);
  report("flip_backpressure", tb, std::to_string(tb.old_bank_checked) + " old-bank translations");
}

// checkpoint: first completion when its start is durable, second with the root
void test_checkpoint(uint64_t seed) {
  Tb tb(seed);
  start(tb);
  for (int i = 0; i < 12; i++) {
    tb.op(OP_CHECKPOINT, 0, 0);
    if (i % 3 == 0) tb.op(OP_NS_CREATE, uint8_t(i), 5000);
  }
  tb.run_until_idle(200000);
  report("checkpoint", tb, std::to_string(tb.completions) + " completions");
}

// fatal: a commit waiting for durability and every later operation complete FATAL
void test_fatal(uint64_t seed) {
  Tb tb(seed);
  start(tb);
  tb.op(OP_NS_CREATE, 1, 5000);
  tb.run_until_idle(20000);
  tb.hold_durable = true;
  tb.op(OP_NS_CREATE, 2, 5000);
  tb.run(300);
  tb.raise_fatal();
  tb.op(OP_NS_CREATE, 3, 5000);
  tb.op(OP_STREAM_MAP, 0, 1, 1);
  tb.op(OP_CHECKPOINT, 0, 0);
  tb.run_until_idle(20000);
  report("fatal", tb);
}

// reset at a random point of busy traffic, then traffic again from the first cycle
void test_reset_mid_traffic(uint64_t seed) {
  Tb tb(seed);
  for (int round = 0; round < 6 && tb.ok(); round++) {
    tb.p_cfg_valid = 1.0;
    start(tb);
    for (int i = 0; i < 20; i++) tb.op(OP_NS_CREATE, uint8_t(i), random_size(tb));
    for (int i = 0; i < 6; i++) {
      tb.op(OP_NS_RESIZE, uint8_t(i), random_size(tb));
      tb.op(OP_NS_DELETE, uint8_t(i + 6), 0);
    }
    tb.quiet_release = false;
    tb.op(OP_CHECKPOINT, 0, 0);
    tb.run(200 + tb.rng() % 3000);
  }
  tb.reset(2);
  tb.op(OP_REPLAY, 0, 0);
  tb.op(OP_NS_CREATE, 0, 123456);
  tb.run_until_idle(20000);
  report("reset_mid_traffic", tb);
}

// clean marks: pages needed in the last extent, fills before each commit, slow fills
void test_clean_marks(uint64_t seed) {
  Tb tb(seed);
  tb.p_fill_ready = 0.1;
  tb.fill_latency_max = 600;
  tb.p_fill_slow = 0.1;
  start(tb);
  tb.set_capacity(0x7FFFFFFFu);
  const uint32_t sizes[] = {1,          1023,           1024,           1025,
                            0xFFFFFu,   0x100000u,      0x100001u,      (3u << 20) + 5000,
                            0x100400u,  (2u << 20) - 1, (5u << 20) + 1, 2047,
                            0x140001u,  0xFFC00u};
  uint64_t want_pages = 0;
  int ns = 0;
  for (uint32_t size : sizes) {
    uint32_t n = (size + 0xFFFFFu) >> 20;
    for (uint32_t j = 0; j < n; j++) want_pages += uint64_t(pages_needed(size, j, n));
    tb.op(OP_NS_CREATE, uint8_t(ns++), size);
  }
  tb.run_until_idle(2000000);
  if (tb.ok() && tb.fill_pages != want_pages)
    tb.fail("filled " + std::to_string(tb.fill_pages) + " pages, expected " +
            std::to_string(want_pages));
  char extra[120];
  snprintf(extra, sizeof extra, "%llu fills, %llu pages, %llu snapshot answers",
           (unsigned long long)tb.fills, (unsigned long long)tb.fill_pages,
           (unsigned long long)tb.csnap_answers);
  report("clean_marks", tb, extra);
}

// snapshot requests back to back while creates fill and commit, every cycle translated
void test_snapshot_port(uint64_t seed) {
  Tb tb(seed);
  tb.p_csnap = 1.0;
  tb.p_xlat = 1.0;
  tb.p_old_bank = 1.0;
  tb.reset(3);
  // answers before the first format read every mark as zero
  tb.run(300);
  tb.op(OP_REPLAY, 0, 0);
  tb.run_until_idle(2000);
  tb.set_capacity(0x7FFFFFFFu);
  for (int i = 0; i < 24; i++) {
    if (i % 4 == 3) tb.op(OP_STREAM_MAP, 0, tb.rng() % 16, tb.rng() % 4);
    else tb.op(OP_NS_CREATE, uint8_t(i), random_size(tb));
  }
  tb.run_until_idle(800000);
  tb.run(3000);
  char extra[160];
  snprintf(extra, sizeof extra, "%llu answers, longest wait %llu cycles, %llu translations",
           (unsigned long long)tb.csnap_answers, (unsigned long long)tb.csnap_max_wait,
           (unsigned long long)tb.xlat_checked);
  report("snapshot_port", tb, extra);
}


// resizes both ways with translations on both banks around every commit
void test_resize_random(uint64_t seed) {
  Tb tb(seed);
  start(tb);
  tb.set_capacity(0x7FFFFFFFu);
  tb.p_xlat = 1.0;
  tb.p_old_bank = 1.0;
  tb.p_old_wait = 0.5;
  for (int i = 0; i < 6; i++) tb.op(OP_NS_CREATE, uint8_t(i), random_size(tb) & 0x0FFFFFFFu);
  tb.run_until_idle(400000);
  for (int i = 0; i < 80 && tb.ok(); i++) {
    uint8_t ns = uint8_t(tb.rng() % 8);
    uint32_t k = tb.rng() % 10;
    uint32_t size = tb.cur->ns[ns].size;
    if (k < 4 && size > 1) tb.op(OP_NS_RESIZE, ns, 1 + tb.rng() % (size - 1));
    else if (k < 7) tb.op(OP_NS_RESIZE, ns, size + tb.rng() % (3u << 20));
    else if (k < 8) tb.op(OP_NS_DELETE, ns, 0);
    else tb.op(OP_NS_CREATE, ns, random_size(tb) & 0x0FFFFFFFu);
    if (tb.rng() % 3 == 0) tb.run_until_settled(800000);
    else tb.run(tb.rng() % 300);
  }
  tb.run_until_settled(2000000);
  char extra[200];
  snprintf(extra, sizeof extra,
           "%llu commits, %llu translations (%llu old bank), %llu pieces of %llu units, "
           "%llu releases, %llu fills",
           (unsigned long long)tb.commits_seen, (unsigned long long)tb.xlat_checked,
           (unsigned long long)tb.old_bank_checked, (unsigned long long)tb.pieces,
           (unsigned long long)tb.piece_units, (unsigned long long)tb.releases,
           (unsigned long long)tb.fills);
  report("resize_random", tb, extra);
}

// a shrink inside one extent, then a grow over the unmapped tail: the grow
// waits at the head of the queue for the release, and then fills only the
// pages above the mark
void test_grow_after_shrink(uint64_t seed) {
  Tb tb(seed);
  start(tb);
  tb.set_capacity(0x7FFFFFFFu);
  tb.p_xlat = 1.0;
  tb.op(OP_NS_CREATE, 4, 0x140000);  // extent 0 whole, extent 1 to page 255
  tb.run_until_idle(400000);
  tb.hold_unmaps = true;
  tb.op(OP_NS_RESIZE, 4, 0x100800);  // keeps two pages of extent 1
  tb.op(OP_NS_RESIZE, 4, 0x180000);  // waits for the release of the tail
  tb.op(OP_NS_CREATE, 4, 100);       // after the grow: the namespace is active
  tb.run(20000);
  uint64_t held = tb.commits_seen;
  tb.hold_unmaps = false;
  tb.run_until_settled(400000);
  if (tb.ok() && held != 2) tb.fail("the grow committed before the release of the shrink");
  uint64_t fills_before = tb.fill_pages;
  tb.op(OP_NS_RESIZE, 4, 0x180000 - 1);
  tb.op(OP_NS_RESIZE, 4, 0x100001);  // shrink again inside extent 1
  tb.op(OP_NS_RESIZE, 4, 0x200000);  // extent 1 whole
  tb.op(OP_NS_RESIZE, 4, 0x300000);  // a third extent appended in place
  tb.op(OP_NS_DELETE, 4, 0);
  tb.op(OP_NS_CREATE, 4, 1);         // BUSY while the delete unmaps
  tb.run_until_settled(800000);
  if (tb.ok() && tb.fill_pages - fills_before != (1024 - 512) + 1024)
    tb.fail("grows filled " + std::to_string(tb.fill_pages - fills_before) + " pages");
  char extra[160];
  snprintf(extra, sizeof extra, "%llu pieces of %llu units, %llu releases, busy %u, bad_arg %u",
           (unsigned long long)tb.pieces, (unsigned long long)tb.piece_units,
           (unsigned long long)tb.releases, unsigned(tb.statuses_seen[CS_BUSY]),
           unsigned(tb.statuses_seen[CS_BAD_ARG]));
  if (tb.ok() && (tb.statuses_seen[CS_BUSY] != 1 || tb.statuses_seen[CS_BAD_ARG] != 1))
    tb.fail(std::string("statuses: ") + extra);
  report("grow_after_shrink", tb, extra);
}

// deletes with translations every cycle, a create of the deleting id refused,
// the extents reused lowest first once released, grows that relocate
void test_delete(uint64_t seed) {
  Tb tb(seed);
  start(tb);
  tb.set_capacity(0x7FFFFFFFu);
  tb.p_xlat = 1.0;
  tb.p_old_bank = 1.0;
  for (int i = 0; i < 5; i++) tb.op(OP_NS_CREATE, uint8_t(i), (uint32_t(i + 1) << 20) + 77);
  tb.run_until_idle(400000);
  tb.hold_unmaps = true;
  tb.op(OP_NS_DELETE, 1, 0);
  tb.op(OP_NS_DELETE, 3, 0);
  tb.op(OP_NS_CREATE, 1, 5000);       // BUSY, still unmapping
  tb.op(OP_NS_RESIZE, 3, 0x300000);   // BUSY, being deleted
  tb.op(OP_NS_DELETE, 3, 0);          // BUSY
  tb.op(OP_NS_RESIZE, 0, 0x500000);   // grows by moving to the table top
  tb.op(OP_NS_RESIZE, 9, 0x500000);   // BAD_ARG, unknown namespace
  tb.op(OP_NS_DELETE, 9, 0);          // BAD_ARG
  tb.run_until_idle(400000);
  tb.hold_unmaps = false;
  tb.run_until_settled(2000000);
  tb.op(OP_NS_CREATE, 1, 0x250000);   // takes the released extents again
  tb.op(OP_NS_CREATE, 3, 0x50000);
  tb.op(OP_NS_RESIZE, 2, 0x700000);
  tb.run_until_settled(2000000);
  char extra[160];
  snprintf(extra, sizeof extra, "%llu pieces of %llu units, %llu releases, %llu translations",
           (unsigned long long)tb.pieces, (unsigned long long)tb.piece_units,
           (unsigned long long)tb.releases, (unsigned long long)tb.xlat_checked);
  report("delete", tb, extra);
}

// every error status of the new operations
void test_errors(uint64_t seed) {
  Tb tb(seed);
  tb.reset(3);
  tb.op(OP_NS_RESIZE, 1, 100);
  tb.op(OP_NS_DELETE, 1, 0);
  tb.gc_tune(8, 12, 3, 0);
  tb.run_until_idle(2000);
  start(tb);
  tb.set_capacity(0x300000);
  tb.op(OP_NS_CREATE, 2, 0x100000);
  tb.op(OP_NS_RESIZE, 2, 0x300001);   // past the user capacity
  tb.op(OP_NS_RESIZE, 2, 0);          // zero size
  tb.op(OP_NS_RESIZE, 7, 10);         // unknown namespace
  tb.op(OP_NS_DELETE, 7, 0);          // unknown namespace
  tb.op(OP_NS_CREATE, 2, 10);         // existing namespace
  tb.op(OP_NS_RESIZE, 2, 0x100000);   // same size commits
  tb.gc_tune(12, 8, 3, 0);            // low above high
  tb.gc_tune(8, 8, 3, 0);             // low equal to high
  tb.gc_tune(8, 12, 8, 0);            // reserve not below low
  tb.gc_tune(8, 12, 3, 2);            // bad policy
  tb.gc_tune(48, 96, 4, 1);
  tb.gc_tune(2, 3, 1, 0);
  tb.op(OP_UNMAPPED, 2, 0);           // internal code, not accepted
  tb.op(OP_DIE_RETIRE, 0, 37);
  tb.run_until_idle(200000);
  tb.set_capacity(0x7FFFFFFFu);
  for (int i = 0; i < 31 && tb.ok(); i++) tb.op(OP_NS_CREATE, uint8_t(i + 3 > 31 ? 0 : i + 3), 65u << 20);
  tb.run_until_idle(2000000);
  tb.op(OP_NS_RESIZE, 2, 0x7FF00000);  // past the free extents
  tb.run_until_settled(400000);
  char extra[200];
  snprintf(extra, sizeof extra, "OK %u BAD_OP %u BAD_ARG %u NO_CAPACITY %u UNSUPPORTED %u "
           "BAD_STATE %u BUSY %u",
           unsigned(tb.statuses_seen[0]), unsigned(tb.statuses_seen[1]),
           unsigned(tb.statuses_seen[2]), unsigned(tb.statuses_seen[3]),
           unsigned(tb.statuses_seen[4]), unsigned(tb.statuses_seen[5]),
           unsigned(tb.statuses_seen[7]));
  report("errors", tb, extra);
}

// the capacity outputs after 600 quiet cycles, against the rule of the model
void check_capacity(Tb &tb, const char *when) {
  tb.run(600);
  if (!tb.ok()) return;
  int64_t lim = tb.model.rule_now(), flo = tb.model.rule_floor();
  uint64_t act = tb.model.total;
  unsigned st = 8u | (tb.model.over_now() ? 1u : 0u) |
                (int64_t(act) > lim ? 2u : 0u) | (int64_t(act) > flo ? 4u : 0u);
  if (tb.dut->cap_limit != uint32_t(lim) || tb.dut->cap_floor != uint32_t(flo) ||
      tb.dut->cap_active != uint32_t(act) || tb.dut->cap_status != st) {
    char buf[300];
    snprintf(buf, sizeof buf, "%s: limit %u floor %u active %u status %x, expected %lld %lld %llu %x",
             when, tb.dut->cap_limit, tb.dut->cap_floor, tb.dut->cap_active, tb.dut->cap_status,
             (long long)lim, (long long)flo, (unsigned long long)act, st);
    tb.fail(buf);
  }
  bool host = tb.model.io_enable && !tb.model.replaying && !(st & 1u);
  if (tb.dut->cfg_host_enable != host) tb.fail(std::string(when) + ": host enable differs");
  if (tb.dut->cfg_write_protect != ((st >> 2) & 1u)) tb.fail(std::string(when) + ": write-protect differs");
}

// the capacity rule on the small geometry: creates, grows, GC_TUNE and DIE_RETIRE at and past
// the limit, then grown bad blocks and retired superblocks below the rule and the floor
void test_capacity_rule(uint64_t seed) {
  Tb tb(seed);
  tb.set_geometry(8, 4, 128, 16);
  start(tb);
  tb.set_capacity(0x78000000u);
  check_capacity(tb, "after replay");
  tb.op(OP_NS_CREATE, 0, 198016);     // at the limit of the reset levels
  tb.op(OP_NS_CREATE, 1, 1);          // past it
  tb.gc_tune(4, 5, 2, 0);             // USER_CAPACITY above the limit of these levels
  tb.run_until_idle(200000);
  check_capacity(tb, "user capacity over");
  tb.set_capacity(198016);
  tb.gc_tune(4, 5, 2, 0);
  tb.run_until_idle(200000);
  tb.set_capacity(211344);
  tb.op(OP_NS_RESIZE, 0, 211344);     // at the limit of the tightest levels
  tb.op(OP_NS_RESIZE, 0, 211345);
  tb.run_until_idle(200000);
  check_capacity(tb, "tightest levels");
  tb.set_capacity(198016);
  tb.gc_tune(6, 8, 4, 0);
  tb.gc_tune(8, 13, 3, 0);            // 196,112 is below USER_CAPACITY
  tb.op(OP_DIE_RETIRE, 0, 3);         // seven dies leave 179,712
  tb.run_until_idle(200000);
  check_capacity(tb, "spare low");
  tb.model.pool_bad = 100;            // 6,400 data units grown bad
  tb.drive_geometry();
  check_capacity(tb, "write-protect");
  tb.op(OP_NS_RESIZE, 0, 100000);     // a shrink is allowed and ends the write-protect
  tb.run_until_settled(2000000);
  check_capacity(tb, "after the shrink");
  tb.model.pool_retired = 110;        // no data superblock left
  tb.drive_geometry();
  check_capacity(tb, "pool gone");
  tb.op(OP_NS_CREATE, 2, 1);
  tb.run_until_idle(20000);
  char extra[160];
  snprintf(extra, sizeof extra, "OK %u NO_CAPACITY %u", unsigned(tb.statuses_seen[0]),
           unsigned(tb.statuses_seen[3]));
  report("capacity_rule", tb, extra);
}

// a drive configured at the limit keeps running when grown bad blocks lower it: SPARE_LOW is
// raised and USER_OVER waits for the next change of USER_CAPACITY
void test_capacity_hold(uint64_t seed) {
  Tb tb(seed);
  tb.set_geometry(8, 4, 128, 16);
  start(tb);
  uint32_t limit = uint32_t(tb.model.rule_now());
  tb.set_capacity(limit);
  tb.op(OP_NS_CREATE, 0, limit);
  tb.run_until_idle(200000);
  check_capacity(tb, "at the limit");

  // the limit falls below USER_CAPACITY and the active units
  tb.model.pool_bad = 40;
  tb.drive_geometry();
  check_capacity(tb, "grown bad blocks");
  if (tb.ok() && !(uint64_t(limit) > uint64_t(tb.model.rule_now())))
    tb.fail("grown bad blocks left the limit in place");
  if (tb.ok() && ((tb.dut->cap_status & 3u) != 2u || !tb.dut->cfg_host_enable))
    tb.fail("grown bad blocks: USER_OVER set or SPARE_LOW clear");

  // the same value again is no change at the port
  tb.set_capacity(limit);
  check_capacity(tb, "same value");

  // a changed value is evaluated against the lower limit
  tb.set_capacity(limit + 1);
  check_capacity(tb, "one above");
  tb.set_capacity(limit);
  check_capacity(tb, "written again");
  if (tb.ok() && (!(tb.dut->cap_status & 1u) || tb.dut->cfg_host_enable))
    tb.fail("written again: USER_OVER clear");

  tb.set_capacity(uint32_t(tb.model.rule_now()));
  check_capacity(tb, "legal value");
  if (tb.ok() && (tb.dut->cap_status & 1u)) tb.fail("legal value: USER_OVER set");
  report("capacity_hold", tb, "limit " + std::to_string(limit) + ", then " +
                                  std::to_string(tb.model.rule_now()));
}

// the capacity status bits, after check_capacity has compared them with the model
bool cap_bits(Tb &tb, bool over, bool spare, bool protect, const char *when) {
  unsigned st = tb.dut->cap_status;
  bool ok = bool(st & 1u) == over && bool(st & 2u) == spare && bool(st & 4u) == protect;
  if (tb.ok() && !ok) {
    char buf[200];
    snprintf(buf, sizeof buf, "%s: status %x, the scenario needs USER_OVER %d SPARE_LOW %d WRITE_PROTECT %d",
             when, st, int(over), int(spare), int(protect));
    tb.fail(buf);
  }
  return ok;
}

// the limits of the default and the small geometry at the reset and the tightest levels, as the
// unit computes them and the model checks them
void test_capacity_figures(uint64_t seed) {
  Tb tb(seed);
  start(tb);
  uint32_t got[4];
  check_capacity(tb, "default geometry, reset levels");
  got[0] = tb.dut->cap_limit;
  tb.gc_tune(4, 5, 2, 0);
  tb.run_until_idle(200000);
  check_capacity(tb, "default geometry, tightest levels");
  got[1] = tb.dut->cap_limit;
  tb.set_geometry(8, 4, 128, 16);
  check_capacity(tb, "small geometry, tightest levels");
  got[3] = tb.dut->cap_limit;
  tb.set_capacity(198016);
  tb.gc_tune(8, 12, 3, 0);
  tb.run_until_idle(200000);
  check_capacity(tb, "small geometry, reset levels");
  got[2] = tb.dut->cap_limit;
  char extra[200];
  snprintf(extra, sizeof extra, "default %u and %u, small %u and %u (reset and tightest levels)", got[0],
           got[1], got[2], got[3]);
  report("capacity_figures", tb, extra);
}

// who decides USER_OVER: firmware writes set it, pool counts and REPLAY only clear it, and
// spare-low and write-protect follow every limit
void test_capacity_decide(uint64_t seed) {
  Tb tb(seed);
  tb.set_geometry(8, 4, 128, 16);
  start(tb);
  uint32_t limit = uint32_t(tb.model.rule_now());
  tb.set_capacity(limit);
  tb.op(OP_NS_CREATE, 0, limit);
  tb.run_until_idle(200000);
  check_capacity(tb, "at the limit");
  cap_bits(tb, false, false, false, "at the limit");

  // a pool fall gives spare-low, and the rise after it ends it
  tb.model.pool_bad = 40;
  tb.drive_geometry();
  check_capacity(tb, "pool fall");
  cap_bits(tb, false, true, false, "pool fall");
  uint32_t fallen = uint32_t(tb.model.rule_now());
  tb.model.pool_bad = 0;
  tb.drive_geometry();
  check_capacity(tb, "pool rise");
  cap_bits(tb, false, false, false, "pool rise");

  // a firmware write above the limit of its time holds I/O off until the limit covers it
  tb.model.pool_bad = 40;
  tb.drive_geometry();
  check_capacity(tb, "pool fall again");
  tb.set_capacity(fallen + 1000);
  check_capacity(tb, "write above the fallen limit");
  cap_bits(tb, true, true, false, "write above the fallen limit");
  tb.model.pool_bad = 0;
  tb.drive_geometry();
  check_capacity(tb, "limit covers the write");
  cap_bits(tb, false, false, false, "limit covers the write");
  tb.model.pool_bad = 40;
  tb.drive_geometry();
  check_capacity(tb, "pool fall below the write");
  cap_bits(tb, false, true, false, "pool fall below the write");

  // write-protect below the floor: a partial rise keeps it, a full one ends it
  tb.model.pool_bad = 200;
  tb.drive_geometry();
  check_capacity(tb, "below the floor");
  cap_bits(tb, false, true, true, "below the floor");
  tb.model.pool_bad = 170;
  tb.drive_geometry();
  check_capacity(tb, "partial rise");
  cap_bits(tb, false, true, true, "partial rise");
  tb.model.pool_bad = 150;
  tb.drive_geometry();
  check_capacity(tb, "rise above the floor");
  cap_bits(tb, false, true, false, "rise above the floor");

  // MJ_RECLAIM is a firmware setting: one more held superblock is a write above the limit
  tb.model.mj_reclaim = 2;
  tb.drive_geometry();
  check_capacity(tb, "MJ_RECLAIM raised");
  cap_bits(tb, true, true, true, "MJ_RECLAIM raised");
  tb.model.mj_reclaim = 1;
  tb.model.pool_bad = 0;
  tb.drive_geometry();
  check_capacity(tb, "MJ_RECLAIM back");
  cap_bits(tb, false, false, false, "MJ_RECLAIM back");

  // a GC_TUNE from the queue that lowers the limit under the active units passes its check
  // only while USER_CAPACITY fits, so it gives spare-low and never USER_OVER
  tb.set_capacity(0x78000000u);
  check_capacity(tb, "capacity past every limit");
  cap_bits(tb, true, false, false, "capacity past every limit");
  tb.gc_tune(8, 13, 3, 0);
  tb.run_until_idle(200000);
  check_capacity(tb, "GC_TUNE refused");
  tb.set_capacity(limit - 2000);
  tb.gc_tune(8, 13, 3, 0);
  tb.run_until_idle(200000);
  check_capacity(tb, "GC_TUNE under the active units");
  cap_bits(tb, false, true, false, "GC_TUNE under the active units");
  report("capacity_decide", tb, "limit " + std::to_string(limit) + ", fallen " + std::to_string(fallen));
}

// USER_CAPACITY at the limit of a tighter GC_TUNE, grown bad blocks and a power cut: the
// firmware write before REPLAY is judged against the reset levels, REPLAY restores the levels
// and the bad blocks, and I/O comes back with spare-low and write-protect, never USER_OVER
void test_capacity_replay(uint64_t seed) {
  Tb tb(seed);
  tb.set_geometry(8, 4, 128, 16);
  tb.reset(3);
  tb.p_xlat = 0.0;
  uint32_t capacity = uint32_t(tb.model.rule(8, 4, 0));
  tb.set_capacity(capacity);
  check_capacity(tb, "before REPLAY");
  cap_bits(tb, true, false, false, "before REPLAY");

  // the snapshot: namespace 0 of the whole capacity on extent 5, GC_TUNE low 6, high 8, reserve 4
  tb.rpl_hold = true;
  tb.op(OP_REPLAY, 0, 0);
  tb.run(20);
  Config snap;
  snap.ns[0].active = true;
  snap.ns[0].size = capacity;
  snap.ns[0].base = 0;
  snap.ns[0].extents = {5};
  snap.table[0] = 5;
  snap.used = 1;
  snap.gc = {6, 8, 4, 0};
  uint8_t ep = 40;
  for (int n = 0; n < kNamespaces; n++) tb.load(uint32_t(n), Tb::ns_entry(snap, n), ep);
  tb.load(32, (1024ull << 32) | 5u, ep);
  tb.load(kSnapGc, 6u | (8u << 8) | (4u << 16), ep);
  tb.run_until_loaded(10000);
  tb.expect_snapshot(snap, ep);
  check_capacity(tb, "levels restored");
  cap_bits(tb, false, false, false, "levels restored");

  // the bad maps come back and a replayed GC_TUNE raises the high level: the losses wait for the
  // end of REPLAY, the levels do not, and neither sets USER_OVER
  tb.model.pool_bad = 200;
  tb.drive_geometry();
  check_capacity(tb, "bad maps restored");
  cap_bits(tb, false, false, false, "bad maps restored");
  Desc tune{OP_GC_TUNE, 0x41, 0, 6u | (9u << 8) | (4u << 16), 0, 0};
  tb.replay_record(tb.expect_replay(tune, ep + 1));
  tb.run_until_loaded(20000);
  check_capacity(tb, "replayed GC_TUNE");
  cap_bits(tb, false, true, false, "replayed GC_TUNE");
  tb.rpl_hold = false;
  tb.run_until_idle(20000);
  check_capacity(tb, "after REPLAY");
  if (cap_bits(tb, false, true, true, "after REPLAY") && !tb.dut->cfg_host_enable)
    tb.fail("after REPLAY: host I/O not enabled");

  // the firmware can still lower USER_CAPACITY to the new limit, or write one above it
  tb.set_capacity(uint32_t(tb.model.rule_now()));
  check_capacity(tb, "written at the new limit");
  cap_bits(tb, false, true, true, "written at the new limit");
  tb.set_capacity(capacity);
  check_capacity(tb, "written above the new limit");
  cap_bits(tb, true, true, true, "written above the new limit");
  report("capacity_replay", tb, "USER_CAPACITY " + std::to_string(capacity) + ", limit after REPLAY " +
                                    std::to_string(tb.model.rule_now()));
}

// Stream map: the reset map in the snapshot, STREAM_MAPs, then REPLAY loads a map from the snapshot
// and replays a STREAM_MAP record while the restore writes still run
void test_smap_restore(uint64_t seed) {
  Tb tb(seed);
  tb.p_csnap = 0.6;
  start(tb);
  tb.op(OP_STREAM_MAP, 0, 2, 0);
  tb.op(OP_STREAM_MAP, 0, 15, 1);
  tb.run_until_idle(20000);
  uint32_t want = (kSmapReset & ~(3u << 4) & ~(3u << 30)) | (1u << 30);
  if (tb.ok() && tb.smap() != want) tb.fail("stream map after two STREAM_MAPs differs");

  tb.reset(3);
  if (tb.ok() && tb.smap() != kSmapReset) tb.fail("stream map after reset is not stream s on s mod 4");
  tb.rpl_hold = true;
  tb.op(OP_REPLAY, 0, 0);
  tb.run(20);
  Config empty;
  uint32_t loaded = 0x1B6C93D8u;
  tb.load(kSnapSmap, loaded, 7);
  tb.expect_snapshot(empty, 7);
  Desc map{OP_STREAM_MAP, 0x31, 0, 9, 2, 0};
  tb.replay_record(tb.expect_replay(map, 8));
  tb.run_until_loaded(20000);
  tb.rpl_hold = false;
  tb.run_until_idle(20000);
  want = (loaded & ~(3u << 18)) | (2u << 18);
  if (tb.ok() && tb.smap() != want) tb.fail("stream map after REPLAY differs");
  tb.op(OP_STREAM_MAP, 0, 0, 3);
  tb.run_until_idle(20000);
  want = (want & ~3u) | 3u;
  if (tb.ok() && tb.smap() != want) tb.fail("stream map after a STREAM_MAP past REPLAY differs");
  report("smap_restore", tb, std::to_string(tb.restores()) + " restore writes");
}

// DIE_RETIRE: the check statuses, a commit that leaves the queue while its drain runs, the
// completion once durable and drained, the mask in the snapshot, and both replay paths
void test_die_retire(uint64_t seed) {
  Tb tb(seed);
  tb.reset(3);
  tb.op(OP_DIE_RETIRE, 0, 3);  // before REPLAY
  tb.op(OP_REPLAY, 0, 0);
  tb.run_until_idle(4000);
  tb.model.nocap_mask = 1ull << 2;
  tb.op(OP_DIE_RETIRE, 0, 8);
  tb.op(OP_DIE_RETIRE, 0, 0xFFFFFFFFu);
  tb.op(OP_DIE_RETIRE, 0, 2);
  tb.run_until_idle(20000);

  // the queue moves on while the drain of die 5 runs
  tb.drain_allow = false;
  tb.op(OP_DIE_RETIRE, 0, 5);
  tb.op(OP_DIE_RETIRE, 0, 6);
  tb.op(OP_DIE_RETIRE, 0, 5);
  tb.gc_tune(10, 20, 4, 1);
  tb.op(OP_NS_CREATE, 4, 5000);
  tb.run(60000);
  if (tb.ok() && tb.retire_completions != 0) tb.fail("retire completed while its drain ran");
  tb.drain_allow = true;
  tb.run_until_idle(60000);
  if (tb.ok() && tb.mask() != (1ull << 5)) tb.fail("retired mask is not die 5 after the drain");

  // a second retire with the journal slow, then the mask reads back in the snapshot
  tb.p_durable = 0.01;
  tb.op(OP_DIE_RETIRE, 0, 0);
  tb.run_until_idle(400000);
  tb.p_durable = 0.3;
  tb.run(4000);

  // replay: the mask from the snapshot, then a replayed DIE_RETIRE record starts no drain
  tb.reset(3);
  tb.rpl_hold = true;
  tb.op(OP_REPLAY, 0, 0);
  tb.run(20);
  Config empty;
  tb.load(kSnapRetired, 0x8000000000000011ull, 9);
  tb.load(kSnapGc, 8u | (16u << 8) | (2u << 16), 9);
  empty.gc = {8, 16, 2, 0};
  tb.run_until_loaded(10000);
  tb.expect_snapshot(empty, 9);
  tb.model.ret_mask = 0x8000000000000011ull;
  Desc d1{OP_DIE_RETIRE, 0x21, 0, 6, 0, 0};
  tb.replay_record(tb.expect_replay(d1, 10));
  tb.run_until_loaded(20000);
  tb.rpl_hold = false;
  tb.run_until_idle(20000);
  if (tb.ok() && tb.mask() != 0x8000000000000051ull) tb.fail("retired mask after replay differs");
  tb.op(OP_DIE_RETIRE, 0, 6);  // retired by the replayed record
  tb.op(OP_DIE_RETIRE, 0, 7);
  tb.run_until_idle(100000);
  char extra[160];
  snprintf(extra, sizeof extra, "%llu retire commits, %llu completions, %llu mask loads, BUSY %u BAD_STATE %u",
           (unsigned long long)tb.ret_commits, (unsigned long long)tb.retire_completions,
           (unsigned long long)tb.ret_loads, unsigned(tb.statuses_seen[CS_BUSY]),
           unsigned(tb.statuses_seen[CS_BAD_STATE]));
  if (tb.ok() && (tb.ret_commits != 4 || tb.retire_completions != 3 || tb.ret_loads != 1 ||
                  tb.statuses_seen[CS_BUSY] != 1))
    tb.fail(std::string("retire counts: ") + extra);
  report("die_retire", tb, extra);
}

// GC_TUNE commits with its record and changes the outputs at the flip
void test_gc_tune(uint64_t seed) {
  Tb tb(seed);
  start(tb);
  tb.p_rec_ready = 0.1;
  for (int i = 0; i < 60 && tb.ok(); i++) {
    uint8_t lo = uint8_t(tb.rng() % 256), hi = uint8_t(tb.rng() % 256), rs = uint8_t(tb.rng() % 256);
    if (tb.rng() % 2) {
      hi = uint8_t(2 + tb.rng() % 254);
      lo = uint8_t(1 + tb.rng() % (hi - 1));
      rs = uint8_t(tb.rng() % lo);
    }
    tb.gc_tune(lo, hi, rs, tb.rng() % 3);
    if (tb.rng() % 4 == 0) tb.op(OP_STREAM_MAP, 0, tb.rng() % 16, tb.rng() % 4);
  }
  tb.run_until_idle(400000);
  report("gc_tune", tb, std::to_string(tb.commits_seen) + " commits");
}

// back-to-back commits of every kind with the queue kept full
void test_back_to_back(uint64_t seed) {
  Tb tb(seed);
  start(tb);
  tb.set_capacity(0x7FFFFFFFu);
  tb.p_cfg_valid = 1.0;
  tb.p_rec_ready = 1.0;
  tb.p_cfgc_ready = 1.0;
  tb.p_durable = 1.0;
  tb.p_xlat = 1.0;
  tb.p_old_bank = 1.0;
  tb.quiet_release = false;
  tb.op(OP_NS_CREATE, 0, 0x30000);
  tb.op(OP_NS_CREATE, 1, 0x30000);
  for (int i = 0; i < 60; i++) {
    uint32_t k = i % 4;
    if (k == 0) tb.op(OP_STREAM_MAP, 0, i % 16, i % 4);
    else if (k == 1) tb.gc_tune(uint8_t(10 + i), uint8_t(20 + i), 2, i & 1);
    else if (k == 2) tb.op(OP_NS_RESIZE, 0, 0x30000 + uint32_t(i) * 64);
    else tb.op(OP_STREAM_MAP, 0, (i * 7) % 16, (i * 3) % 4);
  }
  tb.run_until_settled(400000);
  report("back_to_back", tb, std::to_string(tb.commits_seen) + " commits, " +
                                 std::to_string(tb.commit_events) + " commit events");
  if (tb.ok() && tb.commit_events != tb.commits_seen) tb.fail("commit events differ");
}

// a full queue holds s_cfg_ready low, and every held operation completes
void test_queue_backpressure(uint64_t seed) {
  Tb tb(seed);
  start(tb);
  tb.p_cfg_valid = 1.0;
  tb.p_cfgc_ready = 0.0;
  for (int i = 0; i < 12; i++) tb.op(OP_STREAM_MAP, 0, i % 16, i % 4);
  tb.run(3000);
  bool low = !tb.dut->s_cfg_ready;
  tb.p_cfgc_ready = 0.5;
  tb.run_until_idle(200000);
  if (tb.ok() && !low) tb.fail("s_cfg_ready high with the queue full");
  report("queue_backpressure", tb, std::to_string(tb.completions) + " completions");
}

// snapshot loads and replayed records during REPLAY, then the unmaps restart
void test_replay_ports(uint64_t seed) {
  Tb tb(seed);
  tb.reset(3);
  tb.set_capacity(0x7FFFFFFFu);
  tb.p_xlat = 0.0;
  tb.rpl_hold = true;
  tb.op(OP_REPLAY, 0, 0);
  tb.run(20);

  // a snapshot: namespace 0 active over entries 0 and 1, namespace 2 deleting
  // over entries 2 to 4, namespace 5 shrunk with one extent unmapping
  Config snap;
  auto put = [&](int n, bool active, uint32_t size, uint32_t end, int base,
                 std::vector<int> ext) {
    Namespace &x = snap.ns[n];
    x.active = active;
    x.size = size;
    x.end = end;
    x.base = base;
    x.extents = ext;
    for (size_t j = 0; j < ext.size(); j++) snap.table[base + int(j)] = ext[j];
    snap.used = std::max(snap.used, base + int(ext.size()));
  };
  put(0, true, 0x180000, 0, 0, {7, 3});
  put(2, false, 0, 0x250000, 2, {10, 11, 12});
  put(5, true, 0x100010, 0x200000, 5, {20, 21});
  snap.gc = {20, 40, 5, 1};
  uint8_t ep = 77;
  for (int n = 0; n < kNamespaces; n++) tb.load(uint32_t(n), Tb::ns_entry(snap, n), ep);
  for (int n = 0; n < kNamespaces; n++) tb.load(kSnapUnmap + uint32_t(n), snap.ns[n].end, ep);
  for (int i = 0; i < 16; i++) {
    uint64_t mark = uint64_t((i * 97) % 1025);
    tb.load(32 + uint32_t(i), (mark << 32) | uint64_t(snap.table[i] < 0 ? 2047 - i : snap.table[i]),
            ep);
  }
  tb.load(kSnapGc, 20u | (40u << 8) | (5u << 16) | (1u << 24), ep);
  tb.p_csnap = 0.0;
  tb.run_until_loaded(10000);  // the loads wait for the mark sweep
  tb.expect_snapshot(snap, ep);
  tb.p_csnap = 0.3;

  // replayed records: a create, a grow, a shrink, the release of namespace 2,
  // a GC_TUNE and a stream map
  Desc d1{OP_NS_CREATE, 0x101, 9, 0x100100, 0, 0};
  tb.replay_record(tb.expect_replay(d1, 78));
  Desc d2{OP_NS_RESIZE, 0x102, 0, 0x280000, 0, 0};
  tb.replay_record(tb.expect_replay(d2, 79));
  Desc d3{OP_NS_RESIZE, 0x103, 9, 0x80, 0, 0};
  tb.replay_record(tb.expect_replay(d3, 80));
  Desc d4{OP_UNMAPPED, 0, 2, 0, 0, 0};
  tb.replay_record(tb.expect_replay(d4, 80));
  Desc d5{OP_GC_TUNE, 0x105, 0, 30u | (50u << 8) | (6u << 16), 0, 0};
  tb.replay_record(tb.expect_replay(d5, 81));
  Desc d6{OP_STREAM_MAP, 0x106, 0, 3, 2, 0};
  tb.replay_record(tb.expect_replay(d6, 82));
  tb.run_until_loaded(400000);
  tb.rpl_hold = false;
  tb.run_until_idle(20000);
  tb.p_xlat = 1.0;

  // namespaces 5 and 9 restart their unmaps; then new operations see the
  // rebuilt free map
  tb.run_until_settled(400000);
  tb.op(OP_NS_CREATE, 2, 0x200000);
  tb.op(OP_NS_RESIZE, 0, 0x300000);
  tb.run_until_settled(400000);
  char extra[160];
  snprintf(extra, sizeof extra, "%llu loads, %llu pieces, %llu releases, %llu translations",
           (unsigned long long)tb.loads, (unsigned long long)tb.pieces,
           (unsigned long long)tb.releases, (unsigned long long)tb.xlat_checked);
  report("replay_ports", tb, extra);
}

// holes left by deletes and moved lists make room only after the table is
// packed again; translations on both banks and an unmap in flight across it
void test_compaction(uint64_t seed) {
  Tb tb(seed);
  start(tb);
  tb.set_capacity(0x7FFFFFFFu);
  tb.p_xlat = 1.0;
  tb.p_old_bank = 1.0;
  tb.p_old_wait = 0.5;
  tb.fill_latency_max = 4;
  tb.p_fill_slow = 0.0;
  tb.op(OP_NS_CREATE, 0, 1000u << 20);
  tb.op(OP_NS_CREATE, 1, 1000u << 20);
  tb.op(OP_NS_DELETE, 0, 0);
  tb.run_until_settled(8000000);
  tb.p_nsq_ready = 0.02;
  tb.nsdone_latency_max = 20;
  tb.op(OP_NS_RESIZE, 1, (500u << 20) + 5);  // its unmap runs across the next commits
  tb.op(OP_NS_CREATE, 2, 100u << 20);        // packs the table again
  tb.op(OP_NS_CREATE, 3, 10u << 20);
  tb.op(OP_NS_RESIZE, 2, 600u << 20);        // moves its list to the top
  tb.run_until_settled(8000000);
  tb.p_nsq_ready = 0.5;
  tb.op(OP_NS_RESIZE, 1, 1200u << 20);       // packs the table again
  tb.op(OP_NS_DELETE, 3, 0);
  tb.op(OP_NS_CREATE, 4, 5000);
  tb.run_until_settled(8000000);
  char extra[200];
  snprintf(extra, sizeof extra,
           "%llu compactions, %llu commits, %llu translations (%llu old bank), %llu pieces, "
           "%llu releases",
           (unsigned long long)tb.model.compactions, (unsigned long long)tb.commits_seen,
           (unsigned long long)tb.xlat_checked, (unsigned long long)tb.old_bank_checked,
           (unsigned long long)tb.pieces, (unsigned long long)tb.releases);
  if (tb.ok() && tb.model.compactions != 2) tb.fail(std::string("expected 2 compactions: ") + extra);
  report("compaction", tb, extra);
}
}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  // assertion failures are counted per test instead of stopping the run
  Verilated::threadContextp()->errorLimit(1000000);
  uint64_t seed = 11;
  std::string only;
  for (int i = 1; i < argc; i++) {
    std::string a = argv[i];
    if (a.rfind("--seed=", 0) == 0) seed = std::stoull(a.substr(7));
    if (a.rfind("+test=", 0) == 0) only = a.substr(6);
  }
  auto want = [&](const char *name) { return only.empty() || only == name; };
  if (want("first_cycle_after_reset")) test_first_cycle(seed + 1);
  if (want("replay_gating")) test_replay_gating(seed + 2);
  if (want("create_capacity_small"))
    test_create_random(seed + 3, 0x7800000u, "create_capacity_small", 120);
  if (want("create_capacity_default"))
    test_create_random(seed + 4, 0x78000000u, "create_capacity_default", 120);
  if (want("extent_exhaust")) test_extent_exhaust(seed + 5);
  if (want("stream_map")) test_stream_map(seed + 6);
  if (want("flip_backpressure")) test_flip_backpressure(seed + 7);
  if (want("checkpoint")) test_checkpoint(seed + 8);
  if (want("fatal")) test_fatal(seed + 9);
  if (want("reset_mid_traffic")) test_reset_mid_traffic(seed + 10);
  if (want("clean_marks")) test_clean_marks(seed + 11);
  if (want("snapshot_port")) test_snapshot_port(seed + 12);
  if (want("resize_random")) test_resize_random(seed + 13);
  if (want("grow_after_shrink")) test_grow_after_shrink(seed + 14);
  if (want("delete")) test_delete(seed + 15);
  if (want("errors")) test_errors(seed + 16);
  if (want("gc_tune")) test_gc_tune(seed + 17);
  if (want("back_to_back")) test_back_to_back(seed + 18);
  if (want("queue_backpressure")) test_queue_backpressure(seed + 19);
  if (want("replay_ports")) test_replay_ports(seed + 20);
  if (want("compaction")) test_compaction(seed + 21);
  if (want("die_retire")) test_die_retire(seed + 22);
  if (want("smap_restore")) test_smap_restore(seed + 28);
  if (want("capacity_rule")) test_capacity_rule(seed + 23);
  if (want("capacity_hold")) test_capacity_hold(seed + 24);
  if (want("capacity_decide")) test_capacity_decide(seed + 25);
  if (want("capacity_replay")) test_capacity_replay(seed + 26);
  if (want("capacity_figures")) test_capacity_figures(seed + 27);

  int failed = 0;
  for (const Result &r : results) failed += r.pass ? 0 : 1;
  printf("cfg: %zu tests, %d failed\n", results.size(), failed);
  return failed ? 1 : 0;
}
