// Check of the P2L areas that REPLAY rebuilds
#include "p2l_check.h"

#include <map>

#include "bft_regs.h"

namespace bft {

namespace {

constexpr unsigned kAreas = 16;
constexpr unsigned kAreaUnits = 4096;
constexpr unsigned kUnitWords = 1024;
constexpr uint32_t kAllOnes = 0xFFFFFFFFu;

}  // namespace

std::shared_ptr<P2lAreas> p2l_capture(Env& e) {
  auto areas = std::make_shared<P2lAreas>();
  areas->base = e.fw.read(BFT_REG_P2L_BASE);
  auto chained = e.fw.on_cfg_done;
  Env* env = &e;
  e.fw.on_cfg_done = [env, areas, chained](CfgOp& c) {
    if (chained) chained(c);
    if (c.op != kCfgReplay) return;
    P2lAreas& a = *areas;
    a.units = env->geom.pages;
    a.replays++;
    size_t area_words = size_t(a.units) * kUnitWords;
    a.words.assign(kAreas * area_words, 0);
    for (unsigned i = 0; i < kAreas; i++)
      for (uint32_t w = 0; w < area_words; w++)
        a.words[i * area_words + w] = env->ddr.read32((uint64_t(a.base) + uint64_t(i) * kAreaUnits) * 4096 + 4ull * w);
  };
  return areas;
}

std::vector<std::string> p2l_check(Env& e, const P2lAreas& areas, const std::set<unsigned>& sbs) {
  std::string where = "P2L rebuild";
  std::vector<std::string> fails;
  if (areas.replays == 0) {
    fails.push_back("no REPLAY completed while the P2L areas were watched");
    return fails;
  }

  // Word index {page, die, plane, unit} of every unit that holds the latest token of its LBA. A token
  // with two copies on NAND (a relocation whose flip may or may not have been journaled) allows either
  // its GMI or all ones.
  std::map<unsigned, std::map<uint32_t, uint32_t>> want, either;
  unsigned no_extent = 0;
  e.nand.for_each_unit([&](const Pua& p, const Data& d) {
    if (!sbs.count(p.block) || d.kind != Data::kToken) return;
    const TokenInfo* ti = e.ref.token_info(d.token);
    if (!ti || ti->gen != e.ref.ns_gen(ti->ns) || e.ref.latest(ti->ns, ti->lba) != d.token) return;
    unsigned extent = e.extent_of(ti->ns, ti->lba >> kExtentShift);
    if (extent == ~0u) {
      no_extent++;
      return;
    }
    uint32_t gmi = (extent << kExtentShift) | (ti->lba & ((1u << kExtentShift) - 1));
    uint32_t pos = p.page * kUnitWords + p.die * 16 + p.plane * 4 + p.unit;
    if (e.nand.copies(d.token) > 1) either[p.block][pos] = gmi;
    else want[p.block][pos] = gmi;
  });
  if (no_extent) g_check.note(strf("%s: %u latest tokens lie in extents the map does not name", where.c_str(), no_extent));

  size_t area_words = size_t(areas.units) * kUnitWords;
  auto mismatches = [&](unsigned sb, unsigned a, std::vector<std::string>* out) {
    const auto& w = want[sb];
    const auto& x = either[sb];
    unsigned bad = 0;
    for (uint32_t pos = 0; pos < area_words; pos++) {
      uint32_t got = areas.words[a * area_words + pos];
      auto wi = w.find(pos);
      uint32_t exp = wi == w.end() ? kAllOnes : wi->second;
      if (got == exp) continue;
      auto xi = x.find(pos);
      if (xi != x.end() && got == xi->second) continue;
      bad++;
      if (out && out->size() < 6)
        out->push_back(strf("word %u (page %u die %u plane %u unit %u) is 0x%08x, expected 0x%08x", pos,
                            pos / kUnitWords, (pos % kUnitWords) / 16, (pos / 4) % 4, pos % 4, got, exp));
    }
    return bad;
  };

  std::set<unsigned> taken;
  for (unsigned sb : sbs) {
    if (want[sb].empty()) {
      g_check.note(strf("%s: superblock %u holds no latest token of one copy, not checked", where.c_str(), sb));
      continue;
    }
    unsigned best = kAreas, best_bad = ~0u;
    for (unsigned a = 0; a < kAreas; a++) {
      if (taken.count(a)) continue;
      unsigned bad = mismatches(sb, a, nullptr);
      if (bad < best_bad) {
        best_bad = bad;
        best = a;
      }
    }
    if (best_bad == 0) {
      taken.insert(best);
      g_check.note(strf("%s: superblock %u is in area %u, %zu GMIs (%zu with two copies)", where.c_str(), sb, best,
                        want[sb].size(), either[sb].size()));
      continue;
    }
    std::vector<std::string> detail;
    mismatches(sb, best, &detail);
    std::string msg = strf("no area holds the P2L of superblock %u (%zu GMIs); area %u is nearest with %u wrong words:",
                           sb, want[sb].size(), best, best_bad);
    for (auto& d : detail) msg += " " + d + ";";
    fails.push_back(msg);
  }
  return fails;
}

}  // namespace bft
