// Write buffer: slot table, previous-value chain, flips by compare-and-swap and count transfers.
// Host UPDATE and WBUF CAS results from the map cache and trim drops share one event pipeline
// that registers the event, reads the previous value and the slot flags in the next stage,
// computes them in the stage after and writes the previous value from a register one stage
// later, with forwarding over the writes in flight. Flips read the slot's GMI and expected value
// and send the CAS on their own path. A slot whose CAS failed because a trim replaced it frees
// only once its drop is in.
// GC slots come from their own share of the table and enter the same pipeline at init, with the
// expected victim PUA as their previous value. Host units wait for a PUA in a queue that holds
// every host slot, so no map result ever waits for host placement.
`include "bft_defs.vh"

module bft_wbuf (
    input  wire                       clk,
    input  wire                       rst_n,
    output wire                       wslot_valid,
    input  wire                       wslot_ready,
    output wire [    `BFT_SLOT_W-1:0] wslot_id,
    input  wire                       wsinit_valid,
    input  wire [    `BFT_SLOT_W-1:0] wsinit_slot,
    input  wire [     `BFT_GMI_W-1:0] wsinit_gmi,
    input  wire [  `BFT_HANDLE_W-1:0] wsinit_handle,
    input  wire [     `BFT_GEN_W-1:0] wsinit_gen,
    input  wire [  `BFT_STREAM_W-1:0] wsinit_stream,
    output wire                       gslot_valid,
    input  wire                       gslot_ready,
    output wire [    `BFT_SLOT_W-1:0] gslot_id,
    input  wire                       gsinit_valid,
    output wire                       gsinit_ready,
    input  wire [    `BFT_SLOT_W-1:0] gsinit_slot,
    input  wire [     `BFT_GMI_W-1:0] gsinit_gmi,
    input  wire [  `BFT_HANDLE_W-1:0] gsinit_handle,
    input  wire [     `BFT_PUA_W-1:0] gsinit_expect,
    input  wire                       gsinit_cold,
    input  wire                       whrd_valid,
    input  wire [    `BFT_SLOT_W-1:0] whrd_slot,
    output wire [  `BFT_HANDLE_W-1:0] whrd_handle,
    output wire [      `BFT_GENS-1:0] wbuf_gen_busy,
    output wire [      `BFT_SLOT_W:0] wbuf_live_count,
    input  wire                       mres_valid,
    input  wire [     `BFT_MCL_W-1:0] mres_client,
    input  wire [     `BFT_MOP_W-1:0] mres_op,
    input  wire [     `BFT_PUA_W-1:0] mres_old,
    // The GMI of a host unit is taken from its init. Only the block field of a
    // CAS result and the slot of an UPDATE result are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `BFT_GMI_W-1:0] mres_gmi,
    input  wire [     `BFT_PUA_W-1:0] mres_new,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                       mres_ok,
    input  wire [    `BFT_MCTX_W-1:0] mres_ctx,
    output wire                       wbuf_mres_ready,
    output wire                       wbuf_map_valid,
    input  wire                       wbuf_map_ready,
    output wire [     `BFT_MOP_W-1:0] wbuf_map_op,
    output wire [     `BFT_GMI_W-1:0] wbuf_map_gmi,
    output wire [     `BFT_PUA_W-1:0] wbuf_map_value,
    output wire [     `BFT_PUA_W-1:0] wbuf_map_expect,
    output wire [    `BFT_MCTX_W-1:0] wbuf_map_ctx,
    output wire                       wa_valid,
    input  wire                       wa_ready,
    output wire [    `BFT_SLOT_W-1:0] wa_slot,
    output wire [  `BFT_STREAM_W-1:0] wa_stream,
    output wire [  `BFT_HANDLE_W-1:0] wa_handle,
    output wire [     `BFT_GMI_W-1:0] wa_gmi,
    output wire                       wa_gc_valid,
    input  wire                       wa_gc_ready,
    output wire [    `BFT_SLOT_W-1:0] wa_gc_slot,
    output wire                       wa_gc_cold,
    output wire [  `BFT_HANDLE_W-1:0] wa_gc_handle,
    output wire [     `BFT_GMI_W-1:0] wa_gc_gmi,
    input  wire                       flip_valid,
    output wire                       flip_ready,
    input  wire [    `BFT_SLOT_W-1:0] flip_slot,
    input  wire [     `BFT_PUA_W-1:0] flip_pua,
    output wire                       wcnt_valid,
    input  wire                       wcnt_ready,
    output wire [      `BFT_SB_W-1:0] wcnt_sb,
    output wire [     `BFT_WCO_W-1:0] wcnt_op,
    output wire [               15:0] wcnt_flips,
    output wire [               15:0] wcnt_pairs_in,
    output wire [               15:0] wcnt_pairs_out,
    input  wire                       tdrop_valid,
    output wire                       tdrop_ready,
    input  wire [    `BFT_SLOT_W-1:0] tdrop_slot,
    input  wire                       pv_rd_valid,
    input  wire [    `BFT_SLOT_W-1:0] pv_rd_slot,
    output wire [     `BFT_PUA_W-1:0] pv_rd_value,
    output reg  [`BFT_WBUF_EVT_W-1:0] wbuf_events
);

  localparam WA_DEPTH = 4;
  // host units that may wait for a PUA before no further host slot is offered
  localparam HOST_WAIT_LIMIT = 16;
  localparam GQ_DEPTH = 8;
  localparam CAS_DEPTH = 4;

  // event kinds of the slot pipeline
  localparam EV_UPDATE = 2'd0;
  localparam EV_CAS = 2'd1;
  localparam EV_DROP = 2'd2;
  localparam EV_GCINIT = 2'd3;

  // slot flags: how BUFRES(slot) left the map, or that the slot waits for its drop
  localparam FL_NONE = 2'd0;
  localparam FL_SUPERSEDED = 2'd1;
  localparam FL_DROPPED = 2'd2;
  localparam FL_WAIT_DROP = 2'd3;

  // context fields of our CAS
  localparam CTX_GC = 23;
  localparam CTX_GEN_LO = 12;

  localparam WA_W = `BFT_SLOT_W + `BFT_STREAM_W + `BFT_HANDLE_W + `BFT_GMI_W;
  localparam GQ_W = `BFT_SLOT_W + 1 + `BFT_HANDLE_W + `BFT_GMI_W;
  // GC slots are the top of the table, a share that wslot never hands out
  localparam GC_SLOTS = 256;
  localparam GC_BASE = `BFT_SLOTS - GC_SLOTS;
  localparam [`BFT_SLOT_W-1:0] GC_FIRST = GC_BASE[`BFT_SLOT_W-1:0];
  localparam CAS_W = `BFT_MOP_W + `BFT_GMI_W + 2 * `BFT_PUA_W + `BFT_MCTX_W;
  localparam DESC_W = `BFT_STREAM_W + `BFT_HANDLE_W + `BFT_GMI_W;
  // flip info: GC flag, GMI, and the expected PUA of a GC slot or the generation of a host slot
  localparam FLIPINFO_W = 1 + `BFT_GMI_W + `BFT_PUA_W;
  localparam FI_GMI_LO = `BFT_PUA_W;

  // No port takes a transfer while reset is asserted. The state behind every
  // port is already reset in the first cycle after it, so that cycle accepts.
  wire                   active = rst_n;

  // -------------------------------------------------------------------------
  // Free list and live count
  // -------------------------------------------------------------------------
  wire                   free_out_valid;
  wire                   gfree_out_valid;
  wire                   slot_take = wslot_valid && wslot_ready;
  wire                   gslot_take = gslot_valid && gslot_ready;
  reg                    free_push_reg;
  reg  [`BFT_SLOT_W-1:0] free_slot_reg;
  wire                   free_gc = (free_slot_reg >= GC_FIRST);

  // Host admission is held back at the slot offer, not at the map results,
  // while many host units wait for a PUA. An offer already up stays up until
  // it is taken.
  reg                    host_admit_reg;
  reg                    wslot_hold_reg;

  assign wslot_valid = free_out_valid && active && (host_admit_reg || wslot_hold_reg);
  assign gslot_valid = gfree_out_valid && active;

  always @(posedge clk) begin
    if (!rst_n) wslot_hold_reg <= 1'b0;
    else wslot_hold_reg <= wslot_valid && !wslot_ready;
  end

  // The flag RAM is cleared after reset one slot a cycle, and fresh slots are
  // handed out only behind the sweep.
  reg  [`BFT_SLOT_W:0] sweep_reg;
  wire                 sweep_busy = (sweep_reg != `BFT_SLOTS);

  bft_wbuf_free #(
      .BASE (0),
      .COUNT(GC_BASE),
      .PTR_W(`BFT_SLOT_W)
  ) u_free (
      .clk        (clk),
      .rst_n      (rst_n),
      .active     (active),
      .fresh_limit(sweep_reg),
      .out_valid  (free_out_valid),
      .out_ready  (slot_take),
      .out_id     (wslot_id),
      .free_valid (free_push_reg && !free_gc),
      .free_id    (free_slot_reg)
  );

  bft_wbuf_free #(
      .BASE (GC_BASE),
      .COUNT(GC_SLOTS),
      .PTR_W(8)
  ) u_gc_free (
      .clk        (clk),
      .rst_n      (rst_n),
      .active     (active),
      .fresh_limit(sweep_reg),
      .out_valid  (gfree_out_valid),
      .out_ready  (gslot_take),
      .out_id     (gslot_id),
      .free_valid (free_push_reg && free_gc),
      .free_id    (free_slot_reg)
  );

  // -------------------------------------------------------------------------
  // Slot fields written at init
  // -------------------------------------------------------------------------
  wire [FLIPINFO_W-1:0] flipinfo_rdata;

  bft_ram_1r1w #(
      .WIDTH(`BFT_HANDLE_W),
      .DEPTH(`BFT_SLOTS)
  ) u_handle_ram (
      .clk    (clk),
      .rd_en  (whrd_valid),
      .rd_addr(whrd_slot),
      .rd_data(whrd_handle),
      .wr_en  (wsinit_valid),
      .wr_addr(wsinit_slot),
      .wr_data(wsinit_handle)
  );

  // -------------------------------------------------------------------------
  // Result and drop acceptance
  // -------------------------------------------------------------------------
  wire [2:0] wa_count;
  wire [3:0] gq_count;
  wire [3:0] cnt_count;
  wire [2:0] cas_count;

  // One event a cycle enters the pipeline and the two ahead of it may still
  // push, so the count and GC queues keep three places free. Host units wait
  // in a queue that holds every host slot, so host results need no room check.
  wire cnt_room = (cnt_count < 4'd6);
  wire gc_room = (gq_count < GQ_DEPTH - 2);

  // The map cache's result fields are registers, but mres_valid carries the
  // ready of every consumer. The event mux and the stage-one registers are
  // therefore steered by the result fields alone: a result of ours reserves
  // the pipeline whether it moves or not. A GC init or drop held off by such
  // a result gets the next cycle, in which our ready drops for our results.
  wire mres_update = (mres_client == `BFT_MCL_HOST) && (mres_op == `BFT_MOP_UPDATE);
  wire mres_cas = (mres_client == `BFT_MCL_WBUF) &&
      ((mres_op == `BFT_MOP_CAS) || (mres_op == `BFT_MOP_GC_CAS));
  wire mres_ours = mres_update || mres_cas;
  reg side_turn_reg;
  wire mres_slot = mres_ours && !side_turn_reg;

  assign wbuf_mres_ready = active && cnt_room && !(side_turn_reg && mres_ours);

  wire update_fire = mres_valid && mres_update;
  wire cas_fire = mres_valid && mres_cas;

  // GC inits enter through a slice, so gsinit_ready is a register and never
  // waits on the map results. They share the write port of the flip info with
  // host inits, which cannot wait, so they step aside for them.
  localparam GI_W = `BFT_SLOT_W + `BFT_GMI_W + `BFT_HANDLE_W + `BFT_PUA_W + 1;

  wire                     gi_valid;
  wire                     gi_room;
  wire [         GI_W-1:0] gi_data;
  wire [  `BFT_SLOT_W-1:0] gi_slot = gi_data[GI_W-1-:`BFT_SLOT_W];
  wire [   `BFT_GMI_W-1:0] gi_gmi = gi_data[`BFT_HANDLE_W+`BFT_PUA_W+1+:`BFT_GMI_W];
  wire [`BFT_HANDLE_W-1:0] gi_handle = gi_data[`BFT_PUA_W+1+:`BFT_HANDLE_W];
  wire [   `BFT_PUA_W-1:0] gi_expect = gi_data[1+:`BFT_PUA_W];
  wire                     gi_cold = gi_data[0];
  wire                     gs_fire = active && gi_valid && gc_room && !mres_slot && !wsinit_valid;

  assign gsinit_ready = active && gi_room;

  bft_skid #(
      .WIDTH(GI_W)
  ) u_gsinit_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(gsinit_valid && gsinit_ready),
      .s_ready(gi_room),
      .s_data ({gsinit_slot, gsinit_gmi, gsinit_handle, gsinit_expect, gsinit_cold}),
      .m_valid(gi_valid),
      .m_ready(gs_fire),
      .m_data (gi_data)
  );

  assign tdrop_ready = active && cnt_room && !mres_slot && !gs_fire;

  wire drop_fire = tdrop_valid && tdrop_ready;
  wire event_fire = update_fire || cas_fire || gs_fire || drop_fire;

  // The turn is set during reset, as the result fields are not reset and may
  // look like ours, so a GC init or drop is taken in the first cycle after it.
  always @(posedge clk) begin
    if (!rst_n) side_turn_reg <= 1'b1;
    else side_turn_reg <= mres_slot && (gi_valid || tdrop_valid);
  end

  wire [`BFT_SLOT_W-1:0] cas_slot = mres_ctx[`BFT_SLOT_W-1:0];
  wire [`BFT_SLOT_W-1:0] update_slot = `BFT_BUFRES_SLOT(mres_new);
  wire [`BFT_SLOT_W-1:0] chain_slot = `BFT_BUFRES_SLOT(mres_old);

  reg  [`BFT_SLOT_W-1:0] prev_rd_addr;

  always @(*) begin
    if (mres_slot && mres_update) prev_rd_addr = chain_slot;
    else if (mres_slot) prev_rd_addr = cas_slot;
    else if (gs_fire) prev_rd_addr = gi_slot;
    else prev_rd_addr = tdrop_slot;
  end

  // -------------------------------------------------------------------------
  // Event stage 0 registers and stage 1 registers
  // -------------------------------------------------------------------------
  reg                     r0_valid_reg;
  reg [              1:0] r0_kind_reg;
  reg [  `BFT_SLOT_W-1:0] r0_slot_reg;
  reg [  `BFT_SLOT_W-1:0] r0_src_reg;
  reg [   `BFT_PUA_W-1:0] r0_old_reg;
  reg                     r0_chain_reg;
  reg [    `BFT_SB_W-1:0] r0_new_sb_reg;
  reg                     r0_ok_reg;
  reg [   `BFT_GMI_W-1:0] r0_gmi_reg;
  reg                     r0_gc_reg;
  reg [`BFT_HANDLE_W-1:0] r0_handle_reg;
  reg                     r0_cold_reg;
  reg                     s1_valid_reg;
  reg [              1:0] s1_kind_reg;
  reg [  `BFT_SLOT_W-1:0] s1_slot_reg;
  reg [  `BFT_SLOT_W-1:0] s1_src_reg;
  reg [   `BFT_PUA_W-1:0] s1_old_reg;
  reg                     s1_chain_reg;
  reg [    `BFT_SB_W-1:0] s1_new_sb_reg;
  reg                     s1_ok_reg;
  reg [   `BFT_GMI_W-1:0] s1_gmi_reg;
  reg                     s1_gc_reg;
  reg [`BFT_HANDLE_W-1:0] s1_handle_reg;
  reg                     s1_cold_reg;
  reg [  `BFT_SLOT_W-1:0] s1_event_slot;
  reg [              1:0] s1_event_kind;

  always @(*) begin
    if (mres_slot && mres_update) begin
      s1_event_kind = EV_UPDATE;
      s1_event_slot = update_slot;
    end else if (mres_slot) begin
      s1_event_kind = EV_CAS;
      s1_event_slot = cas_slot;
    end else if (gs_fire) begin
      s1_event_kind = EV_GCINIT;
      s1_event_slot = gi_slot;
    end else begin
      s1_event_kind = EV_DROP;
      s1_event_slot = tdrop_slot;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      r0_valid_reg <= 1'b0;
      s1_valid_reg <= 1'b0;
    end else begin
      r0_valid_reg <= event_fire;
      s1_valid_reg <= r0_valid_reg;
    end
  end

  // The accepted event is registered before its RAM reads, because the slot
  // address fans out to every bank of the previous-value and flag RAMs. The
  // fields load every cycle and count only with the valid bit, so their
  // enables do not wait for mres_valid.
  always @(posedge clk) begin
    r0_kind_reg   <= s1_event_kind;
    r0_slot_reg   <= s1_event_slot;
    r0_src_reg    <= prev_rd_addr;
    r0_old_reg    <= mres_slot ? mres_old : gi_expect;
    r0_chain_reg  <= `BFT_IS_BUFRES(mres_old);
    r0_new_sb_reg <= mres_new[`BFT_PUA_BLOCK];
    r0_ok_reg     <= mres_ok;
    r0_gmi_reg    <= gi_gmi;
    r0_gc_reg     <= mres_ctx[CTX_GC];
    r0_handle_reg <= gi_handle;
    r0_cold_reg   <= gi_cold;
  end

  always @(posedge clk) begin
    s1_kind_reg   <= r0_kind_reg;
    s1_slot_reg   <= r0_slot_reg;
    s1_src_reg    <= r0_src_reg;
    s1_old_reg    <= r0_old_reg;
    s1_chain_reg  <= r0_chain_reg;
    s1_new_sb_reg <= r0_new_sb_reg;
    s1_ok_reg     <= r0_ok_reg;
    s1_gmi_reg    <= r0_gmi_reg;
    s1_gc_reg     <= r0_gc_reg;
    s1_handle_reg <= r0_handle_reg;
    s1_cold_reg   <= r0_cold_reg;
  end

  // -------------------------------------------------------------------------
  // Previous values: one copy for the event pipeline, one for pv_rd
  // -------------------------------------------------------------------------
  wire [ `BFT_PUA_W-1:0] prev_a_rdata;
  wire [ `BFT_PUA_W-1:0] prev_b_rdata;
  reg                    prev_we;
  reg  [ `BFT_PUA_W-1:0] prev_wdata;
  reg                    s2_we_reg;
  reg  [`BFT_SLOT_W-1:0] s2_addr_reg;
  reg  [ `BFT_PUA_W-1:0] s2_wdata_reg;
  reg  [ `BFT_PUA_W-1:0] w1_data_reg;

  // Flips wait in a queue deep enough for every slot, so bft_alloc can always
  // hand over a programmed group and flips never wait for the map cache.
  wire                   fq_valid;
  wire [`BFT_SLOT_W-1:0] fq_slot;
  wire [ `BFT_PUA_W-1:0] fq_pua;
  wire                   fq_push_ready;
  wire [`BFT_SLOT_W+1:0] fq_count;
  wire                   flip_take;
  wire                   flip_fire = fq_valid && flip_take;

  bft_fifo_ram #(
      .WIDTH(`BFT_SLOT_W + `BFT_PUA_W),
      .DEPTH(`BFT_SLOTS)
  ) u_flip_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(flip_valid && flip_ready),
      .s_ready(fq_push_ready),
      .s_data ({flip_slot, flip_pua}),
      .m_valid(fq_valid),
      .m_ready(flip_take),
      .m_data ({fq_slot, fq_pua}),
      .count  (fq_count)
  );

  // Both copies are written from the stage-two registers, because a write
  // port fans out to every bank and a gate there cannot drive it in time.
  bft_ram_1r1w #(
      .WIDTH(`BFT_PUA_W),
      .DEPTH(`BFT_SLOTS)
  ) u_prev_a_ram (
      .clk    (clk),
      .rd_en  (r0_valid_reg),
      .rd_addr(r0_src_reg),
      .rd_data(prev_a_rdata),
      .wr_en  (s2_we_reg),
      .wr_addr(s2_addr_reg),
      .wr_data(s2_wdata_reg)
  );

  bft_ram_1r1w #(
      .WIDTH(`BFT_PUA_W),
      .DEPTH(`BFT_SLOTS)
  ) u_prev_b_ram (
      .clk    (clk),
      .rd_en  (pv_rd_valid),
      .rd_addr(pv_rd_slot),
      .rd_data(prev_b_rdata),
      .wr_en  (s2_we_reg),
      .wr_addr(s2_addr_reg),
      .wr_data(s2_wdata_reg)
  );

  // An event in stage one read the RAM before the writes of the two events
  // ahead of it landed. Both compares are made a stage early, so only
  // registers steer the forwarding mux.
  reg near_hit_reg;
  reg far_hit_reg;

  always @(posedge clk) begin
    near_hit_reg <= prev_we && (s1_slot_reg == r0_src_reg);
    far_hit_reg  <= s2_we_reg && (s2_addr_reg == r0_src_reg);
  end

  wire [`BFT_PUA_W-1:0] s1_prev = near_hit_reg ? s2_wdata_reg :
      (far_hit_reg ? w1_data_reg : prev_a_rdata);

  wire [1:0] flags_rdata;
  reg flags_we;
  reg [1:0] flags_wdata;
  reg s1_free;
  reg wf_valid_reg;
  reg [`BFT_SLOT_W-1:0] wf_addr_reg;
  reg [1:0] wf_data_reg;
  wire sweep_write = sweep_busy && !flags_we;

  bft_ram_1r1w #(
      .WIDTH(2),
      .DEPTH(`BFT_SLOTS)
  ) u_flags_ram (
      .clk    (clk),
      .rd_en  (r0_valid_reg),
      .rd_addr(r0_src_reg),
      .rd_data(flags_rdata),
      .wr_en  (flags_we || sweep_write),
      .wr_addr(flags_we ? s1_src_reg : sweep_reg[`BFT_SLOT_W-1:0]),
      .wr_data(flags_we ? flags_wdata : FL_NONE)
  );

  wire [1:0] s1_flags = (wf_valid_reg && (wf_addr_reg == s1_src_reg)) ? wf_data_reg : flags_rdata;

  // An UPDATE that overwrites BUFRES(s') marks s' superseded, so no drop can
  // follow its failed CAS. Without the mark a failed CAS means a trim got
  // there first and its drop may still be on the way.
  always @(*) begin
    flags_we    = 1'b0;
    flags_wdata = FL_NONE;
    s1_free     = 1'b0;
    if (s1_valid_reg) begin
      case (s1_kind_reg)
        EV_UPDATE: begin
          flags_we    = s1_chain_reg;
          flags_wdata = FL_SUPERSEDED;
        end
        EV_CAS: begin
          flags_we = 1'b1;
          if (s1_ok_reg || s1_gc_reg || (s1_flags == FL_SUPERSEDED) ||
              (s1_flags == FL_DROPPED)) begin
            flags_wdata = FL_NONE;
            s1_free     = 1'b1;
          end else begin
            flags_wdata = FL_WAIT_DROP;
          end
        end
        EV_GCINIT: begin
          flags_we    = 1'b1;
          flags_wdata = FL_NONE;
        end
        default: begin
          flags_we = 1'b1;
          if (s1_flags == FL_WAIT_DROP) begin
            flags_wdata = FL_NONE;
            s1_free     = 1'b1;
          end else begin
            flags_wdata = FL_DROPPED;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wf_valid_reg <= 1'b0;
      sweep_reg    <= {(`BFT_SLOT_W + 1) {1'b0}};
    end else begin
      wf_valid_reg <= flags_we;
      if (sweep_write) sweep_reg <= sweep_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    wf_addr_reg <= s1_src_reg;
    wf_data_reg <= flags_wdata;
  end

  always @(*) begin
    prev_we    = 1'b0;
    prev_wdata = s1_old_reg;
    if (s1_valid_reg) begin
      case (s1_kind_reg)
        EV_UPDATE: begin
          prev_we    = 1'b1;
          prev_wdata = s1_chain_reg ? s1_prev : s1_old_reg;
        end
        EV_DROP: begin
          prev_we    = 1'b1;
          prev_wdata = `BFT_MAP_UNMAPPED;
        end
        EV_GCINIT: begin
          prev_we    = 1'b1;
          prev_wdata = s1_old_reg;
        end
        default: prev_we = 1'b0;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) s2_we_reg <= 1'b0;
    else s2_we_reg <= prev_we;
  end

  always @(posedge clk) begin
    s2_addr_reg  <= s1_slot_reg;
    s2_wdata_reg <= prev_wdata;
    w1_data_reg  <= s2_wdata_reg;
  end

  // -------------------------------------------------------------------------
  // Event stage 1 results
  // -------------------------------------------------------------------------
  wire s1_update = s1_valid_reg && (s1_kind_reg == EV_UPDATE);
  wire s1_cas = s1_valid_reg && (s1_kind_reg == EV_CAS);
  wire s1_drop = s1_valid_reg && (s1_kind_reg == EV_DROP);
  wire s1_gcinit = s1_valid_reg && (s1_kind_reg == EV_GCINIT);
  wire s1_prev_nand = `BFT_IS_NAND(s1_prev);

  // A landed flip takes one from the superblock of the previous NAND value,
  // which for a GC slot is the victim address it expected.
  wire cnt_push = s1_cas || (s1_drop && s1_prev_nand);
  wire cnt_dec = s1_prev_nand && (s1_drop || s1_ok_reg);

  wire [GQ_W-1:0] gq_entry = {s1_slot_reg, s1_cold_reg, s1_handle_reg, s1_gmi_reg};

  // Host units waiting for a PUA: slot ids only, in a queue with room for
  // every host slot. The descriptor is read as a unit leaves for the small
  // output queue of wa, from a registered slot id because the address fans
  // out to every bank of the descriptor RAM.
  wire hq_valid;
  wire [`BFT_SLOT_W-1:0] hq_slot;
  wire hq_push_ready;
  wire [`BFT_SLOT_W+1:0] hq_count;
  reg hq_take_reg;
  reg hq_read_reg;
  reg [`BFT_SLOT_W-1:0] hq_slot_reg;
  reg [`BFT_SLOT_W-1:0] hq_out_slot_reg;
  wire [DESC_W-1:0] desc_rdata;
  wire hq_pop = hq_valid && active &&
      (({1'b0, wa_count} + {3'b000, hq_take_reg} + {3'b000, hq_read_reg}) < WA_DEPTH);

  bft_fifo_ram #(
      .WIDTH(`BFT_SLOT_W),
      .DEPTH(`BFT_SLOTS)
  ) u_host_wait (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s1_update),
      .s_ready(hq_push_ready),
      .s_data (s1_slot_reg),
      .m_valid(hq_valid),
      .m_ready(hq_pop),
      .m_data (hq_slot),
      .count  (hq_count)
  );

  bft_ram_1r1w #(
      .WIDTH(DESC_W),
      .DEPTH(`BFT_SLOTS)
  ) u_desc_ram (
      .clk    (clk),
      .rd_en  (hq_take_reg),
      .rd_addr(hq_slot_reg),
      .rd_data(desc_rdata),
      .wr_en  (wsinit_valid),
      .wr_addr(wsinit_slot),
      .wr_data({wsinit_stream, wsinit_handle, wsinit_gmi})
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      host_admit_reg <= 1'b1;
      hq_take_reg    <= 1'b0;
      hq_read_reg    <= 1'b0;
    end else begin
      host_admit_reg <= (hq_count + {{(`BFT_SLOT_W - 1) {1'b0}}, wa_count}) < HOST_WAIT_LIMIT;
      hq_take_reg <= hq_pop;
      hq_read_reg <= hq_take_reg;
    end
  end

  always @(posedge clk) begin
    if (hq_pop) hq_slot_reg <= hq_slot;
    if (hq_take_reg) hq_out_slot_reg <= hq_slot_reg;
  end

  wire [WA_W-1:0] wa_head;
  wire wa_fifo_valid;
  wire wa_push_ready;

  bft_fifo #(
      .WIDTH(WA_W),
      .DEPTH(WA_DEPTH)
  ) u_wa_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(hq_read_reg),
      .s_ready(wa_push_ready),
      .s_data ({hq_out_slot_reg, desc_rdata}),
      .m_valid(wa_fifo_valid),
      .m_ready(wa_ready && active),
      .m_data (wa_head),
      .count  (wa_count)
  );

  assign wa_valid  = wa_fifo_valid && active;
  assign wa_slot   = wa_head[WA_W-1-:`BFT_SLOT_W];
  assign wa_stream = wa_head[WA_W-1-`BFT_SLOT_W-:`BFT_STREAM_W];
  assign wa_handle = wa_head[`BFT_HANDLE_W+`BFT_GMI_W-1:`BFT_GMI_W];
  assign wa_gmi    = wa_head[`BFT_GMI_W-1:0];

  // relocated units
  wire [GQ_W-1:0] gq_head;
  wire            gq_valid;
  wire            gq_push_ready;

  bft_fifo #(
      .WIDTH(GQ_W),
      .DEPTH(GQ_DEPTH)
  ) u_wa_gc_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s1_gcinit),
      .s_ready(gq_push_ready),
      .s_data (gq_entry),
      .m_valid(gq_valid),
      .m_ready(wa_gc_ready && active),
      .m_data (gq_head),
      .count  (gq_count)
  );

  assign wa_gc_valid  = gq_valid && active;
  assign wa_gc_slot   = gq_head[GQ_W-1-:`BFT_SLOT_W];
  assign wa_gc_cold   = gq_head[`BFT_HANDLE_W+`BFT_GMI_W];
  assign wa_gc_handle = gq_head[`BFT_HANDLE_W+`BFT_GMI_W-1:`BFT_GMI_W];
  assign wa_gc_gmi    = gq_head[`BFT_GMI_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      free_push_reg <= 1'b0;
      wbuf_events   <= {`BFT_WBUF_EVT_W{1'b0}};
    end else begin
      free_push_reg                   <= s1_free;
      wbuf_events[`BFT_WEV_FLIP_OK]   <= s1_cas && s1_ok_reg;
      wbuf_events[`BFT_WEV_FLIP_DEAD] <= s1_cas && !s1_ok_reg;
    end
  end

  // Slots free a cycle after stage one, which keeps the handle readable on
  // whrd for at least three cycles after the result.
  always @(posedge clk) begin
    free_slot_reg <= s1_slot_reg;
  end

  // -------------------------------------------------------------------------
  // Count transfers
  // -------------------------------------------------------------------------
  wire flip_cnt_room;

  bft_wbuf_cnt u_cnt (
      .clk          (clk),
      .rst_n        (rst_n),
      .active       (active),
      .flip_push    (flip_valid && flip_ready),
      .flip_sb      (flip_pua[`BFT_PUA_BLOCK]),
      .flip_room    (flip_cnt_room),
      .pair_push    (cnt_push),
      .pair_first   (s1_cas),
      .pair_miss    (!s1_ok_reg),
      .pair_first_sb(s1_new_sb_reg),
      .pair_dec     (cnt_dec),
      .pair_dec_sb  (s1_prev[`BFT_PUA_BLOCK]),
      .pair_count   (cnt_count),
      .wcnt_valid   (wcnt_valid),
      .wcnt_ready   (wcnt_ready),
      .wcnt_sb      (wcnt_sb),
      .wcnt_op      (wcnt_op),
      .flips_counted(wcnt_flips),
      .pairs_queued (wcnt_pairs_in),
      .pairs_sent   (wcnt_pairs_out)
  );

  // -------------------------------------------------------------------------
  // Generation and live counts
  // -------------------------------------------------------------------------
  reg [`BFT_SLOT_W:0] gen_count_reg[0:`BFT_GENS-1];
  reg [`BFT_SLOT_W:0] live_count_reg;

  wire cas_host = cas_fire && !mres_ctx[CTX_GC];
  wire [`BFT_GEN_W-1:0] cas_gen = mres_ctx[CTX_GEN_LO+:`BFT_GEN_W];
  // the result only selects between precomputed sums
  wire    [ `BFT_SLOT_W:0] live_taken = live_count_reg + {{`BFT_SLOT_W{1'b0}}, slot_take} +
      {{`BFT_SLOT_W{1'b0}}, gslot_take};

  wire [`BFT_GENS-1:0] gen_up = wsinit_valid ? (4'd1 << wsinit_gen) : 4'd0;
  wire [`BFT_GENS-1:0] gen_down = cas_host ? (4'd1 << cas_gen) : 4'd0;

  integer gen;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (gen = 0; gen < `BFT_GENS; gen = gen + 1) begin
        gen_count_reg[gen] <= {(`BFT_SLOT_W + 1) {1'b0}};
      end
      live_count_reg <= {(`BFT_SLOT_W + 1) {1'b0}};
    end else begin
      for (gen = 0; gen < `BFT_GENS; gen = gen + 1) begin
        if (gen_up[gen] && !gen_down[gen]) gen_count_reg[gen] <= gen_count_reg[gen] + 1'b1;
        else if (!gen_up[gen] && gen_down[gen]) gen_count_reg[gen] <= gen_count_reg[gen] - 1'b1;
      end
      live_count_reg <= cas_fire ? live_taken - 1'b1 : live_taken;
    end
  end

  genvar gb;
  generate
    for (gb = 0; gb < `BFT_GENS; gb = gb + 1) begin : g_busy
      assign wbuf_gen_busy[gb] = (gen_count_reg[gb] != 0);
    end
  endgenerate

  assign wbuf_live_count = live_count_reg;

  // -------------------------------------------------------------------------
  // Flips: read the slot's flip info, register it, then queue the CAS
  // -------------------------------------------------------------------------
  reg                    f1_valid_reg;
  reg  [`BFT_SLOT_W-1:0] f1_slot_reg;
  reg  [ `BFT_PUA_W-1:0] f1_pua_reg;
  reg                    f2_valid_reg;
  reg  [`BFT_SLOT_W-1:0] f2_slot_reg;
  reg  [ `BFT_PUA_W-1:0] f2_pua_reg;
  reg  [ FLIPINFO_W-1:0] f2_info_reg;
  wire                   cas_push_ready;
  wire                   cas_fifo_valid;
  wire [      CAS_W-1:0] cas_head;

  // The FLIP is counted as the flip enters the queue, not as its CAS leaves,
  // so a superblock's close, which waits for its FLIPs, never waits for the
  // map cache.
  assign flip_ready = active && fq_push_ready && flip_cnt_room;
  // a pv_rd request holds off flips for its cycle
  assign flip_take = active && !pv_rd_valid &&
      (({1'b0, cas_count} + {3'b000, f1_valid_reg} + {3'b000, f2_valid_reg}) < CAS_DEPTH);

  // Inits are written a cycle late from registers, because the write port
  // fans out to every bank. No flip can read a slot that early, since the
  // slot goes to bft_alloc only after its init has passed the event pipeline.
  reg                   fi_we_reg;
  reg [`BFT_SLOT_W-1:0] fi_addr_reg;
  reg [ FLIPINFO_W-1:0] fi_data_reg;

  always @(posedge clk) begin
    if (!rst_n) fi_we_reg <= 1'b0;
    else fi_we_reg <= wsinit_valid || gs_fire;
  end

  // A GC slot keeps its expected PUA here as well. Its previous value never
  // changes after the init, because the map never holds BUFRES of a GC slot.
  always @(posedge clk) begin
    if (wsinit_valid) begin
      fi_addr_reg <= wsinit_slot;
      fi_data_reg <= {1'b0, wsinit_gmi, {(`BFT_PUA_W - `BFT_GEN_W) {1'b0}}, wsinit_gen};
    end else begin
      fi_addr_reg <= gi_slot;
      fi_data_reg <= {1'b1, gi_gmi, gi_expect};
    end
  end

  // The head is read whenever there is one, so the read enable of every bank
  // does not wait for the take decision.
  bft_ram_1r1w #(
      .WIDTH(FLIPINFO_W),
      .DEPTH(`BFT_SLOTS)
  ) u_flipinfo_ram (
      .clk    (clk),
      .rd_en  (fq_valid),
      .rd_addr(fq_slot),
      .rd_data(flipinfo_rdata),
      .wr_en  (fi_we_reg),
      .wr_addr(fi_addr_reg),
      .wr_data(fi_data_reg)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      f1_valid_reg <= 1'b0;
      f2_valid_reg <= 1'b0;
    end else begin
      f1_valid_reg <= flip_fire;
      f2_valid_reg <= f1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (flip_fire) begin
      f1_slot_reg <= fq_slot;
      f1_pua_reg  <= fq_pua;
    end
    if (f1_valid_reg) begin
      f2_slot_reg <= f1_slot_reg;
      f2_pua_reg  <= f1_pua_reg;
      f2_info_reg <= flipinfo_rdata;
    end
  end

  wire f2_gc = f2_info_reg[FLIPINFO_W-1];
  wire [`BFT_GMI_W-1:0] f2_gmi = f2_info_reg[FI_GMI_LO+:`BFT_GMI_W];
  wire [`BFT_GEN_W-1:0] f2_gen = f2_gc ? {`BFT_GEN_W{1'b0}} : f2_info_reg[`BFT_GEN_W-1:0];
  wire [`BFT_PUA_W-1:0] f2_expect = f2_gc ? f2_info_reg[`BFT_PUA_W-1:0] : `BFT_BUFRES(f2_slot_reg);
  wire [`BFT_MCTX_W-1:0] f2_ctx = {
    f2_gc, {(`BFT_MCTX_W - 1 - CTX_GEN_LO - `BFT_GEN_W) {1'b0}}, f2_gen, f2_slot_reg
  };
  wire [`BFT_MOP_W-1:0] f2_op = f2_gc ? `BFT_MOP_GC_CAS : `BFT_MOP_CAS;

  bft_fifo #(
      .WIDTH(CAS_W),
      .DEPTH(CAS_DEPTH)
  ) u_cas_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(f2_valid_reg),
      .s_ready(cas_push_ready),
      .s_data ({f2_op, f2_gmi, f2_pua_reg, f2_expect, f2_ctx}),
      .m_valid(cas_fifo_valid),
      .m_ready(wbuf_map_ready && active),
      .m_data (cas_head),
      .count  (cas_count)
  );

  // -------------------------------------------------------------------------
  // pv_rd: the value of the next cycle covers every event taken before the
  // request cycle
  // -------------------------------------------------------------------------
  // The hits on the three events in flight are registered in the request
  // cycle. Only an inherited value of the event in stage one is still a RAM
  // read in the answer cycle.
  wire r0_writes = r0_valid_reg && (r0_kind_reg != EV_CAS);
  wire r0_inherits = (r0_kind_reg == EV_UPDATE) && r0_chain_reg;
  reg pv_chain_hit_reg;
  reg pv_r0_hit_reg;
  reg [`BFT_PUA_W-1:0] pv_r0_value_reg;
  reg pv_s1_hit_reg;
  reg pv_s2_hit_reg;

  always @(posedge clk) begin
    pv_chain_hit_reg <= r0_writes && r0_inherits && (r0_slot_reg == pv_rd_slot);
    pv_r0_hit_reg    <= r0_writes && !r0_inherits && (r0_slot_reg == pv_rd_slot);
    pv_r0_value_reg  <= (r0_kind_reg == EV_DROP) ? `BFT_MAP_UNMAPPED : r0_old_reg;
    pv_s1_hit_reg    <= prev_we && (s1_slot_reg == pv_rd_slot);
    pv_s2_hit_reg    <= s2_we_reg && (s2_addr_reg == pv_rd_slot);
  end

  assign pv_rd_value = pv_chain_hit_reg ? s1_prev :
      pv_r0_hit_reg ? pv_r0_value_reg :
      pv_s1_hit_reg ? s2_wdata_reg :
      pv_s2_hit_reg ? w1_data_reg : prev_b_rdata;

  assign wbuf_map_valid = cas_fifo_valid && active;
  assign wbuf_map_op = cas_head[CAS_W-1-:`BFT_MOP_W];
  assign wbuf_map_gmi = cas_head[CAS_W-1-`BFT_MOP_W-:`BFT_GMI_W];
  assign wbuf_map_value = cas_head[2*`BFT_PUA_W+`BFT_MCTX_W-1-:`BFT_PUA_W];
  assign wbuf_map_expect = cas_head[`BFT_PUA_W+`BFT_MCTX_W-1-:`BFT_PUA_W];
  assign wbuf_map_ctx = cas_head[`BFT_MCTX_W-1:0];

  // Push readies are covered by the room checks above.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{
    1'b0, wa_push_ready, gq_push_ready, cas_push_ready, fq_count, hq_push_ready, hq_count
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
