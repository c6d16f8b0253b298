// Dirty bitmap of map page groups for the incremental checkpoint
//
// One bit per 16-page map group, 64 groups (one extent) per row of a one-port
// RAM. Marks from appended map-set and trim records queue in a FIFO and are
// merged per row, so a run of marks on one row costs one read-modify-write.
// The round scan reads a row and clears it as one atomic two-cycle operation
// (REPLAY's count rebuild reads rows and keeps them),
// and a format sweeps every row to zero.
`include "bft_defs.vh"

module bft_jrnl_ckpt_dirty #(
    parameter ROW_W = 11
) (
    input wire clk,
    input wire rst_n,

    // format sweep
    input  wire clear_start,
    output reg  clear_done,

    // marks
    input  wire             mark_valid,
    input  wire [ROW_W-1:0] mark_row,
    input  wire [      5:0] mark_bit,
    output wire             mark_room,
    output wire [     31:0] mark_count,
    output wire [     31:0] mark_done_count,

    // scan: read and clear one row
    input  wire             scan_valid,
    output wire             scan_ready,
    input  wire [ROW_W-1:0] scan_row,
    input  wire             scan_keep,
    output reg              scan_data_valid,
    output wire [     63:0] scan_data
);

  localparam ROWS = 1 << ROW_W;
  localparam MARK_DEPTH = 8;

  localparam [2:0] RS_IDLE = 3'd0;
  localparam [2:0] RS_MREAD = 3'd1;
  localparam [2:0] RS_SREAD = 3'd2;
  localparam [2:0] RS_CLEAR = 3'd3;

  reg [2:0] rstate_reg;
  reg [ROW_W:0] clear_row_reg;
  reg scan_turn_reg;

  // -------------------------------------------------------------------------
  // Mark queue and row merge
  // -------------------------------------------------------------------------
  wire fifo_valid;
  wire [ROW_W+5:0] fifo_data;
  wire [ROW_W-1:0] head_row = fifo_data[ROW_W+5:6];
  wire [5:0] head_bit = fifo_data[5:0];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  reg merge_valid_reg;
  reg merge_lock_reg;
  reg [ROW_W-1:0] merge_row_reg;
  reg [63:0] merge_mask_reg;
  reg [31:0] merge_count_reg;
  reg [31:0] push_count_reg;
  reg [31:0] pop_count_reg;
  reg [31:0] done_count_reg;

  wire pop = fifo_valid && !merge_lock_reg && (!merge_valid_reg || (merge_row_reg == head_row));

  bft_fifo #(
      .WIDTH(ROW_W + 6),
      .DEPTH(MARK_DEPTH)
  ) u_mark_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(mark_valid),
      .s_ready(mark_room),
      .s_data ({mark_row, mark_bit}),
      .m_valid(fifo_valid),
      .m_ready(pop),
      .m_data (fifo_data),
      .count  (fifo_count)
  );

  assign mark_count      = push_count_reg;
  assign mark_done_count = done_count_reg;

  // -------------------------------------------------------------------------
  // RAM operations, one at a time
  // -------------------------------------------------------------------------
  wire clearing = (rstate_reg == RS_CLEAR);
  wire               start_merge = (rstate_reg == RS_IDLE) && merge_valid_reg && !merge_lock_reg &&
                                   (!scan_valid || !scan_turn_reg);
  wire start_scan = (rstate_reg == RS_IDLE) && scan_valid && !start_merge;
  wire merge_write = (rstate_reg == RS_MREAD);
  wire scan_write = (rstate_reg == RS_SREAD);

  assign scan_ready = start_scan;

  reg              ram_en;
  reg              ram_we;
  reg  [ROW_W-1:0] ram_addr;
  reg  [     63:0] ram_wdata;
  wire [     63:0] ram_rdata;
  reg  [ROW_W-1:0] scan_row_reg;
  reg              scan_keep_reg;

  always @(*) begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = merge_row_reg;
    ram_wdata = 64'd0;
    if (clearing) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = clear_row_reg[ROW_W-1:0];
    end else if (merge_write) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_wdata = ram_rdata | merge_mask_reg;
    end else if (scan_write && !scan_keep_reg) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = scan_row_reg;
    end else if (start_merge) begin
      ram_en = 1'b1;
    end else if (start_scan) begin
      ram_en   = 1'b1;
      ram_addr = scan_row;
    end
  end

  bft_ram_1p #(
      .WIDTH(64),
      .DEPTH(ROWS)
  ) u_bitmap (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  assign scan_data = ram_rdata;

  always @(posedge clk) begin
    if (!rst_n) begin
      rstate_reg      <= RS_IDLE;
      clear_row_reg   <= {(ROW_W + 1) {1'b0}};
      clear_done      <= 1'b0;
      scan_turn_reg   <= 1'b0;
      scan_data_valid <= 1'b0;
      scan_keep_reg   <= 1'b0;
      merge_valid_reg <= 1'b0;
      merge_lock_reg  <= 1'b0;
      push_count_reg  <= 32'd0;
      pop_count_reg   <= 32'd0;
      done_count_reg  <= 32'd0;
      merge_count_reg <= 32'd0;
    end else begin
      scan_data_valid <= 1'b0;
      if (mark_valid && mark_room) push_count_reg <= push_count_reg + 32'd1;

      if (pop) begin
        pop_count_reg   <= pop_count_reg + 32'd1;
        merge_count_reg <= pop_count_reg + 32'd1;
        merge_valid_reg <= 1'b1;
      end

      // A format stops everything else, and the journal is idle then.
      if (clear_start) begin
        rstate_reg    <= RS_CLEAR;
        clear_row_reg <= {(ROW_W + 1) {1'b0}};
        clear_done    <= 1'b0;
      end else begin
        case (rstate_reg)
          RS_IDLE: begin
            if (start_merge) begin
              rstate_reg     <= RS_MREAD;
              merge_lock_reg <= 1'b1;
              scan_turn_reg  <= 1'b1;
            end else if (start_scan) begin
              rstate_reg    <= RS_SREAD;
              scan_turn_reg <= 1'b0;
              scan_keep_reg <= scan_keep;
            end
          end
          RS_MREAD: begin
            rstate_reg      <= RS_IDLE;
            merge_lock_reg  <= 1'b0;
            merge_valid_reg <= 1'b0;
            done_count_reg  <= merge_count_reg;
          end
          RS_SREAD: begin
            rstate_reg      <= RS_IDLE;
            scan_data_valid <= 1'b1;
          end
          RS_CLEAR: begin
            clear_row_reg <= clear_row_reg + 1'b1;
            if (clear_row_reg == ROWS[ROW_W:0] - 1'b1) begin
              rstate_reg <= RS_IDLE;
              clear_done <= 1'b1;
            end
          end
          default: rstate_reg <= RS_IDLE;
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (pop && !merge_valid_reg) begin
      merge_row_reg  <= head_row;
      merge_mask_reg <= 64'd1 << head_bit;
    end else if (pop) begin
      merge_mask_reg <= merge_mask_reg | (64'd1 << head_bit);
    end
    if (start_scan) scan_row_reg <= scan_row;
  end

endmodule
