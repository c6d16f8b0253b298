// Top-level tests of summaries written again, rebuilt by REPLAY and copied forward
#include <algorithm>
#include <cstring>
#include <map>
#include <set>
#include <unordered_map>

#include "bft_regs.h"
#include "jformat.h"
#include "testlib.h"
#include "workload.h"

namespace bft {

namespace {

using namespace summary_lib;

constexpr unsigned kStateOpen = 2, kStateMapj = 7;
constexpr uint32_t kP2lPad = 0xFFFFFFFFu;

uint32_t blob_word(const Blob& b, unsigned i) {
  uint32_t v;
  memcpy(&v, b.data() + 4 * i, 4);
  return v;
}

// Journal records, erases and GC reads seen at the NAND ports, with the check of every SUMMARY_SET
// record against the formats (Records) and the reference model. The erase count of a superblock is
// the number of its erases seen at the ports. An erase that a power cut may have caught before its
// SB_ERASE record was durable (no FLUSH accepted well after it in the same power cycle) may or may
// not be in the count that REPLAY restores, so it widens the allowed range by one.
//
// A summary is held while durable state names it. A REPLAY writes nothing that a later REPLAY needs
// until its closing root, so the summaries that a REPLAY cut before any root of its power cycle
// wrote are named by nothing, and the address named before them stands.
class Ledger {
 public:
  struct Address {
    uint32_t pua;
    uint64_t cycle;
    uint32_t life = 0;
    bool replay = false;
  };
  uint64_t sets = 0, sets_in_replay = 0, gc_reads = 0;
  std::map<unsigned, std::vector<Address>> closes;   // SB_CLOSE records by superblock
  std::map<unsigned, std::vector<Address>> history;  // summary addresses of each superblock, UNMAPPED once gone
  std::map<unsigned, std::vector<Address>> set_records;  // SUMMARY_SET records by superblock
  std::map<unsigned, uint64_t> last_gc_read;

  Ledger(Env& env, Watch& watch) : e(env), w(watch), die_erases(env.geom.blocks), events(env.geom.blocks) {
    w.extra = [this](const NandOp& op, uint64_t now) { see(op, now); };
    previous_flush = e.host.on_flush_done;
    e.host.on_flush_done = [this](Cmd& c) {
      flushes.push_back({e.nand.life, c.t_accept});
      if (previous_flush) previous_flush(c);
    };
    for (auto& c : e.ch) {
      previous_done.push_back(c->on_program_done);
      auto previous = c->on_program_done;
      c->on_program_done = [this, previous](const NandOp& op, uint64_t now) {
        if (op.pua.block == 0 && op.status == kNsOk) last_root[e.nand.life] = now;
        if (previous) previous(op, now);
      };
    }
    margin = 20 * e.opt.timing.t_erase + 20000;
  }
  ~Ledger() {
    w.extra = nullptr;
    e.host.on_flush_done = previous_flush;
    for (size_t i = 0; i < e.ch.size() && i < previous_done.size(); i++) e.ch[i]->on_program_done = previous_done[i];
  }

  // Summary address of sb that durable state names, false if none
  bool named(unsigned sb, uint32_t& pua) const {
    auto it = history.find(sb);
    if (it == history.end()) return false;
    for (auto a = it->second.rbegin(); a != it->second.rend(); ++a) {
      if (!held(*a)) continue;
      pua = a->pua;
      return pua != kMapUnmapped;
    }
    return false;
  }

  // Superblock erases seen so far
  size_t erases(unsigned sb) const { return events[sb].size(); }

  // First SB_CLOSE record of sb programmed after `since`
  bool close_after(unsigned sb, uint64_t since, uint32_t& pua) const {
    auto it = closes.find(sb);
    if (it == closes.end()) return false;
    for (auto& c : it->second)
      if (c.cycle > since) {
        pua = c.pua;
        return true;
      }
    return false;
  }

  // Superblocks whose latest summary lies in another superblock, by holding superblock
  std::map<unsigned, std::set<unsigned>> holders() const {
    std::map<unsigned, std::set<unsigned>> out;
    uint32_t pua;
    for (auto& kv : history) {
      if (!named(kv.first, pua)) continue;
      unsigned h = Pua::decode(pua).block;
      if (h != kv.first) out[h].insert(kv.first);
    }
    return out;
  }

  // Live units that a rebuilt summary left out are judged once REPLAY has rebased the model
  void settle() {
    for (auto& p : pending) {
      if (events[p.sb].size() != p.erases) continue;
      const TokenInfo* ti = e.ref.token_info(p.token);
      if (!ti || !live(p.token, *ti)) continue;
      problem(strf("SUMMARY_SET of superblock %u (cycle %llu): page %u of the summary at %s has 0x%08x for %s, "
                   "which holds the latest data of ns %u lba 0x%x after REPLAY",
                   p.sb, (unsigned long long)p.cycle, p.page, Pua::decode(p.pua).str().c_str(), p.word,
                   p.where.str().c_str(), ti->ns, ti->lba));
    }
    pending.clear();
  }

  // Every problem becomes a deferred failure
  void finish() {
    settle();
    for (auto& m : problems) expect(false, m);
    if (dropped) expect(false, strf("%llu more SUMMARY_SET problems", (unsigned long long)dropped));
    problems.clear();
  }

 private:
  struct Event {
    uint64_t first, last;
    uint32_t life;
  };
  struct Pending {
    unsigned sb;
    size_t erases;
    uint64_t cycle, token;
    uint32_t pua, word;
    unsigned page;
    Pua where;
  };

  Env& e;
  Watch& w;
  std::vector<std::array<unsigned, 64>> die_erases;
  std::vector<std::vector<Event>> events;
  std::vector<std::pair<uint32_t, uint64_t>> flushes;  // power cycle, acceptance cycle
  std::set<std::pair<uint32_t, uint32_t>> units_seen;  // power cycle, journal sequence
  std::unordered_map<uint32_t, uint64_t> programmed_at;
  std::map<std::pair<unsigned, unsigned>, unsigned> extents;  // (ns, lba extent), GMI extent
  std::vector<Pending> pending;
  std::vector<std::string> problems;
  uint64_t dropped = 0, margin = 0;
  std::function<void(Cmd&)> previous_flush;
  std::vector<std::function<void(const NandOp&, uint64_t)>> previous_done;
  std::map<uint32_t, uint64_t> last_root;  // power cycle, cycle of its last root program

  // Written outside REPLAY, in the REPLAY still running, or before a root of its power cycle
  bool held(const Address& a) const {
    if (!a.replay || a.life == e.nand.life) return true;
    auto r = last_root.find(a.life);
    return r != last_root.end() && r->second > a.cycle;
  }

  void name(unsigned sb, uint32_t pua, uint64_t now) {
    history[sb].push_back({pua, now, e.nand.life, !e.fw.replay_done});
  }

  void problem(const std::string& m) {
    g_check.note("summary check: " + m);
    if (problems.size() < 12)
      problems.push_back(m);
    else
      dropped++;
  }

  bool live(uint64_t token, const TokenInfo& ti) const {
    return e.ref.ns_active(ti.ns) && ti.gen == e.ref.ns_gen(ti.ns) && e.ref.latest(ti.ns, ti.lba) == token &&
           e.nand.copies(token) == 1;
  }

  // The superblock was erased after summary unit 0 was programmed, so the summary is of its last life
  bool erased_since(unsigned sb, uint32_t pua) const {
    auto pt = programmed_at.find(pua);
    return !events[sb].empty() && pt != programmed_at.end() && events[sb].back().first > pt->second;
  }

  bool durable(const Event& ev) const {
    if (ev.life == e.nand.life) return true;
    for (auto& f : flushes)
      if (f.first == ev.life && f.second > ev.last + margin) return true;
    return false;
  }

  bool good(unsigned die, unsigned plane, unsigned block) const {
    return die < e.geom.dies && plane < e.geom.planes && !e.nand.is_bad(die, plane, block);
  }

  // Next position of a superblock in placement order: units, good planes, good dies, then pages
  bool next_position(Pua& p) const {
    if (++p.unit < 4) return true;
    p.unit = 0;
    for (;;) {
      if (++p.plane >= e.geom.planes) {
        p.plane = 0;
        if (++p.die >= e.geom.dies) {
          p.die = 0;
          if (++p.page >= e.geom.pages) return false;
        }
      }
      if (good(p.die, p.plane, p.block)) return true;
    }
  }

  bool gmi_matches(uint32_t word, const TokenInfo& ti) {
    if (word >> 31 || (word & 0xFFFFF) != (ti.lba & 0xFFFFF)) return false;
    auto key = std::make_pair(ti.ns, unsigned(ti.lba >> kExtentShift));
    unsigned extent = word >> kExtentShift;
    auto it = extents.find(key);
    if (it != extents.end()) return it->second == extent;
    auto known = e.extent_map.find(key);
    if (known != e.extent_map.end() && known->second != extent) return false;
    extents[key] = extent;
    return true;
  }

  void see(const NandOp& op, uint64_t now) {
    if (op.pua.block == 0 || op.pua.block >= e.geom.blocks) return;
    unsigned b = op.pua.block;
    if (op.kind == kNkErase) {
      unsigned n = ++die_erases[b][op.die];
      if (n > events[b].size()) {
        events[b].push_back({now, now, e.nand.life});
        erased(b, now);
      } else {
        events[b][n - 1].last = now;
      }
      return;
    }
    if (gc_read(e, op)) {
      gc_reads++;
      last_gc_read[b] = now;
      return;
    }
    if (op.kind != kNkProgram) return;
    for (size_t i = 0; i < op.data.size(); i++) {
      Pua p = op.pua;
      p.plane = Watch::plane_of_beat(op.pmask, i);
      p.unit = unsigned(i % 4);
      programmed_at[p.encode()] = now;
    }
    for (const Data& d : op.data) {
      JournalUnit u;
      if (d.kind != Data::kBlob || !is_journal_unit(*d.blob) || !parse_journal_unit(*d.blob, u)) continue;
      if (!units_seen.insert({e.nand.life, u.seq}).second) continue;
      for (uint64_t r : u.records) {
        JournalRecord j = decode_record(r);
        if (j.mapset) continue;
        if (j.type == kRecSbClose) {
          closes[j.sb].push_back({j.pua, now});
          name(j.sb, j.pua, now);
          if (j.pua == kMapUnmapped) continue;
          if (j.sb && j.sb < e.geom.blocks && w.sb[j.sb].data && !erased_since(j.sb, j.pua))
            check_content(j.sb, j.pua, now, !e.fw.replay_done,
                          strf("SB_CLOSE of superblock %u with summary at %s (cycle %llu)", j.sb,
                               Pua::decode(j.pua).str().c_str(), (unsigned long long)now));
        } else if (j.type == kRecSummarySet) {
          check_set(j.sb, j.pua, unsigned(r >> 42) & 0xFFFF, r, now);
        }
      }
    }
  }

  // Units of superblock b that hold the only copy of their LBA's latest data
  unsigned sole_copies(unsigned b) const {
    unsigned n = 0;
    for (unsigned d = 0; d < e.geom.dies; d++)
      for (unsigned pl = 0; pl < e.geom.planes; pl++) {
        const Nand::Block* blk = e.nand.find_block(d, pl, b);
        if (!blk) continue;
        for (unsigned pg = 0; pg < blk->pages.size() && pg < blk->next_page; pg++)
          for (unsigned u = 0; u < 4; u++) {
            const Data& x = blk->pages[pg][u];
            if (x.kind != Data::kToken) continue;
            const TokenInfo* ti = e.ref.token_info(x.token);
            if (ti && live(x.token, *ti)) n++;
          }
      }
    return n;
  }

  // An erase of a superblock that still holds the latest summary of one whose data GC still needs
  void erased(unsigned b, uint64_t now) {
    history[b].push_back({kMapUnmapped, now, e.nand.life, false});
    for (auto& kv : history) {
      uint32_t pua;
      if (kv.first == b || !named(kv.first, pua)) continue;
      const Address& at =
          *std::find_if(kv.second.rbegin(), kv.second.rend(), [&](const Address& a) { return held(a); });
      Pua p = Pua::decode(pua);
      if (p.block != b || !w.sb[kv.first].data) continue;
      unsigned n = sole_copies(kv.first);
      if (n)
        problem(strf("superblock %u is erased while it holds the latest summary of superblock %u (%s, programmed "
                     "by cycle %llu), which holds the only copy of %u latest units",
                     b, kv.first, p.str().c_str(), (unsigned long long)at.cycle, n));
    }
  }

  void check_set(unsigned sb, uint32_t pua, unsigned ecount, uint64_t raw, uint64_t now) {
    bool in_replay = !e.fw.replay_done;
    sets++;
    if (in_replay) sets_in_replay++;
    Pua at = Pua::decode(pua);
    std::string what = strf("SUMMARY_SET %016llx (superblock %u, summary at %s, erase count %u, cycle %llu%s)",
                            (unsigned long long)raw, sb, at.str().c_str(), ecount, (unsigned long long)now,
                            in_replay ? ", in REPLAY" : "");
    if (sb == 0 || sb >= e.geom.blocks) {
      problem(what + ": no data superblock");
      return;
    }
    if (!w.sb[sb].data) problem(what + ": the superblock holds no host or GC data since its last erase");
    if (at.die >= e.geom.dies || at.plane >= e.geom.planes || at.block == 0 || at.block >= e.geom.blocks ||
        at.page >= e.geom.pages || !good(at.die, at.plane, at.block)) {
      problem(what + ": the address is no good position of the geometry");
      return;
    }
    if (at.block == sb || w.sb[at.block].data)
      problem(what + strf(": the summary lies in superblock %u, a data superblock, not on the map/journal stream",
                          at.block));
    name(sb, pua, now);
    set_records[sb].push_back(history[sb].back());

    // Erase count against the erases seen at the ports
    size_t n = events[sb].size(), uncertain = 0;
    for (auto& ev : events[sb])
      if (!durable(ev)) uncertain++;
    auto pt = programmed_at.find(pua);
    bool after = erased_since(sb, pua);
    size_t low = n - std::min(n, uncertain + (after ? 1 : 0));
    if (ecount < low || ecount > n)
      problem(what + strf(": %zu erases of the superblock were seen at the NAND ports (%zu of them perhaps lost to "
                          "a cut), so the count must lie in %zu to %zu",
                          n, uncertain, low, n));
    if (pt == programmed_at.end()) problem(what + ": summary unit 0 was never programmed");

    if (after) {
      if (on_nand(at, what)) g_check.note(what + ": the superblock was erased since, content not checked");
      return;
    }
    check_content(sb, pua, now, in_replay, what);
  }

  // Summary units 0 to pages - 1 from at, in placement order of the superblock that holds them
  bool on_nand(const Pua& at, const std::string& what, std::vector<BlobPtr>* out = nullptr) {
    Pua p = at;
    for (unsigned k = 0; k < e.geom.pages; k++) {
      Data d = e.nand.unit(p);
      if (d.kind != Data::kBlob || is_journal_unit(*d.blob)) {
        problem(what + strf(": summary unit %u at %s holds %s", k, p.str().c_str(),
                            d.kind == Data::kBlob ? "a journal unit" : d.str().c_str()));
        return false;
      }
      if (out) out->push_back(d.blob);
      if (k + 1 < e.geom.pages && !next_position(p)) {
        problem(what + strf(": summary unit %u lies past the end of superblock %u", k + 1, at.block));
        return false;
      }
    }
    return true;
  }

  // P2L words of every host or GC unit of the superblock against the tokens on NAND
  void check_content(unsigned sb, uint32_t pua, uint64_t now, bool in_replay, const std::string& what) {
    std::vector<BlobPtr> units;
    if (!on_nand(Pua::decode(pua), what, &units)) return;
    size_t n = events[sb].size();
    unsigned words = 0;
    for (unsigned page = 0; page < e.geom.pages; page++)
      for (unsigned d = 0; d < e.geom.dies; d++)
        for (unsigned pl = 0; pl < e.geom.planes; pl++) {
          if (!good(d, pl, sb)) continue;
          for (unsigned u = 0; u < 4; u++) {
            Pua q;
            q.die = d;
            q.plane = pl;
            q.block = sb;
            q.page = page;
            q.unit = u;
            Data x = e.nand.unit(q);
            if (x.kind != Data::kToken) continue;
            const TokenInfo* ti = e.ref.token_info(x.token);
            if (!ti || !e.ref.ns_active(ti->ns) || ti->gen != e.ref.ns_gen(ti->ns)) continue;
            uint32_t word = blob_word(*units[page], d * 16 + pl * 4 + u);
            bool named = gmi_matches(word, *ti);
            if (!named && word != kP2lPad) {
              problem(what + strf(": page %u word %u is 0x%08x, but %s holds ns %u lba 0x%x", page,
                                  d * 16 + pl * 4 + u, word, q.str().c_str(), ti->ns, ti->lba));
              return;
            }
            if (named) words++;
            if (named || !live(x.token, *ti)) continue;
            if (in_replay) {
              pending.push_back({sb, n, now, x.token, pua, word, page, q});
            } else {
              problem(what + strf(": page %u leaves out %s, the latest data of ns %u lba 0x%x", page,
                                  q.str().c_str(), ti->ns, ti->lba));
              return;
            }
          }
        }
    g_check.note(what + strf(": %u P2L words name their unit's GMI", words));
  }
};

// The next summary program of a data superblock fails on the plane of its first summary unit
struct SummaryFail {
  int sb = -1;
  uint64_t cycle = 0;
};

void fail_next_summary(Env& e, Watch& w, Rng& rng, SummaryFail& f) {
  e.faults.program_hook = [&](const NandOp& op, unsigned& plane) {
    if (f.sb >= 0 || op.pua.block == 0 || !w.sb[op.pua.block].data) return false;
    for (size_t i = 0; i < op.refs.size(); i++)
      if (w.summary_ref(op.refs[i])) {
        plane = Watch::plane_of_beat(op.pmask, i);
        f.sb = int(op.pua.block);
        f.cycle = e.cycle;
        w.erased.erase(op.pua.block);
        g_check.note(strf("PROGRAM_FAIL injected on the summary of superblock %d at %s plane %u", f.sb,
                          op.pua.str().c_str(), plane));
        return true;
      }
    return false;
  };
  for (uint64_t n = 0; f.sb < 0; n += 128) {
    require(n < 6 * e.ref.ns_size(1), "no summary program of a data superblock was seen");
    write_random(e, 128, rng);
  }
  e.faults.program_hook = nullptr;
}

void flush_wait(Env& e) {
  auto f = e.host.flush();
  e.wait_done(f, 2000000);
}

// Short runs of writes, each with a FLUSH, until the SB_CLOSE record of sb reaches NAND, then one more
// FLUSH so that it is durable. Returns the summary address that the record carries.
uint32_t wait_close(Env& e, Ledger& led, unsigned sb, uint64_t since, Rng& rng) {
  uint32_t pua = 0;
  for (unsigned n = 0; !led.close_after(sb, since, pua); n++) {
    require(n < 64, strf("no SB_CLOSE record of superblock %u reached NAND in 64 runs of writes and FLUSH", sb));
    write_random(e, 16, rng);
    flush_wait(e);
  }
  flush_wait(e);
  g_check.note(strf("SB_CLOSE of superblock %u carries summary address 0x%08x", sb, pua));
  return pua;
}

bool foreign(uint32_t pua, unsigned sb) { return pua != kMapUnmapped && Pua::decode(pua).block != sb; }

// Streams 0 and 1 on two host superblocks, writes until a host and a GC superblock hold data and no
// summary, FLUSH, CHECKPOINT and a power cut. Returns the data superblocks open at the cut.
std::set<unsigned> open_cut(Env& e, Watch& w, Rng& rng) {
  for (unsigned s = 0; s < 2; s++) e.fw.cfg(kCfgStreamMap, 0, s, s);
  write_until_gc(e, rng, 2);
  auto kinds = [&](const std::set<unsigned>& open, bool gc) {
    for (unsigned b : open)
      if (w.sb[b].gc == gc) return true;
    return false;
  };
  for (unsigned n = 0;; n++) {
    std::set<unsigned> open = w.open_with_data();
    if (kinds(open, true) && kinds(open, false)) break;
    require(n < 64, strf("no moment with both a host and a GC superblock open (open now: %s)", list(open).c_str()));
    write_random(e, 64, rng, 2);
  }
  flush_wait(e);
  std::set<unsigned> before = w.open_with_data();
  uint16_t s = e.fw.cfg_send(kCfgCheckpoint);
  e.fw.cfg_wait(s, false, 1000000);
  e.power_cut();
  std::set<unsigned> at_cut, gc_open;
  for (unsigned b : w.open_with_data())
    if (before.count(b)) at_cut.insert(b);
  for (unsigned b : at_cut)
    if (w.sb[b].gc) gc_open.insert(b);
  g_check.note(strf("power cut with data superblocks %s open (GC: %s)", list(at_cut).c_str(), list(gc_open).c_str()));
  require(!gc_open.empty() && gc_open.size() < at_cut.size(),
          strf("the cut left open data superblocks %s, GC ones %s: the case needs both kinds", list(at_cut).c_str(),
               list(gc_open).c_str()));
  return at_cut;
}

std::set<unsigned> counted(Watch& w, const std::set<unsigned>& at_cut) {
  std::set<unsigned> data = w.live_blocks(), out;
  for (unsigned b : at_cut)
    if (data.count(b)) out.insert(b);
  return out;
}

void reg_write(Env& e, uint32_t addr, uint32_t v, const char* name) {
  bool err = false;
  e.fw.write(addr, v, &err);
  require(!err, strf("APB write of %s (0x%03x) returns an error", name, addr));
}

unsigned sb_state(Env& e, unsigned sb) { return e.fw.sb_entry(sb).state; }

// CHECKPOINT rounds back to back until done holds, with random 1- to 4-unit writes on stream 0 over LBAs
// [0, window) and a FLUSH in one command of 30, or no writes with window 0
void rounds_until(Env& e, Rng& rng, const std::function<bool()>& done, uint32_t window, uint64_t limit,
                  const std::string& what) {
  bool traffic = window != 0;
  CfgPtr round;
  uint64_t t0 = e.cycle, last_units = e.host.stats.units_written, last_move = e.cycle;
  unsigned rounds = 0;
  for (;;) {
    if ((e.cycle & 255) == 0) {
      e.fw.poll_completions();
      if (round && round->done && round->second_done) {
        require(round->status() == kCfgsOk,
                strf("CHECKPOINT sequence %u completed with status %u", round->seq, round->status()));
        auto& list = e.fw.completions;
        for (size_t i = 0; i < list.size(); i++)
          if ((list[i] & 0xFFFF) == round->seq && ((list[i] >> 28) & 1)) {
            require(Firmware::cfgc_status(list[i]) == kCfgsOk,
                    strf("root completion of CHECKPOINT sequence %u has status %u", round->seq,
                         Firmware::cfgc_status(list[i])));
            list.erase(list.begin() + long(i));
            break;
          }
        round.reset();
        rounds++;
      }
      if (done()) break;
    }
    if (!round) round = e.fw.cfg_post(kCfgCheckpoint);
    if (traffic && !e.host.pending() && e.host.in_flight() < e.host.qd) {
      if (rng.below(30) == 0) {
        e.host.flush();
      } else {
        uint32_t n = 1 + uint32_t(rng.below(4));
        e.host.write(1, uint32_t(rng.below(window - n + 1)), n);
      }
    }
    e.tick();
    if (e.host.stats.units_written != last_units || !traffic) {
      last_units = e.host.stats.units_written;
      last_move = e.cycle;
    }
    if (e.cycle - last_move > 300000)
      throw TestFail(strf("host writes stalled for 300,000 cycles during CHECKPOINT rounds until %s\n", what.c_str()) +
                     e.hang_report() + sbt_dump(e));
    if (e.cycle - t0 > limit)
      throw TestFail(strf("%s did not happen within %llu cycles of CHECKPOINT rounds (%u rounds)", what.c_str(),
                          (unsigned long long)limit, rounds) +
                     sbt_dump(e));
  }
  for (uint64_t t1 = e.cycle; round && !(round->done && round->second_done);) {
    require(e.cycle - t1 < 4000000, "the last CHECKPOINT round did not write its root in 4,000,000 cycles");
    e.run(256);
    e.fw.poll_completions();
  }
  e.drain(2000000);
  g_check.note(strf("%u CHECKPOINT rounds until %s", rounds, what.c_str()));
}

void measure(const char* name, Env& e, const std::string& more) {
  printf("MEASURE %s: %s, SUMMARY_WRITES %llu, SUMMARY_SCANS %llu\n", name, more.c_str(),
         (unsigned long long)summary_writes(e), (unsigned long long)summary_scans(e));
}

// ---------------------------------------------------------------------------
// Tests
// ---------------------------------------------------------------------------

// A summary program fails, and its rewrite lives on a map/journal superblock. A power cut before GC
// takes the superblock: REPLAY turns every map/journal superblock into an erasable one, so it must
// copy that summary forward, and GC of every data superblock then scans nothing.
void t_summary_fail_cut(Env& e) {
  small_pool(e, 4, 0, 1);
  boot(e);
  Watch w(e);
  Ledger led(e, w);
  Rng rng(e.opt.seed);
  e.host.qd = 64;
  fill_range(e, 0, uint32_t(e.ref.ns_size(1)));
  SummaryFail f;
  fail_next_summary(e, w, rng, f);
  unsigned failed = unsigned(f.sb);
  uint32_t pua = wait_close(e, led, failed, f.cycle, rng);
  expect(foreign(pua, failed), strf("the SB_CLOSE record of superblock %u carries 0x%08x, no summary written again "
                                    "on the map/journal stream",
                                    failed, pua));
  // A program failure queues the superblock for priority GC, so GC may have started on it
  require(!w.erased.count(failed), strf("GC erased superblock %u before the cut; the case needs it", failed));
  g_check.note(strf("GC %s superblock %u before the cut", led.last_gc_read.count(failed) ? "read from" : "did not touch",
                    failed));

  // The power cycle clears SUMMARY_WRITES
  uint64_t before_cut = summary_writes(e);
  cut_recover(e, "after the summary failure");
  led.settle();
  expect(summary_scans(e) == 0, "SUMMARY_SCANS is not 0 after REPLAY");
  std::set<unsigned> data = w.live_blocks();
  require(data.count(failed), strf("superblock %u holds no counted data after REPLAY", failed));
  w.erased.clear();
  collect(e, w, data, rng, 12, "after REPLAY");
  e.drain(2000000);
  uint64_t scans = summary_scans(e), writes = summary_writes(e);
  measure("summary_fail_cut", e,
          strf("superblock %u, SB_CLOSE address 0x%08x, %zu superblocks collected after REPLAY, %llu SUMMARY_SET "
               "records (%llu in REPLAY)",
               failed, pua, data.size(), (unsigned long long)led.sets, (unsigned long long)led.sets_in_replay));
  expect(scans == 0, strf("SUMMARY_SCANS is %llu after GC of every data superblock", (unsigned long long)scans));
  expect(before_cut + writes >= 2,
         strf("SUMMARY_WRITES is %llu before the cut and %llu after it; the failed summary is written once by "
              "bft_alloc and copied forward by REPLAY",
              (unsigned long long)before_cut, (unsigned long long)writes));
  read_all(e);
  e.audit("end");
  led.finish();
  end_deferred();
}

// A summary program fails, and CHECKPOINT rounds with MJ_RECLAIM 0 then reclaim the map/journal
// superblock that holds its summary. The summary must be copied forward before that superblock is
// released, so GC of the data superblock afterwards scans nothing. A program failure queues its
// superblock for priority GC, which would take it at the next GC run, before any reclaim, so a power
// cut right after the close empties that queue. REPLAY then copies the summary forward to the
// map/journal superblock it opens (checked by summary_fail_cut), and that superblock is the one
// reclaimed here. The writes during the rounds go to 64 LBAs, so that GC picks their superblocks
// rather than the full data superblock.
void t_summary_reclaim(Env& e) {
  const uint32_t kWindow = 64;
  small_pool(e, 4, 0, 1);
  boot(e);
  Watch w(e);
  Ledger led(e, w);
  Rng rng(e.opt.seed);
  e.host.qd = 32;
  fill_range(e, 0, uint32_t(e.ref.ns_size(1)));
  SummaryFail f;
  fail_next_summary(e, w, rng, f);
  unsigned failed = unsigned(f.sb);
  uint32_t pua = wait_close(e, led, failed, f.cycle, rng);
  require(foreign(pua, failed),
          strf("the SB_CLOSE record of superblock %u carries 0x%08x: its failed summary was not written again on "
               "the map/journal stream, so there is no map/journal superblock to reclaim (SUMMARY_WRITES %llu)",
               failed, pua, (unsigned long long)summary_writes(e)));
  require(!w.erased.count(failed), strf("GC erased superblock %u before the cut; the case needs it", failed));
  uint64_t before_cut = summary_writes(e);
  cut_recover(e, "after the summary failure");
  led.settle();

  uint32_t at = pua, named_at;
  if (led.named(failed, named_at)) at = named_at;
  unsigned holder = Pua::decode(at).block;
  g_check.note(strf("after REPLAY the summary of superblock %u lies at %s, in superblock %u (state %u)", failed,
                    Pua::decode(at).str().c_str(), holder, sb_state(e, holder)));
  require(foreign(at, failed), strf("the summary of superblock %u lies in the superblock itself", failed));

  reg_write(e, BFT_REG_MJ_RECLAIM, 0, "MJ_RECLAIM");
  w.erased.clear();
  rounds_until(e, rng, [&] { return sb_state(e, holder) == kStateMapj || w.erased.count(holder); }, kWindow, 4000000,
               strf("superblock %u closes as a map/journal superblock", holder));
  if (!w.erased.count(holder))
    rounds_until(e, rng, [&] { return sb_state(e, holder) != kStateMapj; }, 0, 3000000,
                 strf("map/journal superblock %u is released", holder));
  rounds_until(e, rng, [&] { return w.erased.count(holder) != 0; }, kWindow, 4000000,
               strf("superblock %u is erased", holder));
  require(!w.erased.count(failed),
          strf("GC took superblock %u before the released superblock %u; the case needs the reverse", failed, holder));
  uint32_t now_at = kMapUnmapped;
  led.named(failed, now_at);
  expect(foreign(now_at, failed) && Pua::decode(now_at).block != holder,
         strf("superblock %u was erased while the summary of superblock %u had no other copy", holder, failed));
  collect(e, w, {failed}, rng, 8, "after the reclaim");
  e.drain(2000000);
  uint64_t scans = summary_scans(e), writes = summary_writes(e);
  measure("summary_reclaim", e,
          strf("superblock %u, summary in superblock %u after REPLAY, then at 0x%08x, %llu SUMMARY_SET records",
               failed, holder, now_at, (unsigned long long)led.sets));
  expect(scans == 0, strf("SUMMARY_SCANS is %llu after GC of superblock %u", (unsigned long long)scans, failed));
  expect(before_cut + writes >= 3,
         strf("SUMMARY_WRITES is %llu before the cut and %llu after it; the failed summary is written by bft_alloc, "
              "copied forward by REPLAY and again by the reclaim",
              (unsigned long long)before_cut, (unsigned long long)writes));
  read_all(e);
  e.audit("end");
  led.finish();
  end_deferred();
}

// Host and GC superblocks open at a cut, REPLAY, and a second cut one cycle after REPLAY completes,
// before GC can run. The second REPLAY finds the rebuilt summaries on map/journal superblocks that it
// turns into erasable ones, so it must copy each forward. The power cycle clears SUMMARY_WRITES, so
// the writes of the first REPLAY are judged by its SUMMARY_SET records.
void t_dr25_double_cut(Env& e) {
  small_pool(e);
  boot(e);
  Watch w(e);
  Ledger led(e, w);
  Rng rng(e.opt.seed);
  e.host.qd = 64;
  std::set<unsigned> at_cut = open_cut(e, w, rng);

  bool armed = true;
  uint64_t gc_reads = 0, erases = 0, first_done = 0;
  uint32_t first_life = 0;
  e.on_tick = [&] {
    if (!armed || !e.fw.replay_done) return;
    armed = false;
    first_done = e.cycle;
    first_life = e.nand.life;
    gc_reads = led.gc_reads;
    erases = e.nand.stats.erase_ops;
    e.schedule_cut(e.cycle + 1);
  };
  unsigned cuts = 0;
  for (;;) {
    try {
      e.recover("open superblocks", false);
      break;
    } catch (PowerCutNow&) {
      if (!armed && first_done && !cuts) {
        cuts++;
        g_check.note(strf("second power cut at cycle %llu, %llu cycles after REPLAY completed, with %llu GC reads and "
                          "%llu erases between",
                          (unsigned long long)e.cycle, (unsigned long long)(e.cycle - first_done),
                          (unsigned long long)(led.gc_reads - gc_reads),
                          (unsigned long long)(e.nand.stats.erase_ops - erases)));
      }
      e.power_cut();
    }
  }
  e.on_tick = nullptr;
  require(cuts == 1, "the second power cut never came");
  led.settle();
  expect(summary_scans(e) == 0, "SUMMARY_SCANS is not 0 after the second REPLAY");

  std::set<unsigned> data = w.live_blocks(), open = counted(w, at_cut);
  w.erased.clear();
  collect(e, w, data, rng, 12, "after the second REPLAY");
  e.drain(2000000);
  uint64_t scans = summary_scans(e), writes = summary_writes(e);
  measure("dr25_double_cut", e,
          strf("%zu data superblocks open at the first cut (%zu counted), %zu collected, %llu SUMMARY_SET records",
               at_cut.size(), open.size(), data.size(), (unsigned long long)led.sets));
  expect(scans == 0, strf("SUMMARY_SCANS is %llu after GC of every superblock; the superblocks open at the first cut "
                          "were %s",
                          (unsigned long long)scans, list(at_cut).c_str()));
  expect(writes >= open.size(),
         strf("SUMMARY_WRITES is %llu after the second power-up; %zu superblocks open at the first cut hold counted "
              "data (%s), each copied forward by the second REPLAY",
              (unsigned long long)writes, open.size(), list(open).c_str()));
  for (unsigned b : open) {
    unsigned first = 0, second = 0;
    for (auto& a : led.set_records[b]) {
      if (!a.replay) continue;
      if (a.life == first_life) first++;
      if (a.life == e.nand.life) second++;
    }
    expect(first && second, strf("superblock %u has %u SUMMARY_SET records from the first REPLAY and %u from the "
                                 "second; it must be rebuilt by the first and copied forward by the second",
                                 b, first, second));
  }
  read_all(e);
  e.audit("end");
  led.finish();
  end_deferred();
}

// As dr25_open_cut_summary, with power cuts inside the first REPLAY: after 1 to 4 of its NAND programs,
// at a random cycle before that, after 5 to 8 programs and after 9 to 64 (which lands only if REPLAY
// programs that much), then a clean REPLAY.
void t_dr25_cut_in_replay(Env& e) {
  small_pool(e);
  boot(e);
  Watch w(e);
  Ledger led(e, w);
  Rng rng(e.opt.seed);
  e.host.qd = 64;
  std::set<unsigned> at_cut = open_cut(e, w, rng);

  // Cut plans: a number of REPLAY programs, or a cycle offset from the REPLAY request
  struct Plan {
    uint64_t programs, offset;
  };
  bool started = false;
  uint64_t start = 0, programs0 = 0, trigger = 0, first_offset = 0;
  std::vector<Plan> plans = {{1 + rng.below(4), 0}, {0, 0}, {5 + rng.below(4), 0}, {9 + rng.below(56), 0}};
  size_t step = 0;
  unsigned landed = 0;
  e.fw.before_replay = [&] {
    started = true;
    start = e.cycle;
    programs0 = e.nand.stats.program_ops;
    trigger = 0;
    if (step >= plans.size()) return;
    trigger = plans[step].programs;
    if (plans[step].offset) e.schedule_cut(e.cycle + plans[step].offset);
  };
  e.on_tick = [&] {
    if (!started || e.fw.replay_done || !trigger) return;
    if (e.nand.stats.program_ops - programs0 >= trigger) {
      trigger = 0;
      e.schedule_cut(e.cycle + 1);
    }
  };
  for (;;) {
    try {
      started = false;
      e.recover("open superblocks", false);
      break;
    } catch (PowerCutNow&) {
      require(started && !e.fw.replay_done, "a power cut landed outside REPLAY");
      uint64_t offset = e.cycle - start;
      landed++;
      g_check.note(strf("power cut %llu cycles into REPLAY, after %llu of its NAND programs", (unsigned long long)offset,
                        (unsigned long long)(e.nand.stats.program_ops - programs0)));
      if (step == 0) {
        first_offset = offset;
        // Before the cycle of the first cut, so inside REPLAY
        plans[1].offset = 1 + rng.below(std::max<uint64_t>(offset, 2));
      }
      step++;
      e.power_cut();
    }
  }
  e.fw.before_replay = nullptr;
  e.on_tick = nullptr;
  led.settle();
  g_check.note(strf("%u power cuts inside REPLAY, the first %llu cycles in", landed, (unsigned long long)first_offset));
  require(landed >= 3, strf("only %u of the planned power cuts landed inside REPLAY", landed));
  expect(summary_scans(e) == 0, "SUMMARY_SCANS is not 0 after REPLAY");

  std::set<unsigned> data = w.live_blocks(), open = counted(w, at_cut);
  w.erased.clear();
  collect(e, w, data, rng, 12, "after REPLAY");
  e.drain(2000000);
  uint64_t scans = summary_scans(e), writes = summary_writes(e);
  measure("dr25_cut_in_replay", e,
          strf("%u cuts inside REPLAY, %zu data superblocks open at the cut (%zu counted), %zu collected", landed,
               at_cut.size(), open.size(), data.size()));
  expect(scans == 0, strf("SUMMARY_SCANS is %llu after GC of every superblock; the superblocks open at the cut were %s",
                          (unsigned long long)scans, list(at_cut).c_str()));
  expect(writes >= open.size(), strf("SUMMARY_WRITES is %llu with %zu superblocks open at the cut holding counted data",
                                     (unsigned long long)writes, open.size()));
  read_all(e);
  e.audit("end");
  led.finish();
  end_deferred();
}

// Every SUMMARY_SET record on NAND against the formats and the reference model, over a run that makes
// all of them: a failed summary written again, a cut with host and GC superblocks open (REPLAY
// rebuilds those and copies the failed one forward), then reclaim rounds with MJ_RECLAIM 0 until every
// map/journal superblock that held a summary is erased, and GC of every data superblock.
void t_summary_set_record(Env& e) {
  small_pool(e, 4, 0, 1);
  boot(e);
  Watch w(e);
  Ledger led(e, w);
  Rng rng(e.opt.seed);
  e.host.qd = 64;
  fill_range(e, 0, uint32_t(e.ref.ns_size(1)));
  SummaryFail f;
  fail_next_summary(e, w, rng, f);
  unsigned failed = unsigned(f.sb);
  uint32_t pua = wait_close(e, led, failed, f.cycle, rng);
  expect(foreign(pua, failed), strf("the SB_CLOSE record of superblock %u carries 0x%08x, no summary written again",
                                    failed, pua));

  std::set<unsigned> at_cut = open_cut(e, w, rng);
  cut_recover(e, "open superblocks");
  led.settle();
  std::set<unsigned> open = counted(w, at_cut);
  bool failed_alive = w.live_blocks().count(failed) != 0;
  uint64_t replay_sets = led.sets_in_replay;
  // Priority GC can collect the failed superblock and reopen it before the cut, and then its old
  // summary is gone and it counts among the open ones
  size_t want = open.size() + (failed_alive && foreign(pua, failed) && !open.count(failed) ? 1 : 0);
  require(replay_sets > 0, strf("REPLAY appended no SUMMARY_SET record; %zu superblocks open at the cut hold counted "
                                "data (%s) and superblock %u's summary %s",
                                open.size(), list(open).c_str(), failed,
                                foreign(pua, failed) ? "lies on a map/journal superblock" : "was not written again"));
  expect(replay_sets >= want, strf("REPLAY appended %llu SUMMARY_SET records, expected at least %zu",
                                   (unsigned long long)replay_sets, want));

  // Reclaim every map/journal superblock that holds a summary
  std::set<unsigned> holders;
  for (auto& kv : led.holders()) holders.insert(kv.first);
  g_check.note(strf("map/journal superblocks %s hold summaries after REPLAY", list(holders).c_str()));
  reg_write(e, BFT_REG_MJ_RECLAIM, 0, "MJ_RECLAIM");
  w.erased.clear();
  auto all_erased = [&] {
    for (unsigned h : holders)
      if (!w.erased.count(h)) return false;
    return true;
  };
  rounds_until(e, rng, all_erased, uint32_t(e.ref.ns_size(1)), 5000000,
               strf("map/journal superblocks %s are erased", list(holders).c_str()));
  uint64_t moved = led.sets - led.sets_in_replay;

  // The superblocks open now fill only as the writes and GC go on, so they are left out
  std::set<unsigned> data;
  for (unsigned b : w.live_blocks())
    if (sb_state(e, b) != kStateOpen) data.insert(b);
  w.erased.clear();
  collect(e, w, data, rng, 12, "after the reclaim");
  e.drain(2000000);
  uint64_t scans = summary_scans(e);
  measure("summary_set_record",
          e, strf("%llu SUMMARY_SET records checked, %llu in REPLAY (%zu expected at least), %llu after it",
                  (unsigned long long)led.sets, (unsigned long long)replay_sets, want, (unsigned long long)moved));
  expect(scans == 0, strf("SUMMARY_SCANS is %llu after GC of every data superblock", (unsigned long long)scans));
  read_all(e);
  e.audit("end");
  led.finish();
  end_deferred();
}

}  // namespace

const std::vector<TestDef>& summary2_tests() {
  static const std::vector<TestDef> tests = {
      {"summary_fail_cut", "a failed summary written again, a cut before GC: REPLAY copies it forward, no map scan",
       t_summary_fail_cut},
      {"summary_reclaim", "a failed summary written again, then its map/journal superblock reclaimed: no map scan",
       t_summary_reclaim},
      {"dr25_double_cut", "open superblocks at a cut, REPLAY, a second cut right after it: no map scan",
       t_dr25_double_cut},
      {"dr25_cut_in_replay", "open superblocks at a cut, power cuts inside REPLAY, then GC with no map scan",
       t_dr25_cut_in_replay},
      {"summary_set_record", "every SUMMARY_SET record on NAND against the formats and the reference model",
       t_summary_set_record},
  };
  return tests;
}

}  // namespace bft
