// Self-test of the device models, the reference model and the journal decoder, without RTL
#include <cstring>

#include "jformat.h"
#include "nand.h"
#include "refmodel.h"

using namespace bft;

namespace {

int failures = 0;

void expect(bool cond, const std::string& what) {
  if (!cond) {
    printf("selftest FAIL: %s\n", what.c_str());
    failures++;
  }
}

// A channel controller driven beat by beat, as the block would
struct ChannelBench {
  Geometry g;
  Nand nand{g};
  BufferManager bufs;
  Ddr ddr{5, 40, 0};
  FaultPlan faults;
  NandTiming t;
  ChannelCtrl ch{0, nand, bufs, ddr, t, faults, 9};
  uint64_t now = 0;
  std::vector<uint32_t> statuses;
  std::deque<uint64_t> beats;

  void cycle() {
    bool ready, sv;
    uint32_t sd;
    ch.drive(ready, sv, sd);
    bool valid = !beats.empty();
    uint64_t data = valid ? beats.front() : 0;
    if (valid && ready) beats.pop_front();
    if (sv) statuses.push_back(sd);
    ch.edge(valid, data, ready, sv, true, now);
    now++;
  }
  void run(uint64_t n) {
    for (uint64_t i = 0; i < n; i++) cycle();
  }
  static uint64_t header(unsigned kind, unsigned pmask, unsigned opid, uint32_t pua) {
    return (uint64_t(kind) << 60) | (uint64_t(pmask) << 56) | (uint64_t(opid) << 32) | pua;
  }
  static uint64_t data(bool ddr, bool last, uint32_t ref) {
    return (uint64_t(kNkData) << 60) | (uint64_t(ddr) << 59) | (uint64_t(last) << 58) | ref;
  }
  void program(unsigned die, unsigned block, unsigned page, unsigned pmask, unsigned opid, uint32_t handle) {
    Pua p;
    p.die = die;
    p.block = block;
    p.page = page;
    beats.push_back(header(kNkProgram, pmask, opid, p.encode()));
    unsigned n = 4 * __builtin_popcount(pmask);
    for (unsigned i = 0; i < n; i++) beats.push_back(data(false, i == n - 1, handle + i));
  }
  void read(const Pua& p, unsigned opid, uint32_t handle) {
    beats.push_back(header(kNkRead, 0, opid, p.encode()));
    beats.push_back(data(false, true, handle));
  }
};

void test_nand() {
  ChannelBench b;
  for (unsigned i = 0; i < 16; i++) b.bufs.put(0x100 + i, Data::of_token(kTokenTag | (1000 + i)));
  b.program(0, 5, 0, 0xF, 0x2001, 0x100);
  b.run(100);
  expect(b.statuses.empty(), "program status before tPROG");
  b.run(16 * 64 + 8000);
  expect(b.statuses.size() == 1 && (b.statuses[0] & 0xFFFF) == 0x2001 && ((b.statuses[0] >> 16) & 0xF) == kNsOk,
         "program status OK with its op id");
  Pua p;
  p.die = 0;
  p.plane = 2;
  p.block = 5;
  p.page = 0;
  p.unit = 3;
  expect(b.nand.unit(p).token == (kTokenTag | (1000 + 11)), "plane 2 unit 3 holds the twelfth source unit");
  b.read(p, 0x0005, 0x900);
  b.run(2000 + 64 + 4);
  expect(b.statuses.size() == 2 && b.bufs.get(0x900).token == (kTokenTag | 1011), "READ moves the token to its handle");

  // Out of order and rewritten pages are reported
  uint64_t errors = g_check.count();
  b.program(0, 5, 2, 0x1, 0x2002, 0x100);
  b.run(10000);
  expect(g_check.count() == errors + 1, "program that skips a page is reported");
  b.program(0, 5, 1, 0x2, 0x2003, 0x100);
  b.run(10000);
  expect(g_check.count() == errors + 1, "next page on plane 1 is fine");
  b.program(0, 5, 1, 0x2, 0x2004, 0x100);
  b.run(10000);
  expect(g_check.count() == errors + 2, "program to a written page is reported");

  // A second operation to a busy die is reported
  b.program(0, 6, 0, 0x1, 0x2005, 0x100);
  b.run(50);
  b.read(p, 0x0006, 0x901);
  b.run(12000);
  expect(g_check.count() == errors + 3, "READ to a busy die without SUSPEND is reported");

  // SUSPEND lets a read through a program and RESUME finishes it
  size_t before = b.statuses.size();
  b.program(0, 6, 1, 0x1, 0x2007, 0x100);
  b.run(600);
  b.beats.push_back(ChannelBench::header(kNkSuspend, 0, 0, 0));
  b.read(p, 0x0008, 0x902);
  b.run(2200);
  expect(b.statuses.size() == before + 1 && (b.statuses.back() & 0xFFFF) == 0x0008, "read completes during suspend");
  b.beats.push_back(ChannelBench::header(kNkResume, 0, 0, 0));
  b.run(8000);
  expect(b.statuses.size() == before + 2 && (b.statuses.back() & 0xFFFF) == 0x2007, "program finishes after RESUME");
  expect(g_check.count() == errors + 3, "suspend sequence is legal");
  expect(b.nand.stats.suspends == 1, "one suspend seen");

  // Failure injection by hook
  b.faults.program_hook = [](const NandOp& op, unsigned& plane) {
    plane = 0;
    return op.opid == 0x2009;
  };
  b.program(0, 7, 0, 0x1, 0x2009, 0x100);
  b.run(10000);
  expect(((b.statuses.back() >> 16) & 0xF) == kNsProgramFail, "PROGRAM_FAIL injected");
  Pua q;
  q.block = 7;
  expect(b.nand.unit(q).kind == Data::kCorrupt, "failed page is unreadable");
  b.read(q, 0x000A, 0x903);
  b.run(2200);
  expect(((b.statuses.back() >> 16) & 0xF) == kNsUncorrectable && b.bufs.get(0x903).kind == Data::kMedia,
         "read of a failed page is UNCORRECTABLE");

  // Power loss drops an unacknowledged program
  b.program(0, 8, 0, 0x1, 0x200B, 0x100);
  b.run(3000);
  b.ch.power_loss();
  Pua r;
  r.block = 8;
  expect(b.nand.unit(r).kind == Data::kCorrupt, "unacknowledged program lost on power cut");
  b.read(r, 0x0010, 0x904);
  b.run(2200);
  expect(((b.statuses.back() >> 16) & 0xF) == kNsUncorrectable, "read of a page cut in its program is UNCORRECTABLE");

  // Erase clears the block
  b.beats.push_back(ChannelBench::header(kNkErase, 0x1, 0x400C, Pua{0, 0, 5, 0, 0}.encode()));
  b.run(20010);
  Pua p0 = p;
  p0.plane = 0;
  expect(b.nand.unit(p0).kind == Data::kErased, "erased unit reads erased");
  b.read(p0, 0x0011, 0x905);
  b.run(2200);
  expect(((b.statuses.back() >> 16) & 0xF) == kNsErased && (b.statuses.back() & 0xFFFF) == 0x0011,
         "read of an erased page is ERASED");

  // A PROGRAM to another block runs while an ERASE is suspended, and the erase ends after RESUME
  errors = g_check.count();
  before = b.statuses.size();
  b.beats.push_back(ChannelBench::header(kNkErase, 0x1, 0x400D, Pua{0, 0, 9, 0, 0}.encode()));
  b.run(1000);
  b.beats.push_back(ChannelBench::header(kNkSuspend, 0, 0, Pua{0, 0, 0, 0, 0}.encode()));
  b.program(0, 10, 0, 0x1, 0x200E, 0x100);
  b.run(4 * 64 + 8000 + 20);
  expect(b.statuses.size() == before + 1 && (b.statuses.back() & 0xFFFF) == 0x200E,
         "PROGRAM during a suspended erase returns its status first");
  b.program(0, 10, 1, 0x1, 0x200F, 0x100);
  b.run(4 * 64 + 8000 + 20);
  b.beats.push_back(ChannelBench::header(kNkResume, 0, 0, Pua{0, 0, 0, 0, 0}.encode()));
  b.run(19000 + 20);
  expect(b.statuses.size() == before + 3 && (b.statuses.back() & 0xFFFF) == 0x400D,
         "suspended erase finishes after RESUME");
  expect(g_check.count() == errors, "programs inside a suspended erase are legal");

  // What the window still forbids: the erased block, and a second operation before a status
  b.beats.push_back(ChannelBench::header(kNkErase, 0x1, 0x4010, Pua{0, 0, 11, 0, 0}.encode()));
  b.run(1000);
  b.beats.push_back(ChannelBench::header(kNkSuspend, 0, 0, Pua{0, 0, 0, 0, 0}.encode()));
  b.program(0, 11, 0, 0x1, 0x2011, 0x100);
  b.run(4 * 64 + 8000 + 20);
  expect(g_check.count() == errors + 1, "PROGRAM to the block whose erase is suspended is reported");
  b.program(0, 10, 2, 0x1, 0x2012, 0x100);
  b.run(20);
  b.read(Pua{0, 0, 10, 0, 0}, 0x0013, 0x904);
  b.run(20);
  expect(g_check.count() == errors + 2, "READ before the suspended PROGRAM's status is reported");
  b.run(12000);
  b.beats.push_back(ChannelBench::header(kNkResume, 0, 0, Pua{0, 0, 0, 0, 0}.encode()));
  b.run(20000);

  // Units of one page cost one tR, then only the transfer, until a program or erase
  errors = g_check.count();
  before = b.statuses.size();
  b.read(Pua{0, 0, 10, 0, 0}, 0x0014, 0x905);
  b.run(2000 + 64 + 10);
  expect(b.statuses.size() == before + 1, "first unit of a page takes tR");
  b.read(Pua{0, 0, 10, 0, 1}, 0x0015, 0x906);
  b.run(64 + 10);
  expect(b.statuses.size() == before + 2 && b.bufs.get(0x906).token == (kTokenTag | 1001),
         "second unit of the page comes from the page register");
  b.read(Pua{0, 0, 10, 1, 0}, 0x0016, 0x907);
  b.run(64 + 10);
  expect(b.statuses.size() == before + 2, "a unit of another page takes tR again");
  b.run(2000);
  b.program(0, 12, 0, 0x1, 0x2017, 0x100);
  b.run(4 * 64 + 8000 + 20);
  b.read(Pua{0, 0, 10, 1, 1}, 0x0018, 0x908);
  b.run(64 + 10);
  expect(b.statuses.size() == before + 4, "a program empties the page register");
  b.run(2000);
  expect(b.statuses.size() == before + 5 && g_check.count() == errors, "page register reads are legal");
}

void test_ddr() {
  Ddr d(3, 30, 0);
  AxiRsp out;
  AxiReq in;
  uint64_t now = 0;
  // Two-beat write with a strobe on the second beat
  std::vector<AxiReq> seq;
  in = AxiReq();
  in.awvalid = true;
  in.awid = 2;
  in.awaddr = 0x1000;
  in.awlen = 1;
  in.awsize = 5;
  in.awburst = 1;
  in.wvalid = true;
  for (int i = 0; i < 8; i++) in.wdata[i] = 0x11111111u * i;
  in.wstrb = 0xFFFFFFFF;
  in.bready = true;
  bool aw_done = false, w_first = false, w_done = false, b_done = false;
  for (int c = 0; c < 200 && !b_done; c++) {
    d.drive(out);
    AxiReq cur = in;
    cur.awvalid = !aw_done;
    cur.wvalid = !w_done;
    cur.wlast = w_first;
    if (w_first) cur.wstrb = 0x0000000F;
    d.edge(cur, out, now++);
    if (cur.awvalid && out.awready) aw_done = true;
    if (cur.wvalid && out.wready) {
      if (w_first) w_done = true;
      w_first = true;
    }
    if (out.bvalid) b_done = true;
  }
  expect(b_done, "write response arrives");
  expect(d.read32(0x1000 + 4) == 0x11111111u, "first beat written");
  expect(d.read32(0x1020) == 0 && d.read32(0x1024) != 0x11111111u, "strobe limits the second beat");

  // Two reads of different IDs come back, each in order, after the latency
  Ddr r(4, 100, 0);
  now = 0;
  int issued = 0;
  std::vector<unsigned> ids;
  uint64_t first_data = 0;
  for (int c = 0; c < 400; c++) {
    r.drive(out);
    AxiReq q;
    q.rready = true;
    if (issued < 2) {
      q.arvalid = true;
      q.arid = unsigned(issued);
      q.araddr = 0x4000 + 0x100 * issued;
      q.arlen = 3;
      q.arsize = 5;
      q.arburst = 1;
    }
    r.edge(q, out, now++);
    if (q.arvalid && out.arready) issued++;
    if (out.rvalid) {
      ids.push_back(out.rid);
      if (!first_data) first_data = now;
    }
  }
  expect(ids.size() == 8, "eight read beats");
  expect(first_data >= 100, "read latency respected");
}

void test_ref() {
  RefModel m;
  m.ns_create(1, 1000);
  uint64_t t1 = m.new_token(1, 5), t2 = m.new_token(1, 5);
  expect(m.expect_status(kOpcWrite, 1, 999, 2) == kStLbaRange, "range check");
  expect(m.expect_status(kOpcRead, 1, 0, 257) == kStBadCount, "count check");
  expect(m.expect_status(kOpcTrim, 1, 0, 1000) == kStOk, "trim of the whole namespace");
  expect(m.expect_status(kOpcWrite, 2, 0, 1) == kStNsInactive, "inactive namespace");
  expect(m.expect_status(6, 1, 0, 1) == kStBadOpcode, "bad opcode");
  m.accept_write(1, 5, {t1});
  uint64_t f = m.accept_flush();
  m.accept_write(1, 5, {t2});
  m.flush_done(f);
  std::vector<uint64_t> e;
  m.accept_read(1, 4, 2, e);
  expect(e[0] == 0 && e[1] == t2, "read sees the latest write");
  expect(m.at(1, 5, f) == t1, "flushed version");
  expect(m.at_or_after(1, 5, f, t1) && m.at_or_after(1, 5, f, t2), "flushed or later is durable enough");
  m.accept_trim(1, 0, 10);
  expect(m.latest(1, 5) == 0, "trim reads ZERO");
  expect(m.at_or_after(1, 5, f, 0), "a later trim may be durable");
  expect(!m.at_or_after(1, 4, f, t1), "another LBA's token is not acceptable");
  expect(m.token_info(t2)->lba == 5, "token names its LBA");

  // Epochs: a pending shrink admits both answers, and its completion drops the removed range
  uint64_t t3 = m.new_token(1, 900);
  m.accept_write(1, 900, {t3});
  expect(m.cfg_expect(2, 1, 500, 4000) == 0, "shrink within capacity is OK");
  m.cfg_begin(2, 1, 500);
  unsigned before, after;
  m.expect_pair(kOpcWrite, 1, 900, 1, before, after);
  expect(before == kStOk && after == kStLbaRange, "write past the new size may take either epoch");
  uint64_t t4 = m.new_token(1, 901);
  uint64_t s4 = m.accept_write(1, 901, {t4});
  m.retract(1, 901, 1, s4);
  expect(m.latest(1, 901) == 0, "a write answered in the other epoch is taken back");
  m.cfg_end(1, true);
  expect(m.ns_size(1) == 500 && m.latest(1, 900) == 0, "completed shrink drops the removed range");
  m.cfg_begin(2, 1, 1000);
  expect(m.ns_size(1) == 1000, "a pending grow widens the model at once");
  m.cfg_end(1, true);
  expect(m.latest(1, 900) == 0, "the regrown range reads ZERO");
  expect(m.cfg_expect(1, 1, 10, 4000) == 2 && m.cfg_expect(1, 2, 5000, 4000) == 3, "create statuses");
  m.cfg_begin(1, 2, 100);
  m.cfg_end(2, false);
  expect(!m.ns_active(2), "a create resolved to the old configuration leaves the namespace inactive");

  // Recovery: what came back becomes the only, flushed version
  m.rebase(1, 5, t1);
  m.finish_rebase();
  expect(m.latest(1, 5) == t1 && m.at(1, 5, m.last_flushed_seq()) == t1, "rebase makes the value durable");
}

void test_gc() {
  GcModelConfig c;
  c.ns_units = 200000;
  c.reserve = 4;
  GcModel seq(c);
  for (uint32_t i = 0; i < 400000; i++) seq.host_write(i % 200000);
  expect(seq.wa() < 1.001, strf("sequential WA %.3f is 1", seq.wa()));
  GcModel rnd(c);
  Rng rng(11);
  for (uint32_t i = 0; i < 400000; i++) rnd.host_write(uint32_t(rng.below(200000)));
  expect(rnd.wa() > 1.05 && rnd.wa() < 10, strf("random WA %.3f above 1", rnd.wa()));
  printf("selftest: GC model WA, 2 fills of 200,000 units on %u superblocks: random %.3f, sequential %.3f\n",
         rnd.usable_sbs(), rnd.wa(), seq.wa());
}

void test_journal() {
  JournalRecord m = decode_record(0x8123456784001A06ull);
  expect(m.mapset && m.gmi == 0x01234567 && m.value == 0x84001A06, "map-set example of the format");
  JournalRecord t = decode_record(0x0402468A0000017Full);
  expect(!t.mapset && t.type == kRecTrim && t.segment == 0x12345 && t.first == 5 && t.last == 63,
         "trim example of the format");
  Blob b;
  b.fill(0);
  uint32_t magic = kJournalMagic, seq = 7, first = 100;
  uint16_t count = 2, flags = 1;
  memcpy(b.data(), &magic, 4);
  memcpy(b.data() + 4, &seq, 4);
  memcpy(b.data() + 8, &count, 2);
  memcpy(b.data() + 10, &flags, 2);
  memcpy(b.data() + 12, &first, 4);
  uint64_t r0 = 0x8000004000001A06ull, r1 = 0x0400000200000005ull;  // GMI 0x40 set, segment 1 entries 0..5
  memcpy(b.data() + 16, &r0, 8);
  memcpy(b.data() + 24, &r1, 8);
  expect(b[0] == 0x4C && b[1] == 0x4E && b[2] == 0x52 && b[3] == 0x4A, "magic bytes");
  JournalUnit u;
  expect(parse_journal_unit(b, u) && u.seq == 7 && u.count == 2 && u.first == 100, "unit header");
  std::unordered_map<uint32_t, uint32_t> map{{0x41, 0x1234}, {0x47, 0x5678}};
  apply_journal_unit(u, map);
  expect(map.size() == 1 && map[0x47] == 0x5678, "trim of entries 0 to 5 of segment 1 removes GMI 0x40 and 0x41");
  const char* check = "123456789";
  expect(crc32_ieee(reinterpret_cast<const uint8_t*>(check), 9) == 0xCBF43926u, "CRC-32 check value");
}

// A small NAND image with three roots, a checkpoint and a journal that crosses into the next
// superblock, decoded as REPLAY would
void test_replay_decode() {
  Geometry g;
  Nand nand{g};
  auto at = [](unsigned die, unsigned plane, unsigned block, unsigned page, unsigned unit) {
    Pua p;
    p.die = die;
    p.plane = plane;
    p.block = block;
    p.page = page;
    p.unit = unit;
    return p;
  };
  auto put = [&](const Pua& p, BlobPtr b) { nand.set_unit(p, Data::of_blob(std::move(b))); };
  auto words = [](std::vector<std::pair<unsigned, uint32_t>> set) {
    auto b = std::make_shared<Blob>();
    b->fill(0xFF);
    for (auto& w : set) memcpy(b->data() + 4 * w.first, &w.second, 4);
    return BlobPtr(b);
  };
  auto mapset = [](uint32_t gmi, uint32_t value) { return (1ull << 63) | (uint64_t(gmi) << 32) | value; };
  const uint32_t value_a = at(2, 1, 20, 3, 0).encode(), value_c = at(3, 0, 20, 4, 1).encode();
  const uint32_t value_d = at(4, 2, 21, 0, 2).encode(), value_e = at(5, 3, 21, 1, 3).encode();
  const uint32_t value_f = at(6, 0, 22, 2, 0).encode(), value_g = at(7, 1, 22, 5, 1).encode();

  // Checkpoint in superblock 5: index, the directory of extent 0, map pages 0 and 3
  Pua index0 = at(0, 0, 5, 2, 0), index1 = at(0, 0, 5, 2, 1), dir0 = at(0, 0, 5, 1, 0);
  Pua page0 = at(0, 0, 5, 0, 0), page3 = at(0, 0, 5, 0, 1);
  put(page0, words({{1, value_a}, {2, value_c}}));
  put(page3, words({{1, value_c}}));
  put(dir0, words({{0, page0.encode()}, {3, page3.encode()}}));
  put(index0, words({{0, dir0.encode()}}));
  put(index1, words({}));

  // Journal: CKPT_START near the end of superblock 5, then superblock 9 named by it
  const uint32_t round = 4;
  uint64_t ckpt = (uint64_t(kRecCkptStart) << 58) | (1ull << 42) | (uint64_t(round) << 10) | 9;
  uint64_t trim2 = (uint64_t(kRecTrim) << 58) | (0ull << 33) | (2u << 6) | 2u;
  Pua start = at(7, 3, 5, 15, 1);
  put(start, make_journal_unit(10, 500, {mapset(1, value_e), ckpt, mapset(5, value_d)}, 1));
  put(at(7, 3, 5, 15, 2), words({{0, value_a}}));
  put(at(7, 3, 5, 15, 3), make_journal_unit(10, 500, {mapset(1, value_e), ckpt, mapset(5, value_d)}, 1));
  nand.set_unit(at(0, 0, 9, 0, 0), Data::corrupt());
  put(at(0, 0, 9, 0, 1), make_journal_unit(11, 503, {trim2, mapset(3073, value_f)}, 1));
  put(at(0, 0, 9, 0, 2), make_journal_unit(12, 505, {mapset(7, value_g)}, 1));
  put(at(0, 0, 9, 0, 3), make_journal_unit(14, 507, {mapset(8, value_a)}, 1));
  put(at(5, 2, 9, 3, 0), make_journal_unit(13, 506, {mapset(9, value_a)}, 1));

  // Roots: 1 on die 0, 2 and 3 on die 1, a bad CRC on die 2
  Root r;
  r.start_pua = start.encode();
  r.start_seq = 10;
  r.start_record = 501;
  r.round = round;
  r.extents = 33;
  r.index[0] = index0.encode();
  r.index[1] = index1.encode();
  auto root_page = [&](unsigned die, unsigned page, uint32_t seq, bool spoil) {
    Root v = r;
    v.sequence = seq;
    BlobPtr b = make_root_unit(v);
    if (spoil) {
      auto c = std::make_shared<Blob>(*b);
      (*c)[20] ^= 1;
      b = c;
    }
    for (unsigned u = 0; u < 4; u++) put(at(die, 0, 0, page, u), b);
  };
  root_page(0, 0, 1, false);
  root_page(1, 0, 2, false);
  root_page(1, 1, 3, false);
  root_page(2, 0, 9, true);

  UnitReader read = [&](const Pua& p) { return nand.unit(p); };
  RootFound found = newest_root(g, read);
  expect(found.valid && found.root.sequence == 3 && found.at.die == 1 && found.at.page == 1 &&
             found.blocks_with_root == 2,
         strf("newest root is sequence 3 on die 1 page 1, got %u on die %u page %u", found.root.sequence, found.at.die,
              found.at.page));
  expect(found.root.start_pua == start.encode() && found.root.index[0] == index0.encode() && found.root.extents == 33,
         "root fields read back");

  CheckpointImage image;
  load_checkpoint(found.root, read, image);
  expect(image.problems.empty() && image.directories == 1 && image.pages == 2 && image.map.size() == 3,
         strf("checkpoint of one directory and two pages, %zu entries", image.map.size()));
  expect(image.map.count(3073) && image.map[3073] == value_c, "map page 3 entry 1 is GMI 3073");

  std::unordered_map<uint32_t, uint32_t> map = image.map;
  JournalWalk walk;
  walk_journal(g, found.root, read, map, walk);
  expect(walk.problems.empty(), "walk without problems" + (walk.problems.empty() ? "" : ": " + walk.problems[0]));
  expect(walk.units.size() == 3 && walk.next_seq == 13 && walk.superblocks == 2 && walk.records == 5,
         strf("walk takes units 10 to 12 over two superblocks, got %zu units ending before %u, %llu records",
              walk.units.size(), walk.next_seq, (unsigned long long)walk.records));
  expect(map.size() == 4 && map[1] == value_a && map[5] == value_d && map[3073] == value_f && map[7] == value_g &&
             !map.count(2),
         "records before CKPT_START are not applied, later ones are, the trim removes GMI 2");
  expect(!map.count(8) && !map.count(9), "units out of sequence and past the erased stripe are not applied");

  // A root that names the wrong unit, or erased checkpoint content, is reported
  Root wrong = found.root;
  wrong.start_seq = 11;
  JournalWalk bad;
  std::unordered_map<uint32_t, uint32_t> scratch;
  walk_journal(g, wrong, read, scratch, bad);
  expect(bad.problems.size() == 1 && bad.units.empty(), "start unit of another sequence");
  nand.erase(0, 0, 5);
  CheckpointImage gone;
  load_checkpoint(found.root, read, gone);
  expect(gone.problems.size() == 2, strf("both erased index units reported, got %zu", gone.problems.size()));
}

}  // namespace

// A failed plane stays fenced in its block until the block is erased, and a power cut clears it
void test_fence() {
  ChannelBench b;
  const uint64_t page_time = 16 * 64 + 8000 + 20;
  for (unsigned i = 0; i < 16; i++) b.bufs.put(0x100 + i, Data::of_token(kTokenTag | (2000 + i)));
  b.faults.program_hook = [](const NandOp& op, unsigned& plane) {
    plane = 1;
    return op.opid == 0x3001 || op.opid == 0x3007;
  };
  uint64_t errors = g_check.count();
  b.program(0, 20, 0, 0xF, 0x3001, 0x100);
  b.run(page_time);
  expect(((b.statuses.back() >> 16) & 0xF) == kNsProgramFail && ((b.statuses.back() >> 26) & 3) == 1,
         "PROGRAM_FAIL on plane 1");
  b.program(0, 20, 1, 0xD, 0x3002, 0x100);
  b.run(page_time);
  b.program(0, 21, 0, 0xF, 0x3003, 0x100);
  b.run(page_time);
  expect(g_check.count() == errors && b.nand.fence_fault_count == 0,
         "PROGRAMs without the failed plane, and to another block, are legal");
  b.program(0, 20, 1, 0x2, 0x3004, 0x100);
  b.run(page_time);
  expect(g_check.count() == errors + 1 && b.nand.fence_fault_count == 1,
         "a PROGRAM with the failed plane in its mask is reported");

  b.beats.push_back(ChannelBench::header(kNkErase, 0xF, 0x4005, Pua{0, 0, 20, 0, 0}.encode()));
  b.run(20010);
  b.program(0, 20, 0, 0xF, 0x3006, 0x100);
  b.run(page_time);
  expect(g_check.count() == errors + 1, "after an erase the block takes every plane again");

  b.program(0, 22, 0, 0xF, 0x3007, 0x100);
  b.run(page_time);
  b.nand.defer_fence_faults = true;
  b.program(0, 22, 1, 0x2, 0x3008, 0x100);
  b.run(page_time);
  expect(g_check.count() == errors + 1 && b.nand.fence_faults.size() == 1 && b.nand.fence_fault_count == 2,
         "a deferred fence fault is kept for the end of the test");
  b.ch.power_loss();
  b.program(0, 22, 2, 0x2, 0x3009, 0x100);
  b.run(page_time);
  expect(b.nand.fence_fault_count == 2, "a power cut clears the fences");
}

int main() {
  g_check.set_quiet(true);
  void (*tests[])() = {test_nand, test_fence, test_ddr, test_ref, test_gc, test_journal, test_replay_decode};
  int passed = 0, failed = 0;
  for (auto t : tests) {
    int before = failures;
    t();
    (failures == before ? passed : failed)++;
  }
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
