// Sequential map model: applies map operations in acceptance order and predicts their results
#pragma once
#include <cstdint>
#include <deque>
#include <unordered_map>
#include <vector>

#include "axi_slave.h"

namespace mop {
enum : uint32_t {
    LOOKUP = 0,
    UPDATE = 1,
    CAS = 2,
    UNMAP = 3,
    CLEAN = 4,
    COPY = 5,
    RAW_WRITE = 6,
    CLEAN_ALL = 7,
    INVAL_ALL = 8,
    GC_LOOKUP = 9,
    GC_CAS = 10
};
}

constexpr uint32_t UNMAPPED = 0xFFFFFFFFu;
constexpr uint32_t LOST = 0xFFFFFFFEu;

inline bool is_bufres(uint32_t v) { return ((v >> 2) & 0xFFF) == 0xFFF && (v >> 24) == 0; }
inline uint32_t bufres(uint32_t slot) { return ((slot >> 2) << 14) | (0xFFFu << 2) | (slot & 3); }
inline uint32_t bufres_slot(uint32_t v) { return (((v >> 14) & 0x3FF) << 2) | (v & 3); }

struct MapOp {
    int client = 0;
    uint32_t op = 0, gmi = 0, value = 0, expect = 0, ctx = 0;
};

struct Expect {
    uint32_t op = 0, gmi = 0, oldv = 0, newv = 0;
    bool ok = true, last = true, check_values = true;
    bool has_row = false;
    uint32_t row[8] = {};
    uint32_t mask = 0;
    // COPY: staging address and the expected 64 entries
    bool copy = false;
    uint64_t stage_addr = 0;
    std::vector<uint32_t> stage;
    bool clean_all = false, inval_all = false;
};

struct MapModel {
    Memory* mem = nullptr;
    uint64_t base = 0;
    std::unordered_map<uint32_t, uint32_t> overlay;
    uint32_t (*prev_value)(uint32_t slot) = nullptr;

    uint32_t get(uint32_t g) const {
        auto it = overlay.find(g);
        return it != overlay.end() ? it->second : mem->word(base + 4ull * g);
    }
    void set(uint32_t g, uint32_t v) { overlay[g] = v; }

    // Results of one operation, in the order they leave the cache
    std::vector<Expect> apply(const MapOp& o) {
        std::vector<Expect> out;
        Expect e;
        e.op = o.op;
        e.gmi = o.gmi;
        switch (o.op) {
            case mop::LOOKUP:
            case mop::GC_LOOKUP:
                e.oldv = e.newv = get(o.gmi);
                out.push_back(e);
                break;
            case mop::UPDATE:
            case mop::RAW_WRITE:
                e.oldv = get(o.gmi);
                e.newv = o.value;
                set(o.gmi, o.value);
                out.push_back(e);
                break;
            case mop::CAS:
            case mop::GC_CAS:
                e.oldv = get(o.gmi);
                e.newv = o.value;
                e.ok = e.oldv == o.expect;
                if (e.ok) set(o.gmi, o.value);
                out.push_back(e);
                break;
            case mop::UNMAP: {
                uint32_t seg = o.gmi >> 6, first = o.gmi & 63, last = o.value & 63;
                if (last < first) last = first;
                for (uint32_t r = first >> 3; r <= (last >> 3); r++) {
                    Expect u;
                    u.op = o.op;
                    // every row result carries the request's range
                    u.gmi = o.gmi;
                    u.check_values = false;
                    u.has_row = true;
                    u.last = r == (last >> 3);
                    for (uint32_t i = 0; i < 8; i++) {
                        uint32_t g = (seg << 6) | (r << 3) | i;
                        u.row[i] = get(g);
                        uint32_t idx = (r << 3) | i;
                        bool in = idx >= first && idx <= last;
                        if (in && u.row[i] != UNMAPPED) u.mask |= 1u << i;
                    }
                    for (uint32_t i = 0; i < 8; i++) {
                        uint32_t idx = (r << 3) | i;
                        if (idx >= first && idx <= last) set((seg << 6) | idx, UNMAPPED);
                    }
                    out.push_back(u);
                }
                break;
            }
            case mop::COPY: {
                e.check_values = false;
                e.copy = true;
                uint32_t seg = o.gmi >> 6;
                e.stage_addr = ((uint64_t)(o.value & 0x0FFFFFFF) << 12) | ((uint64_t)(seg & 15) << 8);
                for (uint32_t i = 0; i < 64; i++) {
                    uint32_t v = get((seg << 6) | i);
                    e.stage.push_back(is_bufres(v) ? prev_value(bufres_slot(v)) : v);
                }
                out.push_back(e);
                break;
            }
            case mop::CLEAN:
                e.check_values = false;
                out.push_back(e);
                break;
            case mop::CLEAN_ALL:
                e.check_values = false;
                e.clean_all = true;
                out.push_back(e);
                break;
            case mop::INVAL_ALL:
                e.check_values = false;
                e.inval_all = true;
                out.push_back(e);
                break;
            default:
                e.check_values = false;
                e.ok = false;
                out.push_back(e);
                break;
        }
        return out;
    }
};
