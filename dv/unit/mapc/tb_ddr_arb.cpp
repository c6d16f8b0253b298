// DDR arbiter testbench: four clients with random bursts and backpressure on every channel
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>

#include "Vbft_ddr_arb.h"
#include "axi_slave.h"
#include "verilated.h"

struct Burst {
    uint64_t addr;
    int len;
    std::vector<Line> data;
    std::vector<uint32_t> strb;
};

struct ClientModel {
    int id = 0;
    // reads
    bool ar_valid = false;
    uint64_t ar_addr = 0;
    int ar_len = 0;
    std::deque<Burst> reads_open;
    int r_beat = 0;
    // writes
    bool aw_valid = false;
    bool w_valid = false;
    Burst cur_w;
    int w_beat = 0;
    bool w_open = false;
    std::deque<Burst> writes_open;  // waiting for B
    uint64_t reads_done = 0, writes_done = 0, beats_in = 0, beats_out = 0;
};

static Line pattern(uint64_t line_addr) {
    Line l;
    for (int i = 0; i < 8; i++) l[i] = (uint32_t)(line_addr * 2654435761u) ^ (i * 0x9E3779B9u);
    return l;
}

int main(int argc, char** argv) {
    std::unique_ptr<VerilatedContext> ctx(new VerilatedContext);
    ctx->commandArgs(argc, argv);
    ctx->fatalOnError(false);
    std::unique_ptr<Vbft_ddr_arb> t(new Vbft_ddr_arb(ctx.get()));
    std::mt19937_64 rng(21);
    auto uni = [&]() { return std::uniform_real_distribution<double>(0, 1)(rng); };
    Memory mem;
    mem.fill = [](uint64_t a) { return pattern(a / 32)[(a / 4) % 8]; };
    AxiSlave slave;
    slave.mem = &mem;
    slave.rng = &rng;
    slave.read_latency = 60;
    slave.write_latency = 30;
    slave.p_arready = slave.p_awready = slave.p_wready = 0.6;
    slave.p_rvalid = slave.p_bvalid = 0.7;

    ClientModel cm[4];
    std::string fail;
    // every client reads and writes its own region; writes change the pattern seen later
    Memory expect_mem;
    expect_mem.fill = mem.fill;
    for (int i = 0; i < 4; i++) cm[i].id = i;
    uint64_t cycle = 0;
    const uint64_t cycles = 60000;

    for (; cycle < cycles + 20000 && fail.empty(); cycle++) {
        bool issuing = cycle < cycles;
        bool rst = cycle < 4;
        bool r_ready[4], b_ready[4];
        for (int i = 0; i < 4; i++) {
            ClientModel& c = cm[i];
            uint64_t region = 0x10000000ull * (i + 1);
            if (!rst && issuing && !c.ar_valid && c.reads_open.size() < 6 && uni() < 0.2) {
                c.ar_valid = true;
                c.ar_len = (int)(rng() % 8);
                c.ar_addr = region + 32 * (rng() % 512);
            }
            if (!rst && issuing && !c.w_open && c.writes_open.size() < 6 && uni() < 0.15) {
                c.w_open = true;
                c.aw_valid = true;
                c.cur_w.len = (int)(rng() % 8);
                // writes go to a separate half so reads see settled data
                c.cur_w.addr = region + 0x1000000 + 32 * (rng() % 512);
                c.cur_w.data.clear();
                c.cur_w.strb.clear();
                for (int b = 0; b <= c.cur_w.len; b++) {
                    Line l;
                    for (int k = 0; k < 8; k++) l[k] = (uint32_t)rng();
                    c.cur_w.data.push_back(l);
                    c.cur_w.strb.push_back((uint32_t)rng());
                }
                c.w_beat = 0;
                c.w_valid = true;
            }
            r_ready[i] = uni() < 0.8;
            b_ready[i] = uni() < 0.8;
        }

        t->rst_n = !rst;
#define DRIVE(n)                                                                  \
    t->s##n##_ar_valid = cm[n].ar_valid;                                          \
    t->s##n##_ar_addr = cm[n].ar_addr;                                            \
    t->s##n##_ar_len = cm[n].ar_len;                                              \
    t->s##n##_r_ready = r_ready[n];                                               \
    t->s##n##_aw_valid = cm[n].aw_valid;                                          \
    t->s##n##_aw_addr = cm[n].cur_w.addr;                                         \
    t->s##n##_aw_len = cm[n].cur_w.len;                                           \
    t->s##n##_w_valid = cm[n].w_valid;                                            \
    for (int k = 0; k < 8; k++)                                                   \
        t->s##n##_w_data[k] = cm[n].w_valid ? cm[n].cur_w.data[cm[n].w_beat][k] : 0; \
    t->s##n##_w_strb = cm[n].w_valid ? cm[n].cur_w.strb[cm[n].w_beat] : 0;        \
    t->s##n##_w_last = cm[n].w_valid && cm[n].w_beat == cm[n].cur_w.len;          \
    t->s##n##_b_ready = b_ready[n];
        DRIVE(0) DRIVE(1) DRIVE(2) DRIVE(3)

        if (rst) slave.reset();
        slave.drive(cycle);
        t->m_axi_arready = slave.arready;
        t->m_axi_awready = slave.awready;
        t->m_axi_wready = slave.wready;
        t->m_axi_rvalid = slave.rvalid;
        t->m_axi_rid = slave.rid;
        for (int k = 0; k < 8; k++) t->m_axi_rdata[k] = slave.rdata[k];
        t->m_axi_rlast = slave.rlast;
        t->m_axi_rresp = 0;
        t->m_axi_bvalid = slave.bvalid;
        t->m_axi_bid = slave.bid;
        t->m_axi_bresp = 0;
        t->clk = 0;
        t->eval();

        // client side handshakes
        bool arr[4] = {(bool)t->s0_ar_ready, (bool)t->s1_ar_ready, (bool)t->s2_ar_ready, (bool)t->s3_ar_ready};
        bool awr[4] = {(bool)t->s0_aw_ready, (bool)t->s1_aw_ready, (bool)t->s2_aw_ready, (bool)t->s3_aw_ready};
        bool wr[4] = {(bool)t->s0_w_ready, (bool)t->s1_w_ready, (bool)t->s2_w_ready, (bool)t->s3_w_ready};
        bool rv[4] = {(bool)t->s0_r_valid, (bool)t->s1_r_valid, (bool)t->s2_r_valid, (bool)t->s3_r_valid};
        bool bv[4] = {(bool)t->s0_b_valid, (bool)t->s1_b_valid, (bool)t->s2_b_valid, (bool)t->s3_b_valid};
        bool rl[4] = {(bool)t->s0_r_last, (bool)t->s1_r_last, (bool)t->s2_r_last, (bool)t->s3_r_last};
        Line rd;
        for (int k = 0; k < 8; k++) rd[k] = t->s0_r_data[k];
        int rcount = 0, bcount = 0;
        for (int i = 0; i < 4 && !rst; i++) {
            ClientModel& c = cm[i];
            if (c.ar_valid && arr[i]) {
                Burst b;
                b.addr = c.ar_addr;
                b.len = c.ar_len;
                for (int k = 0; k <= b.len; k++) b.data.push_back(expect_mem.read(b.addr / 32 + k));
                c.reads_open.push_back(b);
                c.ar_valid = false;
            }
            if (rv[i] && r_ready[i]) {
                rcount++;
                if (c.reads_open.empty()) {
                    fail = "read beat for client " + std::to_string(i) + " with no read open";
                    break;
                }
                Burst& b = c.reads_open.front();
                if (rd != b.data[c.r_beat]) fail = "wrong read data for client " + std::to_string(i);
                if (rl[i] != (c.r_beat == b.len)) fail = "wrong r_last for client " + std::to_string(i);
                c.beats_in++;
                if (++c.r_beat > b.len) {
                    c.r_beat = 0;
                    c.reads_open.pop_front();
                    c.reads_done++;
                }
            }
            if (c.aw_valid && awr[i]) c.aw_valid = false;
            if (c.w_valid && wr[i]) {
                c.beats_out++;
                if (++c.w_beat > c.cur_w.len) {
                    c.w_valid = false;
                }
            }
            if (c.w_open && !c.aw_valid && !c.w_valid) {
                c.writes_open.push_back(c.cur_w);
                c.w_open = false;
            }
            if (bv[i] && b_ready[i]) {
                bcount++;
                if (c.writes_open.empty()) {
                    fail = "write response for client " + std::to_string(i) + " with no write open";
                    break;
                }
                Burst& w = c.writes_open.front();
                for (int k = 0; k <= w.len; k++) expect_mem.write(w.addr / 32 + k, w.data[k], w.strb[k]);
                c.writes_open.pop_front();
                c.writes_done++;
            }
        }
        if (rcount > 1 || bcount > 1) fail = "beat delivered to two clients";

        Line wd;
        for (int k = 0; k < 8; k++) wd[k] = t->m_axi_wdata[k];
        bool arv = t->m_axi_arvalid, rr = t->m_axi_rready, awv = t->m_axi_awvalid, wv = t->m_axi_wvalid;
        bool br = t->m_axi_bready;
        int arid = t->m_axi_arid, awid = t->m_axi_awid;
        uint64_t ara = t->m_axi_araddr, awa = t->m_axi_awaddr;
        int arl = t->m_axi_arlen, awl = t->m_axi_awlen;
        uint32_t strb = t->m_axi_wstrb;
        bool wl = t->m_axi_wlast;
        if (arv && (t->m_axi_arsize != 5 || t->m_axi_arburst != 1)) fail = "read size or burst type";
        if (awv && (t->m_axi_awsize != 5 || t->m_axi_awburst != 1)) fail = "write size or burst type";
        t->clk = 1;
        t->eval();
        if (!rst) slave.step(cycle, arv, arid, ara, arl, rr, awv, awid, awa, awl, wv, wd, strb, wl, br);
        if (ctx->gotError()) fail = "assertion failed";
    }

    uint64_t reads = 0, writes = 0;
    for (int i = 0; i < 4 && fail.empty(); i++) {
        reads += cm[i].reads_done;
        writes += cm[i].writes_done;
        if (!cm[i].reads_open.empty() || !cm[i].writes_open.empty() || cm[i].w_open || cm[i].ar_valid)
            fail = "client " + std::to_string(i) + " left with open transfers";
        if (cm[i].reads_done == 0 || cm[i].writes_done == 0) fail = "client " + std::to_string(i) + " starved";
    }
    if (fail.empty() && slave.protocol_errors) fail = "write burst length mismatch";
    // written data landed where each client put it
    for (auto& kv : expect_mem.lines) {
        if (mem.read(kv.first) != kv.second) {
            fail = "written data lost or misplaced";
            break;
        }
    }
    printf("INFO mapc/ddr_arb reads %llu writes %llu read_beats %llu write_beats %llu cycles %llu\n",
           (unsigned long long)reads, (unsigned long long)writes, (unsigned long long)slave.r_beats,
           (unsigned long long)slave.w_beats, (unsigned long long)cycle);
    if (fail.empty()) printf("RESULT mapc/ddr_arb PASS\n1 passed, 0 failed\n");
    else printf("RESULT mapc/ddr_arb FAIL %s\n0 passed, 1 failed\n", fail.c_str());
    return fail.empty() ? 0 : 1;
}
