// Stream map tests: placement after reset and after a power cut past a checkpoint round
#include <map>
#include <set>

#include "bft_regs.h"
#include "jformat.h"
#include "testlib.h"
#include "workload.h"

namespace bft {

namespace {

using summary_lib::cut_recover;

constexpr unsigned kStreams = 16;
constexpr uint32_t kStreamLbas = 2048;

struct Placed {
  std::vector<std::pair<CmdPtr, unsigned>> writes;  // WRITE and its stream
};

// A WRITE of 1 to 8 units on a random stream, inside that stream's own LBA range
CmdPtr write_on_stream(Env& e, Rng& rng, Placed& p) {
  unsigned s = unsigned(rng.below(kStreams));
  uint32_t n = 1 + uint32_t(rng.below(8));
  uint32_t lba = s * kStreamLbas + uint32_t(rng.below(kStreamLbas - n));
  CmdPtr c = e.host.write(1, lba, n, s);
  p.writes.push_back({c, s});
  return c;
}

void write_burst(Env& e, Rng& rng, Placed& p, unsigned count) {
  unsigned sent = 0;
  e.run_until(
      [&] {
        if (sent < count && e.host.pending() == 0 && e.host.in_flight() < e.host.qd) {
          write_on_stream(e, rng, p);
          sent++;
        }
        return sent == count;
      },
      400000, "WRITEs on random streams");
  e.wait_done(e.host.flush(), 800000);
  e.drain();
}

// Checks that the data of every stream of this power cycle went to superblocks of its expected host
// open superblock. The data's superblock comes from the NAND program addresses, and the open
// superblock of each data superblock from its SB_OPEN record in the journal of this power cycle.
void check_placement(Env& e, const Placed& p, const unsigned slot_of[kStreams], const std::string& label) {
  std::map<uint64_t, unsigned> stream_of_token;
  for (auto& w : p.writes) {
    require(w.first->status == kStOk, strf("%s: WRITE completed with status %u", label.c_str(), w.first->status));
    for (uint64_t t : w.first->tokens) stream_of_token[t] = w.second;
  }

  std::map<unsigned, std::set<unsigned>> streams_of_sb;
  std::set<uint64_t> found;
  std::map<uint32_t, JournalUnit> units;
  e.nand.for_each_unit([&](const Pua& at, const Data& d) {
    if (d.life != e.nand.life) return;
    if (d.kind == Data::kToken) {
      auto it = stream_of_token.find(d.token);
      if (it == stream_of_token.end()) return;
      streams_of_sb[at.block].insert(it->second);
      found.insert(d.token);
      return;
    }
    JournalUnit u;
    if (d.kind == Data::kBlob && is_journal_unit(*d.blob) && parse_journal_unit(*d.blob, u)) units[u.seq] = u;
  });
  require(found.size() == stream_of_token.size(),
          strf("%s: %zu of %zu written units are on NAND after the FLUSH", label.c_str(), found.size(),
               stream_of_token.size()));

  std::map<unsigned, unsigned> osb_of_sb;
  for (auto& kv : units)
    for (uint64_t r : kv.second.records) {
      JournalRecord j = decode_record(r);
      if (!j.mapset && j.type == kRecSbOpen) osb_of_sb[unsigned(r & 0x3FF)] = unsigned(r >> 10) & 7;
    }

  std::string seen;
  for (auto& kv : streams_of_sb) {
    auto o = osb_of_sb.find(kv.first);
    require(o != osb_of_sb.end(), strf("%s: no SB_OPEN record of data superblock %u", label.c_str(), kv.first));
    seen += strf(" %u(osb %u):", kv.first, o->second);
    for (unsigned s : kv.second) seen += strf(" %u", s);
    for (unsigned s : kv.second)
      require(slot_of[s] == o->second,
              strf("%s: stream %u, mapped to host open superblock %u, has data in superblock %u of open superblock %u;"
                   " superblocks and their streams:%s",
                   label.c_str(), s, slot_of[s], kv.first, o->second, seen.c_str()));
  }
  g_check.note(strf("%s: data superblocks and their streams:%s", label.c_str(), seen.c_str()));
}

// STREAM_MAP of every stream, a checkpoint round, traffic and a cut: REPLAY from that round's root
// must bring back the committed map, which the snapshot holds
void t_smap_ckpt_cut(Env& e) {
  e.opt.ns_units = 40000;
  boot(e);
  Rng rng(e.opt.seed);

  // the reset map: stream s on host open superblock s mod 4
  unsigned reset_slot[kStreams], slot[kStreams];
  for (unsigned s = 0; s < kStreams; s++) reset_slot[s] = s % 4;
  Placed before;
  write_burst(e, rng, before, 80);
  check_placement(e, before, reset_slot, "after reset");

  // a map whose classes and slots both differ from the reset map
  for (unsigned s = 0; s < kStreams; s++) {
    slot[s] = (s / 4 + 1) % 4;
    uint64_t c = e.fw.cfg(kCfgStreamMap, 0, s, slot[s]);
    require(Firmware::cfgc_status(c) == kCfgsOk,
            strf("STREAM_MAP of stream %u: status %u", s, Firmware::cfgc_status(c)));
  }
  uint16_t seq = e.fw.cfg_send(kCfgCheckpoint);
  require(Firmware::cfgc_status(e.fw.cfg_wait(seq)) == kCfgsOk, "CHECKPOINT not OK");
  require(Firmware::cfgc_status(e.fw.cfg_wait(seq, true, 3000000)) == kCfgsOk, "CHECKPOINT root not OK");

  Placed mapped;
  write_burst(e, rng, mapped, 40);
  check_placement(e, mapped, slot, "after STREAM_MAP");

  cut_recover(e, "after the checkpoint round");
  Placed after;
  write_burst(e, rng, after, 300);
  check_placement(e, after, slot, "after the cut");
  e.audit("end");
}

}  // namespace

const std::vector<TestDef>& smap_tests() {
  static const std::vector<TestDef> tests = {
      {"smap_ckpt_cut", "stream map after reset, and after a cut past the checkpoint round that follows it",
       t_smap_ckpt_cut},
  };
  return tests;
}

}  // namespace bft
