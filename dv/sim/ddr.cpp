// DDR5 controller model
#include "ddr.h"

#include <algorithm>
#include <cstring>

namespace bft {

namespace {
constexpr unsigned kMaxReads = 64;
constexpr unsigned kMaxWrites = 32;
constexpr unsigned kBeatBytes = 32;
}  // namespace

Ddr::Ddr(uint64_t seed, unsigned latency, unsigned backpressure)
    : rng_(seed ^ 0xDD5), seed_(seed), latency_(latency), backpressure_(backpressure) {}

Blob& Ddr::page(uint64_t addr) {
  uint64_t key = addr >> 12;
  auto it = mem_.find(key);
  if (it != mem_.end()) return *it->second;

  // Memory never written holds noise, so nothing may rely on a cleared DDR
  auto b = std::make_unique<Blob>();
  for (unsigned i = 0; i < kUnitBytes; i += 8) {
    uint64_t v = mix64(seed_ * 0x1000193 + (key << 12) + i);
    memcpy(b->data() + i, &v, 8);
  }
  Blob& ref = *b;
  mem_.emplace(key, std::move(b));
  return ref;
}

uint32_t Ddr::read32(uint64_t addr) {
  uint32_t v;
  memcpy(&v, page(addr).data() + (addr & 0xFFC), 4);
  return v;
}

void Ddr::write32(uint64_t addr, uint32_t v) { memcpy(page(addr).data() + (addr & 0xFFC), &v, 4); }

BlobPtr Ddr::read_unit(uint64_t unit_addr) {
  auto b = std::make_shared<Blob>(page(unit_addr << 12));
  return b;
}

void Ddr::write_unit(uint64_t unit_addr, const Blob& b) { page(unit_addr << 12) = b; }

void Ddr::power_loss(uint64_t seed) {
  seed_ = seed;
  mem_.clear();
  aw_.clear();
  wq_.clear();
  bq_.clear();
  reads_.clear();
  r_held_ = false;
  b_held_ = false;
}

void Ddr::drive(AxiRsp& out) {
  out = AxiRsp();
  out.rid = idle_rid;
  out.bid = idle_bid;
  awready_ = aw_.size() < kMaxWrites && !rng_.percent(backpressure_);
  wready_ = wq_.size() < 64 && !rng_.percent(backpressure_);
  arready_ = reads_.size() < kMaxReads && !rng_.percent(backpressure_);
  out.awready = awready_;
  out.wready = wready_;
  out.arready = arready_;

  // Write response
  if (!b_held_ && !bq_.empty() && !rng_.percent(backpressure_)) {
    // Oldest ready response of a random ID, same-ID responses stay in order
    std::vector<size_t> ok;
    for (size_t i = 0; i < bq_.size(); i++) {
      if (bq_[i].ready_at > now_) continue;
      bool older = false;
      for (size_t j = 0; j < i; j++)
        if (bq_[j].id == bq_[i].id) older = true;
      if (!older) ok.push_back(i);
    }
    if (!ok.empty()) {
      b_index_ = ok[rng_.below(ok.size())];
      b_held_ = true;
    }
  }
  if (b_held_) {
    out.bvalid = true;
    out.bid = bq_[b_index_].id;
    out.bresp = bq_[b_index_].error ? 2 : 0;
  }

  // Read data, interleaving bursts of different IDs
  if (!r_held_ && !reads_.empty() && !rng_.percent(backpressure_)) {
    std::vector<size_t> ok;
    for (size_t i = 0; i < reads_.size(); i++) {
      if (reads_[i].ready_at > now_) continue;
      bool older = false;
      for (size_t j = 0; j < i; j++)
        if (reads_[j].id == reads_[i].id) older = true;
      if (!older) ok.push_back(i);
    }
    if (!ok.empty()) {
      Burst& b = reads_[ok[rng_.below(ok.size())]];
      r_held_ = true;
      r_serial_ = b.serial;
      uint64_t a = (b.addr & ~uint64_t(kBeatBytes - 1)) + uint64_t(b.beat) * kBeatBytes;
      memcpy(r_data_, page(a).data() + (a & 0xFE0), kBeatBytes);
    }
  }
  if (r_held_) {
    for (auto& b : reads_) {
      if (b.serial != r_serial_) continue;
      out.rvalid = true;
      out.rid = b.id;
      memcpy(out.rdata, r_data_, kBeatBytes);
      out.rresp = b.error ? 2 : 0;
      out.rlast = b.beat == b.len;
    }
  }
}

void Ddr::apply_beat(Burst& b, const WBeat& w, uint64_t now) {
  uint64_t a = (b.addr & ~uint64_t(kBeatBytes - 1)) + uint64_t(b.beat) * kBeatBytes;
  Blob& p = page(a);
  const uint8_t* src = reinterpret_cast<const uint8_t*>(w.data);
  for (unsigned i = 0; i < kBeatBytes; i++)
    if ((w.strb >> i) & 1) p[(a & 0xFE0) + i] = src[i];
  if (in_error(a)) b.error = true;
  bool last = b.beat == b.len;
  if (w.last != last)
    g_check.fail("ddr", strf("wlast %d on beat %u of a %u-beat burst at 0x%llx", w.last, b.beat,
                             b.len + 1, (unsigned long long)b.addr));
  b.beat++;
  stats.wbeats++;
  (void)now;
}

void Ddr::edge(const AxiReq& in, const AxiRsp& out, uint64_t now) {
  now_ = now + 1;

  if (in.awvalid && out.awready) {
    if (in.awsize != 5 || in.awburst != 1)
      g_check.fail("ddr", strf("write burst size %u type %u", in.awsize, in.awburst));
    if ((in.awaddr & 0xFFF) + uint64_t(in.awlen + 1) * kBeatBytes > 4096)
      g_check.fail("ddr", strf("write burst at 0x%llx of %u beats crosses 4 KiB",
                               (unsigned long long)in.awaddr, in.awlen + 1));
    Burst b{serial_++, in.awid, in.awaddr, in.awlen, 0, 0, now, in_error(in.awaddr)};
    aw_.push_back(b);
    stats.aw++;
  }
  if (in.wvalid && out.wready) {
    WBeat w;
    memcpy(w.data, in.wdata, sizeof w.data);
    w.strb = in.wstrb;
    w.last = in.wlast;
    wq_.push_back(w);
  }

  // Data beats follow the order of the write addresses
  while (!aw_.empty() && !wq_.empty()) {
    Burst& b = aw_.front();
    apply_beat(b, wq_.front(), now);
    wq_.pop_front();
    if (b.beat > b.len) {
      bq_.push_back({b.id, now + latency_ / 2 + 1, b.error});
      aw_.pop_front();
    }
  }

  if (b_held_ && in.bready) {
    bq_.erase(bq_.begin() + b_index_);
    b_held_ = false;
  }

  if (in.arvalid && out.arready) {
    if (in.arsize != 5 || in.arburst != 1)
      g_check.fail("ddr", strf("read burst size %u type %u", in.arsize, in.arburst));
    if ((in.araddr & 0xFFF) + uint64_t(in.arlen + 1) * kBeatBytes > 4096)
      g_check.fail("ddr", strf("read burst at 0x%llx of %u beats crosses 4 KiB",
                               (unsigned long long)in.araddr, in.arlen + 1));
    reads_.push_back(
        {serial_++, in.arid, in.araddr, in.arlen, 0, now + latency_, now, in_error(in.araddr)});
    stats.ar++;
    stats.max_reads = std::max<uint64_t>(stats.max_reads, reads_.size());
  }

  if (r_held_ && in.rready) {
    for (size_t i = 0; i < reads_.size(); i++) {
      if (reads_[i].serial != r_serial_) continue;
      stats.rbeats++;
      if (reads_[i].beat == 0) stats.read_latency_sum += now - reads_[i].accepted_at;
      if (reads_[i].beat == reads_[i].len)
        reads_.erase(reads_.begin() + i);
      else
        reads_[i].beat++;
      break;
    }
    r_held_ = false;
  }
}

}  // namespace bft
