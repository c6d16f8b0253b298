// Relocation engine: turns live lookup results into relocation reads, places each unit that
// reads back OK on a GC write-buffer slot, and resolves it when its flip CAS comes back.
// A unit whose read is uncorrectable has its entry set to LOST by a GC_CAS instead. Every stage
// takes one unit a cycle, and up to one GC buffer handle per unit is in flight.
`include "bft_defs.vh"

module bft_gc_reloc (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [`BFT_HANDLE_W-1:0] reg_gc_buf_base,
    input  wire [             15:0] reg_gc_buf_count,
    input  wire [    `BFT_SB_W-1:0] victim_sb0,
    input  wire [    `BFT_SB_W-1:0] victim_sb1,
    input  wire [              1:0] victim_cold,
    // a drain relocates only the units on retired dies
    input  wire [              1:0] victim_filter,
    input  wire [    `BFT_DIES-1:0] drain_mask,
    // map results
    input  wire                     mres_valid,
    input  wire [   `BFT_MCL_W-1:0] mres_client,
    input  wire [   `BFT_MOP_W-1:0] mres_op,
    input  wire [   `BFT_GMI_W-1:0] mres_gmi,
    input  wire [   `BFT_PUA_W-1:0] mres_old,
    input  wire                     mres_ok,
    input  wire [  `BFT_MCTX_W-1:0] mres_ctx,
    // lookup accounting
    input  wire                     lk_fire,
    output wire                     lk_allow,
    output reg                      lk_done_valid,
    output reg                      lk_done_victim,
    output reg                      live_valid,
    output reg                      live_victim,
    // the map holds a write-buffer slot, which may still owe the victim a decrement
    output reg                      buffered_valid,
    // relocation reads
    output wire                     rd_valid,
    input  wire                     rd_ready,
    output wire [   `BFT_PUA_W-1:0] rd_pua,
    output wire [  `BFT_OPID_W-1:0] rd_opid,
    output wire [`BFT_HANDLE_W-1:0] rd_ref,
    input  wire                     rst_valid,
    output wire                     rst_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // the handle is the low byte of a relocation read's op id
    input  wire [  `BFT_OPID_W-1:0] rst_opid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [              3:0] rst_status,
    // write-buffer slots
    input  wire                     gslot_valid,
    output wire                     gslot_ready,
    input  wire [  `BFT_SLOT_W-1:0] gslot_id,
    output wire                     gsinit_valid,
    input  wire                     gsinit_ready,
    output wire [  `BFT_SLOT_W-1:0] gsinit_slot,
    output wire [   `BFT_GMI_W-1:0] gsinit_gmi,
    output wire [`BFT_HANDLE_W-1:0] gsinit_handle,
    output wire [   `BFT_PUA_W-1:0] gsinit_expect,
    output wire                     gsinit_cold,
    // LOST entries
    output wire                     cas_valid,
    input  wire                     cas_ready,
    output wire [   `BFT_GMI_W-1:0] cas_gmi,
    output wire [   `BFT_PUA_W-1:0] cas_expect,
    output wire [  `BFT_MCTX_W-1:0] cas_ctx,
    output wire                     gcnt_valid,
    input  wire                     gcnt_ready,
    output wire [    `BFT_SB_W-1:0] gcnt_sb,
    // resolution and events
    output reg                      done_valid,
    output reg                      done_victim,
    output reg                      done_placed,
    output reg                      done_ok,
    output wire                     placed_valid,
    output wire                     placed_victim,
    output reg                      ev_cas_fail,
    output reg                      ev_lost
);

  localparam LQ_DEPTH = 32;
  localparam HANDLES = 256;
  localparam H_W = 8;
  localparam LOST_DEPTH = 4;
  localparam INFO_W = 1 + `BFT_GMI_W + `BFT_PUA_W;
  localparam CTX_GC = 23;
  localparam CTX_VICTIM = 22;

  // -------------------------------------------------------------------------
  // Lookup results: live when the map still holds the word's own PUA
  // -------------------------------------------------------------------------
  wire lk_res = mres_valid && (mres_client == `BFT_MCL_GC) && (mres_op == `BFT_MOP_GC_LOOKUP);

  reg r1_valid_reg;
  reg r1_victim_reg;
  reg [`BFT_GMI_W-1:0] r1_gmi_reg;
  reg [`BFT_PUA_W-1:0] r1_old_reg;
  reg [21:0] r1_pos_reg;

  always @(posedge clk) begin
    if (!rst_n) r1_valid_reg <= 1'b0;
    else r1_valid_reg <= lk_res;
    r1_victim_reg <= mres_ctx[CTX_VICTIM];
    r1_gmi_reg    <= mres_gmi;
    r1_old_reg    <= mres_old;
    r1_pos_reg    <= mres_ctx[21:0];
  end

  wire [`BFT_SB_W-1:0] r1_sb = r1_victim_reg ? victim_sb1 : victim_sb0;
  wire [`BFT_PUA_W-1:0] r1_pua = {
    r1_pos_reg[9:4], r1_pos_reg[3:2], r1_sb, r1_pos_reg[21:10], r1_pos_reg[1:0]
  };
  wire r1_filter = r1_victim_reg ? victim_filter[1] : victim_filter[0];
  // a slot found by a map scan has no position, so it is never live
  wire r1_slot = r1_pos_reg[21:10] == `BFT_PAGE_SPECIAL;
  wire r1_live = r1_valid_reg && !r1_slot && (r1_old_reg == r1_pua) &&
                 (!r1_filter || drain_mask[r1_pua[`BFT_PUA_DIE]]);

  always @(posedge clk) begin
    if (!rst_n) begin
      lk_done_valid  <= 1'b0;
      live_valid     <= 1'b0;
      buffered_valid <= 1'b0;
    end else begin
      lk_done_valid  <= r1_valid_reg;
      live_valid     <= r1_live;
      buffered_valid <= r1_valid_reg && `BFT_IS_BUFRES(r1_old_reg);
    end
    lk_done_victim <= r1_victim_reg;
    live_victim    <= r1_victim_reg;
  end

  // live units wait here for a buffer handle
  wire              lq_valid;
  wire              lq_pop;
  wire [INFO_W-1:0] lq_data;
  wire [       5:0] lq_count;
  /* verilator lint_off UNUSEDSIGNAL */
  wire              lq_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  bft_fifo #(
      .WIDTH(INFO_W),
      .DEPTH(LQ_DEPTH)
  ) u_live (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(r1_live),
      .s_ready(lq_ready),
      .s_data ({r1_victim_reg, r1_gmi_reg, r1_pua}),
      .m_valid(lq_valid),
      .m_ready(lq_pop),
      .m_data (lq_data),
      .count  (lq_count)
  );

  // Lookups in flight, plus the result stage, plus the queue, never exceed the queue depth,
  // so a result is always taken without stalling the map result stream.
  reg [6:0] lk_out_reg;
  always @(posedge clk) begin
    if (!rst_n) lk_out_reg <= 7'd0;
    else lk_out_reg <= lk_out_reg + {6'd0, lk_fire} - {6'd0, lk_res};
  end
  assign lk_allow = ({1'b0, lk_out_reg} + {2'd0, lq_count} + 8'd3) <= LQ_DEPTH;

  // -------------------------------------------------------------------------
  // GC buffer handles: fresh ones first, then the free list
  // -------------------------------------------------------------------------
  // The next handle waits in a register, already added to GC_BUF_BASE, so the
  // read request leaves from registers. The sum is formed again from the current
  // GC_BUF_BASE every cycle until the read leaves, because the first handle is taken
  // right after reset, before firmware writes the register.
  wire [8:0] handle_limit = (reg_gc_buf_count > HANDLES) ? 9'd256 : reg_gc_buf_count[8:0];
  reg [8:0] fresh_reg;
  wire fresh_ok = (fresh_reg < handle_limit);
  reg next_valid_reg;
  reg [H_W-1:0] next_idx_reg;
  reg [`BFT_HANDLE_W-1:0] next_ref_reg;
  wire free_valid;
  wire [H_W-1:0] free_head;
  wire free_pop;
  wire free_push;
  wire [H_W-1:0] free_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire free_ready;
  wire [9:0] free_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bft_fifo_ram #(
      .WIDTH(H_W),
      .DEPTH(HANDLES)
  ) u_free (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(free_push),
      .s_ready(free_ready),
      .s_data (free_data),
      .m_valid(free_valid),
      .m_ready(free_pop),
      .m_data (free_head),
      .count  (free_count)
  );

  wire           handle_ok = fresh_ok || free_valid;
  wire [H_W-1:0] handle_idx = fresh_ok ? fresh_reg[H_W-1:0] : free_head;

  // -------------------------------------------------------------------------
  // Relocation reads
  // -------------------------------------------------------------------------
  wire           rd_fire = rd_valid && rd_ready;
  wire           next_load = handle_ok && (!next_valid_reg || rd_fire);

  assign rd_valid = lq_valid && next_valid_reg;
  assign rd_pua   = lq_data[`BFT_PUA_W-1:0];
  assign rd_opid  = {`BFT_OIC_GC_READ, 5'd0, next_idx_reg};
  assign rd_ref   = next_ref_reg;
  assign lq_pop   = rd_fire;
  assign free_pop = next_load && !fresh_ok;

  always @(posedge clk) begin
    if (!rst_n) begin
      fresh_reg      <= 9'd0;
      next_valid_reg <= 1'b0;
    end else begin
      if (next_load && fresh_ok) fresh_reg <= fresh_reg + 1'b1;
      if (next_load) next_valid_reg <= 1'b1;
      else if (rd_fire) next_valid_reg <= 1'b0;
    end
  end

  wire [`BFT_HANDLE_W-1:0] load_ref = reg_gc_buf_base + {24'd0, handle_idx};
  wire [`BFT_HANDLE_W-1:0] hold_ref = reg_gc_buf_base + {24'd0, next_idx_reg};

  always @(posedge clk) begin
    if (next_load) next_idx_reg <= handle_idx;
    next_ref_reg <= next_load ? load_ref : hold_ref;
  end


  // -------------------------------------------------------------------------
  // Read status: A reads the unit's entry, B takes a slot or marks the unit LOST, and P
  // fills the slot. The slot is taken only once the read is OK, because gslot has no
  // return path, and is filled in a later cycle than it is taken. P holds two units, so
  // gslot_ready depends on its room only and never on gsinit_ready.
  // -------------------------------------------------------------------------
  localparam P_W = `BFT_SLOT_W + `BFT_HANDLE_W + H_W + INFO_W;

  reg a_valid_reg;
  reg a_ok_reg;
  reg [H_W-1:0] a_handle_reg;
  reg b_valid_reg;
  reg b_ok_reg;
  reg [H_W-1:0] b_handle_reg;
  reg [INFO_W-1:0] b_info_reg;
  wire p_valid;
  wire p_room;
  wire [P_W-1:0] p_head;
  wire [`BFT_SLOT_W-1:0] p_slot = p_head[P_W-1-:`BFT_SLOT_W];
  wire [`BFT_HANDLE_W-1:0] p_ref = p_head[H_W+INFO_W+:`BFT_HANDLE_W];
  wire [H_W-1:0] p_handle = p_head[INFO_W+:H_W];
  wire [INFO_W-1:0] p_info = p_head[INFO_W-1:0];

  reg [2:0] lost_out_reg;
  wire [2:0] lost_fifo_count;
  wire lost_room = ({1'b0, lost_out_reg} + {1'b0, lost_fifo_count}) < LOST_DEPTH;

  wire b_victim = b_info_reg[INFO_W-1];
  wire p_victim = p_info[INFO_W-1];
  wire place_fire = gsinit_valid && gsinit_ready;
  wire slot_take = gslot_valid && gslot_ready;
  wire cas_fire = cas_valid && cas_ready;
  wire b_move = b_ok_reg ? slot_take : cas_fire;
  wire b_free = !b_valid_reg || b_move;
  wire a_move = a_valid_reg && b_free;
  wire a_free = !a_valid_reg || b_free;

  // Statuses are always taken, because a status held back here would block every later
  // status of its channel in bft_sched. At most one read per handle is in flight, so the
  // queue never overflows.
  wire sq_valid;
  wire sq_pop = sq_valid && a_free;
  wire [H_W:0] sq_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire sq_ready;
  wire [9:0] sq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bft_fifo_ram #(
      .WIDTH(H_W + 1),
      .DEPTH(HANDLES)
  ) u_status (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(rst_valid && rst_ready),
      .s_ready(sq_ready),
      .s_data ({rst_status == `BFT_NSTS_OK, rst_opid[H_W-1:0]}),
      .m_valid(sq_valid),
      .m_ready(sq_pop),
      .m_data (sq_data),
      .count  (sq_count)
  );

  // unit of each handle in flight
  wire [INFO_W-1:0] info_rdata;

  bft_ram_1r1w #(
      .WIDTH(INFO_W),
      .DEPTH(HANDLES)
  ) u_info (
      .clk    (clk),
      .rd_en  (sq_pop),
      .rd_addr(sq_data[H_W-1:0]),
      .rd_data(info_rdata),
      .wr_en  (rd_fire),
      .wr_addr(next_idx_reg),
      .wr_data(lq_data)
  );

  assign rst_ready = rst_n;

  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg <= 1'b0;
      b_valid_reg <= 1'b0;
    end else begin
      if (sq_pop) a_valid_reg <= 1'b1;
      else if (a_move) a_valid_reg <= 1'b0;
      if (a_move) b_valid_reg <= 1'b1;
      else if (b_move) b_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (sq_pop) begin
      a_ok_reg     <= sq_data[H_W];
      a_handle_reg <= sq_data[H_W-1:0];
    end
    if (a_move) begin
      b_ok_reg     <= a_ok_reg;
      b_handle_reg <= a_handle_reg;
      b_info_reg   <= info_rdata;
    end
  end

  // The buffer handle is added to the base as the slot is taken.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] p_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bft_fifo #(
      .WIDTH(P_W),
      .DEPTH(2)
  ) u_place (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(slot_take),
      .s_ready(p_room),
      .s_data ({gslot_id, reg_gc_buf_base + {24'd0, b_handle_reg}, b_handle_reg, b_info_reg}),
      .m_valid(p_valid),
      .m_ready(gsinit_ready),
      .m_data (p_head),
      .count  (p_count)
  );

  assign gslot_ready   = rst_n && b_valid_reg && b_ok_reg && p_room;
  assign gsinit_valid  = p_valid;
  assign gsinit_slot   = p_slot;
  assign gsinit_gmi    = p_info[`BFT_PUA_W+:`BFT_GMI_W];
  assign gsinit_handle = p_ref;
  assign gsinit_expect = p_info[`BFT_PUA_W-1:0];
  assign gsinit_cold   = p_victim ? victim_cold[1] : victim_cold[0];
  assign placed_valid  = place_fire;
  assign placed_victim = p_victim;

  assign cas_valid     = b_valid_reg && !b_ok_reg && lost_room;
  assign cas_gmi       = b_info_reg[`BFT_PUA_W+:`BFT_GMI_W];
  assign cas_expect    = b_info_reg[`BFT_PUA_W-1:0];
  assign cas_ctx       = {1'b1, b_victim, 14'd0, b_handle_reg};

  // Victim and handle of every placed slot. The write goes a cycle after the
  // init, from registers, because the write port fans out to every bank. The
  // flip result of a slot comes many cycles after its init, so no read needs
  // the write earlier.
  wire [H_W:0] slot_rdata;
  reg slot_we_reg;
  reg [`BFT_SLOT_W-1:0] slot_addr_reg;
  reg [H_W:0] slot_data_reg;

  always @(posedge clk) begin
    if (!rst_n) slot_we_reg <= 1'b0;
    else slot_we_reg <= place_fire;
    slot_addr_reg <= p_slot;
    slot_data_reg <= {p_victim, p_handle};
  end

  bft_ram_1r1w #(
      .WIDTH(H_W + 1),
      .DEPTH(`BFT_SLOTS)
  ) u_slots (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(mres_ctx[`BFT_SLOT_W-1:0]),
      .rd_data(slot_rdata),
      .wr_en  (slot_we_reg),
      .wr_addr(slot_addr_reg),
      .wr_data(slot_data_reg)
  );

  // -------------------------------------------------------------------------
  // Flip and LOST results: free the handle and resolve the unit
  // -------------------------------------------------------------------------
  wire slot_res = mres_valid && (mres_client == `BFT_MCL_WBUF) && (mres_op == `BFT_MOP_GC_CAS) &&
      mres_ctx[CTX_GC];
  wire lost_res = mres_valid && (mres_client == `BFT_MCL_GC) && (mres_op == `BFT_MOP_GC_CAS);

  reg c_slot_reg;
  reg c_lost_reg;
  reg c_ok_reg;
  reg c_victim_reg;
  reg [H_W-1:0] c_handle_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      c_slot_reg <= 1'b0;
      c_lost_reg <= 1'b0;
    end else begin
      c_slot_reg <= slot_res;
      c_lost_reg <= lost_res;
    end
    c_ok_reg     <= mres_ok;
    c_victim_reg <= mres_ctx[CTX_VICTIM];
    c_handle_reg <= mres_ctx[H_W-1:0];
  end

  wire c_victim = c_slot_reg ? slot_rdata[H_W] : c_victim_reg;
  assign free_push = c_slot_reg || c_lost_reg;
  assign free_data = c_slot_reg ? slot_rdata[H_W-1:0] : c_handle_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid  <= 1'b0;
      ev_cas_fail <= 1'b0;
      ev_lost     <= 1'b0;
    end else begin
      done_valid  <= free_push;
      ev_cas_fail <= c_slot_reg && !c_ok_reg;
      ev_lost     <= c_lost_reg && c_ok_reg;
    end
    done_victim <= c_victim;
    done_placed <= c_slot_reg;
    done_ok     <= c_ok_reg;
  end

  // LOST entries take one count from the victim
  always @(posedge clk) begin
    if (!rst_n) lost_out_reg <= 3'd0;
    else lost_out_reg <= lost_out_reg + {2'd0, cas_fire} - {2'd0, c_lost_reg};
  end

  wire c_lost_ok = c_lost_reg && c_ok_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire lost_fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  bft_fifo #(
      .WIDTH(`BFT_SB_W),
      .DEPTH(LOST_DEPTH)
  ) u_lost (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(c_lost_ok),
      .s_ready(lost_fifo_ready),
      .s_data (c_victim_reg ? victim_sb1 : victim_sb0),
      .m_valid(gcnt_valid),
      .m_ready(gcnt_ready),
      .m_data (gcnt_sb),
      .count  (lost_fifo_count)
  );

endmodule
