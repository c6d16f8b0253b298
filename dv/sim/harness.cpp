// Clocking of bft_top and its device models
#include "harness.h"

#include "jformat.h"

#include "Vbft_top.h"
#include "verilated.h"
#ifdef BFT_TRACE
#include "verilated_fst_c.h"
#endif
#if VM_COVERAGE
#include "verilated_cov.h"

#include <string>
#endif

namespace bft {

Env::Env(const Options& o)
    : opt(o),
      rng(o.seed),
      ddr(o.seed, o.ddr_latency, o.backpressure),
      nand(Geometry()),
      host(*this),
      fw(*this) {
  if (opt.geom == "default") {
    geom.dies = 64;
    geom.planes = 4;
    geom.blocks = 1024;
    geom.pages = 2304;
  }
  if (opt.blocks) geom.blocks = opt.blocks;
  nand.set_geometry(geom);
  for (unsigned c = 0; c < 8; c++) {
    ch.emplace_back(new ChannelCtrl(c, nand, bufs, ddr, opt.timing, faults, opt.seed));
    ch.back()->set_backpressure(opt.backpressure);
    ch.back()->set_journal_magic(0x4A524E4Cu);
    ch.back()->log = opt.log_ports;
    ch.back()->on_op = [this](const NandOp& op, uint64_t now) {
      if (on_nand_op) on_nand_op(op, now);
    };
    ch.back()->on_read_header = [this](const NandOp& op, uint64_t now) {
      last_read_header = now;
      if (on_read_header) on_read_header(op, now);
    };
  }
  // An erase must never take the only copy of an LBA's latest data
  for (auto& c : ch)
    c->on_erase = [this](unsigned die, unsigned plane, unsigned blk) {
      const Nand::Block* b = nand.find_block(die, plane, blk);
      if (!b) return;
      // while REPLAY runs after a cut, the recovery check decides what had to survive
      if (!fw.replay_done && cuts > 0) return;
      unsigned pages = b->stripped_from >= 0 ? unsigned(b->stripped_from) : b->next_page;
      for (unsigned pg = 0; pg < b->pages.size() && pg < b->next_page && pg < pages; pg++)
        for (unsigned u = 0; u < 4; u++) {
          const Data& d = b->pages[pg][u];
          if (d.kind != Data::kToken) continue;
          const TokenInfo* ti = ref.token_info(d.token);
          if (!ti || !ref.ns_active(ti->ns) || ref.latest(ti->ns, ti->lba) != d.token) continue;
          if (nand.copies(d.token) > 1) continue;
          g_check.fail("erase", strf("ERASE of d%u/p%u/b%u takes the only copy of ns %u lba 0x%x (page %u unit %u)",
                                     die, plane, blk, ti->ns, ti->lba, pg, u));
          return;
        }
    };
  // Root pages on the root candidates must carry the layout of the formats
  for (auto& c : ch)
    c->on_program_done = [this](const NandOp& op, uint64_t) {
      if (op.pua.block != 0 || op.die >= 4 || op.pmask != 1 || op.status != kNsOk) return;
      std::vector<BlobPtr> units;
      for (auto& d : op.data) units.push_back(d.as_blob());
      uint32_t seq = 0;
      std::string bad = check_root_page(units, &seq);
      if (!bad.empty()) {
        g_check.fail("root", strf("root page at %s: %s", op.pua.str().c_str(), bad.c_str()));
        return;
      }
      if (roots_written && int32_t(seq - last_root_seq) <= 0)
        g_check.fail("root", strf("root sequence %u after %u", seq, last_root_seq));
      roots_written++;
      last_root_seq = seq;
    };
  // Durability is checked after every FLUSH unless a test takes the hook
  host.on_flush_done = [this](Cmd&) {
    if (durability_enabled) durability_check(strf("flush %llu", (unsigned long long)durability_checks));
  };
  host.qd = opt.qd;
  host.cpl_backpressure = opt.backpressure;

  // Factory bad blocks, never in superblock 0
  Rng bad_rng(opt.seed * 977 + 5);
  for (unsigned i = 0; i < opt.bad_blocks; i++) {
    unsigned d = unsigned(bad_rng.below(geom.dies));
    unsigned p = unsigned(bad_rng.below(geom.planes));
    unsigned b = 1 + unsigned(bad_rng.below(geom.blocks - 1));
    nand.mark_factory_bad(d, p, b);
  }

  g_check.set_cycle(&cycle);
  ctx.reset(new VerilatedContext);
  ctx->randReset(2);
  ctx->randSeed(int(opt.seed & 0x7FFFFFFF));
  // A failing bound assertion ends the test with a RESULT line rather than an abort
  ctx->fatalOnError(false);
  top.reset(new Vbft_top(ctx.get(), "top"));
#ifdef BFT_TRACE
  if (opt.trace) {
    ctx->traceEverOn(true);
    tfp = new VerilatedFstC;
    top->trace(tfp, 99);
    tfp->open(opt.trace_file.c_str());
  }
#else
  if (opt.trace) throw TestFail("--trace needs a build with SIM_TRACE=1");
#endif
  top->clk = 0;
  top->rst_n = 0;
  top->eval();
}

Env::~Env() {
#ifdef BFT_TRACE
  if (tfp) {
    tfp->close();
    delete tfp;
  }
#endif
  top->final();
#if VM_COVERAGE
  // Each environment has its own context, so each writes its own file (name.0, name.1, ...)
  // and a second environment in one run does not overwrite the first one's counts.
  static unsigned coverage_index = 0;
  ctx->coveragep()->write(Verilated::defaultContextp()->coverageFilename() + "." +
                          std::to_string(coverage_index++));
#endif
  top.reset();
  ctx.reset();
}

void Env::set_backpressure(unsigned p) {
  ddr.set_backpressure(p);
  for (auto& c : ch) c->set_backpressure(p);
  host.cpl_backpressure = p;
}

void Env::tick() {
  Vbft_top& t = *top;
  t.rst_n = !rst_asserted_;

  // Inputs from the models
  bool cmd_valid, cpl_ready;
  uint32_t cmd_data[4];
  host.drive(cmd_valid, cmd_data, cpl_ready);
  t.s_cmd_valid = cmd_valid;
  for (int i = 0; i < 4; i++) t.s_cmd_data[i] = cmd_data[i];
  t.m_cpl_ready = cpl_ready;

  bool psel, penable, pwrite, cfg_valid;
  uint32_t paddr, pwdata, cfg_data[4];
  fw.drive(psel, penable, pwrite, paddr, pwdata, cfg_valid, cfg_data);
  t.s_apb_psel = psel;
  t.s_apb_penable = penable;
  t.s_apb_pwrite = pwrite;
  t.s_apb_paddr = paddr & 0xFFF;
  t.s_apb_pwdata = pwdata;
  t.s_cfg_valid = cfg_valid;
  for (int i = 0; i < 4; i++) t.s_cfg_data[i] = cfg_data[i];

  AxiRsp rsp;
  ddr.drive(rsp);
  t.m_axi_awready = rsp.awready;
  t.m_axi_wready = rsp.wready;
  t.m_axi_bvalid = rsp.bvalid;
  t.m_axi_bid = rsp.bid;
  t.m_axi_bresp = rsp.bresp;
  t.m_axi_arready = rsp.arready;
  t.m_axi_rvalid = rsp.rvalid;
  t.m_axi_rid = rsp.rid;
  for (int i = 0; i < 8; i++) t.m_axi_rdata[i] = rsp.rdata[i];
  t.m_axi_rresp = rsp.rresp;
  t.m_axi_rlast = rsp.rlast;

  uint32_t nand_ready = 0, nstat_valid = 0;
  bool nr[8], sv[8];
  for (unsigned c = 0; c < 8; c++) {
    uint32_t sd;
    ch[c]->drive(nr[c], sv[c], sd);
    nand_ready |= uint32_t(nr[c]) << c;
    nstat_valid |= uint32_t(sv[c]) << c;
    t.s_nstat_data[c] = sd;
  }
  t.m_nand_ready = nand_ready;
  t.s_nstat_valid = nstat_valid;

  // Settle, then sample every handshake before the edge
  t.clk = 0;
  t.eval();
#ifdef BFT_TRACE
  if (tfp) tfp->dump(ctx->time());
#endif
  ctx->timeInc(1);
  bool cmd_ready = t.s_cmd_ready;
  bool cpl_valid = t.m_cpl_valid;
  uint64_t cpl_data = t.m_cpl_data;
  bool cfg_ready = t.s_cfg_ready;
  bool pready = t.s_apb_pready;
  uint32_t prdata = t.s_apb_prdata;
  bool pslverr = t.s_apb_pslverr;
  AxiReq req;
  req.awvalid = t.m_axi_awvalid;
  req.awid = t.m_axi_awid;
  req.awaddr = t.m_axi_awaddr;
  req.awlen = t.m_axi_awlen;
  req.awsize = t.m_axi_awsize;
  req.awburst = t.m_axi_awburst;
  req.wvalid = t.m_axi_wvalid;
  for (int i = 0; i < 8; i++) req.wdata[i] = t.m_axi_wdata[i];
  req.wstrb = t.m_axi_wstrb;
  req.wlast = t.m_axi_wlast;
  req.bready = t.m_axi_bready;
  req.arvalid = t.m_axi_arvalid;
  req.arid = t.m_axi_arid;
  req.araddr = t.m_axi_araddr;
  req.arlen = t.m_axi_arlen;
  req.arsize = t.m_axi_arsize;
  req.arburst = t.m_axi_arburst;
  req.rready = t.m_axi_rready;
  uint32_t nand_valid = t.m_nand_valid;
  uint32_t nstat_ready = t.s_nstat_ready;
  uint64_t nand_data[8];
  for (unsigned c = 0; c < 8; c++)
    nand_data[c] = (uint64_t(t.m_nand_data[2 * c + 1]) << 32) | t.m_nand_data[2 * c];

  rst_cycles_ = rst_asserted_ ? rst_cycles_ + 1 : 0;
  if (rst_asserted_) pad_units_base = nand.stats.units_pad;
  if (rst_cycles_ > 1) {
    if (cmd_ready || cfg_ready || cpl_valid || req.awvalid || req.wvalid || req.arvalid || nand_valid)
      g_check.fail("reset", strf("a port is active during reset (cmd_ready %d cfg_ready %d cpl_valid %d "
                                 "axi %d%d%d nand_valid %02x)",
                                 cmd_ready, cfg_ready, cpl_valid, req.awvalid, req.wvalid, req.arvalid,
                                 nand_valid));
    if (psel && penable && pready)
      g_check.fail("reset", strf("an APB access to 0x%03x completes during reset", paddr & 0xFFF));
  }
  // The response readies follow rst_n at once, whatever ID the DDR controller presents
  if (rst_asserted_ && (req.rready || req.bready))
    g_check.fail("reset", strf("m_axi_rready %d (RID %u) or m_axi_bready %d (BID %u) high during reset",
                               req.rready, rsp.rid, req.bready, rsp.bid));

  if (opt.log_ports) {
    if (req.awvalid && rsp.awready)
      fprintf(stderr, "[%llu] axi aw id %u addr %010llx len %u\n", (unsigned long long)cycle, req.awid,
              (unsigned long long)req.awaddr, req.awlen);
    if (req.arvalid && rsp.arready)
      fprintf(stderr, "[%llu] axi ar id %u addr %010llx len %u\n", (unsigned long long)cycle, req.arid,
              (unsigned long long)req.araddr, req.arlen);
    if (cpl_valid && cpl_ready)
      fprintf(stderr, "[%llu] m_cpl %016llx\n", (unsigned long long)cycle, (unsigned long long)cpl_data);
    if (cmd_valid && cmd_ready)
      fprintf(stderr, "[%llu] s_cmd %08x%08x%08x%08x\n", (unsigned long long)cycle, cmd_data[3], cmd_data[2],
              cmd_data[1], cmd_data[0]);
  }
  activity.cmd += cmd_valid && cmd_ready;
  activity.cpl += cpl_valid && cpl_ready;
  activity.cpl_valid_cycles += cpl_valid;
  activity.cfg += cfg_valid && cfg_ready;
  activity.aw += req.awvalid && rsp.awready;
  activity.w += req.wvalid && rsp.wready;
  activity.ar += req.arvalid && rsp.arready;
  activity.r += rsp.rvalid && req.rready;
  activity.b += rsp.bvalid && req.bready;
  activity.nand += __builtin_popcount(nand_valid & nand_ready);
  activity.nand_valid_cycles += nand_valid != 0;
  activity.nstat += __builtin_popcount(nstat_valid & nstat_ready);
  cmd_fired = cmd_valid && cmd_ready;
  if (cmd_fired) cmd_fire_cycle = cycle;
  cfg_ready_seen = cfg_ready && !rst_asserted_;
  irq_level = t.irq;

  t.clk = 1;
  t.eval();
#ifdef BFT_TRACE
  if (tfp) tfp->dump(ctx->time());
#endif
  ctx->timeInc(1);
  if (ctx->gotError()) {
    ctx->gotError(false);
    g_check.fail("sva", strf("a bound assertion failed in cycle %llu (simulation time %llu, see the %%Error line)",
                             (unsigned long long)cycle, (unsigned long long)ctx->time()));
    throw TestFail(g_check.first());
  }

  // Models see the transfers of this edge
  if (!rst_asserted_) {
    host.edge(cmd_valid, cmd_ready, cpl_valid, cpl_ready, cpl_data);
    fw.edge(pready, prdata, pslverr, cfg_ready);
    ddr.edge(req, rsp, cycle);
    for (unsigned c = 0; c < 8; c++)
      ch[c]->edge((nand_valid >> c) & 1, nand_data[c], nr[c], sv[c], (nstat_ready >> c) & 1, cycle);
  } else {
    fw.edge(false, 0, false, false);
    for (unsigned c = 0; c < 8; c++) ch[c]->edge(false, 0, false, false, false, cycle);
  }
  cycle++;
  // The first failure ends the run, so a broken run does not spend its watchdog
  if (g_check.failed()) throw TestFail(g_check.first());
  if (cut_at_ && cycle >= cut_at_) {
    cut_at_ = 0;
    throw PowerCutNow{cycle};
  }
  if (on_tick) on_tick();
  if (cycle >= opt.max_cycles) throw TestFail(strf("cycle watchdog at %llu cycles\n", (unsigned long long)cycle) + hang_report());
}

void Env::run_until(const std::function<bool()>& pred, uint64_t limit, const std::string& what) {
  uint64_t start = cycle;
  while (!pred()) {
    if (cycle - start >= limit)
      throw TestFail(strf("hang: waited %llu cycles for %s\n", (unsigned long long)limit, what.c_str()) +
                     hang_report());
    tick();
  }
}

void Env::wait_done(const CmdPtr& c, uint64_t limit) {
  run_until([&] { return c->done; }, limit,
            strf("completion of command %llu (opcode %u tag %u)", (unsigned long long)c->id, c->opc, c->used_tag));
}

void Env::drain(uint64_t limit) {
  run_until([&] { return host.idle() && host.unreleased() == 0; }, limit,
            "every command to complete and every write handle to be released");
}

void Env::power_cut() {
  set_reset(true);
  cut_at_ = 0;
  cuts++;
  for (auto& c : ch) c->power_loss();
  nand.life++;
  roots_written = 0;
  ddr.power_loss(rng.next());
  bufs.clear();
  // The model is rebased by the recovery check, so the check pauses until then
  durability_after_replay = durability_after_replay || durability_enabled;
  durability_enabled = false;
  extent_map.clear();
  host.power_loss();
  fw.power_loss();
}

std::string Env::hang_report() const {
  std::string s = host.summary();
  for (unsigned c = 0; c < 8; c++)
    if (!ch[c]->idle()) s += "\n  " + ch[c]->describe(cycle);
  s += strf("\n  ddr %s, %llu reads and %llu writes so far", ddr.idle() ? "idle" : "busy",
            (unsigned long long)ddr.stats.ar, (unsigned long long)ddr.stats.aw);
  const PortActivity& a = activity;
  s += strf("\n  transfers: s_cmd %llu, m_cpl %llu, s_cfg %llu, aw %llu, w %llu, b %llu, ar %llu, r %llu, "
            "m_nand %llu, s_nstat %llu",
            (unsigned long long)a.cmd, (unsigned long long)a.cpl, (unsigned long long)a.cfg,
            (unsigned long long)a.aw, (unsigned long long)a.w, (unsigned long long)a.b, (unsigned long long)a.ar,
            (unsigned long long)a.r, (unsigned long long)a.nand, (unsigned long long)a.nstat);
  s += strf("\n  nand: %llu programs, %llu reads, %llu erases",
            (unsigned long long)nand.stats.program_ops, (unsigned long long)nand.stats.read_ops,
            (unsigned long long)nand.stats.erase_ops);
  return s;
}

}  // namespace bft
