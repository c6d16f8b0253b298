// Check of the P2L areas that REPLAY rebuilds, against the NAND and reference models
#pragma once

#include <cstdint>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "harness.h"

namespace bft {

// The 16 P2L areas (first reg_geom_pages units each) as the last REPLAY left them
struct P2lAreas {
  uint32_t base = 0;  // P2L_BASE, in 4 KiB units
  unsigned units = 0;
  uint64_t replays = 0;
  std::vector<uint32_t> words;
};

// Copy the areas each time a REPLAY completes, before anything can reuse them
std::shared_ptr<P2lAreas> p2l_capture(Env& e);

// Every superblock of sbs that holds a latest token must have an area of its own in which the word
// of each such unit is its GMI and every other word is all ones. Call it once the recovery check
// has settled the reference model. Returns one message per superblock that no area matches.
std::vector<std::string> p2l_check(Env& e, const P2lAreas& areas, const std::set<unsigned>& sbs);

}  // namespace bft
