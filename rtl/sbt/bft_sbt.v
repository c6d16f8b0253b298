// Superblock table unit.
// The table pipeline takes one operation a cycle: a close, a step of a take, an entry read
// or a valid-count update from bft_wbuf or bft_trim, in that priority, with the two count
// ports served round robin. Entry reads serve the debug port and the snapshot port in turn. The free pool hands out superblocks, erasing unclean ones
// first, and the bad maps serve bft_alloc's reads and take grown and factory marks.
// Grown bad blocks and erases are journalled through srec.
`include "bft_defs.vh"
`include "bft_sbt_defs.vh"

module bft_sbt #(
    parameter CLOSE_SHIFT = 20
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [               6:0] reg_geom_dies,
    input  wire [               2:0] reg_geom_planes,
    input  wire [              10:0] reg_geom_blocks,
    input  wire                      wcnt_valid,
    output wire                      wcnt_ready,
    input  wire [     `BFT_SB_W-1:0] wcnt_sb,
    input  wire                      wcnt_dec,
    input  wire                      tcnt_valid,
    output wire                      tcnt_ready,
    input  wire [     `BFT_SB_W-1:0] tcnt_sb,
    input  wire                      take_valid,
    output wire                      take_ready,
    input  wire                      take_cold,
    output wire                      got_valid,
    output wire [     `BFT_SB_W-1:0] got_sb,
    input  wire                      close_valid,
    input  wire [     `BFT_SB_W-1:0] close_sb,
    input  wire                      badrd_valid,
    input  wire [     `BFT_SB_W-1:0] badrd_sb,
    output wire [ `BFT_BADMAP_W-1:0] badrd_map,
    input  wire                      badmark_valid,
    output wire                      badmark_ready,
    input  wire [     `BFT_SB_W-1:0] badmark_sb,
    input  wire [               7:0] badmark_index,
    input  wire                      bad_wr_valid,
    input  wire [     `BFT_SB_W-1:0] bad_wr_sb,
    input  wire [               7:0] bad_wr_index,
    input  wire                      bad_wr_bad,
    output wire                      ers_valid,
    input  wire                      ers_ready,
    output wire [    `BFT_DIE_W-1:0] ers_die,
    output wire [  `BFT_BLOCK_W-1:0] ers_block,
    output wire [   `BFT_PLANES-1:0] ers_pmask,
    output wire [   `BFT_OPID_W-1:0] ers_opid,
    input  wire                      est_valid,
    output wire                      est_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // the pool erases one superblock at a time, so the op id carries nothing new
    input  wire [   `BFT_OPID_W-1:0] est_opid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [               3:0] est_status,
    input  wire [    `BFT_DIE_W-1:0] est_die,
    input  wire [  `BFT_PLANE_W-1:0] est_plane,
    output wire                      srec_valid,
    input  wire                      srec_ready,
    output wire [    `BFT_REC_W-1:0] srec_data,
    input  wire                      fmt_start,
    output wire                      fmt_done,
    input  wire                      dbg_sbt_valid,
    input  wire [     `BFT_SB_W-1:0] dbg_sbt_sb,
    output wire                      dbg_sbt_done,
    output wire [              63:0] dbg_sbt_data,
    output wire [       `BFT_SB_W:0] sbt_free_count,
    output wire [`BFT_SBT_EVT_W-1:0] sbt_events,
    input  wire                      ssnap_valid,
    input  wire [     `BFT_SB_W-1:0] ssnap_sb,
    output wire                      ssnap_done,
    output wire [              63:0] ssnap_data
);

  // The synchronous reset also closes the ports directly, so no transfer is taken in the
  // first cycle of a reset, before the registers behind them have cleared.
  wire                   port_open = rst_n;

  // -------------------------------------------------------------------------
  // Close time: a prescaler and the 16-bit time kept in the table
  // -------------------------------------------------------------------------
  reg  [CLOSE_SHIFT-1:0] prescale_reg;
  reg  [           15:0] close_time_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      prescale_reg   <= {CLOSE_SHIFT{1'b0}};
      close_time_reg <= 16'd0;
    end else begin
      prescale_reg <= prescale_reg + 1'b1;
      if (&prescale_reg) close_time_reg <= close_time_reg + 16'd1;
    end
  end

  // -------------------------------------------------------------------------
  // Format
  // -------------------------------------------------------------------------
  reg  formatted_reg;
  reg  fmt_pend_reg;
  reg  fmt_done_reg;
  wire table_busy;
  wire pool_quiet;
  wire fmt_apply = fmt_pend_reg && !table_busy && pool_quiet;

  always @(posedge clk) begin
    if (!rst_n) begin
      formatted_reg <= 1'b0;
      fmt_pend_reg  <= 1'b0;
      fmt_done_reg  <= 1'b0;
    end else begin
      fmt_done_reg <= fmt_apply;
      if (fmt_apply) begin
        fmt_pend_reg  <= 1'b0;
        formatted_reg <= 1'b1;
      end else if (fmt_start && port_open) begin
        fmt_pend_reg <= 1'b1;
      end
    end
  end

  assign fmt_done = fmt_done_reg;

  // -------------------------------------------------------------------------
  // Table pipeline and its arbitration
  // -------------------------------------------------------------------------
  wire                  pool_tbl_valid;
  wire [`BFT_STO_W-1:0] pool_tbl_op;
  wire [ `BFT_SB_W-1:0] pool_tbl_sb;
  wire                  read_tbl_valid;
  wire                  res_valid;
  wire [`BFT_STO_W-1:0] res_op;
  // whole results are watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ `BFT_SB_W-1:0] res_sb;
  wire [`BFT_SBE_W-1:0] res_old;
  wire [`BFT_SBE_W-1:0] res_new;
  /* verilator lint_on UNUSEDSIGNAL */

  wire                  counts_open = port_open && formatted_reg && !fmt_pend_reg;
  wire                  sel_close = close_valid && counts_open;
  wire                  sel_pool = !sel_close && pool_tbl_valid;
  wire                  sel_read = !sel_close && !sel_pool && read_tbl_valid && !fmt_pend_reg;
  wire                  count_slot = !sel_close && !sel_pool && !sel_read && counts_open;
  wire [           1:0] count_grant;
  wire                  count_any;

  bft_rr_arb #(
      .N(2)
  ) u_count_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    ({tcnt_valid, wcnt_valid} & {2{count_slot}}),
      .accept     (count_any),
      .grant      (count_grant),
      .grant_valid(count_any)
  );

  assign wcnt_ready = count_grant[0] && count_slot;
  assign tcnt_ready = count_grant[1] && count_slot;

  reg                  op_valid;
  reg [`BFT_STO_W-1:0] op_code;
  reg [ `BFT_SB_W-1:0] op_sb;
  reg [ `BFT_SB_W-1:0] read_sb_reg;
  always @(*) begin
    op_valid = 1'b1;
    op_code  = `BFT_STO_READ;
    op_sb    = {`BFT_SB_W{1'b0}};
    if (sel_close) begin
      op_code = `BFT_STO_CLOSE;
      op_sb   = close_sb;
    end else if (sel_pool) begin
      op_code = pool_tbl_op;
      op_sb   = pool_tbl_sb;
    end else if (sel_read) begin
      op_code = `BFT_STO_READ;
      op_sb   = read_sb_reg;
    end else if (count_any && count_grant[0]) begin
      op_code = wcnt_dec ? `BFT_STO_DEC : `BFT_STO_INC;
      op_sb   = wcnt_sb;
    end else if (count_any) begin
      op_code = `BFT_STO_DEC;
      op_sb   = tcnt_sb;
    end else begin
      op_valid = 1'b0;
    end
  end

  bft_sbt_table u_table (
      .clk        (clk),
      .rst_n      (rst_n),
      .geom_blocks(reg_geom_blocks),
      .formatted  (formatted_reg),
      .fmt_clear  (fmt_apply),
      .op_valid   (op_valid),
      .op_code    (op_code),
      .op_sb      (op_sb),
      .op_arg     (close_time_reg),
      .res_valid  (res_valid),
      .res_op     (res_op),
      .res_sb     (res_sb),
      .res_old    (res_old),
      .res_new    (res_new),
      .busy       (table_busy)
  );

  // -------------------------------------------------------------------------
  // Bad maps
  // -------------------------------------------------------------------------
  wire                 pool_brd_valid;
  wire [`BFT_SB_W-1:0] pool_brd_sb;
  wire                 read_brd_valid;
  wire                 ird_ready;
  wire                 mark_valid;
  wire                 mark_ready;
  wire [`BFT_SB_W-1:0] mark_sb;
  wire [          7:0] mark_index;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 bad_wr_overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  bft_sbt_bad u_bad (
      .clk        (clk),
      .rst_n      (rst_n),
      .live       (port_open),
      .rd_valid   (badrd_valid),
      .rd_sb      (badrd_sb),
      .rd_map     (badrd_map),
      .ird_valid  (pool_brd_valid || read_brd_valid),
      .ird_ready  (ird_ready),
      .ird_sb     (pool_brd_valid ? pool_brd_sb : read_sb_reg),
      .wr_valid   (bad_wr_valid),
      .wr_sb      (bad_wr_sb),
      .wr_index   (bad_wr_index),
      .wr_bad     (bad_wr_bad),
      .mark_valid (mark_valid),
      .mark_ready (mark_ready),
      .mark_sb    (mark_sb),
      .mark_index (mark_index),
      .wr_overflow(bad_wr_overflow)
  );

  // -------------------------------------------------------------------------
  // Records: erases from the pool first, then grown bad blocks
  // -------------------------------------------------------------------------
  wire                  pool_rec_valid;
  wire [`BFT_REC_W-1:0] pool_rec_data;
  wire                  rec_in_ready;
  wire [           2:0] rec_count;
  wire                  pool_fail_valid;
  wire [ `BFT_SB_W-1:0] pool_fail_sb;
  wire [           7:0] pool_fail_index;

  wire                  mark_room = mark_ready && rec_in_ready && !pool_rec_valid;
  wire                  pool_fail_ready = mark_room;
  assign badmark_ready = mark_room && !pool_fail_valid && port_open;
  assign mark_valid = pool_fail_valid || (badmark_valid && port_open);
  assign mark_sb = pool_fail_valid ? pool_fail_sb : badmark_sb;
  assign mark_index = pool_fail_valid ? pool_fail_index : badmark_index;
  wire mark_take = mark_valid && mark_room;

  wire rec_push = pool_rec_valid || mark_take;
  wire [`BFT_REC_W-1:0] rec_push_data = pool_rec_valid ? pool_rec_data :
      {1'b0, `BFT_RT_BAD_BLOCK, 40'd0, mark_index, mark_sb};

  bft_fifo #(
      .WIDTH(`BFT_REC_W),
      .DEPTH(4)
  ) u_records (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(rec_push),
      .s_ready(rec_in_ready),
      .s_data (rec_push_data),
      .m_valid(srec_valid),
      .m_ready(srec_ready),
      .m_data (srec_data),
      .count  (rec_count)
  );

  // -------------------------------------------------------------------------
  // Free pool
  // -------------------------------------------------------------------------
  wire ev_erase_fail;
  wire ev_erase_done;
  wire ev_freed;

  // superblocks return to the pool from the GC erase path, which is not in this unit yet
  bft_sbt_pool u_pool (
      .clk          (clk),
      .rst_n        (rst_n),
      .geom_dies    (reg_geom_dies),
      .geom_planes  (reg_geom_planes),
      .geom_blocks  (reg_geom_blocks),
      .enable       (counts_open),
      .fmt_apply    (fmt_apply),
      .quiet        (pool_quiet),
      .take_valid   (take_valid),
      .take_ready   (take_ready),
      .take_cold    (take_cold),
      .got_valid    (got_valid),
      .got_sb       (got_sb),
      .ret_valid    (1'b0),
      .ret_sb       ({`BFT_SB_W{1'b0}}),
      .ret_ecount   ({`BFT_ECOUNT_W{1'b0}}),
      .tbl_valid    (pool_tbl_valid),
      .tbl_ready    (sel_pool),
      .tbl_op       (pool_tbl_op),
      .tbl_sb       (pool_tbl_sb),
      .res_valid    (res_valid),
      .res_op       (res_op),
      .res_unclean  (res_old[`BFT_SBE_UNCLEAN]),
      .res_ecount   (res_new[`BFT_SBE_ECOUNT]),
      .brd_valid    (pool_brd_valid),
      .brd_ready    (ird_ready),
      .brd_sb       (pool_brd_sb),
      .brd_map      (badrd_map),
      .ers_valid    (ers_valid),
      .ers_ready    (ers_ready),
      .ers_die      (ers_die),
      .ers_block    (ers_block),
      .ers_pmask    (ers_pmask),
      .ers_opid     (ers_opid),
      .est_valid    (est_valid),
      .est_ready    (est_ready),
      .est_status   (est_status),
      .est_die      (est_die),
      .est_plane    (est_plane),
      .fail_valid   (pool_fail_valid),
      .fail_ready   (pool_fail_ready),
      .fail_sb      (pool_fail_sb),
      .fail_index   (pool_fail_index),
      .rec_valid    (pool_rec_valid),
      .rec_ready    (rec_in_ready),
      .rec_data     (pool_rec_data),
      .rec_empty    (rec_count == 3'd0),
      .free_count   (sbt_free_count),
      .ev_erase_fail(ev_erase_fail),
      .ev_erase_done(ev_erase_done),
      .ev_freed     (ev_freed)
  );

  // -------------------------------------------------------------------------
  // Entry reads: table row, then the bad map and its population count. The
  // debug port sends a pulse, which waits in a flag, and the snapshot port
  // holds valid until its done pulse. When both wait, the port that did not
  // go last goes next. A snapshot request is blocked from its answer until
  // valid drops, so one valid period is answered once.
  // -------------------------------------------------------------------------
  localparam [2:0] D_IDLE = 3'd0;
  localparam [2:0] D_TABLE = 3'd1;
  localparam [2:0] D_TRES = 3'd2;
  localparam [2:0] D_BAD = 3'd3;
  localparam [2:0] D_BCAP = 3'd4;
  localparam [2:0] D_SUM = 3'd5;
  localparam [2:0] D_DONE = 3'd6;

  reg  [          2:0] read_state_reg;
  reg                  read_snap_reg;
  reg                  last_snap_reg;
  reg                  dbg_pend_reg;
  reg  [`BFT_SB_W-1:0] dbg_sb_reg;
  reg                  snap_block_reg;
  reg  [         47:0] read_row_reg;
  reg  [          4:0] read_part_reg                                                    [0:15];
  reg  [          8:0] read_bad_reg;
  reg  [         63:0] read_data_reg;

  wire                 snap_req = ssnap_valid && !snap_block_reg && port_open;
  wire                 dbg_req = dbg_pend_reg && port_open;
  wire                 read_start = (read_state_reg == D_IDLE) && (snap_req || dbg_req);
  wire                 pick_snap = snap_req && (!dbg_req || !last_snap_reg);

  assign read_tbl_valid = read_state_reg == D_TABLE;
  assign read_brd_valid = (read_state_reg == D_BAD) && !pool_brd_valid;

  reg [4:0] part_next[0:15];
  reg [8:0] sum_next;
  integer p;
  integer b;
  always @(*) begin
    for (p = 0; p < 16; p = p + 1) begin
      part_next[p] = 5'd0;
      for (b = 0; b < 16; b = b + 1) part_next[p] = part_next[p] + {4'd0, badrd_map[p*16+b]};
    end
    sum_next = 9'd0;
    for (p = 0; p < 16; p = p + 1) sum_next = sum_next + {4'd0, read_part_reg[p]};
  end

  // requests
  always @(posedge clk) begin
    if (!rst_n) begin
      dbg_pend_reg   <= 1'b0;
      snap_block_reg <= 1'b0;
      last_snap_reg  <= 1'b0;
    end else begin
      if (dbg_sbt_valid && port_open) dbg_pend_reg <= 1'b1;
      else if (read_start && !pick_snap) dbg_pend_reg <= 1'b0;

      if ((read_state_reg == D_DONE) && read_snap_reg) snap_block_reg <= 1'b1;
      else if (!ssnap_valid) snap_block_reg <= 1'b0;

      if (read_start) last_snap_reg <= pick_snap;
    end
  end

  always @(posedge clk) begin
    if (dbg_sbt_valid) dbg_sb_reg <= dbg_sbt_sb;
  end

  // read sequence
  always @(posedge clk) begin
    if (!rst_n) begin
      read_state_reg <= D_IDLE;
      read_snap_reg  <= 1'b0;
    end else begin
      case (read_state_reg)
        D_IDLE: begin
          if (read_start) begin
            read_state_reg <= D_TABLE;
            read_snap_reg  <= pick_snap;
          end
        end
        D_TABLE: if (sel_read) read_state_reg <= D_TRES;
        D_TRES:  if (res_valid && res_op == `BFT_STO_READ) read_state_reg <= D_BAD;
        D_BAD:   if (read_brd_valid && ird_ready) read_state_reg <= D_BCAP;
        D_BCAP:  read_state_reg <= D_SUM;
        D_SUM:   read_state_reg <= D_DONE;
        default: read_state_reg <= D_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (read_start) read_sb_reg <= pick_snap ? ssnap_sb : dbg_sb_reg;
    if (read_state_reg == D_TRES && res_valid) read_row_reg <= res_old[47:0];
    if (read_state_reg == D_BCAP) begin
      for (p = 0; p < 16; p = p + 1) read_part_reg[p] <= part_next[p];
    end
    if (read_state_reg == D_SUM) read_bad_reg <= sum_next;
    if (read_state_reg == D_DONE)
      read_data_reg <= {8'd0, read_bad_reg[8] ? 8'hFF : read_bad_reg[7:0], read_row_reg};
  end

  // done rises with the data register loaded
  reg dbg_done_reg;
  reg snap_done_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      dbg_done_reg  <= 1'b0;
      snap_done_reg <= 1'b0;
    end else begin
      dbg_done_reg  <= (read_state_reg == D_DONE) && !read_snap_reg;
      snap_done_reg <= (read_state_reg == D_DONE) && read_snap_reg;
    end
  end

  assign dbg_sbt_done = dbg_done_reg;
  assign dbg_sbt_data = read_data_reg;
  assign ssnap_done   = snap_done_reg;
  assign ssnap_data   = read_data_reg;

  // -------------------------------------------------------------------------
  // Events
  // -------------------------------------------------------------------------
  reg [`BFT_SBT_EVT_W-1:0] events_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      events_reg <= {`BFT_SBT_EVT_W{1'b0}};
    end else begin
      events_reg[`BFT_BEV_ERASE_FAIL] <= ev_erase_fail;
      events_reg[`BFT_BEV_SB_FREED]   <= ev_freed;
      events_reg[`BFT_BEV_ERASE_DONE] <= ev_erase_done;
      events_reg[`BFT_BEV_BAD_MARK]   <= mark_take;
    end
  end

  assign sbt_events = events_reg;

endmodule
