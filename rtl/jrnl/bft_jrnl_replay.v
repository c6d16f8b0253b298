// REPLAY control
//
// REPLAY first searches the root candidates for the newest valid root. With
// none, it formats: the superblock-table format, the dirty-bitmap clear, the
// index and directory pages filled with UNMAPPED, INVAL_ALL, and a journal
// reset. With a root, it rebuilds: the table format and bitmap clear start
// as for a format, the checkpoint is loaded into DDR, the journal is walked
// and applied through the map cache, and the cache is written back and
// dropped. Either way the journal then restarts at sequence 0 and a
// checkpoint round writes a root, and REPLAY completes when that root is on
// NAND. Nothing reaches NAND before that round, so a cut at any point replays
// again from the same root.
`include "bft_defs.vh"

module bft_jrnl_replay (
    input wire        clk,
    input wire        rst_n,
    input wire [27:0] reg_ckpt_base,
    input wire [11:0] covered_extents,

    input  wire        rpl_req_valid,
    output wire        rpl_req_ready,
    output reg         rpl_done_valid,
    output reg  [ 3:0] rpl_done_status,
    output reg  [31:0] rpl_done_info,
    input  wire        journal_idle,
    output wire        busy,
    output wire        active,
    output reg         jreset,
    output wire        searching,
    output wire        loading,
    output wire        walking,
    output wire        snapping,
    output wire        scanning,

    // root search, checkpoint load and journal walk
    output reg         search_start,
    input  wire        search_done,
    input  wire        search_found,
    input  wire        search_error,
    input  wire [23:0] search_seq,
    output reg         load_start,
    input  wire        load_done,
    input  wire        load_failed,
    output reg         walk_start,
    input  wire        walk_done,
    output reg         snap_start,
    output reg         cld_start,
    input  wire        cld_over,
    input  wire        snap_done,
    input  wire        snap_failed,
    output reg         sweep_start,
    input  wire        sweep_done,
    output reg         scan_start,
    input  wire        scan_done,
    input  wire        read_error,
    input  wire        marks_settled,

    // checkpoint: bitmap clear, first round and its root
    output reg        fmt_begin,
    input  wire       clear_done,
    output reg        fmt_round,
    output reg        rebuild_round,
    input  wire       first_root_valid,
    // summary rewrites between the journal restart and the closing round
    output reg        summary_start,
    input  wire       summary_done,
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
    input  wire                   walk_map_valid,
    output wire                   walk_map_ready,
    input  wire [ `BFT_MOP_W-1:0] walk_map_op,
    input  wire [ `BFT_GMI_W-1:0] walk_map_gmi,
    input  wire [ `BFT_PUA_W-1:0] walk_map_value,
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

  localparam [4:0] ST_IDLE = 5'd0;
  localparam [4:0] ST_SEARCH = 5'd1;
  localparam [4:0] ST_SIZE = 5'd2;
  localparam [4:0] ST_FILL_REQ = 5'd3;
  localparam [4:0] ST_FILL = 5'd4;
  localparam [4:0] ST_INVAL = 5'd5;
  localparam [4:0] ST_INVAL_WAIT = 5'd6;
  localparam [4:0] ST_LOAD = 5'd7;
  localparam [4:0] ST_WALK = 5'd8;
  localparam [4:0] ST_CLEAN = 5'd9;
  localparam [4:0] ST_CLEAN_WAIT = 5'd10;
  localparam [4:0] ST_DROP = 5'd11;
  localparam [4:0] ST_DROP_WAIT = 5'd12;
  localparam [4:0] ST_RESTART = 5'd13;
  localparam [4:0] ST_ROOT = 5'd14;
  localparam [4:0] ST_SNAP = 5'd15;
  localparam [4:0] ST_CLDS = 5'd16;
  localparam [4:0] ST_SETTLE = 5'd17;
  localparam [4:0] ST_SUMMARY = 5'd18;
  // after the cache is dropped
  localparam [1:0] POST_SWEEP = 2'd1;
  localparam [1:0] POST_SCAN = 2'd2;

  // completion information: outcome in 31:28, reason in 27:24, root sequence
  localparam [3:0] OUT_FORMATTED = 4'd0;
  localparam [3:0] OUT_RECOVERED = 4'd1;
  localparam [3:0] OUT_FAILED = 4'd2;
  localparam [3:0] WHY_NONE = 4'd0;
  localparam [3:0] WHY_DDR_ERROR = 4'd2;
  localparam [3:0] WHY_UNREADABLE = 4'd3;
  localparam [3:0] WHY_ROOT = 4'd4;

  // index and directory of the checkpoint area, in pages from CKPT_BASE
  localparam [27:0] INDEX_OFF = 28'd126;

  reg [ 4:0] state_reg;
  reg        rebuild_reg;
  reg [27:0] fill_page_reg;
  reg [11:0] fill_count_reg;
  reg        fill_over_reg;
  reg        fmt_seen_reg;
  reg        clear_seen_reg;
  reg        load_seen_reg;
  reg        snap_seen_reg;
  reg [ 1:0] post_reg;

  // the journal reset cycle still discards, so no record meets the reset
  assign busy = ((state_reg != ST_IDLE) && (state_reg != ST_ROOT) && (state_reg != ST_SUMMARY)) ||
                jreset;
  assign active = (state_reg != ST_IDLE);
  assign searching = (state_reg == ST_SEARCH);
  assign loading = (state_reg == ST_LOAD);
  assign walking = (state_reg == ST_WALK);
  assign snapping = (state_reg == ST_SNAP) || (state_reg == ST_CLDS);
  assign scanning = (state_reg == ST_RESTART) && (post_reg == POST_SCAN);
  assign rpl_req_ready = rst_n && (state_reg == ST_IDLE) && journal_idle;

  wire rpl_take = rpl_req_valid && rpl_req_ready;

  assign fill_valid = (state_reg == ST_FILL_REQ);
  assign fill_page  = fill_page_reg;
  assign fill_count = fill_count_reg;

  // map operations: the walk's, or INVAL_ALL and CLEAN_ALL of our own
  wire own_map = (state_reg == ST_INVAL) || (state_reg == ST_CLEAN) || (state_reg == ST_DROP);
  assign map_valid = walking ? walk_map_valid : own_map;
  assign map_op         = walking ? walk_map_op :
                          (state_reg == ST_CLEAN) ? `BFT_MOP_CLEAN_ALL : `BFT_MOP_INVAL_ALL;
  assign map_gmi = walking ? walk_map_gmi : {`BFT_GMI_W{1'b0}};
  assign map_value = walking ? walk_map_value : {`BFT_PUA_W{1'b0}};
  assign map_expect = {`BFT_PUA_W{1'b0}};
  assign map_ctx = {`BFT_MCTX_W{1'b0}};
  assign walk_map_ready = walking && map_ready;

  wire jrnl_result = mres_valid && (mres_client == `BFT_MCL_JRNL);
  wire inval_result = jrnl_result && (mres_op == `BFT_MOP_INVAL_ALL);
  wire clean_result = jrnl_result && (mres_op == `BFT_MOP_CLEAN_ALL);
  wire fill_end = fill_over_reg || fill_done;
  wire fmt_end = fmt_seen_reg || fmt_done;
  wire clear_end = clear_seen_reg || clear_done;
  wire load_end = load_seen_reg || load_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= ST_IDLE;
      rebuild_reg     <= 1'b0;
      fill_page_reg   <= 28'd0;
      fill_count_reg  <= 12'd0;
      fill_over_reg   <= 1'b0;
      fmt_seen_reg    <= 1'b0;
      clear_seen_reg  <= 1'b0;
      load_seen_reg   <= 1'b0;
      snap_seen_reg   <= 1'b0;
      post_reg        <= 2'd0;
      snap_start      <= 1'b0;
      cld_start       <= 1'b0;
      sweep_start     <= 1'b0;
      scan_start      <= 1'b0;
      fmt_start       <= 1'b0;
      fmt_begin       <= 1'b0;
      fmt_round       <= 1'b0;
      rebuild_round   <= 1'b0;
      summary_start   <= 1'b0;
      jreset          <= 1'b0;
      search_start    <= 1'b0;
      load_start      <= 1'b0;
      walk_start      <= 1'b0;
      rpl_done_valid  <= 1'b0;
      rpl_done_status <= `BFT_CFGS_OK;
      rpl_done_info   <= 32'd0;
    end else begin
      fmt_start      <= 1'b0;
      fmt_begin      <= 1'b0;
      fmt_round      <= 1'b0;
      rebuild_round  <= 1'b0;
      summary_start  <= 1'b0;
      jreset         <= 1'b0;
      search_start   <= 1'b0;
      load_start     <= 1'b0;
      walk_start     <= 1'b0;
      snap_start     <= 1'b0;
      cld_start      <= 1'b0;
      sweep_start    <= 1'b0;
      scan_start     <= 1'b0;
      rpl_done_valid <= 1'b0;
      if (fmt_done) fmt_seen_reg <= 1'b1;
      if (fill_done) fill_over_reg <= 1'b1;
      if (clear_done) clear_seen_reg <= 1'b1;
      if (load_done) load_seen_reg <= 1'b1;
      if (snap_done) snap_seen_reg <= 1'b1;

      case (state_reg)
        ST_IDLE: begin
          if (rpl_take) begin
            state_reg    <= ST_SEARCH;
            search_start <= 1'b1;
            post_reg     <= 2'd0;
          end
        end

        // nothing is written before the search ends
        ST_SEARCH: begin
          if (search_done) begin
            rebuild_reg         <= search_found;
            rpl_done_info[23:0] <= search_found ? search_seq : 24'd0;
            fmt_start           <= 1'b1;
            fmt_begin           <= 1'b1;
            fmt_seen_reg        <= 1'b0;
            clear_seen_reg      <= 1'b0;
            fill_over_reg       <= 1'b0;
            load_seen_reg       <= 1'b0;
            snap_seen_reg       <= 1'b0;
            if (search_found) begin
              snap_start <= 1'b1;
              state_reg  <= ST_SNAP;
            end else begin
              state_reg <= ST_SIZE;
            end
          end
        end

        // format: both index pages and one directory page per covered extent
        ST_SIZE: begin
          fill_page_reg  <= reg_ckpt_base + INDEX_OFF;
          fill_count_reg <= covered_extents + 12'd2;
          state_reg      <= ST_FILL_REQ;
        end
        ST_FILL_REQ: begin
          if (fill_ready) state_reg <= ST_FILL;
        end
        ST_FILL: begin
          if (fill_end && fmt_end && clear_end) state_reg <= ST_INVAL;
        end

        // rebuild: the checkpoint, then the journal on top of it
        // snapshots first, so the load knows the extents that namespaces use,
        // and the bitmap clear too, because the load marks groups dirty
        ST_SNAP: begin
          if ((snap_done || snap_seen_reg) && clear_end) begin
            load_start <= 1'b1;
            state_reg  <= ST_LOAD;
          end
        end
        ST_LOAD: begin
          if (load_end && fmt_end && clear_end) begin
            cld_start <= 1'b1;
            state_reg <= ST_CLDS;
          end
        end
        ST_CLDS: begin
          if (cld_over) state_reg <= ST_INVAL;
        end
        ST_INVAL: begin
          if (map_ready) state_reg <= ST_INVAL_WAIT;
        end
        ST_INVAL_WAIT: begin
          if (inval_result) begin
            if (rebuild_reg) begin
              walk_start <= 1'b1;
              state_reg  <= ST_WALK;
            end else begin
              state_reg <= ST_RESTART;
            end
          end
        end
        ST_WALK: begin
          if (walk_done) state_reg <= ST_CLEAN;
        end
        // the map region holds the whole map once the cache is written back,
        // and the cache is then dropped so that later fills of the region
        // cannot meet stale segments
        ST_CLEAN: begin
          if (map_ready) state_reg <= ST_CLEAN_WAIT;
        end
        ST_CLEAN_WAIT: begin
          if (clean_result) state_reg <= ST_DROP;
        end
        ST_DROP: begin
          if (map_ready) state_reg <= ST_DROP_WAIT;
        end
        ST_DROP_WAIT: begin
          if (inval_result) state_reg <= ST_SETTLE;
        end
        // the count rebuild reads the dirty bitmap, so every mark must be in
        ST_SETTLE: begin
          if (marks_settled) begin
            scan_start <= 1'b1;
            post_reg   <= POST_SCAN;
            state_reg  <= ST_RESTART;
          end
        end

        // The count rebuild over the map region goes ahead of the superblock
        // loads, so a superblock that the map points into is never loaded free.
        ST_RESTART: begin
          if (post_reg == POST_SCAN) begin
            if (scan_done) begin
              sweep_start <= 1'b1;
              post_reg    <= POST_SWEEP;
            end
          end else if (post_reg == POST_SWEEP) begin
            if (sweep_done) post_reg <= 2'd0;
          end else if (read_error || load_failed || snap_failed) begin
            // nothing was written to NAND, so the old root still stands
            rpl_done_valid       <= 1'b1;
            rpl_done_status      <= `BFT_CFGS_FATAL;
            rpl_done_info[31:24] <= {OUT_FAILED, read_error ? WHY_DDR_ERROR : WHY_UNREADABLE};
            state_reg            <= ST_IDLE;
          end else if (rebuild_reg) begin
            // Summaries move on the restarted journal, and the closing round
            // then snapshots their new addresses.
            jreset        <= 1'b1;
            summary_start <= 1'b1;
            state_reg     <= ST_SUMMARY;
          end else begin
            jreset        <= 1'b1;
            fmt_round     <= 1'b1;
            rebuild_round <= 1'b0;
            state_reg     <= ST_ROOT;
          end
        end
        ST_SUMMARY: begin
          if (summary_done) begin
            fmt_round     <= 1'b1;
            rebuild_round <= 1'b1;
            state_reg     <= ST_ROOT;
          end
        end
        ST_ROOT: begin
          if (first_root_valid) begin
            rpl_done_valid <= 1'b1;
            rpl_done_status <= first_root_status;
            rpl_done_info[31:24] <= (first_root_status != `BFT_CFGS_OK) ? {OUT_FAILED, WHY_ROOT} :
                                    rebuild_reg ? {OUT_RECOVERED, WHY_NONE} :
                                                  {OUT_FORMATTED, WHY_NONE};
            state_reg <= ST_IDLE;
          end
        end
        default: state_reg <= ST_IDLE;
      endcase

      // a read error ends the search or the load early
      if (state_reg == ST_SEARCH && search_done && search_error) begin
        load_start <= 1'b0;
        state_reg  <= ST_RESTART;
      end
    end
  end

endmodule
