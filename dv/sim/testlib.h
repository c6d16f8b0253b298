// Helpers shared by the directed top-level tests
#pragma once

#include <cstdint>
#include <string>

#include "harness.h"

namespace bft {

void require(bool cond, const std::string& msg);

// APB access that fails the test on an error response
uint32_t reg(Env& e, uint32_t addr, const char* name);
uint64_t counter(Env& e, uint32_t off, const char* name);

// The tightest legal pool: 19 pool superblocks of 512 units (256 with two pages), GC_TUNE low 4,
// high 5, reserve 2 sent at boot, and namespace 1 as large as the capacity rule allows, exactly
// the minimum spare. With retire_dies, room is kept for that many DIE_RETIREs; with bad_blocks, for
// that many grown bad blocks. Returns the capacity.
constexpr unsigned kPoolBlocks = 20;
constexpr unsigned kTightLow = 4, kTightHigh = 5, kTightReserve = 2;
uint64_t small_pool(Env& e, unsigned pages = 4, unsigned retire_dies = 0, unsigned bad_blocks = 0);

uint32_t tune_word(unsigned low, unsigned high, unsigned reserve);
void gc_tune(Env& e, unsigned low, unsigned high, unsigned reserve, unsigned policy = 0);

// Sequential writes of LBAs [from, to) of namespace 1 in 16-unit commands, then FLUSH
void fill_range(Env& e, uint32_t from, uint32_t to);

// Strict READ of LBAs [0, to) of namespace 1 (all of it by default) against the reference model
void read_all(Env& e, uint64_t to = 0);

// NAND operations that carry GC buffer handles
bool gc_read(Env& e, const NandOp& op);
bool gc_program(Env& e, const NandOp& op);

}  // namespace bft
