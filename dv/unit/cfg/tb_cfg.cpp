// Unit testbench of bft_cfg against a transaction-level model of the config queue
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
  OP_REPLAY = 8
};
enum CfgStatus : uint8_t {
  CS_OK = 0,
  CS_BAD_OP = 1,
  CS_BAD_ARG = 2,
  CS_NO_CAPACITY = 3,
  CS_UNSUPPORTED = 4,
  CS_BAD_STATE = 5,
  CS_FATAL = 6
};
enum XlatStatus : uint8_t { XS_OK = 0, XS_NS_INACTIVE = 2, XS_LBA_RANGE = 3 };
constexpr int kExtents = 2048;
constexpr int kNamespaces = 32;
constexpr int kRecConfig = 6;
constexpr int kPagesPerExtent = 1024;

struct Namespace {
  bool active = false;
  uint32_t size = 0;
  int base = 0;  // first entry in the packed extent table
  std::vector<int> extents;
};

struct Config {
  Namespace ns[kNamespaces];
  std::vector<int> packed;  // extent table, namespaces in creation order
};

// map pages of extent j (of n) that a namespace of size units needs
int pages_needed(uint32_t size, size_t j, size_t n) {
  if (j + 1 < n) return kPagesPerExtent;
  uint32_t rem = size & 0xFFFFFu;
  if (rem == 0) return kPagesPerExtent;
  return int((rem + 1023) >> 10);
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
};

struct Commit {
  uint64_t record;
  std::shared_ptr<Config> config;
  bool smap;
  uint8_t stream;
  uint8_t slot;
  uint16_t seq;
  std::vector<std::pair<int, int>> pages;  // extent, map pages its namespace needs
};

struct XlatCheck {
  uint64_t due;
  uint8_t status;
  uint32_t gmi_first;
  uint32_t gmi_last;
};

// reference model: processes operations in queue order
class Model {
 public:
  std::shared_ptr<Config> committed = std::make_shared<Config>();
  bool free_ext[kExtents];
  int free_count = kExtents;
  uint64_t total = 0;
  bool io_enable = false;
  bool fatal = false;
  uint8_t epoch = 0;
  uint32_t capacity = 0x78000000u;

  Model() { reset(); }

  void reset() {
    committed = std::make_shared<Config>();
    for (bool &f : free_ext) f = true;
    free_count = kExtents;
    total = 0;
    io_enable = false;
    fatal = false;
    epoch = 0;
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
      case OP_NS_CREATE: {
        if (!io_enable) {
          c.status = CS_BAD_STATE;
        } else if (committed->ns[d.ns].active || d.arg0 == 0) {
          c.status = CS_BAD_ARG;
        } else {
          uint64_t need = (uint64_t(d.arg0) + (1u << 20) - 1) >> 20;
          if (total + d.arg0 > capacity || need > uint64_t(free_count)) {
            c.status = CS_NO_CAPACITY;
          } else {
            auto next = std::make_shared<Config>(*committed);
            Namespace &n = next->ns[d.ns];
            n.active = true;
            n.size = d.arg0;
            n.extents.clear();
            n.base = int(next->packed.size());
            for (int e = 0; e < kExtents && n.extents.size() < need; e++) {
              if (free_ext[e]) {
                free_ext[e] = false;
                n.extents.push_back(e);
                next->packed.push_back(e);
              }
            }
            free_count -= int(need);
            total += d.arg0;
            epoch++;
            Commit m{record(d, d.arg0 & 0x7FFFFFFFu), next, false, 0, 0, d.seq, {}};
            for (size_t j = 0; j < n.extents.size(); j++)
              m.pages.push_back({n.extents[j], pages_needed(d.arg0, j, n.extents.size())});
            commits.push_back(m);
            committed = next;
            c.info = epoch;
            c.needs_durable = true;
          }
        }
        break;
      }
      case OP_STREAM_MAP: {
        if (!io_enable) {
          c.status = CS_BAD_STATE;
        } else if (d.arg0 >= 16 || d.arg1 >= 4) {
          c.status = CS_BAD_ARG;
        } else {
          epoch++;
          uint32_t arg = ((d.arg0 & 15u) << 2) | (d.arg1 & 3u);
          commits.push_back(
              {record(d, arg), committed, true, uint8_t(d.arg0), uint8_t(d.arg1), d.seq, {}});
          c.info = epoch;
          c.needs_durable = true;
        }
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
      case OP_NS_RESIZE:
      case OP_NS_DELETE:
      case OP_GC_TUNE:
      case OP_DIE_RETIRE:
        c.status = CS_UNSUPPORTED;
        break;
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

  bool ok() {
    if (error.empty() && Verilated::threadContextp()->errorCount() != errors_before)
      fail("assertion failed");
    return error.empty();
  }

  void fail(const std::string &why) {
    if (error.empty()) error = "cycle " + std::to_string(cycle) + ": " + why;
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
    }
    dut->rst_n = 1;
    model.reset();
    model.capacity = dut->reg_user_capacity;
    to_send.clear();
    expected.clear();
    commits.clear();
    xlat_pipe.clear();
    seconds.clear();
    cur = model.committed;
    prev = cur;
    bank = false;
    epoch = 0;
    flip_cycle = 0;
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
    clear_marks();
    set_counts(append);
  }

  bool idle() const {
    return to_send.empty() && !sending && expected.empty() && commits.empty() &&
           seconds.empty() && ckpt_state == 0 && !fill_open;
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

  std::mt19937_64 rng;
  Model model;
  std::unique_ptr<Vbft_cfg> dut;

 private:
  int errors_before = 0;
  std::deque<Desc> to_send;
  std::deque<Completion> expected;
  std::deque<Commit> commits;
  std::deque<XlatCheck> xlat_pipe;
  std::deque<std::pair<uint16_t, uint32_t>> seconds;  // seq, root info
  std::shared_ptr<Config> cur;
  std::shared_ptr<Config> prev;
  bool bank = false;
  uint8_t epoch = 0;
  uint64_t flip_cycle = 0;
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

  // one clock cycle: drive, sample, check, clock
  void step() {
    // config queue
    if (!sending && !to_send.empty() && coin(p_cfg_valid)) {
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
    dut->rpl_done_valid = (rpl_state == 2 && cycle >= rpl_due);
    dut->rpl_done_status = replay_status;
    dut->ckpt_req_ready = coin(0.5);
    bool start_now = (ckpt_state == 2 && cycle >= ckpt_due);
    bool root_now = root_pending && cycle >= root_due && int32_t(durable - root_after) >= 0;
    dut->ckpt_root_valid = root_now;
    dut->ckpt_root_info = 0xA5000000u | root_seq;

    // fill responder: one fill at a time, done after a random latency
    bool fill_done_now = fill_open && cycle >= fill_due;
    dut->xfill_ready = !fill_open && coin(p_fill_ready);
    dut->xfill_done = fill_done_now;

    // snapshot requester: valid held until done, low for 1 to 3 cycles after
    if (!cs_valid && cs_gap == 0 && coin(p_csnap)) {
      cs_valid = true;
      cs_since = cycle;
      uint32_t k = range(0, 19);
      if (k < 7) cs_addr = range(0, 31);
      else if (k < 19) cs_addr = 32 + range(0, kExtents - 1);
      else cs_addr = range(32 + kExtents, 4095);
    }
    if (cs_gap > 0) cs_gap--;
    dut->csnap_valid = cs_valid;
    dut->csnap_addr = cs_valid ? cs_addr : range(0, 4095);

    // translation request
    bool xv = coin(p_xlat);
    bool in_window = have_flip && (cycle == flip_cycle + 1 || cycle == flip_cycle + 2);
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
    sample_clean(fill_done_now);

    dut->clk = 1;
    dut->eval();
    cycle++;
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

  void sample(bool xv, bool xb, uint8_t ns, uint32_t first, uint32_t last, bool start_now,
              bool root_now, bool ckpt_fire) {
    // epoch and bank follow the model
    if (dut->cfg_epoch != epoch) fail("cfg_epoch " + std::to_string(dut->cfg_epoch) +
                                      " expected " + std::to_string(epoch));
    if (bool(dut->cfg_bank) != bank) fail("cfg_bank differs from the model");
    if (bool(dut->cfg_io_enable) != io_enable_model) fail("cfg_io_enable differs");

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

    // descriptor handshake
    if (sending && dut->s_cfg_ready) {
      Desc d = to_send.front();
      to_send.pop_front();
      sending = false;
      uint8_t rs = replay_status;
      Completion c = model.process(d, commits, rs);
      expected.push_back(c);
    }

    // stream map pulse
    bool smap_due = smap_expect && cycle == smap_expect_cycle;
    if (bool(dut->smap_wr_valid) != smap_due) fail("smap_wr_valid timing");
    if (smap_due) {
      if (dut->smap_wr_stream != smap_stream || dut->smap_wr_slot != smap_slot)
        fail("smap_wr fields");
      smap_expect = false;
    }

    // journal model: durable trails append
    uint32_t append_next = append;
    if (target_pending) {
      durable_target = append;
      durable_target_valid = true;
      target_pending = false;
    }

    // config record
    if (dut->cfgrec_valid) {
      if (commits.empty()) {
        fail("unexpected config record");
      } else {
        const Commit &m = commits.front();
        if (dut->cfgrec_data != m.record) {
          char buf[96];
          snprintf(buf, sizeof buf, "record %016llx expected %016llx",
                   (unsigned long long)dut->cfgrec_data, (unsigned long long)m.record);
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
          if (m.smap) {
            smap_expect = true;
            smap_expect_cycle = cycle + 1;
            smap_stream = m.stream;
            smap_slot = m.slot;
          }
          commits.pop_front();
          commits_seen++;
          append_next += 1;
          target_pending = true;  // append count shows the record from the next cycle
        }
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
      rpl_due = cycle + range(3, 40);
    }
    if (rpl_state == 2 && dut->rpl_done_valid) {
      rpl_state = 0;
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
      if (!commits.empty()) {
        for (const auto &pg : commits.front().pages)
          if (pg.first == e) want = pg.second;
      }
      if (want < 0) {
        fail("fill of extent " + std::to_string(e) + ", which the create in progress did not take");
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

  static uint64_t ns_entry(const Config &c, int n) {
    const Namespace &x = c.ns[n];
    if (!x.active) return 0;
    return (1ull << 63) | (uint64_t(x.extents.size()) << 44) | (uint64_t(x.base) << 32) | x.size;
  }

  void check_csnap(uint32_t addr, uint64_t v) {
    char buf[160];
    if (addr < 32) {
      if (v != ns_entry(*cur, int(addr)) && v != ns_entry(*prev, int(addr))) {
        snprintf(buf, sizeof buf, "config snapshot of namespace %u is %016llx, expected %016llx",
                 addr, (unsigned long long)v, (unsigned long long)ns_entry(*cur, int(addr)));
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
    if (i < cur->packed.size() && ext != uint32_t(cur->packed[i])) {
      snprintf(buf, sizeof buf, "config snapshot extent entry %u is %u, expected %d", i, ext,
               cur->packed[i]);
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

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  // assertion failures are counted per test instead of stopping the run
  Verilated::threadContextp()->errorLimit(1000000);
  uint64_t seed = 11;
  for (int i = 1; i < argc; i++) {
    std::string a = argv[i];
    if (a.rfind("--seed=", 0) == 0) seed = std::stoull(a.substr(7));
  }
  test_first_cycle(seed + 1);
  test_replay_gating(seed + 2);
  test_create_random(seed + 3, 0x7800000u, "create_capacity_small", 120);
  test_create_random(seed + 4, 0x78000000u, "create_capacity_default", 120);
  test_extent_exhaust(seed + 5);
  test_stream_map(seed + 6);
  test_flip_backpressure(seed + 7);
  test_checkpoint(seed + 8);
  test_fatal(seed + 9);
  test_reset_mid_traffic(seed + 10);
  test_clean_marks(seed + 11);
  test_snapshot_port(seed + 12);

  int failed = 0;
  for (const Result &r : results) failed += r.pass ? 0 : 1;
  printf("cfg: %zu tests, %d failed\n", results.size(), failed);
  return failed ? 1 : 0;
}
