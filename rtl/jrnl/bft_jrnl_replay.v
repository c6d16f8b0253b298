// REPLAY engine, format path
//
// With no valid root, REPLAY formats: we start the superblock-table format and
// the dirty-bitmap clear, have the checkpoint index and directory filled with
// UNMAPPED, drop every cached segment with INVAL_ALL, and reset the journal
// sequence and ring. The map region is not filled here. bft_cfg has the map
// pages of each namespace filled when it creates the namespace. The first
// checkpoint round then writes the first root, and REPLAY completes when that
// root is on NAND, so a cut at any point before simply formats again.
`include "bft_defs.vh"

module bft_jrnl_replay (
    input wire        clk,
    input wire        rst_n,
    input wire [27:0] reg_ckpt_base,
    input wire [30:0] reg_user_capacity,

    input  wire       rpl_req_valid,
    output wire       rpl_req_ready,
    output reg        rpl_done_valid,
    output reg  [3:0] rpl_done_status,
    input  wire       journal_idle,
    output wire       busy,
    output wire       active,
    output reg        jreset,

    // checkpoint: bitmap clear, first round and its root
    output reg        fmt_begin,
    input  wire       clear_done,
    output reg        fmt_round,
    input  wire       first_root_valid,
    input  wire [3:0] first_root_status,

    output reg  fmt_start,
    input  wire fmt_done,

    // map cache
    output wire                   map_valid,
    input  wire                   map_ready,
    output wire [ `BFT_MOP_W-1:0] map_op,
    output wire [ `BFT_GMI_W-1:0] map_gmi,
    output wire [ `BFT_PUA_W-1:0] map_value,
    output wire [ `BFT_PUA_W-1:0] map_expect,
    output wire [`BFT_MCTX_W-1:0] map_ctx,
    input  wire                   mres_valid,
    input  wire [ `BFT_MCL_W-1:0] mres_client,
    input  wire [ `BFT_MOP_W-1:0] mres_op,

    // fill of the index and directory pages
    output wire        fill_valid,
    input  wire        fill_ready,
    output wire [27:0] fill_page,
    output wire [11:0] fill_count,
    input  wire        fill_done
);

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SIZE = 3'd1;
  localparam [2:0] ST_FILL_REQ = 3'd2;
  localparam [2:0] ST_FILL = 3'd3;
  localparam [2:0] ST_INVAL = 3'd4;
  localparam [2:0] ST_WAIT = 3'd5;
  localparam [2:0] ST_DONE = 3'd6;
  localparam [2:0] ST_ROOT = 3'd7;

  // index and directory of the checkpoint area, in pages from CKPT_BASE
  localparam [27:0] INDEX_OFF = 28'd126;

  reg [ 2:0] state_reg;
  reg [11:0] extents_reg;
  reg [27:0] fill_page_reg;
  reg [11:0] fill_count_reg;
  reg        fill_over_reg;
  reg        fmt_seen_reg;

  // the journal reset cycle still discards, so no record meets the reset
  assign busy = ((state_reg != ST_IDLE) && (state_reg != ST_ROOT)) || jreset;
  assign active = (state_reg != ST_IDLE);
  assign rpl_req_ready = rst_n && (state_reg == ST_IDLE) && journal_idle;

  wire        rpl_take = rpl_req_valid && rpl_req_ready;
  wire [31:0] capacity_up = {1'b0, reg_user_capacity} + 32'h000F_FFFF;
  wire [19:0] unused_capacity = capacity_up[19:0];

  assign fill_valid = (state_reg == ST_FILL_REQ);
  assign fill_page  = fill_page_reg;
  assign fill_count = fill_count_reg;

  assign map_valid  = (state_reg == ST_INVAL);
  assign map_op     = `BFT_MOP_INVAL_ALL;
  assign map_gmi    = {`BFT_GMI_W{1'b0}};
  assign map_value  = {`BFT_PUA_W{1'b0}};
  assign map_expect = {`BFT_PUA_W{1'b0}};
  assign map_ctx    = {`BFT_MCTX_W{1'b0}};

  wire inval_result = mres_valid && (mres_client == `BFT_MCL_JRNL) &&
                      (mres_op == `BFT_MOP_INVAL_ALL);
  wire fill_end = fill_over_reg || fill_done;
  wire fmt_end = fmt_seen_reg || fmt_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= ST_IDLE;
      extents_reg     <= 12'd0;
      fill_page_reg   <= 28'd0;
      fill_count_reg  <= 12'd0;
      fill_over_reg   <= 1'b0;
      fmt_seen_reg    <= 1'b0;
      fmt_start       <= 1'b0;
      fmt_begin       <= 1'b0;
      fmt_round       <= 1'b0;
      jreset          <= 1'b0;
      rpl_done_valid  <= 1'b0;
      rpl_done_status <= `BFT_CFGS_OK;
    end else begin
      fmt_start      <= 1'b0;
      fmt_begin      <= 1'b0;
      fmt_round      <= 1'b0;
      jreset         <= 1'b0;
      rpl_done_valid <= 1'b0;
      if (fmt_done) fmt_seen_reg <= 1'b1;
      if (fill_done) fill_over_reg <= 1'b1;

      case (state_reg)
        ST_IDLE: begin
          if (rpl_take) begin
            state_reg     <= ST_SIZE;
            fmt_start     <= 1'b1;
            fmt_begin     <= 1'b1;
            fmt_seen_reg  <= 1'b0;
            fill_over_reg <= 1'b0;
            extents_reg   <= capacity_up[31:20];
          end
        end
        // both index pages and one directory page per covered extent
        ST_SIZE: begin
          fill_page_reg  <= reg_ckpt_base + INDEX_OFF;
          fill_count_reg <= extents_reg + 12'd2;
          state_reg      <= ST_FILL_REQ;
        end
        ST_FILL_REQ: begin
          if (fill_ready) state_reg <= ST_FILL;
        end
        ST_FILL: begin
          if (fill_end && fmt_end && clear_done) state_reg <= ST_INVAL;
        end
        ST_INVAL: begin
          if (map_ready) state_reg <= ST_WAIT;
        end
        ST_WAIT: begin
          if (inval_result) state_reg <= ST_DONE;
        end
        ST_DONE: begin
          jreset    <= 1'b1;
          fmt_round <= 1'b1;
          state_reg <= ST_ROOT;
        end
        ST_ROOT: begin
          if (first_root_valid) begin
            rpl_done_valid  <= 1'b1;
            rpl_done_status <= first_root_status;
            state_reg       <= ST_IDLE;
          end
        end
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

endmodule
