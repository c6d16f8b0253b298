// Clean marks of the extents. The mark of an extent is the number of its 4 KiB
// map pages, from page 0 up, known to hold UNMAPPED since the format. A create
// queues every extent it takes with the pages its namespace needs there, and we
// read the mark, ask bft_jrnl to fill the missing pages when the mark is
// lower, and raise the mark once the fill is done. A sweep clears every mark
// at the format, and the snapshot port reads marks whenever a create does not.
// Only one fill is outstanding at a time.
`include "bft_defs.vh"

module bft_cfg_clean (
    input wire clk,
    input wire rst_n,

    // format, and marks loaded from a config snapshot
    input  wire                     sweep_start,
    output wire                     sweeping,
    input  wire                     load_valid,
    input  wire [`BFT_EXTENT_W-1:0] load_extent,
    input  wire [             10:0] load_mark,

    // extents taken by a create
    input  wire                     take_valid,
    output wire                     take_ready,
    input  wire [`BFT_EXTENT_W-1:0] take_extent,
    input  wire [             10:0] take_pages,
    output wire                     idle,

    // mark read for the snapshot, data the cycle after the grant
    input  wire                     mark_rd_valid,
    output wire                     mark_rd_ready,
    input  wire [`BFT_EXTENT_W-1:0] mark_rd_extent,
    output wire [             10:0] mark_rd_mark,

    // fill requests to the journal
    output wire                     xfill_valid,
    input  wire                     xfill_ready,
    output wire [`BFT_EXTENT_W-1:0] xfill_extent,
    output wire [             10:0] xfill_first,
    output wire [             10:0] xfill_end,
    input  wire                     xfill_done
);

  localparam EXT_W = `BFT_EXTENT_W;
  localparam [EXT_W-1:0] LAST_EXTENT = {EXT_W{1'b1}};

  localparam [1:0] F_IDLE = 2'd0;
  localparam [1:0] F_ASK = 2'd1;
  localparam [1:0] F_WAIT = 2'd2;

  // marks are valid once the sweep after a format has passed
  reg             sweep_reg;
  reg [EXT_W-1:0] sweep_index_reg;
  reg             marks_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_reg       <= 1'b0;
      sweep_index_reg <= {EXT_W{1'b0}};
      marks_valid_reg <= 1'b0;
    end else if (sweep_start) begin
      sweep_reg       <= 1'b1;
      sweep_index_reg <= {EXT_W{1'b0}};
      marks_valid_reg <= 1'b0;
    end else if (sweep_reg) begin
      sweep_index_reg <= sweep_index_reg + 1'b1;
      if (sweep_index_reg == LAST_EXTENT) begin
        sweep_reg       <= 1'b0;
        marks_valid_reg <= 1'b1;
      end
    end
  end

  // queue of taken extents
  wire             queue_valid;
  wire [     21:0] queue_data;
  wire             queue_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      2:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [EXT_W-1:0] queue_extent = queue_data[21:11];
  wire [     10:0] queue_pages = queue_data[10:0];

  bft_fifo #(
      .WIDTH(22),
      .DEPTH(4)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(take_valid),
      .s_ready(take_ready),
      .s_data ({take_extent, take_pages}),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data (queue_data),
      .count  (queue_count)
  );

  // check stage: the mark arrives the cycle after the pop
  reg              check_valid_reg;
  reg              check_new_reg;
  reg  [EXT_W-1:0] check_extent_reg;
  reg  [     10:0] check_pages_reg;
  reg  [     10:0] check_mark_reg;
  reg  [      1:0] fill_state_reg;

  wire [     10:0] mark_data;
  wire             enough = check_new_reg && (mark_data >= check_pages_reg);
  wire             short = check_new_reg && (mark_data < check_pages_reg);
  wire             fill_over = (fill_state_reg == F_WAIT) && xfill_done;
  wire             check_free = !check_valid_reg || enough || fill_over;

  assign queue_pop = queue_valid && marks_valid_reg && !sweep_reg && check_free;

  always @(posedge clk) begin
    if (!rst_n) begin
      check_valid_reg <= 1'b0;
      check_new_reg   <= 1'b0;
      fill_state_reg  <= F_IDLE;
    end else begin
      check_new_reg <= queue_pop;
      if (queue_pop) check_valid_reg <= 1'b1;
      else if (check_free) check_valid_reg <= 1'b0;

      case (fill_state_reg)
        F_IDLE:  if (short) fill_state_reg <= F_ASK;
        F_ASK:   if (xfill_ready) fill_state_reg <= F_WAIT;
        F_WAIT:  if (xfill_done) fill_state_reg <= F_IDLE;
        default: fill_state_reg <= F_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (queue_pop) begin
      check_extent_reg <= queue_extent;
      check_pages_reg  <= queue_pages;
    end
    if (short) check_mark_reg <= mark_data;
  end

  assign idle = !queue_valid && !check_valid_reg;

  assign xfill_valid = (fill_state_reg == F_ASK);
  assign xfill_extent = check_extent_reg;
  assign xfill_first = check_mark_reg;
  assign xfill_end = check_pages_reg;

  // mark RAM: reads for the check stage first, then for the snapshot; writes
  // from the sweep or a finished fill
  // before the first format every mark reads as zero
  wire mark_rd_grant = mark_rd_valid && !sweep_reg && !queue_pop;
  wire [10:0] mark_rd_raw;

  assign mark_rd_ready = mark_rd_grant;

  bft_ram_1r1w #(
      .WIDTH(11),
      .DEPTH(`BFT_EXTENTS)
  ) u_marks (
      .clk    (clk),
      .rd_en  (queue_pop || mark_rd_grant),
      .rd_addr(queue_pop ? queue_extent : mark_rd_extent),
      .rd_data(mark_rd_raw),
      .wr_en  (sweep_reg || fill_over || load_valid),
      .wr_addr(sweep_reg ? sweep_index_reg : (fill_over ? check_extent_reg : load_extent)),
      .wr_data(sweep_reg ? 11'd0 : (fill_over ? check_pages_reg : load_mark))
  );

  assign sweeping = sweep_reg;

  assign mark_data    = mark_rd_raw;
  assign mark_rd_mark = marks_valid_reg ? mark_rd_raw : 11'd0;

endmodule
