// Unit testbench of bft_jrnl: result stream, side records, DDR, allocator and scheduler models
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <algorithm>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vbft_jrnl.h"
#include "verilated.h"
#ifdef JRNL_TRACE
#include "verilated_vcd_c.h"
#endif

namespace {

// Journal unit format, as written in the formats document
constexpr uint32_t kMagic = 0x4A524E4Cu;
constexpr int kRecs = 510;
constexpr int kRing = 64;
constexpr int kUnitBytes = 4096;
constexpr uint16_t kFlagForced = 0x0001;

// Map-cache codes
constexpr int kClHost = 0, kClWbuf = 1, kClTrim = 2, kClJrnl = 3, kClGc = 4, kClCsr = 5;
constexpr int kOpLookup = 0, kOpUpdate = 1, kOpCas = 2, kOpUnmap = 3, kOpRawWrite = 6, kOpCleanAll = 7,
              kOpInvalAll = 8, kOpGcLookup = 9, kOpGcCas = 10, kOpCopy = 5;
constexpr int kNkRead = 1, kNkProgram = 2, kNkErase = 3;
constexpr int kNstOk = 0, kNstProgramFail = 1, kNstEraseFail = 2, kNstUncorrectable = 3, kNstErased = 4;

// Record types
constexpr int kRtTrim = 1, kRtSbOpen = 2, kRtSbClose = 3, kRtSbErase = 4, kRtBadBlock = 5,
              kRtConfig = 6, kRtNextMapSb = 7, kRtCkptStart = 8, kRtSummarySet = 9;

constexpr uint64_t kJrnlBase = 0x00123;  // 4 KiB pages
constexpr uint64_t kL2pBase = 0x40000;    // 4 KiB pages
constexpr uint64_t kCkptBase = 0x240000;  // 4 KiB pages, past the map of 2,048 extents
constexpr uint64_t kP2lBase = 0x250000;   // 4 KiB pages, past the checkpoint area
constexpr int kIds = 256;

// Checkpoint area and root format, as written in the formats document
constexpr uint64_t kCkptPages = 128 + 2048;
constexpr uint64_t kSnapOff = 64, kRootOff = 68, kIndexOff = 126, kDirOff = 128;
constexpr uint32_t kRootMagic = 0x52544642u;
constexpr uint32_t kUnmapped = 0xFFFFFFFFu;

uint64_t seeded_below(uint64_t seed, uint64_t n) {
  uint64_t x = seed * 0x9E3779B97F4A7C15ull + 0x1234567ull;
  x ^= x >> 29;
  x *= 0xBF58476D1CE4E5B9ull;
  x ^= x >> 32;
  return x % n;
}

// Extents that the directory covers: every namespace may end in a partial
// extent, so 32 more than the capacity needs, at most 2,048.
uint32_t CoveredExtents(uint32_t capacity) {
  uint32_t n = static_cast<uint32_t>((static_cast<uint64_t>(capacity) + 0xfffff) >> 20) + 32;
  return n > 2048 ? 2048 : n;
}

uint32_t Crc32(const uint8_t* d, size_t n) {
  uint32_t c = 0xFFFFFFFFu;
  for (size_t i = 0; i < n; ++i) {
    c ^= d[i];
    for (int b = 0; b < 8; ++b) c = (c >> 1) ^ (0xEDB88320u & (0u - (c & 1u)));
  }
  return ~c;
}

struct Knobs {
  double p_result = 0.25;
  double p_others_ready = 0.9;
  double p_cfg = 0.0005;
  double p_arec = 0.002;
  double p_srec = 0.002;
  double p_jal_ready = 0.7;
  double p_aw_ready = 0.8;
  double p_w_ready = 0.8;
  double p_map_ready = 0.5;
  int b_delay_max = 20;
  int tprog_min = 400;
  int tprog_max = 3000;
  int group_units = 16;
  uint64_t group_timeout = 6000;
  double p_fail = 0.0;
  double p_foreign = 0.0;
  int dies = 8;
  double p_force = 0.0;
  double p_root_fail = 0.0;
  bool fixed_rate = false;  // one map-set result every 4 cycles
};

struct Result {
  int client, op;
  uint32_t gmi, oldv, newv;
  bool ok, last;
};

struct Position {
  int state;  // 0 in flight, 1 programmed, 2 failed awaiting reissue, 3 failed and passed
  int kind;   // 0 journal, 1 pad, 2 other map/journal content
  int slot;
  std::vector<uint8_t> data;
};

struct Group {
  std::vector<uint32_t> pos;
  int die;
  uint64_t done_at;
  bool started;
};

class Bench {
 public:
  Bench(const std::string& name, uint64_t seed, const Knobs& k, int argc, char** argv)
      : name_(name), k_(k), rng_(seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    ctx_->commandArgs(argc, argv);
    ctx_->fatalOnError(false);
    ctx_->randSeed(static_cast<int>(seed & 0x7fffffff));
    dut_ = std::make_unique<Vbft_jrnl>(ctx_.get(), "dut");
    die_free_.assign(64, 0);
    die_queue_.assign(64, {});
    if (const char* d = std::getenv("JRNL_DEBUG")) debug_ = std::strtoull(d, nullptr, 10);
    DriveIdle();
  }
  ~Bench() { dut_->final(); }

  bool failed() const { return !error_.empty(); }
  const std::string& error() const { return error_; }
  void Fail(const std::string& why) {
    if (error_.empty()) error_ = why + " at cycle " + std::to_string(cycle_);
  }

  Knobs& knobs() { return k_; }
  uint64_t cycle() const { return cycle_; }
  uint64_t appended() const { return exp_.size(); }
  uint64_t decoded() const { return dec_records_; }
  uint32_t dut_durable() const { return dut_->jrnl_durable_count; }
  uint32_t dut_append() const { return dut_->jrnl_append_count; }
  bool mj_urgent() const { return dut_->mj_urgent; }
  bool alloc_idle() const {
    return pend_.empty() && jpos_q_.empty() && durable_pos_ == stream_.size();
  }
  uint64_t max_backlog() const { return max_backlog_; }
  uint64_t max_ring() const { return max_ring_; }
  uint64_t stall_cycles() const { return stall_cycles_; }
  uint64_t record_results() const { return record_results_; }
  uint64_t units_decoded() const { return dec_units_; }
  uint64_t forced_units() const { return forced_units_; }
  uint64_t reissues() const { return reissues_; }
  uint64_t jal_urgent_seen() const { return jal_urgent_count_; }
  bool generate = true;
  bool side_records = true;
  bool next_sb_records = true;
  // pages of a stream superblock when not those of the root candidate blocks
  uint32_t stream_pages = 0;
  // superblocks whose successor is named by no NEXT_MAP_SB, or only in their last positions
  std::set<uint32_t> unnamed_;
  std::set<uint32_t> late_named_;
  // every durable count must be reached by the walk from the newest root on NAND
  bool reach_check = false;
  uint64_t reach_checks_ = 0;
  uint32_t reach_last_dur_ = 0;
  bool mj_closes = false;
  int mj_released_ = 0;
  std::deque<uint32_t> mjc_q_;
  std::deque<uint32_t> mj_closed_;
  void SetMjReclaim(uint32_t n) { dut_->reg_mj_reclaim = n; }
  size_t mj_closed() const { return mj_closed_.size(); }
  size_t stream_size() const { return stream_.size(); }
  uint32_t append_count() const { return dut_->jrnl_append_count; }
  uint32_t durable_count() const { return dut_->jrnl_durable_count; }
  uint32_t StreamSuperblock() const { return static_cast<uint32_t>(1 + (pos_base_ + stream_.size()) / StripeUnits()); }
  std::string stream_mix() const {
    size_t n[4] = {0, 0, 0, 0};
    for (const auto& p : stream_) ++n[p.kind & 3];
    return "journal=" + std::to_string(n[0]) + " pad=" + std::to_string(n[1]) + " other=" + std::to_string(n[2]) +
           " ckpt=" + std::to_string(n[3]);
  }
  bool next_sb_force_ = false;
  int force_after_ = 0;
  bool allow_replay_map = false;
  uint64_t replay_map_beats_ = 0;
  uint64_t replay_raw_writes_ = 0;
  uint64_t replay_unmaps_ = 0;

  // -------------------------------------------------------------------------
  // Stream positions in stripe order. Position p of this life is unit
  // pos_base_ + p of the stream, which fills superblocks 1, 2, ... page by
  // page, die by die, plane by plane and unit by unit, as bft_alloc places
  // them on a geometry without bad blocks.
  // -------------------------------------------------------------------------
  uint64_t StreamPages() const { return stream_pages ? stream_pages : dut_->reg_geom_pages; }
  uint64_t StripeUnits() const { return static_cast<uint64_t>(dut_->reg_geom_dies) * 16u * StreamPages(); }
  uint32_t PuaOf(uint64_t pos) const {
    uint64_t g = pos_base_ + pos;
    uint64_t per_page = static_cast<uint64_t>(dut_->reg_geom_dies) * 16u;
    uint32_t sb = static_cast<uint32_t>(1 + g / StripeUnits());
    uint64_t r = g % StripeUnits();
    uint32_t page = static_cast<uint32_t>(r / per_page);
    uint32_t die = static_cast<uint32_t>((r % per_page) / 16);
    uint32_t plane = static_cast<uint32_t>((r % 16) / 4);
    uint32_t unit = static_cast<uint32_t>(r % 4);
    return (die << 26) | (plane << 24) | (sb << 14) | (page << 2) | unit;
  }
  int64_t GlobalOf(uint32_t pua) const {
    uint32_t die = pua >> 26, plane = (pua >> 24) & 3, sb = (pua >> 14) & 1023,
             page = (pua >> 2) & 0xfff, unit = pua & 3;
    if (sb == 0 || die >= dut_->reg_geom_dies || page >= StreamPages()) return -1;
    return static_cast<int64_t>((sb - 1) * StripeUnits() +
                                page * static_cast<uint64_t>(dut_->reg_geom_dies) * 16u + die * 16u +
                                plane * 4u + unit);
  }
  int64_t PosOf(uint32_t pua) const {
    int64_t g = GlobalOf(pua);
    if (g < 0 || static_cast<uint64_t>(g) < pos_base_) return -1;
    return g - static_cast<int64_t>(pos_base_);
  }

  // -------------------------------------------------------------------------
  // Reset, with the block idle and the models cleared
  // -------------------------------------------------------------------------
  void Reset(int cycles) {
    dut_->rst_n = 0;
    // a cut: what was programmed stays on NAND, the next life's stream starts
    // in a fresh superblock
    if (!stream_.empty()) {
      uint64_t used = pos_base_ + stream_.size();
      pos_base_ = (used / StripeUnits() + 2) * StripeUnits();
    }
    ClearModels();
    for (int i = 0; i < cycles; ++i) {
      Step();
      if (i > 0) CheckQuietInReset();
    }
    dut_->rst_n = 1;
  }

  void ClearModels() {
    results_.clear();
    mjc_q_.clear();
    mj_closed_.clear();
    cfg_q_.clear();
    arec_q_.clear();
    srec_q_.clear();
    exp_.clear();
    exp_fixed_.clear();
    aw_q_.clear();
    b_due_.clear();
    wbeat_ = 0;
    pend_.clear();
    pend_reissue_ = 0;
    jpos_q_.clear();
    stream_.clear();
    groups_.clear();
    for (auto& q : die_queue_) q.clear();
    std::fill(die_free_.begin(), die_free_.end(), 0);
    slot_pos_.assign(kIds, -1);
    id_ref_.assign(kIds, 0);
    durable_pos_ = 0;
    scan_pos_ = 0;
    dec_seq_ = 0;
    dec_records_ = 0;
    jal_next_slot_ = 0;
    ck_pending_ = 0;
    flushes_.clear();
    map_due_.clear();
    fmt_due_ = 0;
    last_durable_ = 0;
    jal_count_ = 0;
    dec_units_ = 0;
    forced_units_ = 0;
    fmt_starts_ = 0;
    inval_count_ = 0;
    inval_results_ = 0;
    inval_early_ = false;
    replay_done_ = false;
    in_replay_ = false;
    rpl_req_ = false;
    ckpt_req_ = false;
    rpl_status_ = -1;
    xf_req_ = false;
    xf_open_ = false;
    b_map_.clear();
    b_err_armed_ = false;
    b_err_cycle_ = -1;
    ar_q_.clear();
    clean_due_.clear();
    cld_due_.clear();
    clds_.clear();
    slds_.clear();
    sld_pua_.clear();
    blds_.clear();
    rmarks_.clear();
    rcnt_.clear();
    creps_.clear();
    rcnt_msgs_ = 0;
    ClearCheckpointModels();
  }

  void CheckQuietInReset() {
    if (dut_->jrnl_mres_ready || dut_->cfgrec_ready || dut_->arec_ready || dut_->srec_ready ||
        dut_->rpl_req_ready || dut_->ckpt_req_ready || dut_->m_ddr_b_ready)
      Fail("a ready is high during reset");
    if (dut_->jal_valid || dut_->m_ddr_aw_valid || dut_->m_ddr_w_valid || dut_->jrnl_map_valid ||
        dut_->jop_valid || dut_->rpl_done_valid || dut_->fmt_start || dut_->ssnap_valid ||
        dut_->csnap_valid || dut_->ckpt_start_valid || dut_->ckpt_root_valid ||
        dut_->xfill_ready || dut_->xfill_done)
      Fail("a valid is high during reset");
  }

  // -------------------------------------------------------------------------
  // Stimulus helpers
  // -------------------------------------------------------------------------
  void PushMapSet(bool gc) {
    Result r{};
    r.client = gc ? kClGc : kClWbuf;
    r.op = gc ? kOpGcCas : kOpCas;
    r.gmi = static_cast<uint32_t>(rng_() & 0x7fffffff);
    r.newv = static_cast<uint32_t>(rng_());
    r.oldv = static_cast<uint32_t>(rng_());
    r.ok = true;
    r.last = false;
    results_.push_back(r);
  }

  void PushRandomResult() {
    int kind = static_cast<int>(rng_() % 10);
    Result r{};
    r.gmi = static_cast<uint32_t>(rng_() & 0x7fffffff);
    r.newv = static_cast<uint32_t>(rng_());
    r.oldv = static_cast<uint32_t>(rng_());
    r.ok = (rng_() & 1) != 0;
    r.last = (rng_() & 1) != 0;
    switch (kind) {
      case 0:
      case 1:
        r.client = kClHost;
        r.op = (rng_() & 1) ? kOpLookup : kOpUpdate;
        results_.push_back(r);
        break;
      case 2:
      case 3:
        r.client = kClWbuf;
        r.op = kOpCas;
        r.ok = (rng_() % 4) != 0;
        results_.push_back(r);
        break;
      case 4:
        r.client = kClGc;
        r.op = (rng_() & 1) ? kOpGcCas : kOpGcLookup;
        results_.push_back(r);
        break;
      case 5:
      case 6: {
        // one segment of a trim: one result per row touched, last on the final row
        uint32_t first = static_cast<uint32_t>(rng_() % 64);
        uint32_t lastent = first + static_cast<uint32_t>(rng_() % (64 - first));
        uint32_t seg = static_cast<uint32_t>(rng_() & 0x1ffffff);
        uint32_t rows = lastent / 8 - first / 8 + 1;
        for (uint32_t i = 0; i < rows; ++i) {
          Result t{};
          t.client = kClTrim;
          t.op = kOpUnmap;
          t.gmi = (seg << 6) | first;
          t.newv = (static_cast<uint32_t>(rng_()) & ~0x3fu) | lastent;
          t.oldv = static_cast<uint32_t>(rng_());
          t.ok = (rng_() & 1) != 0;
          t.last = (i + 1 == rows);
          results_.push_back(t);
        }
        break;
      }
      case 7:
        r.client = kClCsr;
        r.op = kOpCleanAll;
        results_.push_back(r);
        break;
      default:
        r.client = kClWbuf;
        r.op = kOpUpdate;
        results_.push_back(r);
        break;
    }
  }

  uint64_t RandomSide(int type) {
    uint64_t v = rng_() & ((1ull << 58) - 1);
    return (static_cast<uint64_t>(type) << 58) | v;
  }

  void PushConfig() { cfg_q_.push_back(RandomSide(kRtConfig)); }
  void PushArec() {
    static const int kinds[4] = {kRtSbOpen, kRtSbClose, kRtSbClose, kRtSummarySet};
    arec_q_.push_back(RandomSide(kinds[rng_() & 3]));
  }
  void PushSrec() { srec_q_.push_back(RandomSide((rng_() & 1) ? kRtSbErase : kRtBadBlock)); }

  // A FLUSH as bft_cmd_in issues it: sample the append count, then pulse.
  void Force() {
    force_next_ = true;
    flushes_.push_back({dut_->jrnl_append_count, cycle_ + 1});
  }

  bool FlushesDone() const { return flushes_.empty(); }
  uint64_t max_flush_latency() const { return max_flush_latency_; }

  void RequestReplay(uint32_t capacity) {
    capacity_ = capacity;
    covered_extents_ = CoveredExtents(capacity);
    dut_->reg_user_capacity = capacity;
    rpl_req_ = true;
  }
  bool replay_done() const { return replay_done_; }
  uint32_t rpl_info() const { return rpl_info_; }

  // the next DDR write response carries an error
  void ArmDdrError() { b_err_armed_ = true; }
  bool ddr_error_seen() const { return b_err_cycle_ >= 0; }
  bool fatal() const { return dut_->jrnl_fatal; }

  // A map page fill as bft_cfg asks for it: held until taken, one at a time
  void RequestFill(uint32_t extent, uint32_t first, uint32_t end) {
    xf_req_ = true;
    xf_ext_ = extent;
    xf_first_ = first;
    xf_end_ = end;
    xf_sent_cycle_ = cycle_;
  }
  bool fill_idle() const { return !xf_req_ && !xf_open_; }
  int fills_done() const { return fills_done_; }
  uint64_t fill_beats() const { return fill_beats_; }
  uint64_t longest_fill() const { return longest_fill_; }
  void RequestCheckpoint() { ckpt_req_ = true; }
  int ckpt_starts() const { return ckpt_starts_; }
  int ckpt_roots() const { return ckpt_roots_; }
  uint32_t ckpt_root_info() const { return ckpt_root_info_; }

  // -------------------------------------------------------------------------
  // One clock cycle
  // -------------------------------------------------------------------------
  void Cycle() {
    if (dut_->rst_n) Generate();
    if (force_after_ && --force_after_ == 0) Force();
    DriveInputs();
    dut_->clk = 0;
    dut_->eval();

    // the map cache raises valid only when every consumer is ready
    bool others = rng_.operator()() % 1000 < k_.p_others_ready * 1000;
    bool ready_before = dut_->jrnl_mres_ready;
    bool have = !results_.empty() && dut_->rst_n;
    dut_->mres_valid = have && others && ready_before;
    dut_->m_ddr_aw_ready = aw_ready_want_ && dut_->m_ddr_w_valid;
    dut_->eval();
    if (dut_->jrnl_mres_ready != ready_before) Fail("jrnl_mres_ready depends on mres_valid");
    if (have && IsRecord(results_.front()) && !ready_before) ++stall_cycles_;

    if (debug_ && cycle_ % debug_ == 0)
      std::printf("dbg c=%llu copies=%llu ckunits=%llu stream=%zu res=%zu ready=%d app=%u dur=%u jal=%d aw=%d w=%d urg=%d dpos=%llu pend=%zu\n",
                  static_cast<unsigned long long>(cycle_), static_cast<unsigned long long>(copies_),
                  static_cast<unsigned long long>(ck_units_), stream_.size(),
                  results_.size(), ready_before,
                  dut_->jrnl_append_count, dut_->jrnl_durable_count, dut_->jal_valid,
                  dut_->m_ddr_aw_valid, dut_->m_ddr_w_valid, dut_->mj_urgent,
                  static_cast<unsigned long long>(durable_pos_), pend_.size());
    Sample();
    Step();
    if (dut_->rst_n && dut_->jrnl_fatal != (b_err_cycle_ >= 0))
      Fail(dut_->jrnl_fatal ? "jrnl_fatal without a DDR error" : "no jrnl_fatal after a DDR error");
    if (dut_->rst_n) AfterEdge();
  }

  void Step() {
#ifdef JRNL_TRACE
    if (const char* t = std::getenv("JRNL_TRACE_FROM")) {
      if (!tfp_ && cycle_ >= std::strtoull(t, nullptr, 10)) {
        Verilated::traceEverOn(true);
        tfp_ = std::make_unique<VerilatedVcdC>();
        dut_->trace(tfp_.get(), 99);
        tfp_->open("/tmp/jrnl_trace.vcd");
      }
    }
    if (tfp_) tfp_->dump(cycle_ * 10);
#endif
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
    ++cycle_;
    ctx_->timeInc(1);
    if (ctx_->gotError() && error_.empty()) Fail("assertion failed");
  }

  // -------------------------------------------------------------------------
  // Final drain: stop traffic, force the open unit out, wait for durability
  // -------------------------------------------------------------------------
  bool Drain(uint64_t limit) {
    generate = false;
    side_records = false;
    uint64_t end = cycle_ + limit;
    while (cycle_ < end && !failed() &&
           (!results_.empty() || !cfg_q_.empty() || !arec_q_.empty() || !srec_q_.empty()))
      Cycle();
    for (int i = 0; i < 8; ++i) Cycle();
    Force();
    while (cycle_ < end && !failed()) {
      Cycle();
      if (flushes_.empty() && dec_records_ == exp_.size() &&
          dut_->jrnl_durable_count == static_cast<uint32_t>(exp_.size()) && alloc_idle() &&
          !dut_->mj_urgent)
        break;
    }
    if (failed()) return false;
    if (dec_records_ != exp_.size()) {
      Fail("drain: decoded " + std::to_string(dec_records_) + " of " +
           std::to_string(exp_.size()) + " records");
      return false;
    }
    if (dut_->jrnl_durable_count != static_cast<uint32_t>(exp_.size())) {
      Fail("drain: durable count " + std::to_string(dut_->jrnl_durable_count) + " expected " +
           std::to_string(exp_.size()));
      return false;
    }
    if (dut_->jrnl_append_count != static_cast<uint32_t>(exp_.size())) {
      Fail("drain: append count mismatch");
      return false;
    }
    if (dut_->mj_urgent) {
      Fail("drain: mj_urgent still high");
      return false;
    }
    return true;
  }

  // DDR image access for the format checks
  bool BeatAllOnes(uint64_t addr) const {
    auto it = mem_.find(addr >> 5);
    if (it == mem_.end()) return false;
    for (uint32_t w : it->second)
      if (w != 0xffffffffu) return false;
    return true;
  }
  const std::vector<uint64_t>& replay_writes() const { return replay_writes_; }
  int fmt_starts() const { return fmt_starts_; }
  int inval_count() const { return inval_count_; }
  bool inval_before_fill_end() const { return inval_early_; }
  int rpl_status() const { return rpl_status_; }

 private:
  static bool IsRecord(const Result& r) {
    if ((r.client == kClWbuf || r.client == kClGc) && (r.op == kOpCas || r.op == kOpGcCas) && r.ok)
      return true;
    return r.client == kClTrim && r.op == kOpUnmap && r.last;
  }

  static uint64_t RecordOf(const Result& r) {
    if (r.client == kClTrim) {
      uint64_t seg = r.gmi >> 6;
      return (static_cast<uint64_t>(kRtTrim) << 58) | (seg << 33) |
             (static_cast<uint64_t>(r.gmi & 63) << 6) | (r.newv & 63);
    }
    return (1ull << 63) | (static_cast<uint64_t>(r.gmi & 0x7fffffff) << 32) | r.newv;
  }

  bool Chance(double p) { return (rng_() % 1000000) < static_cast<uint64_t>(p * 1e6); }

  // fill handshake and completion against the DDR model
  void SampleFill() {
    if (dut_->xfill_done) {
      if (!xf_open_) {
        Fail("xfill_done with no fill outstanding");
        return;
      }
      for (const auto& a : aw_q_)
        if ((a.first >> 12) >= kL2pBase && (a.first >> 12) < kCkptBase)
          Fail("xfill_done before every fill burst was written");
      for (bool m : b_map_)
        if (m) Fail("xfill_done before every fill write response");
      for (size_t i = 0; i < xf_beats_.size() && !failed(); ++i) {
        if (xf_beats_[i] != 1) {
          Fail("fill beat " + std::to_string(i) + " written " + std::to_string(xf_beats_[i]) +
               " times");
        } else if (!BeatAllOnes(xf_lo_ + 32 * i)) {
          Fail("fill beat " + std::to_string(i) + " is not UNMAPPED");
        }
      }
      xf_open_ = false;
      ++fills_done_;
      longest_fill_ = std::max<uint64_t>(longest_fill_, cycle_ - xf_sent_cycle_);
    }
    if (dut_->xfill_valid && dut_->xfill_ready) {
      xf_req_ = false;
      xf_open_ = true;
      xf_lo_ = (kL2pBase + (static_cast<uint64_t>(xf_ext_) << 10) + xf_first_) << 12;
      // during REPLAY a fill runs to the end of the extent
      // a fill runs on to the end of the group of 16 pages that holds its last page
      uint64_t end = in_replay_ ? 1024 : (xf_end_ + 15) & ~15u;
      xf_hi_ = (kL2pBase + (static_cast<uint64_t>(xf_ext_) << 10) + end) << 12;
      xf_beats_.assign((xf_hi_ - xf_lo_) >> 5, 0);
    }
  }

  void Generate() {
    if (generate && map_model_) {
      MapTraffic();
      if (Chance(k_.p_force)) Force();
    } else if (generate) {
      if (k_.fixed_rate) {
        if (cycle_ % 4 == 0) {
          PushMapSet(false);
          ++offered_;
        }
      } else if (Chance(k_.p_result)) {
        PushRandomResult();
      }
      if (results_.size() > max_backlog_) max_backlog_ = results_.size();
      if (Chance(k_.p_force)) Force();
    }
    if (side_records) {
      if (Chance(k_.p_cfg)) PushConfig();
      if (Chance(k_.p_arec)) PushArec();
      if (Chance(k_.p_srec)) PushSrec();
    }
  }

  void DriveIdle() {
    dut_->clk = 0;
    dut_->rst_n = 0;
    dut_->reg_geom_dies = 8;
    dut_->reg_geom_planes = 4;
    dut_->reg_geom_pages = 16;
    dut_->reg_geom_blocks = 128;
    dut_->reg_l2p_base = kL2pBase;
    dut_->reg_p2l_base = kP2lBase;
    dut_->reg_jrnl_base = kJrnlBase;
    dut_->reg_ckpt_base = kCkptBase;
    dut_->reg_ckpt_length = 0;
    dut_->ssnap_done = 0;
    dut_->bsnap_done = 0;
    dut_->bld_ready = 0;
    dut_->rmark_ready = 0;
    dut_->reg_geom_blocks = 1024;
    dut_->csnap_done = 0;
    dut_->jsnap_done = 0;
    dut_->srw_valid = 0;
    dut_->srw_sb = 0;
    dut_->srw_ref = 0;
    dut_->sset_ready = 0;
    dut_->sset_done_valid = 0;
    dut_->sset_done_ok = 0;
    dut_->jbad_done = 0;
    dut_->xfill_valid = 0;
    dut_->xfill_extent = 0;
    dut_->xfill_first = 0;
    dut_->xfill_end = 0;
    dut_->reg_user_capacity = 0;
    dut_->mres_valid = 0;
    dut_->cfgrec_valid = 0;
    dut_->arec_valid = 0;
    dut_->srec_valid = 0;
    dut_->jforce_host = 0;
    dut_->jrnl_map_ready = 0;
    dut_->jal_ready = 0;
    dut_->jpos_valid = 0;
    dut_->mj_durable_pos = 0;
    dut_->jop_ready = 0;
    dut_->jst_valid = 0;
    dut_->rpl_req_valid = 0;
    dut_->ckpt_req_valid = 0;
    dut_->wl_ckpt_req = 0;
    dut_->wl_ckpt_die = 0;
    dut_->root_retired = 0;
    dut_->reg_mj_reclaim = 2;
    dut_->mjc_valid = 0;
    dut_->mjc_mj = 0;
    dut_->mjc_dead = 0;
    dut_->mjc_sb = 0;
    dut_->mjrel_ready = 1;
    dut_->fmt_done = 0;
    dut_->m_ddr_ar_ready = 0;
    dut_->m_ddr_r_valid = 0;
    dut_->m_ddr_aw_ready = 0;
    dut_->m_ddr_w_ready = 0;
    dut_->m_ddr_b_valid = 0;
    dut_->m_ddr_b_err = 0;
    dut_->m_ddr_r_last = 0;
    dut_->m_ddr_r_err = 0;
  }

  void DriveInputs() {
    bool run = dut_->rst_n;
    // result payload of the head result
    if (!results_.empty()) {
      const Result& r = results_.front();
      dut_->mres_client = r.client;
      dut_->mres_op = r.op;
      dut_->mres_gmi = r.gmi;
      dut_->mres_old = r.oldv;
      dut_->mres_new = r.newv;
      dut_->mres_ok = r.ok;
      dut_->mres_last = r.last;
      dut_->mres_ctx = static_cast<uint32_t>(rng_() & 0xffffff);
    } else {
      dut_->mres_client = static_cast<uint32_t>(rng_() % 8);
      dut_->mres_op = static_cast<uint32_t>(rng_() % 16);
      dut_->mres_ok = rng_() & 1;
      dut_->mres_last = rng_() & 1;
    }
    dut_->cfgrec_valid = run && !cfg_q_.empty();
    dut_->cfgrec_data = cfg_q_.empty() ? rng_() : cfg_q_.front();
    dut_->arec_valid = run && !arec_q_.empty();
    dut_->arec_data = arec_q_.empty() ? rng_() : arec_q_.front();
    dut_->srec_valid = run && !srec_q_.empty();
    dut_->srec_data = srec_q_.empty() ? rng_() : srec_q_.front();
    dut_->jforce_host = run && force_next_;
    force_next_ = false;

    dut_->jal_ready = run && Chance(k_.p_jal_ready);
    dut_->mjc_valid = run && !mjc_q_.empty();
    dut_->mjc_mj = 1;
    dut_->mjc_sb = mjc_q_.empty() ? static_cast<uint32_t>(rng_() % 1024) : mjc_q_.front();
    dut_->mjrel_ready = run && Chance(0.5);
    // As bft_ddr_arb: an address is taken only with its first beat offered and
    // no other burst open, and beats go only to the open burst.
    aw_ready_want_ = run && aw_q_.empty() && Chance(k_.p_aw_ready);
    dut_->m_ddr_aw_ready = 0;
    dut_->m_ddr_w_ready = run && !aw_q_.empty() && Chance(k_.p_w_ready);
    dut_->jrnl_map_ready = run && Chance(k_.p_map_ready);
    dut_->m_ddr_b_valid = run && !b_due_.empty() && b_due_.front() <= cycle_;
    dut_->m_ddr_b_err = dut_->m_ddr_b_valid && b_err_armed_;
    dut_->crep_ready = run && Chance(0.7);
    dut_->cld_ready = run && Chance(0.7);
    dut_->cld_done = run && !cld_due_.empty() && cld_due_.front() == cycle_;
    dut_->sld_ready = run && Chance(0.7);
    dut_->rcnt_ready = run && Chance(0.7);
    dut_->bld_ready = run && bad_rng_() % 5 < 3;
    dut_->rmark_ready = run && bad_rng_() % 5 < 3;

    // DDR reads: bursts in order, beats after a random delay
    dut_->m_ddr_ar_ready = run && Chance(0.7);
    bool beat = run && !ar_q_.empty() && ar_q_.front().due <= cycle_ && Chance(0.8);
    dut_->m_ddr_r_valid = beat;
    dut_->m_ddr_r_last = 0;
    dut_->m_ddr_r_err = 0;
    if (beat) {
      const ReadBurst& rb = ar_q_.front();
      uint64_t addr = rb.addr + 32ull * rb.beat;
      auto it = mem_.find(addr >> 5);
      for (int i = 0; i < 8; ++i) dut_->m_ddr_r_data[i] = it == mem_.end() ? 0 : it->second[i];
      dut_->m_ddr_r_last = rb.beat == rb.len;
      dut_->m_ddr_r_err = r_err_armed_;
    }

    // positions, one a cycle
    dut_->jpos_valid = run && !jpos_q_.empty();
    if (!jpos_q_.empty()) {
      dut_->jpos_id = jpos_q_.front().first;
      dut_->jpos_pos = jpos_q_.front().second;
      dut_->jpos_pua = PuaOf(jpos_q_.front().second);
    }
    dut_->mj_durable_pos = static_cast<uint32_t>(durable_pos_);

    dut_->fmt_done = run && fmt_due_ != 0 && fmt_due_ == cycle_;
    DriveCheckpoint(run);
    dut_->rpl_req_valid = run && rpl_req_;
    dut_->ckpt_req_valid = run && ckpt_req_;
    dut_->xfill_valid = run && xf_req_;
    dut_->xfill_extent = xf_req_ ? xf_ext_ : static_cast<uint32_t>(rng_() & 0x7ff);
    dut_->xfill_first = xf_req_ ? xf_first_ : static_cast<uint32_t>(rng_() & 0x7ff);
    dut_->xfill_end = xf_req_ ? xf_end_ : static_cast<uint32_t>(rng_() & 0x7ff);
  }

  // handshakes seen before the edge
  void Sample() {
    if (!dut_->rst_n) return;
    int taken = 0;
    bool cfg_taken = false;
    if (dut_->cfgrec_valid && dut_->cfgrec_ready) {
      exp_fixed_[exp_.size()] = true;
      exp_.push_back(cfg_q_.front());
      cfg_q_.pop_front();
      ++taken;
      cfg_taken = true;
    }
    if (dut_->mres_valid && dut_->jrnl_mres_ready) {
      const Result r = results_.front();
      results_.pop_front();
      if (IsRecord(r)) {
        exp_.push_back(RecordOf(r));
        ++taken;
        ++record_results_;
        if (cfg_taken) Fail("a result record was taken with the config record");
      }
      if (r.client == kClJrnl && r.op == kOpInvalAll) ++inval_results_;
    }
    if (dut_->arec_valid && dut_->arec_ready) {
      if (next_sb_force_ && ((arec_q_.front() >> 58) & 31) == kRtNextMapSb && (arec_q_.front() >> 63) == 0) {
        next_sb_force_ = false;
        force_after_ = 2;
      }
      exp_.push_back(arec_q_.front());
      arec_q_.pop_front();
      ++taken;
    }
    if (dut_->srec_valid && dut_->srec_ready) {
      exp_.push_back(srec_q_.front());
      srec_q_.pop_front();
      ++taken;
    }
    if (taken > 1) Fail("more than one record taken in a cycle");
    if (dut_->jforce_host) ++forces_sent_;

    // allocator hand-off
    if (dut_->jal_valid && dut_->jal_ready) {
      uint32_t id = dut_->jal_id;
      if (id < kRing) {
        if (id != jal_next_slot_) Fail("jal out of ring order: id " + std::to_string(id) + " expected " + std::to_string(jal_next_slot_));
        if (dut_->jal_ref != kJrnlBase + id) Fail("jal ref is not the ring slot address");
        jal_next_slot_ = (jal_next_slot_ + 1) % kRing;
      } else if (id < 128) {
        // summary writer: units of a summary run, from the P2L region
        if (dut_->jal_ref < kP2lBase || dut_->jal_ref >= kP2lBase + 0x13000)
          Fail("summary jal ref outside the P2L region");
      } else {
        if (dut_->jal_ref < kCkptBase || dut_->jal_ref >= kCkptBase + kCkptPages)
          Fail("checkpoint jal ref outside the checkpoint area");
        if (dut_->jal_urgent) Fail("checkpoint unit handed over urgent");
        ++ck_units_;
      }
      id_ref_[id] = dut_->jal_ref;
      if (dut_->jal_urgent) ++jal_urgent_count_;
      if (pend_.empty()) pend_since_ = cycle_;
      pend_.push_back({static_cast<int>(id), false});
      if (id < kRing) ++jal_count_;
    }
    if (dut_->jpos_valid) jpos_q_.pop_front();

    // map/journal closes and releases: a release names the oldest closed
    // superblock, which is then erased on NAND
    if (dut_->mjc_valid) {
      mj_closed_.push_back(mjc_q_.front());
      mjc_q_.pop_front();
    }
    if (dut_->mjrel_valid && dut_->mjrel_ready && dut_->rst_n) {
      uint32_t sb = dut_->mjrel_sb;
      if (mj_closed_.empty() || mj_closed_.front() != sb)
        Fail("release of superblock " + std::to_string(sb) + ", not the oldest closed one");
      if (!mj_closed_.empty()) mj_closed_.pop_front();
      uint64_t first = static_cast<uint64_t>(sb - 1) * StripeUnits();
      for (uint64_t u = first; u < first + StripeUnits(); ++u) nand_.erase(u);
      ++mj_released_;
    }

    // DDR writes
    if (dut_->m_ddr_aw_valid && dut_->m_ddr_aw_ready) {
      aw_q_.push_back({dut_->m_ddr_aw_addr, static_cast<int>(dut_->m_ddr_aw_len)});
      if (dut_->m_ddr_aw_addr & 31) Fail("unaligned DDR write");
    }
    if (dut_->m_ddr_w_valid && dut_->m_ddr_w_ready) {
      if (aw_q_.empty()) {
        Fail("W beat before its address");
      } else {
        uint64_t addr = aw_q_.front().first + 32ull * wbeat_;
        uint32_t strb = dut_->m_ddr_w_strb;
        uint64_t page = addr >> 12;
        bool index_area = page >= kCkptBase + kIndexOff && page < kCkptBase + kDirOff;
        bool p2l_area = page >= kP2lBase && page < kP2lBase + 16 * 4096;
        if (strb != 0xffffffffu && !index_area && !p2l_area) Fail("partial strobe outside the index and the P2L areas");
        auto& d = mem_[addr >> 5];
        for (int i = 0; i < 8; ++i) {
          uint32_t w = dut_->m_ddr_w_data[i];
          uint32_t m = 0;
          for (int b = 0; b < 4; ++b)
            if (strb & (1u << (4 * i + b))) m |= 0xffu << (8 * b);
          d[i] = (d[i] & ~m) | (w & m);
        }
        bool map_area = page >= kL2pBase && page < kCkptBase;
        bool dir_area = page >= kCkptBase + kIndexOff && page < kCkptBase + kCkptPages;
        if (in_replay_ && (map_area || dir_area)) replay_writes_.push_back(addr);
        if (map_area && in_replay_ && allow_replay_map) {
          // a rebuild fills map pages that no checkpoint holds
          ++replay_map_beats_;
        } else if (map_area) {
          // the map region is written only by a fill, inside its pages
          if (in_replay_) Fail("the format wrote the map region");
          if (!xf_open_) {
            Fail("map region written with no fill outstanding");
          } else if (addr < xf_lo_ || addr >= xf_hi_) {
            Fail("fill wrote outside its pages");
          } else {
            ++xf_beats_[(addr - xf_lo_) >> 5];
            ++fill_beats_;
          }
        }
        bool last = (wbeat_ == aw_q_.front().second);
        if (dut_->m_ddr_w_last != last) Fail("wlast does not match the burst length");
        if (last) {
          aw_q_.pop_front();
          wbeat_ = 0;
          b_due_.push_back(cycle_ + 1 + rng_() % (k_.b_delay_max + 1));
          b_map_.push_back(map_area);
        } else {
          ++wbeat_;
        }
      }
    }
    if (dut_->cld_done) cld_due_.pop_front();
    if (dut_->cld_valid && dut_->cld_ready) {
      if (!in_replay_) Fail("cld outside REPLAY");
      if (!cld_due_.empty()) Fail("cld before the previous one was done");
      clds_.push_back({dut_->cld_addr, dut_->cld_data});
      cld_due_.push_back(cycle_ + 3);
    }
    if (dut_->sld_valid && dut_->sld_ready) {
      if (!in_replay_) Fail("sld outside REPLAY");
      if (rcnt_.count(dut_->sld_sb)) Fail("sld after the superblock's count");
      uint32_t e = dut_->sld_state | (dut_->sld_unclean << 4) | (dut_->sld_sum_ok << 5) |
                   (static_cast<uint32_t>(dut_->sld_ecount) << 8);
      if (!slds_.emplace(dut_->sld_sb, e).second) Fail("superblock loaded twice");
      if (dut_->sld_sum_ok) sld_pua_[dut_->sld_sb] = dut_->sld_sum_pua;
    }
    if (dut_->bld_valid && dut_->bld_ready) {
      if (!in_replay_) Fail("bld outside REPLAY");
      std::array<uint32_t, 8> row;
      for (int k = 0; k < 8; ++k) row[k] = dut_->bld_map[k];
      if (!blds_.emplace(dut_->bld_sb, row).second) Fail("bad-map row loaded twice");
    }
    if (dut_->rmark_valid && dut_->rmark_ready) {
      if (!in_replay_) Fail("rmark outside REPLAY");
      rmarks_.push_back(dut_->rmark_sb | (static_cast<uint32_t>(dut_->rmark_index) << 10));
    }
    if (dut_->rcnt_valid && dut_->rcnt_ready) {
      if (!in_replay_) Fail("rcnt outside REPLAY");
      if (dut_->rcnt_add == 0) Fail("rcnt of zero");
      if (!slds_.count(dut_->rcnt_sb)) Fail("rcnt ahead of the superblock's sld");
      rcnt_[dut_->rcnt_sb] += dut_->rcnt_add;
      ++rcnt_msgs_;
    }
    if (dut_->crep_valid && dut_->crep_ready) {
      if (!in_replay_) Fail("crep outside REPLAY");
      creps_.push_back(dut_->crep_data);
    }
    if (dut_->m_ddr_ar_valid && dut_->m_ddr_ar_ready) {
      if (dut_->m_ddr_ar_addr & 31) Fail("unaligned DDR read");
      ar_q_.push_back({dut_->m_ddr_ar_addr, static_cast<int>(dut_->m_ddr_ar_len), 0,
                       cycle_ + 4 + rng_() % 30});
    }
    if (dut_->m_ddr_r_valid) {
      if (!dut_->m_ddr_r_ready) Fail("read beat not taken");
      if (dut_->m_ddr_r_err) {
        r_err_armed_ = false;
        b_err_cycle_ = static_cast<int64_t>(cycle_);
      }
      if (++ar_q_.front().beat > ar_q_.front().len) ar_q_.pop_front();
    }
    if (dut_->m_ddr_b_valid) {
      if (dut_->m_ddr_b_err) {
        b_err_armed_ = false;
        b_err_cycle_ = static_cast<int64_t>(cycle_);
      }
      b_due_.pop_front();
      b_map_.pop_front();
    }
    SampleFill();

    // map operations
    if (dut_->jrnl_map_valid && dut_->jrnl_map_ready) {
      if (dut_->jrnl_map_op == kOpCopy) {
        AcceptCopy(dut_->jrnl_map_gmi, dut_->jrnl_map_value);
      } else if (dut_->jrnl_map_op == kOpRawWrite || dut_->jrnl_map_op == kOpUnmap) {
        // the map cache model writes through to the map region
        if (!in_replay_) Fail("RAW_WRITE or UNMAP outside REPLAY");
        uint32_t gmi = dut_->jrnl_map_gmi;
        uint32_t lo = gmi, hi = gmi;
        uint32_t v = dut_->jrnl_map_value;
        if (dut_->jrnl_map_op == kOpUnmap) {
          hi = (gmi & ~63u) | (v & 63);
          v = kUnmapped;
          ++replay_unmaps_;
        } else {
          ++replay_raw_writes_;
        }
        for (uint32_t e = lo; e <= hi; ++e) {
          uint64_t a = (kL2pBase << 12) + 4ull * e;
          auto& beat = mem_[a >> 5];
          beat[(a >> 2) & 7] = v;
        }
      } else if (dut_->jrnl_map_op == kOpCleanAll) {
        if (!in_replay_) Fail("CLEAN_ALL outside REPLAY");
        clean_due_.push_back(cycle_ + 5 + rng_() % 40);
      } else if (dut_->jrnl_map_op != kOpInvalAll) {
        Fail("unexpected map operation");
      } else {
        ++inval_count_;
        if (!aw_q_.empty() || !b_due_.empty()) inval_early_ = true;
        map_due_.push_back(cycle_ + 5 + rng_() % 40);
      }
    }

    if (dut_->rpl_req_valid && dut_->rpl_req_ready) {
      rpl_req_ = false;
      in_replay_ = true;
      replay_writes_.clear();
    }
    if (dut_->ckpt_req_valid && dut_->ckpt_req_ready) {
      ckpt_req_ = false;
      ++ck_pending_;
      ck_req_cycle_ = cycle_;
    }
    SampleCheckpoint();
  }

  void AfterEdge() {
    // registered append count, moved by the handshakes before this edge
    uint64_t want = exp_.size();
    uint32_t got = dut_->jrnl_append_count;
    // The round-start record is the one record the testbench does not offer,
    // and it is taken alone, so it is the last one of the cycle.
    if (got == static_cast<uint32_t>(want + 1)) {
      uint64_t rec = (static_cast<uint64_t>(kRtCkptStart) << 58) |
                     (static_cast<uint64_t>(rounds_seen_ & 0xffffffffu) << 10);
      // it repeats the superblock most recently named by NEXT_MAP_SB
      for (size_t i = exp_.size(); i-- > 0;) {
        if ((exp_[i] >> 63) == 0 && ((exp_[i] >> 58) & 31) == kRtNextMapSb) {
          rec |= (1ull << 42) | (exp_[i] & 1023);
          break;
        }
      }
      exp_fixed_[exp_.size()] = true;
      exp_.push_back(rec);
      ++rounds_seen_;
      round_started_ = true;
      want = exp_.size();
    } else if (got != static_cast<uint32_t>(want)) {
      Fail("append count " + std::to_string(got) + " expected " + std::to_string(want));
    }

    if (dut_->ckpt_start_valid) {
      // the round-start record sits just below the reported count
      uint32_t at = dut_->ckpt_start_count - 1;
      if (!ck_pending_ || at >= exp_.size() || (exp_[at] >> 58) != kRtCkptStart) {
        Fail("checkpoint start without its record");
      } else {
        --ck_pending_;
        ++ckpt_starts_;
      }
    }
    if (dut_->ckpt_root_valid) {
      ++ckpt_roots_;
      ckpt_root_info_ = dut_->ckpt_root_info;
      if (ck_req_cycle_ != 0) {
        last_round_cycles_ = cycle_ - ck_req_cycle_;
        ck_req_cycle_ = 0;
      }
    }
    if (dut_->jrnl_events & 4) ++roots_done_;
    CheckpointModels();
    if (dut_->fmt_start) {
      // the journal starts over at sequence 0 and ring slot 0; REPLAY waited
      // for everything before to be durable
      if (scan_pos_ != durable_pos_) Fail("REPLAY before the journal was durable");
      dec_seq_ = 0;
      jal_next_slot_ = 0;
      ++fmt_epoch_;
      ++fmt_starts_;
      fmt_due_ = cycle_ + 20 + rng_() % 3000;
    }
    if (dut_->rpl_done_valid) {
      replay_done_ = true;
      in_replay_ = false;
      rpl_status_ = dut_->rpl_done_status;
      rpl_info_ = dut_->rpl_done_info;
    }
    while (!clean_due_.empty() && clean_due_.front() <= cycle_) {
      Result r{};
      r.client = kClJrnl;
      r.op = kOpCleanAll;
      results_.push_back(r);
      clean_due_.pop_front();
    }
    while (!map_due_.empty() && map_due_.front() <= cycle_) {
      Result r{};
      r.client = kClJrnl;
      r.op = kOpInvalAll;
      results_.push_back(r);
      map_due_.pop_front();
    }

    // durable count: monotonic, never ahead of the decoded prefix
    uint32_t dur = dut_->jrnl_durable_count;
    if (static_cast<int32_t>(dur - last_durable_) < 0) Fail("durable count went back");
    last_durable_ = dur;
    if (static_cast<int32_t>(got - dur) < 0) Fail("durable count passed the append count");

    Allocator();
    Decode();
    if (reach_check && dur != reach_last_dur_) {
      reach_last_dur_ = dur;
      uint32_t end = 0;
      ++reach_checks_;
      if (ReachEnd(&end) && static_cast<int32_t>(dur - end) > 0)
        Fail("durable count " + std::to_string(dur) + " past the walk from the newest root, which ends at record " +
             std::to_string(end));
    }
    if (dur > dec_records_) {
      Fail("durable count " + std::to_string(dur) + " ahead of the decoded prefix " +
           std::to_string(dec_records_));
    }
    if (jal_count_ >= dec_units_ && jal_count_ - dec_units_ > max_ring_)
      max_ring_ = jal_count_ - dec_units_;

    while (!flushes_.empty() && static_cast<int32_t>(dur - flushes_.front().first) >= 0) {
      uint64_t lat = cycle_ - flushes_.front().second;
      if (lat > max_flush_latency_) max_flush_latency_ = lat;
      flushes_.pop_front();
    }
    if (!flushes_.empty() && cycle_ - flushes_.front().second > 400000) Fail("FLUSH never durable");
  }

  // -------------------------------------------------------------------------
  // Allocator and scheduler model of the map/journal stream
  // -------------------------------------------------------------------------
  void Allocator() {
    // a group goes out when full, when padding is asked or a reissue waits, or on timeout
    bool urgent = dut_->mj_pad || pend_reissue_ > 0;
    if (dut_->mj_pad && !dut_->mj_urgent) Fail("mj_pad without mj_urgent");
    if (!pend_.empty() &&
        (static_cast<int>(pend_.size()) >= k_.group_units || urgent ||
         cycle_ - pend_since_ > k_.group_timeout)) {
      IssueGroup();
    }

    // program start and completion per die
    for (int d = 0; d < k_.dies; ++d) {
      auto& q = die_queue_[d];
      if (q.empty()) continue;
      Group& g = groups_[q.front()];
      if (!g.started) {
        if (die_free_[d] <= cycle_) {
          g.started = true;
          g.done_at = cycle_ + 16 * 64 + k_.tprog_min +
                      rng_() % static_cast<uint64_t>(k_.tprog_max - k_.tprog_min + 1);
        }
      } else if (g.done_at <= cycle_) {
        Complete(q.front());
        die_free_[d] = cycle_ + 1;
        q.pop_front();
      }
    }

    // a failed position is passed once every reissued unit has its new position
    if (pend_reissue_ == 0 && jpos_q_.empty()) {
      for (uint64_t p = durable_pos_; p < stream_.size(); ++p)
        if (stream_[p].state == 2) stream_[p].state = 3;
    }
    while (durable_pos_ < stream_.size() &&
           (stream_[durable_pos_].state == 1 || stream_[durable_pos_].state == 3))
      ++durable_pos_;
  }

  void IssueGroup() {
    Group g;
    g.die = next_die_;
    next_die_ = (next_die_ + 1) % k_.dies;
    g.started = false;
    g.done_at = 0;
    int n = 0;
    while (n < k_.group_units) {
      if (!pend_.empty() && !Chance(k_.p_foreign)) {
        auto u = pend_.front();
        pend_.pop_front();
        if (u.second) --pend_reissue_;
        Position p;
        p.state = 0;
        p.kind = u.first >= kRing ? 3 : 0;
        p.slot = u.first;
        p.data = ReadUnit(u.first);
        uint32_t pos = static_cast<uint32_t>(stream_.size());
        NameNextSuperblock(pos);
        stream_.push_back(std::move(p));
        slot_pos_[u.first] = pos;
        jpos_q_.push_back({static_cast<uint32_t>(u.first), pos});
        g.pos.push_back(pos);
      } else {
        Position p;
        p.state = 0;
        p.kind = pend_.empty() ? 1 : 2;
        p.slot = -1;
        if (p.kind == 2) {
          p.data.assign(kUnitBytes, 0);
          for (auto& byte : p.data) byte = static_cast<uint8_t>(rng_());
        }
        NameNextSuperblock(stream_.size());
        g.pos.push_back(static_cast<uint32_t>(stream_.size()));
        stream_.push_back(std::move(p));
      }
      ++n;
    }
    pend_since_ = cycle_;
    die_queue_[g.die].push_back(groups_.size());
    groups_.push_back(std::move(g));
  }

  std::vector<uint8_t> ReadUnit(int id) { return ReadPage(id_ref_[id]); }

  std::vector<uint8_t> ReadPage(uint64_t page) const {
    std::vector<uint8_t> out(kUnitBytes, 0);
    uint64_t base = page << 12;
    for (int b = 0; b < kUnitBytes / 32; ++b) {
      auto it = mem_.find((base >> 5) + b);
      if (it == mem_.end()) continue;
      std::memcpy(&out[b * 32], it->second.data(), 32);
    }
    return out;
  }

  // The stream names the superblock that follows half way through the current one, as bft_alloc
  // appends NEXT_MAP_SB. A late name is appended two positions before the end, so its unit lands
  // in the superblock it names.
  void NameNextSuperblock(uint64_t pos) {
    uint64_t g = pos_base_ + pos;
    // the stream leaves a superblock: bft_alloc closes it as a map/journal superblock
    if (mj_closes && pos > 0 && g % StripeUnits() == 0) mjc_q_.push_back(static_cast<uint32_t>(g / StripeUnits()));
    uint32_t sb = static_cast<uint32_t>(1 + g / StripeUnits());
    bool half = g % StripeUnits() == StripeUnits() / 2;
    bool late = late_named_.count(sb) && g % StripeUnits() == StripeUnits() - 2;
    if (!next_sb_records || (!half && !late)) return;
    if (half && (unnamed_.count(sb) || late_named_.count(sb))) return;
    uint64_t next_sb = 2 + g / StripeUnits();
    arec_q_.push_back((static_cast<uint64_t>(kRtNextMapSb) << 58) | next_sb);
    // its unit is forced out, so it lands in this superblock
    next_sb_force_ = true;
  }

  void Complete(size_t gi) {
    Group& g = groups_[gi];
    bool fail = Chance(k_.p_fail);
    for (uint32_t p : g.pos) {
      const Position& pp = stream_[p];
      NandUnit& n = nand_[pos_base_ + p];
      n.ok = !fail;
      n.data = pp.data;
      if (n.data.empty()) n.data.assign(kUnitBytes, 0);
    }
    if (!fail) {
      for (uint32_t p : g.pos) {
        Position& pp = stream_[p];
        if ((pp.kind == 0 || pp.kind == 3) && slot_pos_[pp.slot] == static_cast<int>(p) &&
            ReadUnit(pp.slot) != pp.data)
          Fail((pp.kind == 0 ? "ring slot " : "checkpoint staging of id ") +
               std::to_string(pp.slot) + " changed before its unit was durable");
        pp.state = 1;
      }
      return;
    }

    // The failed units and every later journal unit already issued go again in order.
    ++reissues_;
    uint32_t first = UINT32_MAX;
    for (uint32_t p : g.pos) {
      stream_[p].state = 2;
      if ((stream_[p].kind == 0 || stream_[p].kind == 3) &&
          slot_pos_[stream_[p].slot] == static_cast<int>(p) && p < first)
        first = p;
    }
    if (first == UINT32_MAX) {
      for (uint32_t p : g.pos) stream_[p].state = 3;
      return;
    }
    std::vector<std::pair<uint32_t, int>> again;
    for (int s = 0; s < kIds; ++s)
      if (slot_pos_[s] >= static_cast<int>(first)) again.push_back({slot_pos_[s], s});
    std::sort(again.begin(), again.end());
    std::deque<std::pair<int, bool>> fresh;
    for (auto& a : again) {
      fresh.push_back({a.second, true});
      slot_pos_[a.second] = -1;
      ++pend_reissue_;
    }
    for (auto& u : pend_) fresh.push_back(u);
    pend_.swap(fresh);
    pend_since_ = cycle_;
  }

  // -------------------------------------------------------------------------
  // Independent decoder of the durable prefix
  // -------------------------------------------------------------------------
  static uint32_t Le32(const std::vector<uint8_t>& d, int at) {
    return d[at] | (d[at + 1] << 8) | (d[at + 2] << 16) | (static_cast<uint32_t>(d[at + 3]) << 24);
  }
  static uint64_t Le64(const std::vector<uint8_t>& d, int at) {
    return Le32(d, at) | (static_cast<uint64_t>(Le32(d, at + 4)) << 32);
  }

  void Decode() {
    while (scan_pos_ < durable_pos_) {
      const Position& p = stream_[scan_pos_++];
      if (p.state != 1 || p.kind != 0) continue;
      const auto& d = p.data;
      if (Le32(d, 0) != kMagic) {
        Fail("journal unit without magic");
        return;
      }
      uint32_t seq = Le32(d, 4);
      uint32_t count = d[8] | (d[9] << 8);
      uint16_t flags = d[10] | (d[11] << 8);
      uint32_t first = Le32(d, 12);
      if (seq != dec_seq_) continue;  // a copy left by a reissue
      if (count == 0 || count > kRecs) {
        Fail("bad record count " + std::to_string(count));
        return;
      }
      if (first != static_cast<uint32_t>(dec_records_)) {
        Fail("header first-record number " + std::to_string(first) + " expected " +
             std::to_string(dec_records_));
        return;
      }
      if (count < kRecs && !(flags & kFlagForced)) Fail("partial unit without the forced flag");
      if (flags & kFlagForced) ++forced_units_;
      for (uint32_t i = 0; i < count; ++i) {
        uint64_t rec = Le64(d, 16 + 8 * i);
        uint64_t at = dec_records_ + i;
        if (at >= exp_.size()) {
          Fail("durable record that was never appended");
          return;
        }
        if (rec != exp_[at]) {
          char buf[160];
          std::snprintf(buf, sizeof buf, "record %llu is %016llx, expected %016llx",
                        static_cast<unsigned long long>(at), static_cast<unsigned long long>(rec),
                        static_cast<unsigned long long>(exp_[at]));
          Fail(buf);
          return;
        }
        // config and round-start records close their unit
        if (exp_fixed_.count(at) && i + 1 != count) Fail("config record not last in its unit");
      }
      dec_records_ += count;
      ++dec_seq_;
      ++dec_units_;
    }
  }

#ifdef JRNL_TRACE
  std::unique_ptr<VerilatedVcdC> tfp_;
#endif
  uint64_t debug_ = 0;
  std::string name_;
  Knobs k_;
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vbft_jrnl> dut_;
  std::string error_;
  uint64_t cycle_ = 0;

  std::deque<Result> results_;
  std::deque<uint64_t> cfg_q_, arec_q_, srec_q_;
  std::vector<uint64_t> exp_;
  std::map<uint64_t, bool> exp_fixed_;
  bool force_next_ = false;
  std::deque<std::pair<uint32_t, uint64_t>> flushes_;
  uint64_t max_flush_latency_ = 0;
  uint64_t forces_sent_ = 0;

  std::unordered_map<uint64_t, std::array<uint32_t, 8>> mem_;
  std::deque<std::pair<uint64_t, int>> aw_q_;
  std::deque<uint64_t> b_due_;
  int wbeat_ = 0;

  std::deque<std::pair<int, bool>> pend_;
  int pend_reissue_ = 0;
  uint64_t pend_since_ = 0;
  std::deque<std::pair<uint32_t, uint32_t>> jpos_q_;
  std::vector<Position> stream_;
  std::vector<Group> groups_;
  std::vector<std::deque<size_t>> die_queue_;
  std::vector<uint64_t> die_free_;
  std::vector<int> slot_pos_ = std::vector<int>(kIds, -1);
  std::vector<uint64_t> id_ref_ = std::vector<uint64_t>(kIds, 0);
  uint64_t ck_units_ = 0;
  int next_die_ = 0;
  uint64_t durable_pos_ = 0;
  uint32_t jal_next_slot_ = 0;
  uint64_t jal_count_ = 0;
  uint64_t jal_urgent_count_ = 0;

  uint64_t scan_pos_ = 0;
  uint32_t dec_seq_ = 0;
  uint64_t dec_records_ = 0;
  uint64_t dec_units_ = 0;
  uint64_t forced_units_ = 0;
  uint64_t reissues_ = 0;
  uint32_t last_durable_ = 0;

  uint64_t max_backlog_ = 0;
  uint64_t max_ring_ = 0;
  uint64_t stall_cycles_ = 0;
  uint64_t record_results_ = 0;
  uint64_t offered_ = 0;

  int ck_pending_ = 0;
  uint64_t ck_req_cycle_ = 0;
  uint64_t last_round_cycles_ = 0;
  uint64_t rounds_seen_ = 0;
  bool round_started_ = false;
  int roots_done_ = 0;
#include "tb_jrnl_ckpt.inc"

  bool ckpt_req_ = false;
  int ckpt_starts_ = 0;
  int ckpt_roots_ = 0;
  uint32_t ckpt_root_info_ = 0;

  bool rpl_req_ = false;
  bool replay_done_ = false;
  bool in_replay_ = false;
  bool b_err_armed_ = false;
  int64_t b_err_cycle_ = -1;
  struct ReadBurst {
    uint64_t addr;
    int len;
    int beat;
    uint64_t due;
  };
  std::deque<ReadBurst> ar_q_;
  uint32_t rpl_info_ = 0;
  uint32_t capacity_ = 0;
  uint32_t covered_extents_ = 0;
  uint64_t pos_base_ = 0;
  std::deque<uint64_t> clean_due_;
  std::vector<uint64_t> creps_;
  std::deque<uint64_t> cld_due_;
  std::vector<std::pair<uint32_t, uint64_t>> clds_;
  std::map<uint32_t, uint32_t> slds_;
  std::map<uint32_t, uint32_t> sld_pua_;
  std::map<uint32_t, std::array<uint32_t, 8>> blds_;
  std::vector<uint32_t> rmarks_;
  std::map<uint32_t, uint64_t> rcnt_;
  uint64_t rcnt_msgs_ = 0;
  // NAND of the map/journal stream by global unit: data, or unreadable
  struct NandUnit {
    bool ok;
    std::vector<uint8_t> data;
  };
  std::map<uint64_t, NandUnit> nand_;
  std::vector<uint64_t> replay_writes_;
  std::deque<uint64_t> map_due_;
  uint64_t fmt_due_ = 0;
  int fmt_starts_ = 0;
  bool aw_ready_want_ = false;
  bool xf_req_ = false;
  bool xf_open_ = false;
  uint32_t xf_ext_ = 0, xf_first_ = 0, xf_end_ = 0;
  uint64_t xf_lo_ = 0, xf_hi_ = 0;
  uint64_t xf_sent_cycle_ = 0;
  std::vector<int> xf_beats_;
  std::deque<bool> b_map_;
  int fills_done_ = 0;
  uint64_t fill_beats_ = 0;
  uint64_t longest_fill_ = 0;
  int inval_count_ = 0;
  int inval_results_ = 0;
  bool inval_early_ = false;
  int rpl_status_ = -1;
};

// ---------------------------------------------------------------------------
// Tests
// ---------------------------------------------------------------------------
int g_argc;
char** g_argv;
int g_fail = 0;

void Report(const std::string& name, bool pass, const std::string& why) {
  std::printf("RESULT jrnl/%s %s %s\n", name.c_str(), pass ? "PASS" : "FAIL", why.c_str());
  std::fflush(stdout);
  if (!pass) ++g_fail;
}

void Finish(const std::string& name, Bench& b, const std::string& info) {
  Report(name, !b.failed(), b.failed() ? b.error() : info);
}

std::string Stats(Bench& b) {
  return "records=" + std::to_string(b.appended()) + " units=" + std::to_string(b.units_decoded()) +
         " forced=" + std::to_string(b.forced_units()) + " reissues=" +
         std::to_string(b.reissues()) + " max_flush=" + std::to_string(b.max_flush_latency()) +
         " max_ring=" + std::to_string(b.max_ring()) + " cycles=" + std::to_string(b.cycle());
}

void TestRecords(const std::string& name, uint64_t seed, Knobs k, uint64_t cycles) {
  Bench b(name, seed, k, g_argc, g_argv);
  b.Reset(4);
  for (uint64_t i = 0; i < cycles && !b.failed(); ++i) b.Cycle();
  b.Drain(600000);
  Finish(name, b, Stats(b));
}

void TestFlushLatency(uint64_t seed) {
  Knobs k;
  k.p_result = 0.02;
  k.p_cfg = 0;
  k.p_arec = 0;
  k.p_srec = 0;
  k.p_jal_ready = 1;
  k.p_aw_ready = 1;
  k.p_w_ready = 1;
  k.b_delay_max = 10;
  k.tprog_min = 8000;
  k.tprog_max = 8000;
  k.group_timeout = 1000000;
  Bench b("flush_latency", seed, k, g_argc, g_argv);
  b.Reset(4);
  const uint64_t bound = 8000 + 16 * 64 + 400;
  for (int f = 0; f < 12 && !b.failed(); ++f) {
    for (int i = 0; i < 3000; ++i) b.Cycle();
    uint64_t start = b.cycle();
    b.Force();
    while (!b.FlushesDone() && !b.failed() && b.cycle() - start < 100000) b.Cycle();
    if (!b.FlushesDone()) b.Fail("FLUSH not durable");
  }
  // with everything durable, an empty force must not raise urgency
  b.generate = false;
  for (int i = 0; i < 100 && !b.failed(); ++i) b.Cycle();
  b.Force();
  while ((!b.FlushesDone() || !b.alloc_idle() || b.mj_urgent()) && !b.failed()) b.Cycle();
  for (int i = 0; i < 100 && !b.failed(); ++i) b.Cycle();
  b.Force();
  for (int i = 0; i < 50 && !b.failed(); ++i) {
    b.Cycle();
    if (b.mj_urgent()) b.Fail("urgent with nothing left to make durable");
  }
  if (!b.failed() && b.max_flush_latency() > bound)
    b.Fail("FLUSH latency " + std::to_string(b.max_flush_latency()) + " over " +
           std::to_string(bound));
  if (!b.failed() && b.jal_urgent_seen() == 0) b.Fail("no forced unit was handed over urgent");
  Finish("flush_latency", b,
         "max_latency=" + std::to_string(b.max_flush_latency()) + " bound=" + std::to_string(bound));
}

void TestThroughput(uint64_t seed) {
  Knobs k;
  k.fixed_rate = true;
  k.p_others_ready = 1.0;
  k.p_cfg = 0;
  k.p_arec = 0;
  k.p_srec = 0;
  k.p_jal_ready = 1;
  k.p_aw_ready = 1;
  k.p_w_ready = 1;
  k.tprog_min = 8000;
  k.tprog_max = 8000;
  k.group_timeout = 1000000;
  Bench b("throughput", seed, k, g_argc, g_argv);
  b.Reset(4);
  const uint64_t cycles = 600000;
  for (uint64_t i = 0; i < cycles && !b.failed(); ++i) b.Cycle();
  double rate = static_cast<double>(b.record_results()) / cycles;
  if (!b.failed() && b.max_backlog() > 8)
    b.Fail("result backlog reached " + std::to_string(b.max_backlog()));
  if (!b.failed() && rate < 0.2495) b.Fail("record rate " + std::to_string(rate));
  if (!b.failed() && b.max_ring() >= static_cast<uint64_t>(kRing))
    b.Fail("ring filled");
  b.Drain(200000);
  char buf[200];
  std::snprintf(buf, sizeof buf, "rate=%.4f max_backlog=%llu max_ring_units=%llu stall_cycles=%llu",
                rate, static_cast<unsigned long long>(b.max_backlog()),
                static_cast<unsigned long long>(b.max_ring()),
                static_cast<unsigned long long>(b.stall_cycles()));
  Finish("throughput", b, buf);
}

bool CheckFormat(Bench& b, uint32_t capacity) {
  // the format fills the index and directory pages of the checkpoint area
  // and nothing of the map region
  uint64_t extents = CoveredExtents(capacity);
  uint64_t dlo = (kCkptBase + kIndexOff) << 12;
  uint64_t dhi = dlo + (extents + 2) * 4096;
  const auto& w = b.replay_writes();
  std::vector<uint8_t> seen((dhi - dlo) >> 5, 0);
  for (uint64_t a : w) {
    if (a >= dlo && a < dhi) {
      seen[(a - dlo) >> 5] = 1;
    } else {
      b.Fail("format wrote outside the index and directory pages");
      return false;
    }
  }
  for (uint64_t i = 0; i < seen.size(); ++i) {
    if (!seen[i] || !b.BeatAllOnes(dlo + 32 * i)) {
      b.Fail("index or directory beat not UNMAPPED");
      return false;
    }
  }
  if (w.size() != seen.size()) {
    b.Fail("format rewrote beats: " + std::to_string(w.size()) + " writes");
    return false;
  }
  if (b.fmt_starts() != 1) b.Fail("fmt_start pulses " + std::to_string(b.fmt_starts()));
  if (b.inval_count() != 1) b.Fail("INVAL_ALL count " + std::to_string(b.inval_count()));
  if (b.inval_before_fill_end()) b.Fail("INVAL_ALL before the fill was written");
  if (b.rpl_status() != 0) b.Fail("REPLAY status " + std::to_string(b.rpl_status()));
  return !b.failed();
}

void TestFormat(const std::string& name, uint64_t seed, uint32_t capacity, bool cut) {
  Knobs k;
  Bench b(name, seed, k, g_argc, g_argv);
  b.generate = false;
  b.side_records = false;
  b.Reset(4);
  if (cut) {
    // a cut in mid-format, then REPLAY again from the start
    b.RequestReplay(capacity);
    uint64_t at = 2000 + b.cycle() % 5000;
    for (uint64_t i = 0; i < at && !b.failed(); ++i) b.Cycle();
    b.Reset(3);
  }
  b.RequestReplay(capacity);
  uint64_t limit = b.cycle() + 4000000;
  while (!b.replay_done() && !b.failed() && b.cycle() < limit) b.Cycle();
  if (!b.replay_done()) b.Fail("REPLAY never completed");
  if (!b.failed()) CheckFormat(b, capacity);

  // the journal starts over at sequence 0 after the format
  if (!b.failed()) {
    b.generate = true;
    b.side_records = true;
    for (int i = 0; i < 30000 && !b.failed(); ++i) b.Cycle();
    b.Drain(400000);
  }
  Finish(name, b,
         "capacity=" + std::to_string(capacity) + " beats=" +
             std::to_string(b.replay_writes().size()) + " " + Stats(b));
}

void TestResetMid(uint64_t seed) {
  Knobs k;
  k.p_result = 0.5;
  k.p_cfg = 0.002;
  k.p_force = 0.0005;
  k.tprog_min = 300;
  k.tprog_max = 2000;
  Bench b("reset_mid", seed, k, g_argc, g_argv);
  b.Reset(4);
  for (int round = 0; round < 4 && !b.failed(); ++round) {
    uint64_t run = 5000 + (seed * 7919 + round * 104729) % 20000;
    for (uint64_t i = 0; i < run && !b.failed(); ++i) b.Cycle();
    b.Reset(1 + round);
    // an access in the first cycle after reset: every source presents at once
    b.PushConfig();
    b.PushArec();
    b.PushSrec();
    b.PushMapSet(false);
    b.Force();
    b.Cycle();
  }
  for (int i = 0; i < 20000 && !b.failed(); ++i) b.Cycle();
  b.Drain(400000);
  Finish("reset_mid", b, Stats(b));
}

void TestCheckpointStart(uint64_t seed) {
  // Random results spread their GMIs over all 2,048 extents, and the 33
  // covered ones collect about one dirty group per 500 cycles at this rate.
  Knobs k;
  k.p_result = 0.05;
  Bench b("checkpoint_start", seed, k, g_argc, g_argv);
  b.Reset(4);
  // before any REPLAY there is no checkpoint state, so the round stops after its start
  for (int i = 0; i < 4000; ++i) b.Cycle();
  b.RequestCheckpoint();
  uint64_t start = b.cycle();
  while (b.ckpt_roots() < 1 && !b.failed() && b.cycle() - start < 200000) b.Cycle();
  if (b.ckpt_roots() < 1) b.Fail("no root report before REPLAY");
  if (!b.failed() && (b.ckpt_root_info() >> 28) != 5) b.Fail("root report before REPLAY is not BAD_STATE");

  b.generate = false;
  b.side_records = false;
  b.Drain(400000);
  b.RequestReplay(1u << 20);
  uint64_t limit = b.cycle() + 3000000;
  while (!b.replay_done() && !b.failed() && b.cycle() < limit) b.Cycle();
  if (!b.replay_done()) b.Fail("REPLAY never completed");
  b.generate = true;
  b.side_records = true;
  for (int r = 0; r < 3 && !b.failed(); ++r) {
    for (int i = 0; i < 4000; ++i) b.Cycle();
    b.RequestCheckpoint();
    start = b.cycle();
    while (b.ckpt_roots() <= r + 1 && !b.failed() && b.cycle() - start < 2000000) b.Cycle();
    if (b.ckpt_roots() <= r + 1) b.Fail("no root report");
    uint32_t info = b.ckpt_root_info();
    if (!b.failed() && (info >> 28) != 0) b.Fail("root report status " + std::to_string(info >> 28));
    if (!b.failed() && (info & 0xfffffff) != static_cast<uint32_t>(r + 2))
      b.Fail("root sequence " + std::to_string(info & 0xfffffff));
  }
  if (!b.failed() && b.ckpt_starts() != 4) b.Fail("round starts " + std::to_string(b.ckpt_starts()));
  b.Drain(400000);
  Finish("checkpoint_start", b, Stats(b));
}

// ---------------------------------------------------------------------------
// Checkpoint rounds against the map, snapshot and NAND models
// ---------------------------------------------------------------------------
bool FormatWithModel(Bench& b, uint32_t extents, int hot, uint32_t capacity = 0) {
  int roots = b.roots_done();
  b.EnableMapModel(extents, hot);
  b.RequestReplay(capacity ? capacity : extents << 20);
  uint64_t limit = b.cycle() + 3000000;
  while (!b.replay_done() && !b.failed() && b.cycle() < limit) b.Cycle();
  if (!b.replay_done()) b.Fail("REPLAY never completed");
  if (!b.failed() && b.rpl_status() != 0) b.Fail("REPLAY status " + std::to_string(b.rpl_status()));
  if (!b.failed() && b.roots_done() != roots + 1) b.Fail("REPLAY completed without its first root");
  return !b.failed();
}

bool RunRound(Bench& b, uint64_t limit, uint64_t* cycles) {
  int before = b.ckpt_roots();
  b.RequestCheckpoint();
  uint64_t start = b.cycle();
  while (b.ckpt_roots() == before && !b.failed() && b.cycle() - start < limit) b.Cycle();
  if (b.ckpt_roots() == before) {
    b.Fail("round did not finish");
    return false;
  }
  if ((b.ckpt_root_info() >> 28) != 0) b.Fail("root status " + std::to_string(b.ckpt_root_info() >> 28));
  if (cycles) *cycles = b.last_round_cycles();
  return !b.failed();
}

void FinishRecover(const std::string& name, Bench& b, const std::string& extra) {
  std::string info;
  if (!b.failed()) b.Drain(600000);
  if (!b.failed()) b.RecoverCheck(&info);
  Finish(name, b, info + " " + extra);
}

void TestCkptRound(const std::string& name, uint64_t seed) {
  Knobs k;
  k.p_result = 0.3;
  k.p_arec = 0.001;
  k.p_srec = 0.001;
  k.p_cfg = 0.0002;
  k.p_map_ready = 0.7;
  Bench b(name, seed, k, g_argc, g_argv);
  b.Reset(4);
  std::string rounds;
  if (FormatWithModel(b, 2, 20)) {
    for (int r = 0; r < 3 && !b.failed(); ++r) {
      for (int i = 0; i < 20000; ++i) b.Cycle();
      uint64_t cycles = 0;
      RunRound(b, 3000000, &cycles);
      rounds += " round" + std::to_string(r) + "=" + std::to_string(cycles);
      b.PickHotGroups(10 + 10 * r);
    }
    for (int i = 0; i < 10000; ++i) b.Cycle();
  }
  if (!b.failed() && b.bufres_copied() == 0) b.Fail("no BUFRES entry was copied");
  FinishRecover(name, b,
                "copies=" + std::to_string(b.copies()) + " bufres=" +
                    std::to_string(b.bufres_copied()) + rounds);
}

// A namespace that ends in a partial extent pushes the next one past
// ceil(USER_CAPACITY / 2^20): groups of extent 2 with a capacity of 1.25
// extents must still be checkpointed.
void TestCkptAboveCapacity(uint64_t seed) {
  Knobs k;
  k.p_result = 0.3;
  k.p_map_ready = 0.7;
  Bench b("ckpt_above_capacity", seed, k, g_argc, g_argv);
  b.Reset(4);
  std::string rounds;
  if (FormatWithModel(b, 3, 40, (1u << 20) + (1u << 18))) {
    for (int r = 0; r < 2 && !b.failed(); ++r) {
      for (int i = 0; i < 20000; ++i) b.Cycle();
      uint64_t cycles = 0;
      RunRound(b, 3000000, &cycles);
      rounds += " round" + std::to_string(r) + "=" + std::to_string(cycles);
    }
    for (int i = 0; i < 10000; ++i) b.Cycle();
  }
  FinishRecover("ckpt_above_capacity", b, "copies=" + std::to_string(b.copies()) + rounds);
}

// A DDR write error on the journal port sets jrnl_fatal until reset, and the
// journal keeps its records.
void TestDdrError(uint64_t seed) {
  Knobs k;
  k.p_result = 0.4;
  Bench b("ddr_error", seed, k, g_argc, g_argv);
  b.Reset(4);
  for (int i = 0; i < 20000 && !b.failed(); ++i) b.Cycle();
  if (b.fatal()) b.Fail("jrnl_fatal before any error");
  b.ArmDdrError();
  for (int i = 0; i < 20000 && !b.failed(); ++i) b.Cycle();
  if (!b.failed() && !b.ddr_error_seen()) b.Fail("no write response carried the error");
  if (!b.failed() && !b.fatal()) b.Fail("jrnl_fatal low after the error");
  b.Reset(3);
  for (int i = 0; i < 5000 && !b.failed(); ++i) b.Cycle();
  if (!b.failed() && b.fatal()) b.Fail("jrnl_fatal survived reset");
  b.Drain(400000);
  Finish("ddr_error", b, Stats(b));
}

// Root search: the newest valid root over four candidates, with an unreadable
// page above a valid root, a root with a bad CRC, a page that failed its
// program and a candidate on an absent die. A DDR read error fails REPLAY.
bool RunReplay(Bench& b, uint32_t capacity, uint64_t limit) {
  b.RequestReplay(capacity);
  uint64_t end = b.cycle() + limit;
  while (!b.replay_done() && !b.failed() && b.cycle() < end) b.Cycle();
  if (!b.replay_done()) b.Fail("REPLAY never completed");
  return !b.failed();
}

void TestReplayRoots(uint64_t seed) {
  Knobs k;
  Bench b("replay_roots", seed, k, g_argc, g_argv);
  b.generate = false;
  b.side_records = false;
  b.SetGeomPages(64);
  b.Reset(4);
  b.allow_replay_map = true;
  b.ClearCandidates();
  // die 0: roots 7 and 11, then a page that reads UNCORRECTABLE
  b.AddCandidatePage(0, Bench::RootPage(7, true), true);
  b.AddCandidatePage(0, Bench::RootPage(11, true), true);
  b.AddCandidatePage(0, Bench::RootPage(12, true), false);
  // die 1: roots 5 and 9 on pages 0 and 1
  b.AddCandidatePage(1, Bench::RootPage(5, true), true);
  b.AddCandidatePage(1, Bench::RootPage(9, true), true);
  // die 2: a failed program, then a root with a bad CRC
  b.AddCandidatePage(2, Bench::RootPage(20, true), false);
  b.AddCandidatePage(2, Bench::RootPage(21, false), true);
  // die 3: forty roots, the newest the highest
  for (uint32_t i = 0; i < 40; ++i) b.AddCandidatePage(3, Bench::RootPage(i == 39 ? 10 : i % 9, true), true);
  std::string info;
  if (RunReplay(b, 1u << 20, 2000000)) {
    uint32_t want = (0x10u << 24) | 11u;
    if (b.rpl_info() != want) {
      char buf[96];
      std::snprintf(buf, sizeof buf, "completion info %08x, expected %08x", b.rpl_info(), want);
      b.Fail(buf);
    }
    if (b.rpl_status() != 0) b.Fail("REPLAY status " + std::to_string(b.rpl_status()));
    info = "reads=" + std::to_string(b.root_reads());
    // bisection: at most log2(64) + 1 reads to find the end of each block
    if (b.root_reads() > 4 * 8 + 6) b.Fail("root search took " + std::to_string(b.root_reads()) + " reads");
  }

  // absent dies are never read, and a DDR read error fails REPLAY
  if (!b.failed()) {
    b.Reset(3);
    b.SetGeomDies(2);
    b.ClearCandidates();
    b.AddCandidatePage(1, Bench::RootPage(3, true), true);
    b.ArmDdrReadError();
    if (RunReplay(b, 1u << 20, 2000000)) {
      if (b.rpl_status() != 6) b.Fail("REPLAY after a DDR read error: status " + std::to_string(b.rpl_status()));
      if ((b.rpl_info() >> 24) != 0x22) b.Fail("REPLAY after a DDR read error: info " + std::to_string(b.rpl_info()));
      if (!b.fatal()) b.Fail("no jrnl_fatal after a DDR read error");
    }
  }

  // no valid root at all formats
  if (!b.failed()) {
    b.Reset(3);
    b.SetGeomDies(8);
    b.ClearCandidates();
    b.AddCandidatePage(0, Bench::RootPage(4, false), true);
    if (RunReplay(b, 1u << 20, 4000000)) {
      if (b.rpl_status() != 0 || b.rpl_info() != 0) b.Fail("REPLAY with no valid root: info " + std::to_string(b.rpl_info()));
      if (b.fmt_starts() != 1) b.Fail("no format after REPLAY found no root");
    }
  }
  Finish("replay_roots", b, info + " cycles=" + std::to_string(b.cycle()));
}

// Rebuild after a cut: rounds under traffic with FLUSHes (and program
// failures when asked), a cut at a random point, REPLAY, the map region
// against the map rebuilt from NAND by the formats' rules, then traffic, a
// round and the usual recovery check on top of the rebuilt map.
void TestReplayRebuild(const std::string& name, uint64_t seed, double p_fail, int cuts_in_replay) {
  Knobs k;
  k.p_result = 0.3;
  k.p_arec = 0.001;
  k.p_srec = 0.001;
  k.p_cfg = 0.0002;
  k.p_map_ready = 0.7;
  k.p_force = 0.0002;
  k.p_fail = p_fail;
  Bench b(name, seed, k, g_argc, g_argv);
  b.Reset(4);
  std::string info;
  std::vector<uint32_t> image;
  uint32_t root_seq = 0;
  uint64_t walked = 0, replay_cycles = 0;
  if (FormatWithModel(b, 2, 20)) {
    for (int r = 0; r < 2 && !b.failed(); ++r) {
      for (int i = 0; i < 20000; ++i) b.Cycle();
      RunRound(b, 3000000, nullptr);
      b.PickHotGroups(10 + 10 * r);
    }
    uint64_t run = 20000 + seeded_below(seed, 30000);
    for (uint64_t i = 0; i < run && !b.failed(); ++i) b.Cycle();
  }
  if (!b.failed() && b.ExpectedAfterCut(&image, &root_seq, &walked)) {
    // no host traffic before REPLAY completes
    b.Reset(3);
    b.generate = false;
    b.side_records = false;
    b.allow_replay_map = true;
    // cuts in mid-REPLAY: nothing was written, so the next REPLAY starts over
    for (int c = 0; c < cuts_in_replay && !b.failed(); ++c) {
      b.RequestReplay(2u << 20);
      uint64_t at = 2000 + seeded_below(seed + c, 200000);
      for (uint64_t i = 0; i < at && !b.failed() && !b.replay_done(); ++i) b.Cycle();
      if (b.replay_done()) break;
      b.Reset(3);
      b.allow_replay_map = true;
    }
    uint64_t c0 = b.cycle();
    if (RunReplay(b, 2u << 20, 40000000)) {
      replay_cycles = b.cycle() - c0;
      uint32_t want = (0x10u << 24) | (root_seq & 0xffffff);
      if (b.rpl_status() != 0) b.Fail("REPLAY status " + std::to_string(b.rpl_status()));
      if (!b.failed() && b.rpl_info() != want) {
        char buf[96];
        std::snprintf(buf, sizeof buf, "completion info %08x, expected %08x", b.rpl_info(), want);
        b.Fail(buf);
      }
      if (std::getenv("JRNL_RPL_DEBUG"))
        std::printf("rebuild: raw_writes=%llu unmaps=%llu map_beats=%llu unit_reads=%d walked=%llu\n",
                    static_cast<unsigned long long>(b.replay_raw_writes_), static_cast<unsigned long long>(b.replay_unmaps_),
                    static_cast<unsigned long long>(b.replay_map_beats_), b.unit_reads(),
                    static_cast<unsigned long long>(walked));
      if (!b.failed()) b.CheckMapRegion(image, CoveredExtents(2u << 20));
      if (!b.failed()) b.CheckLoads(image);
      if (!b.failed()) b.CheckP2l(image);
    }
    b.allow_replay_map = false;
    b.generate = true;
    b.side_records = true;
    if (!b.failed()) {
      b.RestartMapModel(image);
      for (int i = 0; i < 20000; ++i) b.Cycle();
      RunRound(b, 3000000, nullptr);
      for (int i = 0; i < 5000; ++i) b.Cycle();
    }
  }
  info = "root_seq=" + std::to_string(root_seq) + " units_walked=" + std::to_string(walked) +
         " replay_cycles=" + std::to_string(replay_cycles) + " unit_reads=" +
         std::to_string(b.unit_reads()) + " rcnt=" + std::to_string(b.rcnt_msgs()) +
         " summaries=" + std::to_string(b.summary_loads()) + " p2l_sbs=" + std::to_string(b.p2l_sbs_) +
         " p2l_words=" + std::to_string(b.p2l_words_);
  FinishRecover(name, b, info);
}

void TestCkptStream(uint64_t seed) {
  Knobs k;
  k.p_result = 0.5;
  k.p_others_ready = 1.0;
  k.p_jal_ready = 1;
  k.p_aw_ready = 1;
  k.p_w_ready = 1;
  k.p_map_ready = 1;
  k.tprog_min = 2000;
  k.tprog_max = 4000;
  k.p_cfg = 0.00002;
  Bench b("ckpt_stream", seed, k, g_argc, g_argv);
  b.Reset(4);
  std::string extra;
  if (FormatWithModel(b, 2, 64)) {
    for (int i = 0; i < 20000; ++i) b.Cycle();
    uint64_t rec0 = b.record_results(), c0 = b.cycle();
    uint64_t cycles = 0;
    RunRound(b, 3000000, &cycles);
    double rate = static_cast<double>(b.record_results() - rec0) / static_cast<double>(b.cycle() - c0);
    if (!b.failed() && rate < 0.1) b.Fail("record rate during the round " + std::to_string(rate));
    // rounds that the journal length starts on its own
    b.SetCheckpointLength(20000);
    int roots0 = b.roots_done();
    uint64_t end = b.cycle() + 3000000;
    while (!b.failed() && b.cycle() < end && b.roots_done() < roots0 + 2) b.Cycle();
    if (!b.failed() && b.roots_done() < roots0 + 2) b.Fail("length-started rounds did not finish");
    b.SetCheckpointLength(0);
    char buf[160];
    std::snprintf(buf, sizeof buf, "round_cycles=%llu record_rate=%.3f auto_roots=%d",
                  static_cast<unsigned long long>(cycles), rate, b.roots_done() - roots0);
    extra = buf;
  }
  FinishRecover("ckpt_stream", b, extra);
}

void TestCkptAlternation(uint64_t seed) {
  Knobs k;
  k.p_result = 0.2;
  Bench b("ckpt_alternation", seed, k, g_argc, g_argv);
  b.Reset(4);
  b.SetGeomPages(3);
  uint64_t longest = 0;
  if (FormatWithModel(b, 1, 8)) {
    for (int r = 0; r < 8 && !b.failed(); ++r) {
      for (int i = 0; i < 3000; ++i) b.Cycle();
      uint64_t cycles = 0;
      RunRound(b, 3000000, &cycles);
      longest = std::max(longest, cycles);
      b.PickHotGroups(4);
    }
  }
  // roots alternate between the two lowest candidates
  const auto& dies = b.root_dies();
  for (size_t i = 0; i < dies.size() && !b.failed(); ++i)
    if (dies[i] != static_cast<int>(i % 2)) b.Fail("root " + std::to_string(i) + " went to die " +
                                                  std::to_string(dies[i]));
  if (!b.failed() && b.full_erases() < 2) b.Fail("no full candidate was erased");
  FinishRecover("ckpt_alternation", b,
                "roots=" + std::to_string(dies.size()) + " erases=" + std::to_string(b.erases_seen()) +
                    " full_erases=" + std::to_string(b.full_erases()) +
                    " longest_round=" + std::to_string(longest));
}

void TestCkptRootFail(uint64_t seed) {
  Knobs k;
  k.p_result = 0.2;
  Bench b("ckpt_root_fail", seed, k, g_argc, g_argv);
  b.Reset(4);
  b.SetGeomPages(3);
  std::string seq;
  if (FormatWithModel(b, 1, 8)) {
    // the second root goes to die 1, fails there and moves to die 2
    b.FailNextRootProgram(1);
    for (int r = 0; r < 6 && !b.failed(); ++r) {
      if (r == 3) b.FailNextErase(0);
      for (int i = 0; i < 3000; ++i) b.Cycle();
      RunRound(b, 3000000, nullptr);
    }
    for (int d : b.root_dies()) seq += std::to_string(d);
    // 0 format root, 1 fails, 2 replaces it, then 0 and 2 alternate; die 0 fails
    // its erase once full, so die 3 takes its place
    if (!b.failed() && seq.compare(0, 5, "01202") != 0) b.Fail("root dies " + seq);
    if (!b.failed() && seq.find('3') == std::string::npos) b.Fail("no replacement after the erase failure " + seq);
  }
  FinishRecover("ckpt_root_fail", b, "root_dies=" + seq);
}

// A single good candidate takes every root until its block is full. The
// block then holds the newest root, so it must not be erased and the round
// ends FATAL (the root rules of the journal unit).
void TestCkptSingleRoot(uint64_t seed) {
  Knobs k;
  k.p_result = 0.2;
  Bench b("ckpt_single_root", seed, k, g_argc, g_argv);
  b.Reset(4);
  b.SetGeomPages(3);
  b.SetGeomDies(1);
  // the stream takes superblocks of 64 pages, so a NEXT_MAP_SB lands ahead of the superblock it
  // names, as bft_alloc keeps it on the geometries that it supports
  b.stream_pages = 64;
  std::string seq;
  int fatal_round = -1;
  if (FormatWithModel(b, 1, 8)) {
    for (int r = 0; r < 4 && !b.failed(); ++r) {
      for (int i = 0; i < 3000; ++i) b.Cycle();
      int before = b.ckpt_roots();
      b.RequestCheckpoint();
      uint64_t start = b.cycle();
      while (b.ckpt_roots() == before && !b.failed() && b.cycle() - start < 3000000) b.Cycle();
      if (b.ckpt_roots() == before) {
        b.Fail("round " + std::to_string(r) + " did not finish");
        break;
      }
      uint32_t status = b.ckpt_root_info() >> 28;
      if (status == 6 && fatal_round < 0) fatal_round = r;
      if (status != 0 && status != 6) b.Fail("root status " + std::to_string(status));
    }
    for (int i = 0; i < 10000; ++i) b.Cycle();
    for (int d : b.root_dies()) seq += std::to_string(d);
    // the format root and two more fill the three pages, so the third round fails
    if (!b.failed() && seq != "000") b.Fail("root dies " + seq);
    if (!b.failed() && fatal_round != 2)
      b.Fail("first FATAL round " + std::to_string(fatal_round) + ", expected 2");
    if (!b.failed() && b.erases_seen() != 1)
      b.Fail("erases " + std::to_string(b.erases_seen()) + ", expected the format erase only");
  }
  Finish("ckpt_single_root", b,
         "root_dies=" + seq + " erases=" + std::to_string(b.erases_seen()) +
             " fatal_round=" + std::to_string(fatal_round));
}

// A cut in mid-round, then REPLAY, twice: each REPLAY rebuilds from the
// newest root, which the cut round did not replace.
bool CutAndRebuild(Bench& b, uint32_t capacity) {
  std::vector<uint32_t> image;
  uint32_t root_seq = 0;
  uint64_t walked = 0;
  if (!b.ExpectedAfterCut(&image, &root_seq, &walked)) return false;
  b.Reset(3);
  b.generate = false;
  b.side_records = false;
  b.allow_replay_map = true;
  if (RunReplay(b, capacity, 40000000)) {
    if (b.rpl_status() != 0 || b.rpl_info() != ((0x10u << 24) | (root_seq & 0xffffff)))
      b.Fail("REPLAY after a cut: info " + std::to_string(b.rpl_info()) + ", root " + std::to_string(root_seq));
    if (!b.failed()) b.CheckMapRegion(image, CoveredExtents(capacity));
    if (!b.failed()) b.CheckLoads(image);
    if (!b.failed()) b.CheckP2l(image);
    b.RestartMapModel(image);
  }
  b.allow_replay_map = false;
  b.generate = true;
  b.side_records = true;
  return !b.failed();
}

void TestCkptReset(uint64_t seed) {
  Knobs k;
  k.p_result = 0.3;
  k.p_force = 0.0002;
  Bench b("ckpt_reset", seed, k, g_argc, g_argv);
  b.Reset(4);
  std::mt19937_64 rng(seed);
  if (FormatWithModel(b, 1, 12)) {
    for (int cut = 0; cut < 2 && !b.failed(); ++cut) {
      for (int i = 0; i < 5000; ++i) b.Cycle();
      b.RequestCheckpoint();
      uint64_t at = 500 + rng() % (cut == 0 ? 2000 : 30000);
      for (uint64_t i = 0; i < at && !b.failed(); ++i) b.Cycle();
      CutAndRebuild(b, 1u << 20);
    }
  }
  if (!b.failed()) {
    for (int i = 0; i < 5000; ++i) b.Cycle();
    RunRound(b, 3000000, nullptr);
  }
  FinishRecover("ckpt_reset", b, "cuts=2");
}

// Closed map/journal superblocks beyond MJ_RECLAIM are reclaimed oldest first
// and erased on release. Cuts at random points, each followed by a REPLAY that
// must rebuild from what NAND still holds, then recovery.
void TestMjReclaim(uint64_t seed) {
  Knobs k;
  k.p_result = 0.3;
  k.p_cfg = 0.00002;
  k.p_arec = 0.0005;
  k.p_srec = 0.0005;
  Bench b("mj_reclaim", seed, k, g_argc, g_argv);
  b.Reset(4);
  b.SetGeomPages(8);
  b.mj_closes = true;
  b.SetMjReclaim(1);
  std::mt19937_64 rng(seed);
  std::string extra;
  size_t most_closed = 0;
  if (FormatWithModel(b, 1, 12)) {
    b.SetCheckpointLength(4000);
    for (int cut = 0; cut < 2 && !b.failed(); ++cut) {
      int want = b.mj_released_ + 3;
      uint64_t end = b.cycle() + 4000000;
      while (!b.failed() && b.cycle() < end && b.mj_released_ < want) {
        b.Cycle();
        if (b.cycle() % 20000 == 0) {
          if (b.cycle() % 100000 == 0) b.PickHotGroups(12);
          if (std::getenv("JRNL_MJ_DEBUG"))
            std::printf("mj: cycle=%llu positions=%zu closed=%zu released=%d roots=%d %s\n",
                        static_cast<unsigned long long>(b.cycle()), b.stream_size(), b.mj_closed(),
                        b.mj_released_, b.roots_done(), b.stream_mix().c_str());
        }
        most_closed = std::max(most_closed, b.mj_closed());
      }
      if (!b.failed() && b.mj_released_ < want)
        b.Fail("only " + std::to_string(b.mj_released_) + " map/journal superblocks released");
      uint64_t at = rng() % 150000;
      for (uint64_t i = 0; i < at && !b.failed(); ++i) b.Cycle();
      CutAndRebuild(b, 1u << 20);
      b.SetCheckpointLength(4000);
    }
  }
  // the register bound once the rounds have caught up: one closed superblock
  // plus the one whose reclaim may be running
  if (!b.failed()) {
    b.SetCheckpointLength(0);
    uint64_t end = b.cycle() + 2000000;
    while (!b.failed() && b.cycle() < end && b.mj_closed() > 1) b.Cycle();
    if (!b.failed() && b.mj_closed() > 1)
      b.Fail(std::to_string(b.mj_closed()) + " closed map/journal superblocks left, register 1");
  }
  extra = "released=" + std::to_string(b.mj_released_) + " most_closed=" + std::to_string(most_closed);
  FinishRecover("mj_reclaim", b, extra);
}

// The stream enters superblocks that no NEXT_MAP_SB names, or whose NEXT_MAP_SB lands in the
// superblock it names, on 32-unit stripes and 256-unit superblocks under traffic with FLUSHes. The
// durable count must never pass what the walk from the newest root on NAND reaches. With no other
// trigger a round must start by itself for an entry that no record names, and a cut while the
// count is held must rebuild from what the older root reaches. The last steps add rounds started
// by CKPT_LENGTH. Then everything must become durable and recover.
void TestReachHold(uint64_t seed) {
  Knobs k;
  k.p_result = 0.3;
  k.p_arec = 0.001;
  k.p_srec = 0.001;
  k.p_cfg = 0.0002;
  k.p_map_ready = 0.7;
  k.p_force = 0.002;
  Bench b("reach_hold", seed, k, g_argc, g_argv);
  b.Reset(4);
  b.SetGeomDies(2);
  b.SetGeomPages(8);
  b.reach_check = true;
  std::mt19937_64 rng(seed);
  uint64_t auto_rounds = 0, held_cycles = 0;
  int cuts = 0;
  if (FormatWithModel(b, 1, 4)) {
    for (int step = 0; step < 6 && !b.failed(); ++step) {
      if (step == 3) b.SetCheckpointLength(3000);
      // the superblock after the one the stream is in names its successor late or not at all
      uint32_t sb = b.StreamSuperblock() + 1;
      bool late = step % 2 == 1;
      if (late) b.late_named_.insert(sb);
      else b.unnamed_.insert(sb);
      uint64_t rounds = b.rounds_seen();
      uint64_t end = b.cycle() + 3000000;
      while (!b.failed() && b.cycle() < end && b.StreamSuperblock() <= sb + 1) {
        b.Cycle();
        if (b.cycle() % 20000 == 0) b.PickHotGroups(4);
      }
      if (!b.failed() && b.StreamSuperblock() <= sb + 1) b.Fail("the stream never left superblock " + std::to_string(sb));
      // a cut in the middle of the hold of one entry: REPLAY rebuilds from the root before it
      if (!b.failed() && step == 2) {
        uint64_t at = b.cycle() + rng() % 3000;
        while (!b.failed() && b.cycle() < at) b.Cycle();
        ++cuts;
        CutAndRebuild(b, 1u << 20);
        continue;
      }
      // the held count catches up once a round has written its root
      uint64_t c0 = b.cycle();
      uint32_t target = b.append_count();
      auto caught_up = [&] { return static_cast<int32_t>(b.durable_count() - target) >= 0; };
      end = b.cycle() + 3000000;
      while (!b.failed() && b.cycle() < end && !caught_up()) b.Cycle();
      if (!b.failed() && !caught_up())
        b.Fail("the durable count never caught up after superblock " + std::to_string(sb + 1));
      held_cycles += b.cycle() - c0;
      if (step < 3 && !late && b.rounds_seen() == rounds)
        b.Fail("no round started for an entry that no NEXT_MAP_SB names");
      auto_rounds += b.rounds_seen() - rounds;
    }
  }
  FinishRecover("reach_hold", b,
                "rounds=" + std::to_string(auto_rounds) + " cuts=" + std::to_string(cuts) +
                    " held=" + std::to_string(held_cycles) + " reach_checks=" + std::to_string(b.reach_checks_));
}

// Map page fills under journal traffic and a checkpoint round, then recovery
void TestXfill(uint64_t seed) {
  Knobs k;
  k.p_result = 0.3;
  k.p_arec = 0.001;
  k.p_srec = 0.001;
  k.p_cfg = 0.0002;
  k.p_force = 0.0002;
  Bench b("xfill", seed, k, g_argc, g_argv);
  b.Reset(4);
  std::mt19937_64 rng(seed);
  // extent, first page, end page
  std::vector<std::array<uint32_t, 3>> fills = {
      {0, 0, 1}, {5, 3, 17}, {2047, 1000, 1024}, {1, 0, 1024}, {300, 1023, 1024}, {2, 0, 2}};
  for (int i = 0; i < 10; ++i) {
    uint32_t e = static_cast<uint32_t>(rng() % 2048);
    uint32_t f = static_cast<uint32_t>(rng() % 1024);
    uint32_t n = f + 1 + static_cast<uint32_t>(rng() % std::min<uint32_t>(40, 1024 - f));
    fills.push_back({e, f, n});
  }
  uint64_t beats = 0;
  bool round_asked = false;
  if (FormatWithModel(b, 2, 20)) {
    for (int i = 0; i < 5000; ++i) b.Cycle();
    for (size_t f = 0; f < fills.size() && !b.failed(); ++f) {
      b.RequestFill(fills[f][0], fills[f][1], fills[f][2]);
      // the fill runs on to the end of the group of 16 pages that holds page end - 1
      beats += 128ull * (((fills[f][2] + 15) & ~15u) - fills[f][1]);
      // a checkpoint round shares the write port with the second fill
      if (f == 1 && !round_asked) {
        b.RequestCheckpoint();
        round_asked = true;
      }
      uint64_t limit = b.cycle() + 1000000;
      while (!b.fill_idle() && !b.failed() && b.cycle() < limit) b.Cycle();
      if (!b.fill_idle()) b.Fail("fill never done");
      for (uint64_t i = 0, gap = rng() % 50; i < gap; ++i) b.Cycle();
    }
    uint64_t limit = b.cycle() + 3000000;
    while (b.ckpt_roots() == 0 && !b.failed() && b.cycle() < limit) b.Cycle();
    if (b.ckpt_roots() == 0) b.Fail("round did not finish");
  }
  if (!b.failed() && b.fills_done() != static_cast<int>(fills.size()))
    b.Fail("fills done " + std::to_string(b.fills_done()));
  if (!b.failed() && b.fill_beats() != beats)
    b.Fail("fill beats " + std::to_string(b.fill_beats()) + " expected " + std::to_string(beats));
  FinishRecover("xfill", b,
                "fills=" + std::to_string(b.fills_done()) + " beats=" +
                    std::to_string(b.fill_beats()) +
                    " longest_fill=" + std::to_string(b.longest_fill()) + " " + Stats(b));
}

// A full-extent fill beside a record stream at one map set every 4 cycles:
// the journal keeps its rate and never holds the result stream for long
void TestXfillRate(uint64_t seed) {
  Knobs k;
  k.fixed_rate = true;
  k.p_others_ready = 1.0;
  k.p_cfg = 0;
  k.p_arec = 0;
  k.p_srec = 0;
  k.p_jal_ready = 1;
  k.p_aw_ready = 1;
  k.p_w_ready = 1;
  k.tprog_min = 8000;
  k.tprog_max = 8000;
  k.group_timeout = 1000000;
  Bench b("xfill_rate", seed, k, g_argc, g_argv);
  b.Reset(4);
  for (int i = 0; i < 20000; ++i) b.Cycle();
  uint64_t rec0 = b.record_results(), c0 = b.cycle();
  b.RequestFill(9, 0, 1024);
  uint64_t limit = b.cycle() + 1000000;
  while (!b.fill_idle() && !b.failed() && b.cycle() < limit) b.Cycle();
  if (!b.fill_idle()) b.Fail("fill never done");
  uint64_t fill_cycles = b.cycle() - c0;
  double rate = static_cast<double>(b.record_results() - rec0) / static_cast<double>(fill_cycles);
  if (!b.failed() && rate < 0.2495) b.Fail("record rate during the fill " + std::to_string(rate));
  if (!b.failed() && b.max_backlog() > 8)
    b.Fail("result backlog reached " + std::to_string(b.max_backlog()));
  b.Drain(400000);
  char buf[200];
  std::snprintf(buf, sizeof buf,
                "fill_cycles=%llu (131072 beats) rate=%.4f max_backlog=%llu stall_cycles=%llu",
                static_cast<unsigned long long>(fill_cycles), rate,
                static_cast<unsigned long long>(b.max_backlog()),
                static_cast<unsigned long long>(b.stall_cycles()));
  Finish("xfill_rate", b, buf);
}

}  // namespace

int main(int argc, char** argv) {
  g_argc = argc;
  g_argv = argv;
  std::string only;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+test=", 6) == 0) only = argv[i] + 6;
  }
  auto want = [&](const std::string& n) { return only.empty() || only == n; };

  if (want("records_basic")) {
    Knobs k;
    k.p_cfg = 0;
    k.p_arec = 0;
    k.p_srec = 0;
    k.p_jal_ready = 1;
    k.p_aw_ready = 1;
    k.p_w_ready = 1;
    k.p_others_ready = 1;
    TestRecords("records_basic", 1, k, 100000);
  }
  if (want("records_random")) {
    for (uint64_t seed = 11; seed < 14; ++seed) {
      Knobs k;
      k.p_result = 0.6;
      k.p_force = 0.0003;
      k.p_foreign = 0.2;
      k.p_others_ready = 0.7;
      k.p_jal_ready = 0.3;
      k.p_aw_ready = 0.4;
      k.p_w_ready = 0.5;
      k.b_delay_max = 60;
      TestRecords("records_random_s" + std::to_string(seed), seed, k, 150000);
    }
  }
  if (want("program_fail")) {
    for (uint64_t seed = 21; seed < 24; ++seed) {
      Knobs k;
      k.p_result = 0.5;
      k.p_force = 0.0005;
      k.p_fail = 0.08;
      k.p_foreign = 0.1;
      k.group_units = 4;
      k.tprog_min = 200;
      k.tprog_max = 6000;
      TestRecords("program_fail_s" + std::to_string(seed), seed, k, 150000);
    }
  }
  if (want("config_force")) {
    Knobs k;
    k.p_result = 0.4;
    k.p_cfg = 0.002;
    k.p_arec = 0.005;
    k.p_srec = 0.005;
    k.tprog_min = 1000;
    k.tprog_max = 8000;
    TestRecords("config_force", 31, k, 150000);
  }
  if (want("flush_latency")) TestFlushLatency(41);
  if (want("throughput")) TestThroughput(51);
  if (want("format")) {
    TestFormat("format_1extent", 61, 300000, false);
    TestFormat("format_2extent", 62, (1u << 20) + 1, false);
    TestFormat("format_empty", 63, 0, false);
  }
  if (want("format_cut")) TestFormat("format_cut", 64, 1u << 20, true);
  if (want("reset_mid")) TestResetMid(71);
  if (want("checkpoint_start")) TestCheckpointStart(81);
  if (want("ckpt_round")) {
    TestCkptRound("ckpt_round_s91", 91);
    TestCkptRound("ckpt_round_s92", 92);
  }
  if (want("ckpt_stream")) TestCkptStream(101);
  if (want("ckpt_above_capacity")) TestCkptAboveCapacity(103);
  if (want("ddr_error")) TestDdrError(161);
  if (want("replay_roots")) TestReplayRoots(171);
  if (want("replay_rebuild")) {
    TestReplayRebuild("replay_rebuild_cut_s181", 181, 0.0, 2);
    TestReplayRebuild("replay_rebuild_fail_s182", 182, 0.05, 0);
  }
  if (want("ckpt_alternation")) TestCkptAlternation(111);
  if (want("ckpt_root_fail")) TestCkptRootFail(121);
  if (want("ckpt_single_root")) TestCkptSingleRoot(125);
  if (want("ckpt_reset")) TestCkptReset(131);
  if (want("xfill")) TestXfill(141);
  if (want("mj_reclaim")) TestMjReclaim(191);
  if (want("reach_hold")) TestReachHold(201);
  if (want("xfill_rate")) TestXfillRate(151);

  std::printf("jrnl unit tests: %s\n", g_fail ? "FAIL" : "PASS");
  return g_fail ? 1 : 0;
}
