// DDR5 controller model: AXI4 slave with latency, backpressure and interleaved responses
#pragma once

#include <deque>
#include <unordered_map>
#include <vector>

#include "common.h"

namespace bft {

struct AxiReq {
  bool awvalid = false;
  unsigned awid = 0;
  uint64_t awaddr = 0;
  unsigned awlen = 0, awsize = 0, awburst = 0;
  bool wvalid = false;
  uint32_t wdata[8] = {};
  uint32_t wstrb = 0;
  bool wlast = false;
  bool bready = false;
  bool arvalid = false;
  unsigned arid = 0;
  uint64_t araddr = 0;
  unsigned arlen = 0, arsize = 0, arburst = 0;
  bool rready = false;
};

struct AxiRsp {
  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  unsigned bid = 0, bresp = 0;
  bool arready = false;
  bool rvalid = false;
  unsigned rid = 0;
  uint32_t rdata[8] = {};
  unsigned rresp = 0;
  bool rlast = false;
};

class Ddr {
 public:
  Ddr(uint64_t seed, unsigned latency, unsigned backpressure);
  void set_latency(unsigned l) { latency_ = l; }
  void set_backpressure(unsigned p) { backpressure_ = p; }
  void set_error_range(uint64_t lo, uint64_t hi) {
    err_lo_ = lo;
    err_hi_ = hi;
  }

  // IDs presented while RVALID or BVALID is low, which a test may vary
  unsigned idle_rid = 0, idle_bid = 0;

  // Outputs for this cycle, then the handshakes seen at the edge
  void drive(AxiRsp& out);
  void edge(const AxiReq& in, const AxiRsp& out, uint64_t now);

  // Direct access for the audit and the channel controllers
  uint32_t read32(uint64_t addr);
  bool has_page(uint64_t addr) const { return mem_.count(addr >> 12) != 0; }
  void write32(uint64_t addr, uint32_t v);
  BlobPtr read_unit(uint64_t unit_addr);
  void write_unit(uint64_t unit_addr, const Blob& b);
  void power_loss(uint64_t seed);
  bool idle() const { return aw_.empty() && reads_.empty() && bq_.empty() && wq_.empty(); }

  struct Stats {
    uint64_t ar = 0, aw = 0, rbeats = 0, wbeats = 0, max_reads = 0;
    uint64_t read_latency_sum = 0;
  } stats;

 private:
  struct Burst {
    uint64_t serial;
    unsigned id;
    uint64_t addr;
    unsigned len;
    unsigned beat = 0;
    uint64_t ready_at;
    uint64_t accepted_at;
    bool error;
  };
  struct BResp {
    unsigned id;
    uint64_t ready_at;
    bool error;
  };
  struct WBeat {
    uint32_t data[8];
    uint32_t strb;
    bool last;
  };
  Blob& page(uint64_t addr);
  void apply_beat(Burst& b, const WBeat& w, uint64_t now);
  bool in_error(uint64_t addr) const { return addr >= err_lo_ && addr < err_hi_; }

  Rng rng_;
  uint64_t seed_;
  unsigned latency_, backpressure_;
  uint64_t err_lo_ = 1, err_hi_ = 0;
  std::unordered_map<uint64_t, std::unique_ptr<Blob>> mem_;
  std::deque<Burst> aw_;
  std::deque<WBeat> wq_;
  std::vector<BResp> bq_;
  std::vector<Burst> reads_;
  // Held responses: once valid is raised it stays with its payload until ready
  bool r_held_ = false;
  uint64_t r_serial_ = 0;
  uint32_t r_data_[8] = {};
  bool b_held_ = false;
  size_t b_index_ = 0;
  uint64_t serial_ = 0;
  uint64_t now_ = 0;
  bool awready_ = false, wready_ = false, arready_ = false;
};

}  // namespace bft
