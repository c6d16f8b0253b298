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

// A geometry of 15 data superblocks of 512 units (128 with two pages), so GC runs after a few
// thousand writes
void small_pool(Env& e, uint64_t ns_units = 0x1000, unsigned pages = 4);

uint32_t tune_word(unsigned low, unsigned high, unsigned reserve);
void gc_tune(Env& e, unsigned low, unsigned high, unsigned reserve, unsigned policy = 0);

// NAND operations that carry GC buffer handles
bool gc_read(Env& e, const NandOp& op);
bool gc_program(Env& e, const NandOp& op);

}  // namespace bft
