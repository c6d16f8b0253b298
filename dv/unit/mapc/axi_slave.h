// DDR memory and AXI slave model with per-ID ordering, latency and random backpressure
#pragma once
#include <array>
#include <cstdint>
#include <cstring>
#include <deque>
#include <functional>
#include <random>
#include <unordered_map>
#include <vector>

using Line = std::array<uint32_t, 8>;

// Sparse byte-addressed memory in 32-byte lines. Unwritten lines come from
// a fill function, so a test can give the whole map a known initial content.
struct Memory {
    std::unordered_map<uint64_t, Line> lines;
    std::function<uint32_t(uint64_t)> fill = [](uint64_t) { return 0u; };

    Line read(uint64_t line_addr) const {
        auto it = lines.find(line_addr);
        if (it != lines.end()) return it->second;
        Line l;
        for (int i = 0; i < 8; i++) l[i] = fill(line_addr * 32 + 4 * i);
        return l;
    }
    void write(uint64_t line_addr, const Line& data, uint32_t strb) {
        Line l = read(line_addr);
        for (int i = 0; i < 8; i++) {
            uint32_t m = 0;
            for (int b = 0; b < 4; b++)
                if (strb >> (4 * i + b) & 1) m |= 0xFFu << (8 * b);
            l[i] = (l[i] & ~m) | (data[i] & m);
        }
        lines[line_addr] = l;
    }
    uint32_t word(uint64_t addr) const { return read(addr / 32)[(addr / 4) % 8]; }
};

struct AxiSlave {
    struct Read {
        int id;
        uint64_t addr;
        int len;
        uint64_t due;
        bool err;
    };
    struct Write {
        int id;
        uint64_t addr;
        int len;
    };
    struct Beat {
        Line data;
        uint32_t strb;
        bool last;
    };
    struct Resp {
        int id;
        uint64_t due;
        uint64_t addr;
        std::vector<Beat> beats;
        bool err;
    };

    Memory* mem = nullptr;
    std::mt19937_64* rng = nullptr;
    int read_latency = 220;
    int write_latency = 100;
    double p_arready = 1.0, p_awready = 1.0, p_wready = 1.0, p_rvalid = 1.0, p_bvalid = 1.0;
    double p_err = 0.0;
    bool strict_len = true;

    std::deque<Read> reads;
    bool r_active = false;
    Read cur{};
    int beat = 0;
    std::deque<Write> aws;
    std::deque<Beat> wbeats;
    std::deque<Resp> resps;
    int b_index = -1;

    // outputs of this cycle
    bool arready = false, awready = false, wready = false;
    bool rvalid = false, rlast = false, rerr = false;
    int rid = 0;
    Line rdata{};
    bool bvalid = false, berr = false;
    int bid = 0;

    uint64_t r_beats = 0, w_beats = 0, protocol_errors = 0;

    bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(*rng) < p; }

    void reset() {
        reads.clear();
        aws.clear();
        wbeats.clear();
        resps.clear();
        r_active = false;
        b_index = -1;
        rvalid = bvalid = false;
    }

    // Drive outputs for cycle `now`. A valid once raised stays with stable data.
    void drive(uint64_t now) {
        arready = chance(p_arready);
        awready = chance(p_awready);
        wready = chance(p_wready);
        if (!rvalid) {
            if (!r_active) {
                for (size_t i = 0; i < reads.size(); i++) {
                    bool older_same_id = false;
                    for (size_t j = 0; j < i; j++)
                        if (reads[j].id == reads[i].id) older_same_id = true;
                    if (!older_same_id && reads[i].due <= now) {
                        cur = reads[i];
                        reads.erase(reads.begin() + i);
                        r_active = true;
                        beat = 0;
                        break;
                    }
                }
            }
            if (r_active && chance(p_rvalid)) {
                rvalid = true;
                rid = cur.id;
                rdata = mem->read(cur.addr / 32 + beat);
                rlast = beat == cur.len;
                rerr = cur.err;
            }
        }
        if (!bvalid) {
            for (size_t i = 0; i < resps.size(); i++) {
                bool older_same_id = false;
                for (size_t j = 0; j < i; j++)
                    if (resps[j].id == resps[i].id) older_same_id = true;
                if (!older_same_id && resps[i].due <= now) {
                    if (chance(p_bvalid)) {
                        bvalid = true;
                        bid = resps[i].id;
                        berr = resps[i].err;
                        b_index = (int)i;
                    }
                    break;
                }
            }
        }
    }

    // Apply the handshakes seen before the clock edge.
    void step(uint64_t now, bool arvalid, int arid, uint64_t araddr, int arlen, bool rready,
              bool awvalid, int awid, uint64_t awaddr, int awlen, bool wvalid, const Line& wdata,
              uint32_t wstrb, bool wlast, bool bready) {
        if (arvalid && arready) {
            reads.push_back({arid, araddr, arlen, now + read_latency, chance(p_err)});
        }
        if (rvalid && rready) {
            r_beats++;
            rvalid = false;
            if (beat == cur.len) r_active = false;
            beat++;
        }
        if (awvalid && awready) aws.push_back({awid, awaddr, awlen});
        if (wvalid && wready) {
            w_beats++;
            wbeats.push_back({wdata, wstrb, wlast});
        }
        // pair beats with addresses in order
        while (!aws.empty()) {
            size_t n = 0;
            bool found = false;
            for (; n < wbeats.size(); n++)
                if (wbeats[n].last) {
                    found = true;
                    break;
                }
            if (!found) break;
            Resp r;
            r.id = aws.front().id;
            r.addr = aws.front().addr;
            r.due = now + write_latency;
            r.err = chance(p_err);
            for (size_t k = 0; k <= n; k++) r.beats.push_back(wbeats[k]);
            if (strict_len && (int)r.beats.size() != aws.front().len + 1) protocol_errors++;
            wbeats.erase(wbeats.begin(), wbeats.begin() + n + 1);
            aws.pop_front();
            resps.push_back(r);
        }
        if (bvalid && bready) {
            Resp& r = resps[b_index];
            for (size_t k = 0; k < r.beats.size(); k++)
                mem->write(r.addr / 32 + k, r.beats[k].data, r.beats[k].strb);
            resps.erase(resps.begin() + b_index);
            bvalid = false;
            b_index = -1;
        }
    }

    bool idle() const { return reads.empty() && !r_active && aws.empty() && wbeats.empty() && resps.empty(); }
};
