// Map cache unit testbench: random client streams against the sequential map model
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <utility>

#include "Vbft_mapc.h"
#include "Vbft_mapc___024root.h"
#include "map_model.h"
#include "verilated.h"

static const uint64_t L2P_BASE_UNIT = 0x100;  // map at byte 0x100000
static const uint64_t MAP_BASE = L2P_BASE_UNIT << 12;
static const uint32_t STAGE_UNIT = 0x40000;   // staging pages at byte 0x40000000

static uint64_t mix64(uint64_t x) {
    x ^= x >> 33;
    x *= 0xff51afd7ed558ccdULL;
    x ^= x >> 33;
    x *= 0xc4ceb9fe1a85ec53ULL;
    x ^= x >> 33;
    return x;
}

// a NAND address, UNMAPPED or LOST, never BUFRES
static uint32_t nand_value(uint64_t h) {
    uint32_t v = (uint32_t)h;
    if (((v >> 2) & 0xFFF) == 0xFFF) v ^= 4;
    return v;
}

static uint32_t pv_epoch = 0;
static uint32_t prev_value(uint32_t slot) {
    uint64_t h = mix64(slot * 7919ull + pv_epoch);
    if (h % 7 == 0) return UNMAPPED;
    if (h % 7 == 1) return LOST;
    return nand_value(h >> 8);
}

static uint32_t initial_word(uint64_t addr) {
    uint64_t h = mix64(addr + 12345);
    if (h % 8 == 0) return UNMAPPED;
    if (h % 8 == 1) return bufres((uint32_t)(h >> 20) & 0xFFF);
    return nand_value(h >> 4);
}

struct Client {
    bool valid = false;
    MapOp op;
};

// client mixes: every client, host reads only, host UPDATE with wbuf CAS
enum { MIX_ALL, MIX_READ, MIX_WRITE };

struct Profile {
    uint32_t seg_base = 0;
    uint32_t nseg = 64;
    uint32_t client_mask = 0x1F;
    double p_issue = 0.5;
    double hot_frac = 0.0;  // fraction of host accesses to the hot set
    uint32_t hot_base = 0, hot_nseg = 0;
    bool unmap_copy = true;
    int mix = MIX_ALL;
};

struct Tb {
    std::unique_ptr<VerilatedContext> ctx;
    std::unique_ptr<Vbft_mapc> top;
    std::mt19937_64 rng;
    Memory mem;
    AxiSlave slave;
    MapModel model;
    uint64_t cycle = 0;
    Client cl[6];
    std::unordered_map<uint64_t, std::deque<Expect>> expect;
    uint64_t outstanding = 0;
    double p_cons = 1.0;
    uint64_t stall_until = 0;
    bool rst = false;
    uint32_t ctx_counter = 1;
    uint32_t pv_next = 0;
    // every COPY gets its own staging page, so a later copy never overwrites one still checked
    uint32_t copy_page = 0;
    std::string fail;
    uint64_t accepted = 0, results = 0, hits = 0, misses = 0, writebacks = 0, axi_errors = 0;
    uint64_t mshr_sum = 0, mshr_samples = 0;
    uint64_t array_writes = 0;
    uint64_t stall_cycles = 0, open_cycles = 0;
    uint64_t last_activity = 0;
    bool cons_ready[6] = {true, true, true, true, true, true};
    std::function<void()> monitor;

    Tb(int argc, char** argv, uint64_t seed) : rng(seed) {
        ctx.reset(new VerilatedContext);
        ctx->commandArgs(argc, argv);
        ctx->fatalOnError(false);
        top.reset(new Vbft_mapc(ctx.get()));
        mem.fill = initial_word;
        slave.mem = &mem;
        slave.rng = &rng;
        model.mem = &mem;
        model.base = MAP_BASE;
        model.prev_value = prev_value;
    }

    double uni() { return std::uniform_real_distribution<double>(0, 1)(rng); }
    uint32_t rnd(uint32_t n) { return (uint32_t)(rng() % n); }

    void set_error(const std::string& s) {
        if (fail.empty()) fail = s + " at cycle " + std::to_string(cycle);
    }

    void drive_client(int i, bool& v, uint8_t& op, uint32_t& gmi, uint32_t& value, uint32_t& expect_v,
                      uint32_t& c) {
        v = cl[i].valid;
        op = cl[i].op.op;
        gmi = cl[i].op.gmi;
        value = cl[i].op.value;
        expect_v = cl[i].op.expect;
        c = cl[i].op.ctx;
    }

    void tick() {
        Vbft_mapc* t = top.get();
        t->rst_n = !rst;
        t->reg_l2p_base = L2P_BASE_UNIT;
        bool v;
        uint8_t op;
        uint32_t g, val, ex, c;
        drive_client(0, v, op, g, val, ex, c);
        t->host_map_valid = v; t->host_map_op = op; t->host_map_gmi = g; t->host_map_value = val;
        t->host_map_expect = ex; t->host_map_ctx = c;
        drive_client(1, v, op, g, val, ex, c);
        t->wbuf_map_valid = v; t->wbuf_map_op = op; t->wbuf_map_gmi = g; t->wbuf_map_value = val;
        t->wbuf_map_expect = ex; t->wbuf_map_ctx = c;
        drive_client(2, v, op, g, val, ex, c);
        t->trim_map_valid = v; t->trim_map_op = op; t->trim_map_gmi = g; t->trim_map_value = val;
        t->trim_map_expect = ex; t->trim_map_ctx = c;
        drive_client(3, v, op, g, val, ex, c);
        t->jrnl_map_valid = v; t->jrnl_map_op = op; t->jrnl_map_gmi = g; t->jrnl_map_value = val;
        t->jrnl_map_expect = ex; t->jrnl_map_ctx = c;
        drive_client(4, v, op, g, val, ex, c);
        t->gc_map_valid = v; t->gc_map_op = op; t->gc_map_gmi = g; t->gc_map_value = val;
        t->gc_map_expect = ex; t->gc_map_ctx = c;
        drive_client(5, v, op, g, val, ex, c);
        t->csr_map_valid = v; t->csr_map_op = op; t->csr_map_gmi = g; t->csr_map_value = val;
        t->csr_map_expect = ex; t->csr_map_ctx = c;

        // consumer readies never look at mres_valid
        bool stalled = cycle < stall_until;
        for (int i = 0; i < 6; i++) cons_ready[i] = !stalled && uni() < p_cons;
        t->cmd_mres_ready = cons_ready[0];
        t->wbuf_mres_ready = cons_ready[1];
        t->trim_mres_ready = cons_ready[2];
        t->jrnl_mres_ready = cons_ready[3];
        t->gc_mres_ready = cons_ready[4];
        t->csr_mres_ready = cons_ready[5];
        t->pv_rd_value = pv_next;

        if (rst) slave.reset();
        slave.drive(cycle);
        t->m_ddr_ar_ready = slave.arready;
        t->m_ddr_aw_ready = slave.awready;
        t->m_ddr_w_ready = slave.wready;
        t->m_ddr_r_valid = slave.rvalid;
        for (int i = 0; i < 8; i++) t->m_ddr_r_data[i] = slave.rdata[i];
        t->m_ddr_r_last = slave.rlast;
        t->m_ddr_r_err = slave.rerr;
        t->m_ddr_b_valid = slave.bvalid;
        t->m_ddr_b_err = slave.berr;

        t->clk = 0;
        t->eval();

        // handshakes before the edge
        bool rdy[6] = {(bool)t->host_map_ready, (bool)t->wbuf_map_ready, (bool)t->trim_map_ready,
                       (bool)t->jrnl_map_ready, (bool)t->gc_map_ready,   (bool)t->csr_map_ready};
        bool taken[6];
        for (int i = 0; i < 6; i++) {
            taken[i] = cl[i].valid && rdy[i];
            if (rst && rdy[i]) set_error("ready during reset");
        }
        bool all_ready = true;
        for (int i = 0; i < 6; i++) all_ready = all_ready && cons_ready[i];
        if (!rst && stalled) stall_cycles++;
        if (!rst && all_ready) open_cycles++;
        if (t->mres_valid && all_ready && !rst) {
            check_result();
            last_activity = cycle;
        }
        if (t->pv_rd_valid) pv_next = prev_value(t->pv_rd_slot);
        if (!rst) {
            if (t->mapc_events & 1) hits++;
            if (t->mapc_events & 2) misses++;
            if (t->mapc_events & 4) writebacks++;
            if (t->mapc_events & 8) axi_errors++;
        }
        Line wdata;
        for (int i = 0; i < 8; i++) wdata[i] = t->m_ddr_w_data[i];
        bool arv = t->m_ddr_ar_valid, rr = t->m_ddr_r_ready, awv = t->m_ddr_aw_valid;
        bool wv = t->m_ddr_w_valid, br = t->m_ddr_b_ready;
        uint64_t ara = t->m_ddr_ar_addr, awa = t->m_ddr_aw_addr;
        int arl = t->m_ddr_ar_len, awl = t->m_ddr_aw_len;
        uint32_t strb = t->m_ddr_w_strb;
        bool wl = t->m_ddr_w_last;

        t->clk = 1;
        t->eval();
        if (!rst) slave.step(cycle, arv, 0, ara, arl, rr, awv, 0, awa, awl, wv, wdata, strb, wl, br);

        // requests accepted in one cycle take effect in client order
        for (int i = 0; i < 6 && !rst; i++) {
            if (!taken[i]) continue;
            last_activity = cycle;
            accepted++;
            MapOp o = cl[i].op;
            cl[i].valid = false;
            std::vector<Expect> ex = model.apply(o);
            uint64_t key = ((uint64_t)o.client << 24) | o.ctx;
            for (auto& e : ex) {
                expect[key].push_back(e);
                outstanding++;
            }
        }
        mshr_sum += 32 - top->rootp->bft_mapc__DOT__u_mshr__DOT__free_count_reg;
        if (!rst && top->rootp->bft_mapc__DOT__u_data__DOT__drain_valid) array_writes++;
        mshr_samples++;
        if (ctx->gotError()) set_error("assertion failed");
        // watchdog: work is waiting but nothing was accepted or answered for a long time
        if (rst || (clients_idle() && !outstanding)) last_activity = cycle;
        if (cycle - last_activity > 50000) set_error("no request accepted and no result for 50,000 cycles");
        cycle++;
        if (monitor) monitor();
    }

    void check_result() {
        Vbft_mapc* t = top.get();
        uint64_t key = ((uint64_t)t->mres_client << 24) | t->mres_ctx;
        auto it = expect.find(key);
        if (it == expect.end() || it->second.empty()) {
            set_error("unexpected result client " + std::to_string(t->mres_client) + " ctx " +
                      std::to_string(t->mres_ctx));
            return;
        }
        Expect e = it->second.front();
        it->second.pop_front();
        if (it->second.empty()) expect.erase(it);
        outstanding--;
        results++;
        char buf[256];
        if (t->mres_op != e.op || t->mres_gmi != e.gmi || (bool)t->mres_last != e.last) {
            snprintf(buf, sizeof buf, "result op/gmi/last %u/%x/%d expected %u/%x/%d", t->mres_op,
                     t->mres_gmi, t->mres_last, e.op, e.gmi, e.last);
            set_error(buf);
        }
        if (e.check_values && (t->mres_old != e.oldv || t->mres_new != e.newv || (bool)t->mres_ok != e.ok)) {
            snprintf(buf, sizeof buf, "op %u gmi %x: old/new/ok %08x/%08x/%d expected %08x/%08x/%d", e.op,
                     e.gmi, t->mres_old, t->mres_new, t->mres_ok, e.oldv, e.newv, e.ok);
            set_error(buf);
        }
        if (!e.check_values && (bool)t->mres_ok != e.ok) set_error("result ok flag");
        if (e.has_row) {
            bool bad = t->mres_row_mask != e.mask;
            for (int i = 0; i < 8; i++) bad = bad || t->mres_row[i] != e.row[i];
            if (bad) {
                snprintf(buf, sizeof buf, "unmap row %x: mask %02x expected %02x", e.gmi, t->mres_row_mask,
                         e.mask);
                set_error(buf);
            }
        }
        if (e.copy) {
            for (int i = 0; i < 64; i++) {
                uint32_t got = mem.word(e.stage_addr + 4 * i);
                if (got != e.stage[i]) {
                    snprintf(buf, sizeof buf, "copy of %x entry %d: %08x expected %08x", e.gmi, i, got,
                             e.stage[i]);
                    set_error(buf);
                    break;
                }
            }
        }
        if (e.clean_all) compare_ddr("clean_all");
        if (e.inval_all) model.overlay.clear();
    }

    void compare_ddr(const char* what) {
        for (auto& kv : model.overlay) {
            uint32_t got = mem.word(MAP_BASE + 4ull * kv.first);
            if (got != kv.second) {
                char buf[160];
                snprintf(buf, sizeof buf, "%s: DDR entry %x is %08x, model %08x", what, kv.first, got,
                         kv.second);
                set_error(buf);
                return;
            }
        }
    }

    void present(int client, uint32_t op, uint32_t gmi, uint32_t value = 0, uint32_t expect_v = 0) {
        cl[client].valid = true;
        cl[client].op.client = client;
        cl[client].op.op = op;
        cl[client].op.gmi = gmi & 0x7FFFFFFF;
        cl[client].op.value = value;
        cl[client].op.expect = expect_v;
        cl[client].op.ctx = ctx_counter++ & 0xFFFFFF;
    }

    // wait until the client's previous request was taken, then present
    void put(int client, uint32_t op, uint32_t gmi, uint32_t value = 0, uint32_t expect_v = 0) {
        for (int i = 0; i < 100000 && cl[client].valid && fail.empty(); i++) tick();
        present(client, op, gmi, value, expect_v);
    }

    bool clients_idle() const {
        for (int i = 0; i < 6; i++)
            if (cl[i].valid) return false;
        return true;
    }

    // wait for every presented operation and every result
    bool drain(uint64_t limit = 200000) {
        uint64_t end = cycle + limit;
        while ((!clients_idle() || outstanding) && cycle < end && fail.empty()) tick();
        if ((!clients_idle() || outstanding) && fail.empty())
            set_error("hang with " + std::to_string(outstanding) + " results outstanding");
        return fail.empty();
    }

    void global(uint32_t op) {
        drain();
        present(5, op, 0);
        drain();
    }

    void reset(int n) {
        rst = true;
        for (int i = 0; i < 6; i++) cl[i].valid = false;
        for (int i = 0; i < n; i++) tick();
        rst = false;
        expect.clear();
        outstanding = 0;
        slave.reset();
        model.overlay.clear();
    }

    uint32_t random_value() {
        uint32_t r = rnd(10);
        if (r == 0) return UNMAPPED;
        if (r < 4) return bufres(rnd(4096));
        return nand_value(rng());
    }

    uint32_t pick_seg(const Profile& p) { return p.seg_base + rnd(p.nseg); }

    void generate(const Profile& p) {
        for (int i = 0; i < 6; i++) {
            if (cl[i].valid || !(p.client_mask >> i & 1) || uni() >= p.p_issue) continue;
            uint32_t seg = pick_seg(p);
            uint32_t g = (seg << 6) | rnd(64);
            if (p.hot_frac > 0 && i <= 1 && uni() < p.hot_frac) g = ((p.hot_base + rnd(p.hot_nseg)) << 6) | rnd(64);
            uint32_t cur = model.get(g);
            uint32_t guess = uni() < 0.6 ? cur : random_value();
            uint32_t r = rnd(100);
            switch (i) {
                case 0:  // host: lookups and updates
                    if (p.mix == MIX_READ) present(0, mop::LOOKUP, g);
                    else if (p.mix == MIX_WRITE) present(0, mop::UPDATE, g, random_value());
                    else if (r < 55) present(0, mop::LOOKUP, g);
                    else if (r < 95) present(0, mop::UPDATE, g, random_value());
                    else present(0, mop::CAS, g, random_value(), guess);
                    break;
                case 1:  // wbuf: flips by CAS
                    if (r < 80 || p.mix == MIX_WRITE) present(1, mop::CAS, g, nand_value(rng()), guess);
                    else present(1, mop::UPDATE, g, random_value());
                    break;
                case 2:  // trim: segment unmaps
                    if (p.unmap_copy) {
                        uint32_t first = rnd(64), last = first + rnd(64 - first);
                        if (rnd(8) == 0) last = rnd(64);
                        present(2, mop::UNMAP, (seg << 6) | first, last);
                    } else {
                        present(2, mop::LOOKUP, g);
                    }
                    break;
                case 3:  // journal: replay writes, cleans and copies
                    if (r < 50) present(3, mop::RAW_WRITE, g, random_value());
                    else if (r < 75 || !p.unmap_copy) present(3, mop::CLEAN, seg << 6);
                    else present(3, mop::COPY, seg << 6, STAGE_UNIT + (copy_page++ & 0xFFFFF));
                    break;
                case 4:  // gc: non-allocating lookups and relocation CAS
                    if (r < 50) present(4, mop::GC_LOOKUP, g);
                    else present(4, mop::GC_CAS, g, nand_value(rng()), guess);
                    break;
                default:
                    present(5, mop::LOOKUP, g);
                    break;
            }
        }
    }

    bool run(const Profile& p, uint64_t ops, uint64_t limit = 2000000) {
        uint64_t target = accepted + ops, end = cycle + limit;
        while (accepted < target && cycle < end && fail.empty()) {
            generate(p);
            tick();
        }
        if (accepted < target && fail.empty()) set_error("no progress");
        return drain();
    }
};

static int failures = 0;
static int passes = 0;
static std::string only;
static bool want(const char* name) { return only.empty() || only == name; }
static void report(const char* name, Tb& tb) {
    if (tb.fail.empty()) {
        printf("RESULT mapc/%s PASS\n", name);
        passes++;
    } else {
        printf("RESULT mapc/%s FAIL %s\n", name, tb.fail.c_str());
        failures++;
    }
    fflush(stdout);
}

static void backpressure(Tb& tb, double p) {
    tb.slave.p_arready = tb.slave.p_awready = tb.slave.p_wready = p;
    tb.slave.p_rvalid = tb.slave.p_bvalid = p;
    tb.p_cons = p < 1.0 ? 0.7 : 1.0;
}

static Tb* fresh(int argc, char** argv, uint64_t seed) {
    Tb* tb = new Tb(argc, argv, seed);
    tb->reset(5);
    return tb;
}

int main(int argc, char** argv) {
    uint64_t seed = 11;
    for (int i = 1; i < argc; i++)
    {
        std::string a(argv[i]);
        if (a.rfind("--seed=", 0) == 0) seed = std::stoull(a.substr(7));
        if (a.rfind("--test=", 0) == 0) only = a.substr(7);
    }

    // directed: one row and one segment, back to back, then the first cycle after reset
    if (want("basic")) {
        std::unique_ptr<Tb> tb(fresh(argc, argv, seed));
        tb->put(0, mop::LOOKUP, 5);
        tb->put(1, mop::UPDATE, 5, 0x1234);
        tb->put(0, mop::UPDATE, 6, 0x5678);
        tb->put(0, mop::CAS, 5, 0x9999, 0x1234);
        tb->put(1, mop::CAS, 6, 0x1, 0x7);
        for (int i = 0; i < 16; i++) {
            tb->tick();
            if (!tb->cl[0].valid) tb->present(0, mop::UPDATE, 8 + (i & 7), 0x100 + i);
            if (!tb->cl[1].valid) tb->present(1, mop::CAS, 8 + (i & 7), 0x200 + i, 0x100 + i);
            if (!tb->cl[3].valid) tb->present(3, mop::RAW_WRITE, 64 + (i & 15), 0x300 + i);
        }
        tb->put(2, mop::UNMAP, 3, 60);
        tb->put(4, mop::GC_CAS, 70, 0x55, tb->model.get(70));
        tb->put(3, mop::COPY, 0, STAGE_UNIT);
        tb->put(3, mop::CLEAN, 64);
        tb->put(0, 15, 0);
        tb->drain();
        tb->global(mop::CLEAN_ALL);
        report("basic", *tb);
    }

    // random operations from every client over more segments than the cache holds
    if (want("random_mix")) {
        std::unique_ptr<Tb> tb(fresh(argc, argv, seed + 1));
        backpressure(*tb, 0.6);
        Profile p;
        p.seg_base = 0;
        p.nseg = 3000;
        p.p_issue = 0.6;
        tb->run(p, 30000);
        tb->global(mop::CLEAN_ALL);
        report("random_mix", *tb);
        printf("INFO mapc/random_mix cycles %llu results %llu hits %llu misses %llu writebacks %llu\n",
               (unsigned long long)tb->cycle, (unsigned long long)tb->results, (unsigned long long)tb->hits,
               (unsigned long long)tb->misses, (unsigned long long)tb->writebacks);
    }

    // back-to-back updates to one row and one segment from several clients
    if (want("same_row")) {
        std::unique_ptr<Tb> tb(fresh(argc, argv, seed + 2));
        backpressure(*tb, 0.8);
        Profile p;
        p.seg_base = 77;
        p.nseg = 2;
        p.client_mask = 0x0B;
        p.p_issue = 0.9;
        tb->run(p, 8000);
        tb->global(mop::CLEAN_ALL);
        report("same_row", *tb);
    }

    // non-allocating GC accesses racing host updates on cold segments
    if (want("gc_race")) {
        std::unique_ptr<Tb> tb(fresh(argc, argv, seed + 3));
        backpressure(*tb, 0.7);
        Profile p;
        p.client_mask = 0x13;
        p.p_issue = 0.5;
        for (int round = 0; round < 8 && tb->fail.empty(); round++) {
            p.seg_base = 100000 + round * 40;
            p.nseg = 24;
            tb->run(p, 2500);
        }
        tb->global(mop::CLEAN_ALL);
        report("gc_race", *tb);
    }

    // segment unmaps, copies with previous values, cleans, on cached and cold segments
    if (want("unmap_copy")) {
        std::unique_ptr<Tb> tb(fresh(argc, argv, seed + 4));
        backpressure(*tb, 0.7);
        Profile p;
        p.client_mask = 0x1F;
        p.p_issue = 0.5;
        for (int round = 0; round < 4 && tb->fail.empty(); round++) {
            pv_epoch = round;
            p.seg_base = 200000 + round * 500;
            p.nseg = round & 1 ? 1500 : 100;
            tb->run(p, 5000);
        }
        pv_epoch = 0;
        tb->global(mop::CLEAN_ALL);
        report("unmap_copy", *tb);
    }

    // result consumers that stall for long stretches
    if (want("consumer_stall")) {
        std::unique_ptr<Tb> tb(fresh(argc, argv, seed + 5));
        backpressure(*tb, 0.8);
        // A result moves only in a cycle with all six readies high, so each consumer drops
        // its ready in 3% of cycles. Long stalls start only after the last one has ended.
        tb->p_cons = 0.97;
        Profile p;
        p.nseg = 1500;
        p.p_issue = 0.7;
        const uint64_t requests = 10000, limit = 400000;
        uint64_t c0 = tb->cycle, a0 = tb->accepted, r0 = tb->results;
        uint64_t s0 = tb->stall_cycles, o0 = tb->open_cycles;
        while (tb->accepted - a0 < requests && tb->fail.empty() && tb->cycle - c0 < limit) {
            if (tb->cycle >= tb->stall_until && tb->rnd(1500) == 0) tb->stall_until = tb->cycle + 300 + tb->rnd(700);
            tb->generate(p);
            tb->tick();
        }
        uint64_t cycles = tb->cycle - c0, accepted = tb->accepted - a0;
        uint64_t open = std::max<uint64_t>(tb->open_cycles - o0, 1);
        printf("INFO mapc/consumer_stall cycles %llu accepted %llu long_stall %.3f ready_low %.3f "
               "accepted_per_ready_cycle %.3f results_per_ready_cycle %.3f\n",
               (unsigned long long)cycles, (unsigned long long)accepted,
               (double)(tb->stall_cycles - s0) / (double)cycles, 1.0 - (double)open / (double)cycles,
               (double)accepted / (double)open, (double)(tb->results - r0) / (double)open);
        if (accepted < requests && tb->fail.empty())
            tb->set_error(std::to_string(accepted) + " of " + std::to_string(requests) + " requests accepted in " +
                          std::to_string(limit) + " cycles");
        tb->drain();
        tb->global(mop::CLEAN_ALL);
        report("consumer_stall", *tb);
    }

    // reset in mid traffic and an access in the first cycle after it
    if (want("reset_mid")) {
        std::unique_ptr<Tb> tb(fresh(argc, argv, seed + 6));
        backpressure(*tb, 0.7);
        Profile p;
        p.nseg = 2000;
        p.p_issue = 0.7;
        for (int round = 0; round < 4 && tb->fail.empty(); round++) {
            uint64_t stop = tb->cycle + 2000 + tb->rnd(6000);
            while (tb->cycle < stop && tb->fail.empty()) {
                tb->generate(p);
                tb->tick();
            }
            tb->reset(1 + tb->rnd(4));
            tb->present(0, mop::UPDATE, 3 << 6, 0xABCD0000 + round);
            tb->present(4, mop::GC_LOOKUP, 3 << 6);
            tb->tick();
            tb->run(p, 3000);
        }
        tb->global(mop::CLEAN_ALL);
        report("reset_mid", *tb);
    }

    // INVAL_ALL drops dirty lines; the map reads back what DDR holds
    if (want("inval_all")) {
        std::unique_ptr<Tb> tb(fresh(argc, argv, seed + 7));
        backpressure(*tb, 0.8);
        Profile p;
        p.seg_base = 5000;
        p.nseg = 300;
        p.client_mask = 0x03;
        tb->run(p, 3000);
        tb->global(mop::INVAL_ALL);
        p.client_mask = 0x1F;
        tb->run(p, 3000);
        tb->global(mop::CLEAN_ALL);
        report("inval_all", *tb);
    }

    // AXI errors set the fatal status and the stream keeps moving
    if (want("axi_error")) {
        std::unique_ptr<Tb> tb(fresh(argc, argv, seed + 8));
        Profile p;
        p.nseg = 2000;
        p.client_mask = 0x01;
        tb->slave.p_err = 0.05;
        tb->run(p, 2000);
        bool fatal = tb->top->mapc_fatal;
        tb->slave.p_err = 0.0;
        // values read with an error are not defined, so only the status is checked
        if (tb->fail.find("old/new/ok") != std::string::npos) tb->fail.clear();
        if (!fatal || tb->axi_errors == 0) tb->set_error("no fatal status after AXI errors");
        tb->reset(2);
        tb->tick();
        if (tb->top->mapc_fatal) tb->set_error("fatal status survives reset");
        report("axi_error", *tb);
    }

    // Murphi rule 12: a read of an evicted segment waits for its write-back response,
    // with the DDR returning reads long before writes
    if (want("cex_wb_read_order")) {
        std::unique_ptr<Tb> tb(fresh(argc, argv, seed + 10));
        tb->slave.read_latency = 20;
        tb->slave.write_latency = 600;
        for (uint32_t round = 0; round < 6 && tb->fail.empty(); round++) {
            uint32_t set = 5 + round;
            uint32_t b = set;
            tb->put(0, mop::UPDATE, (b << 6) | 3, 0x0B000000 + round);
            tb->drain();
            for (uint32_t k = 1; k <= 8; k++) tb->put(0, mop::LOOKUP, ((set + 128 * k) << 6) | k);
            if (round & 1) tb->put(4, mop::GC_CAS, (b << 6) | 3, 0x0C000000 + round, 0x0B000000 + round);
            else tb->put(4, mop::GC_LOOKUP, (b << 6) | 3);
            tb->drain();
        }
        tb->global(mop::CLEAN_ALL);
        report("cex_wb_read_order", *tb);
    }

    // Murphi rule 13: UPDATE, UPDATE and LOOKUP on one row in consecutive cycles
    // cost one array write, and the LOOKUP sees the second UPDATE
    if (want("cex_row_forward")) {
        std::unique_ptr<Tb> tb(fresh(argc, argv, seed + 11));
        for (uint32_t round = 0; round < 8 && tb->fail.empty(); round++) {
            uint32_t g = ((40 + round) << 6) | (round * 9 % 64);
            tb->put(0, mop::LOOKUP, g);
            tb->drain();
            for (int i = 0; i < 20; i++) tb->tick();
            uint64_t w0 = tb->array_writes;
            tb->put(0, mop::UPDATE, g, 0x0D000000 + round);
            tb->put(0, mop::UPDATE, g ^ 1, 0x0E000000 + round);
            tb->put(0, mop::LOOKUP, g);
            tb->drain();
            for (int i = 0; i < 20; i++) tb->tick();
            if (tb->array_writes - w0 != 1)
                tb->set_error("row run cost " + std::to_string(tb->array_writes - w0) + " array writes");
        }
        report("cex_row_forward", *tb);
    }

    // Murphi rule 14: a write to a row, an access to another row, then a read of the
    // first row, back to back, on one way and across the two ways of one bank
    if (want("cex_bank_write_read")) {
        std::unique_ptr<Tb> tb(fresh(argc, argv, seed + 12));
        for (uint32_t round = 0; round < 16 && tb->fail.empty(); round++) {
            uint32_t s0 = 60 + round, s1 = (round & 1) ? s0 + 128 : s0;
            tb->put(0, mop::LOOKUP, s0 << 6);
            tb->put(0, mop::LOOKUP, s1 << 6);
            tb->drain();
            uint32_t r0 = round & 7, r1 = (r0 + 1 + (round >> 3)) & 7;
            tb->put(0, mop::UPDATE, (s0 << 6) | (r0 << 3) | 2, 0x0F000000 + round);
            if (round & 2) tb->put(0, mop::UPDATE, (s1 << 6) | (r1 << 3), 0x0F100000 + round);
            else tb->put(0, mop::LOOKUP, (s1 << 6) | (r1 << 3));
            tb->put(0, mop::LOOKUP, (s0 << 6) | (r0 << 3) | 2);
            tb->put(0, mop::LOOKUP, (s1 << 6) | (r0 << 3) | 2);
            tb->drain();
        }
        tb->global(mop::CLEAN_ALL);
        report("cex_bank_write_read", *tb);
    }

    // Murphi rule 15: an UPDATE that reaches the way compare around the cycle of the fill
    // of its segment, swept over the fill time
    if (want("cex_fill_join")) {
        std::unique_ptr<Tb> tb(fresh(argc, argv, seed + 13));
        for (uint32_t d = 190; d < 300 && tb->fail.empty(); d++) {
            uint32_t seg = 3000 + d;
            tb->put(0, mop::LOOKUP, (seg << 6) | 1);
            for (uint32_t i = 0; i < d; i++) tb->tick();
            tb->put(1, mop::UPDATE, (seg << 6) | 1, 0x01000000 + d);
            tb->put(1, mop::LOOKUP, (seg << 6) | 1);
            tb->drain();
        }
        tb->global(mop::CLEAN_ALL);
        report("cex_fill_join", *tb);
    }

    // Murphi rule 16: a miss with two listed requests and a later request to the segment
    // that arrives around the last replay, swept over that time
    if (want("cex_replay_tail")) {
        std::unique_ptr<Tb> tb(fresh(argc, argv, seed + 14));
        for (uint32_t d = 190; d < 300 && tb->fail.empty(); d++) {
            uint32_t seg = 6000 + d;
            tb->put(0, mop::LOOKUP, (seg << 6) | 9);
            tb->put(0, mop::UPDATE, (seg << 6) | 9, 0x02000000 + d);
            tb->put(0, mop::CAS, (seg << 6) | 9, 0x03000000 + d, 0x02000000 + d);
            for (uint32_t i = 0; i < d; i++) tb->tick();
            tb->put(1, mop::UPDATE, (seg << 6) | 9, 0x04000000 + d);
            tb->put(1, mop::LOOKUP, (seg << 6) | 9);
            tb->drain();
        }
        tb->global(mop::CLEAN_ALL);
        report("cex_replay_tail", *tb);
    }

    // Line engine rows: a set whose other seven ways are pending, then an access to the
    // last cached line X and a miss that evicts X while that access is still in the array
    // stages. With a short DDR latency the fill of the new segment follows at once, so the
    // write-back must wait for the update in flight and the fill for the write-back and for
    // every pass still on X.
    if (want("cex_evict_inflight")) {
        std::unique_ptr<Tb> tb(fresh(argc, argv, seed + 16));
        tb->slave.read_latency = 2;
        tb->slave.write_latency = 2;
        for (uint32_t round = 0; round < 96 && tb->fail.empty(); round++) {
            uint32_t set = 20 + (round % 40);
            uint32_t base = 400000 + round * 4096;  // base is a multiple of 128
            // dirty lines and a slow write channel keep write-backs queued behind each other
            bool dirty = round & 4;
            tb->slave.p_wready = (round & 8) ? 0.05 : 1.0;
            for (uint32_t k = 0; k < 8; k++) {
                uint32_t g = ((base + set + 128 * k) << 6) | k;
                if (dirty) tb->put(0, mop::UPDATE, g, 0x0B000000 + round * 16 + k);
                else tb->put(0, mop::LOOKUP, g);
            }
            tb->drain();
            for (uint32_t k = 8; k < 15; k++) tb->put(1, mop::LOOKUP, ((base + set + 128 * k) << 6) | k);
            for (int i = 0; i < 3; i++) tb->tick();
            int way = -1;
            for (int w = 0; w < 8; w++) {
                uint32_t bit = set * 8 + w;
                if (!(tb->top->rootp->bft_mapc__DOT__u_tag__DOT__pending_reg[bit / 32] >> (bit % 32) & 1)) way = w;
            }
            if (way < 0) {
                tb->set_error("no cached way left in the set");
                break;
            }
            uint32_t x = base + set + 128 * way;
            uint32_t e = (round * 5) % 64;
            // a result stall keeps three accesses to X in the row read, compute and result stages
            if (round & 2) tb->stall_until = tb->cycle + 40;
            tb->put(0, mop::LOOKUP, (x << 6) | (e ^ 8));
            tb->put(0, mop::LOOKUP, (x << 6) | (e ^ 16));
            if (round & 1) tb->put(0, mop::UPDATE, (x << 6) | e, 0x0A000000 + round);
            else tb->put(0, mop::LOOKUP, (x << 6) | e);
            tb->put(0, mop::UPDATE, ((base + set + 128 * 15) << 6) | 1, 0x0A800000 + round);
            tb->drain();
            tb->put(0, mop::LOOKUP, (x << 6) | e);
            tb->drain();
        }
        tb->slave.p_wready = 1.0;
        tb->global(mop::CLEAN_ALL);
        report("cex_evict_inflight", *tb);
    }

    // A fill that lands on each stage of an UPDATE that missed on its MSHR: the line
    // engine finishes the fill, the fill and the release of the MSHR pass the select
    // stage, while the UPDATE is in arbitration, tag read, compare or select. The sweep
    // over the UPDATE's arrival must reach every pairing below, and every result is
    // checked against the map model.
    if (want("dr26_fill_stage")) {
        std::unique_ptr<Tb> tb(fresh(argc, argv, seed + 18));
        tb->slave.read_latency = 24;
        enum { IN_NONE, IN_ARB, IN_TAG, IN_CMP, IN_SEL };
        // pairings: 0-3 the line engine ends the fill while the UPDATE is in arbitration,
        // tag read, compare or select; 4-6 the fill event in select and 8-10 the release
        // in select while the UPDATE is in arbitration, tag read or compare; 7 and 11 the
        // fill event or the release in tag read or compare while the UPDATE is in select
        bool seen[12] = {};
        uint32_t upd_ctx = 0, seg = 0;
        bool upd_live = false;
        auto* r = tb->top->rootp;
        auto bits = [](const VlWide<4>& w, int lo, int n) -> uint32_t {
            uint64_t v = ((uint64_t)w[(lo + n - 1) / 32] << 32 | w[lo / 32]);
            if ((lo + n - 1) / 32 == lo / 32) v = w[lo / 32];
            return (uint32_t)((v >> (lo % 32)) & ((1ull << n) - 1));
        };
        uint32_t landed_before = 0;
        int prev_where = IN_NONE;
        // Called after each clock edge, so the registers show the coming cycle. A
        // request that put() presents after the edge is in arbitration in that cycle.
        auto observe = [&](bool presented) {
            uint32_t landed = r->bft_mapc__DOT__u_mshr__DOT__landed_reg;
            uint32_t rising = landed & ~landed_before;
            landed_before = landed;
            if (!upd_live) return;
            int where = IN_NONE;
            if (presented || (tb->cl[1].valid && tb->cl[1].op.ctx == upd_ctx)) where = IN_ARB;
            if (r->bft_mapc__DOT__s1_valid_reg && r->bft_mapc__DOT__s1_src_reg == 0 &&
                bits(r->bft_mapc__DOT__s1_opb_reg, 0, 24) == upd_ctx)
                where = IN_TAG;
            if (r->bft_mapc__DOT__u_way__DOT__cmp_valid_reg && r->bft_mapc__DOT__u_way__DOT__cmp_src_reg == 0 &&
                bits(r->bft_mapc__DOT__u_way__DOT__cmp_opb_reg, 0, 24) == upd_ctx)
                where = IN_CMP;
            bool sel_upd = r->bft_mapc__DOT__u_way__DOT__sel_valid_reg &&
                           r->bft_mapc__DOT__u_way__DOT__sel_src_reg == 0 &&
                           bits(r->bft_mapc__DOT__u_way__DOT__sel_opb_reg, 0, 24) == upd_ctx;
            if (sel_upd) where = IN_SEL;
            // a new landed flag means the line engine wrote the last row of the fill
            if (rising && !presented && prev_where != IN_NONE) seen[prev_where - IN_ARB] = true;
            prev_where = where;
            uint32_t sel_src = r->bft_mapc__DOT__u_way__DOT__sel_src_reg;
            bool sel_ev = r->bft_mapc__DOT__u_way__DOT__sel_valid_reg && (sel_src == 5 || sel_src == 6) &&
                          bits(r->bft_mapc__DOT__u_way__DOT__sel_opb_reg, 94, 25) == seg;
            if (sel_ev && where >= IN_ARB && where <= IN_CMP) seen[(sel_src == 5 ? 4 : 8) + where - IN_ARB] = true;
            uint32_t cmp_src = r->bft_mapc__DOT__u_way__DOT__cmp_src_reg;
            uint32_t s1_src = r->bft_mapc__DOT__s1_src_reg;
            bool cmp_ev = r->bft_mapc__DOT__u_way__DOT__cmp_valid_reg && (cmp_src == 5 || cmp_src == 6) &&
                          bits(r->bft_mapc__DOT__u_way__DOT__cmp_opb_reg, 94, 25) == seg;
            bool s1_ev = r->bft_mapc__DOT__s1_valid_reg && (s1_src == 5 || s1_src == 6) &&
                         bits(r->bft_mapc__DOT__s1_opb_reg, 94, 25) == seg;
            if (sel_upd && cmp_ev) seen[cmp_src == 5 ? 7 : 11] = true;
            if (sel_upd && s1_ev) seen[s1_src == 5 ? 7 : 11] = true;
        };
        tb->monitor = [&]() { observe(false); };
        for (uint32_t d = 0; d < 90 && tb->fail.empty(); d++) {
            seg = 700000 + d * 131;
            uint32_t e = d % 64;
            tb->put(0, mop::LOOKUP, (seg << 6) | e);
            for (uint32_t i = 0; i < d; i++) tb->tick();
            tb->put(1, mop::UPDATE, (seg << 6) | e, 0x05000000 + d);
            upd_ctx = tb->cl[1].op.ctx;
            upd_live = true;
            prev_where = IN_NONE;
            observe(true);
            tb->put(0, mop::LOOKUP, (seg << 6) | e);
            tb->drain();
            upd_live = false;
        }
        tb->monitor = nullptr;
        tb->global(mop::CLEAN_ALL);
        static const char* names[12] = {"landing/arb", "landing/tag", "landing/cmp", "landing/sel",
                                        "fill/arb",    "fill/tag",    "fill/cmp",    "fill/sel",
                                        "release/arb", "release/tag", "release/cmp", "release/sel"};
        for (int i = 0; i < 12; i++)
            if (!seen[i]) tb->set_error(std::string("pairing not reached: ") + names[i]);
        for (int i = 0; i < 12; i++) printf("INFO mapc/dr26_fill_stage %s %s\n", names[i], seen[i] ? "reached" : "missed");
        report("dr26_fill_stage", *tb);
    }

    // A CLEAN of a dirty line and a later eviction of the same line, with the write
    // channel slow enough that both bursts wait: DDR must end with the newer data
    if (want("clean_evict_order")) {
        std::unique_ptr<Tb> tb(fresh(argc, argv, seed + 17));
        tb->slave.p_wready = 0.05;
        for (uint32_t round = 0; round < 16 && tb->fail.empty(); round++) {
            uint32_t set = 90 + round;
            uint32_t x = 500000 + set;
            uint32_t e = (round * 11) % 64;
            tb->put(0, mop::UPDATE, (x << 6) | e, 0x0C100000 + round);
            tb->drain();
            tb->put(3, mop::CLEAN, x << 6);
            tb->put(0, mop::UPDATE, (x << 6) | e, 0x0C200000 + round);
            for (uint32_t k = 1; k <= 8; k++) tb->put(1, mop::LOOKUP, ((x + 128 * k) << 6) | k);
            tb->put(0, mop::LOOKUP, (x << 6) | e);
            tb->drain();
        }
        tb->slave.p_wready = 1.0;
        tb->global(mop::CLEAN_ALL);
        report("clean_evict_order", *tb);
    }

    // Requests that wait at the client ports while the results are stalled, arriving one or
    // two a cycle in a random client order, all on one entry: each result shows the order taken
    if (want("client_order")) {
        std::unique_ptr<Tb> tb(fresh(argc, argv, seed + 19));
        for (uint32_t round = 0; round < 48 && tb->fail.empty(); round++) {
            uint32_t seg = 2000 + round, e = round & 63;
            uint32_t g = (seg << 6) | e;
            tb->put(0, mop::UPDATE, g, 0x0D000000 + round);
            tb->drain();

            // hits on other entries of the segment until a csr request waits three cycles
            tb->stall_until = tb->cycle + 100000;
            uint32_t n = 1;
            for (int waited = 0; waited < 3 && tb->fail.empty();) {
                if (!tb->cl[5].valid) {
                    tb->present(5, mop::LOOKUP, (seg << 6) | ((e + n++) & 63));
                    waited = 0;
                } else {
                    waited++;
                }
                tb->tick();
            }

            int order[5] = {0, 1, 2, 3, 4};
            for (int i = 4; i > 0; i--) std::swap(order[i], order[tb->rnd(i + 1)]);
            for (int k = 0; k < 5;) {
                int batch = 1 + (int)tb->rnd(2);
                for (int j = 0; j < batch && k < 5; j++, k++) {
                    int c = order[k];
                    uint32_t op = c == 4 ? mop::GC_LOOKUP : (c + round) % 3 == 0 ? mop::LOOKUP : mop::UPDATE;
                    tb->present(c, op, g, 0x0E000000 + round * 16 + c);
                }
                tb->tick();
            }
            tb->stall_until = tb->cycle + tb->rnd(4);
            tb->drain();
        }
        tb->global(mop::CLEAN_ALL);
        report("client_order", *tb);
    }

    // GC lookups and relocation CAS racing host and wbuf writes on a few sets, so that the
    // segments are in turn cached, filling, evicted and cold
    if (want("gc_hot")) {
        std::unique_ptr<Tb> tb(fresh(argc, argv, seed + 15));
        backpressure(*tb, 0.8);
        Profile p;
        p.client_mask = 0x13;
        p.p_issue = 0.8;
        for (uint32_t round = 0; round < 6 && tb->fail.empty(); round++) {
            p.seg_base = 300000 + round * 7;
            p.nseg = 128 * 12;
            tb->run(p, 6000);
        }
        tb->global(mop::CLEAN_ALL);
        report("gc_hot", *tb);
    }

    // throughput at 90% hits with the 220-cycle DRAM: the mixed host stream, reads only, writes only
    struct Mix {
        const char* name;
        int mix;
        uint32_t clients;
        double floor;
    };
    const Mix mixes[] = {{"throughput", MIX_ALL, 0x01, 0.0},
                         {"throughput_read", MIX_READ, 0x01, 0.25},
                         {"throughput_write", MIX_WRITE, 0x03, 0.5}};
    for (const Mix& m : mixes) {
        if (!want(m.name)) continue;
        std::unique_ptr<Tb> tb(fresh(argc, argv, seed + 9));
        backpressure(*tb, 1.0);
        Profile warm;
        warm.seg_base = 0;
        warm.nseg = 512;
        warm.client_mask = 0x01;
        warm.p_issue = 1.0;
        tb->run(warm, 40000);
        Profile p = warm;
        p.client_mask = m.clients;
        p.mix = m.mix;
        p.seg_base = 1000000;
        p.nseg = 1000000;
        p.hot_frac = 0.9;
        p.hot_base = 0;
        p.hot_nseg = 512;
        uint64_t c0 = tb->cycle, a0 = tb->accepted, h0 = tb->hits, m0 = tb->misses;
        uint64_t b0 = tb->slave.r_beats + tb->slave.w_beats;
        tb->mshr_sum = tb->mshr_samples = 0;
        tb->run(p, 50000);
        double cycles = (double)(tb->cycle - c0);
        double ops = (double)(tb->accepted - a0);
        double rate = ops / cycles;
        double hit_rate = (double)(tb->hits - h0) / (double)(tb->hits - h0 + tb->misses - m0);
        printf("MEASURE mapc/%s ops_per_cycle %.3f hit_rate %.3f mshr_avg %.2f axi_beats_per_cycle %.3f\n",
               m.name, rate, hit_rate, (double)tb->mshr_sum / (double)tb->mshr_samples,
               (double)(tb->slave.r_beats + tb->slave.w_beats - b0) / cycles);
        if (hit_rate < 0.85 || hit_rate > 0.95) tb->set_error("hit rate outside 0.85 to 0.95");
        if (rate < m.floor) {
            char buf[96];
            snprintf(buf, sizeof buf, "%.3f operations a cycle, below %.2f", rate, m.floor);
            tb->set_error(buf);
        }
        report(m.name, *tb);
    }

    printf("%d passed, %d failed\n", passes, failures);
    return failures ? 1 : 0;
}
