// Checkpoint page copy: bitmap scan, COPY through the map cache, staged page hand-off
//
// We scan the dirty bitmap one row (one extent) at a time and walk the bits of
// a dirty row. Each dirty group takes one staging group of 16 DDR pages and
// gets 256 COPY operations, one per 64-entry segment, so bft_mapc writes the
// group into staging with BUFRES entries resolved. Once every COPY of a group
// has its result, its 16 pages go to the checkpoint ring in page order. COPY
// results can come back out of order across segments (a miss waits for its
// MSHR while later COPYs pass), so results are counted per staging group by
// the map group that they name, never as a running total.
`include "bft_defs.vh"

module bft_jrnl_ckpt_pages #(
    parameter STAGE_W = 1
) (
    input wire        clk,
    input wire        rst_n,
    input wire        start,
    input wire [11:0] extents,
    input wire [27:0] stage_base,

    // bitmap scan
    output wire        scan_valid,
    input  wire        scan_ready,
    output wire [10:0] scan_row,
    input  wire        scan_data_valid,
    input  wire [63:0] scan_data,

    // COPY operations and their results
    output wire                  map_valid,
    input  wire                  map_ready,
    output wire [`BFT_GMI_W-1:0] map_gmi,
    output wire [`BFT_PUA_W-1:0] map_value,
    input  wire                  copy_result,
    input  wire [          16:0] copy_group,

    // staged pages to the ring
    output wire               push_valid,
    input  wire               push_ready,
    output wire [       16:0] push_group,
    output wire [        3:0] push_page,
    output wire               push_last,
    output wire [STAGE_W+3:0] push_stage,
    input  wire               stage_free,

    output wire scanned,
    output wire done
);

  localparam GROUPS = 1 << STAGE_W;
  localparam PEND_W = 17 + 1 + STAGE_W;

  localparam [2:0] PS_IDLE = 3'd0;
  localparam [2:0] PS_READ = 3'd1;
  localparam [2:0] PS_WAIT = 3'd2;
  localparam [2:0] PS_WALK = 3'd3;
  localparam [2:0] PS_COPY = 3'd4;
  localparam [2:0] PS_END = 3'd5;

  reg  [        2:0] state_reg;
  reg  [       11:0] row_reg;
  reg  [       63:0] bits_reg;
  reg  [        5:0] bit_reg;
  reg                last_reg;
  reg  [        7:0] seg_reg;
  reg  [STAGE_W-1:0] alloc_group_reg;
  reg  [  STAGE_W:0] used_reg;
  reg  [       31:0] issued_reg;
  reg  [       31:0] returned_reg;

  wire [       16:0] group = {row_reg[10:0], bit_reg};
  wire               row_end = (row_reg + 12'd1 == extents);

  // -------------------------------------------------------------------------
  // Scan and walk
  // -------------------------------------------------------------------------
  assign scan_valid = (state_reg == PS_READ);
  assign scan_row   = row_reg[10:0];

  // the remaining dirty bits above the current one
  wire [63:0] above = bits_reg & (({64{1'b1}} << bit_reg) << 1);
  wire        bit_set = bits_reg[bit_reg];
  wire        have_stage = (used_reg != GROUPS[STAGE_W:0]);
  wire        pend_room;
  wire        take_group = (state_reg == PS_WALK) && bit_set && have_stage && pend_room;
  wire        copy_fire = map_valid && map_ready;
  wire        copy_end = copy_fire && (seg_reg == 8'hFF);

  assign map_valid = (state_reg == PS_COPY);
  assign map_gmi   = {group, seg_reg, 6'd0};
  assign map_value = {4'd0, stage_base + {{(24 - STAGE_W) {1'b0}}, alloc_group_reg, seg_reg[7:4]}};

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= PS_IDLE;
      row_reg         <= 12'd0;
      bits_reg        <= 64'd0;
      bit_reg         <= 6'd0;
      last_reg        <= 1'b0;
      seg_reg         <= 8'd0;
      alloc_group_reg <= {STAGE_W{1'b0}};
    end else begin
      case (state_reg)
        PS_IDLE: begin
          if (start) begin
            row_reg   <= 12'd0;
            state_reg <= (extents == 12'd0) ? PS_END : PS_READ;
          end
        end
        PS_READ: begin
          if (scan_ready) state_reg <= PS_WAIT;
        end
        PS_WAIT: begin
          if (scan_data_valid) begin
            bits_reg <= scan_data;
            bit_reg  <= 6'd0;
            if (scan_data != 64'd0) begin
              state_reg <= PS_WALK;
            end else begin
              row_reg   <= row_reg + 12'd1;
              state_reg <= row_end ? PS_END : PS_READ;
            end
          end
        end
        PS_WALK: begin
          if (take_group) begin
            last_reg  <= (above == 64'd0);
            seg_reg   <= 8'd0;
            state_reg <= PS_COPY;
          end else if (!bit_set) begin
            bit_reg <= bit_reg + 6'd1;
          end
        end
        PS_COPY: begin
          if (copy_fire) seg_reg <= seg_reg + 8'd1;
          if (copy_end) begin
            alloc_group_reg <= alloc_group_reg + 1'b1;
            if (last_reg) begin
              row_reg   <= row_reg + 12'd1;
              state_reg <= row_end ? PS_END : PS_READ;
            end else begin
              bit_reg   <= bit_reg + 6'd1;
              state_reg <= PS_WALK;
            end
          end
        end
        PS_END: begin
          if (start) begin
            row_reg   <= 12'd0;
            state_reg <= (extents == 12'd0) ? PS_END : PS_READ;
          end
        end
        default: state_reg <= PS_IDLE;
      endcase
    end
  end

  // -------------------------------------------------------------------------
  // Copy accounting and staging groups
  // -------------------------------------------------------------------------
  wire push_fire = push_valid && push_ready;
  wire push_end;

  always @(posedge clk) begin
    if (!rst_n) begin
      used_reg     <= {(STAGE_W + 1) {1'b0}};
      issued_reg   <= 32'd0;
      returned_reg <= 32'd0;
    end else begin
      if (copy_fire) issued_reg <= issued_reg + 32'd1;
      if (copy_result) returned_reg <= returned_reg + 32'd1;
      if (take_group && !stage_free) used_reg <= used_reg + 1'b1;
      else if (stage_free && !take_group) used_reg <= used_reg - 1'b1;
    end
  end

  // groups whose copies are under way, in order
  wire              pend_valid;
  wire [PEND_W-1:0] pend_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       2:0] pend_count;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [       3:0] page_reg;

  bft_fifo #(
      .WIDTH(PEND_W),
      .DEPTH(4)
  ) u_pend (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(copy_end),
      .s_ready(pend_room),
      .s_data ({group, last_reg, alloc_group_reg}),
      .m_valid(pend_valid),
      .m_ready(push_end),
      .m_data (pend_data),
      .count  (pend_count)
  );

  // results per staging group, matched by map group
  reg [16:0] slot_group_reg[0:GROUPS-1];
  reg [8:0] slot_got_reg[0:GROUPS-1];
  reg [GROUPS-1:0] slot_busy_reg;
  wire [STAGE_W-1:0] pend_slot = pend_data[STAGE_W-1:0];
  wire pend_copied = pend_valid && (slot_got_reg[pend_slot] == 9'd256);
  integer k;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_busy_reg <= {GROUPS{1'b0}};
      for (k = 0; k < GROUPS; k = k + 1) begin
        slot_group_reg[k] <= 17'd0;
        slot_got_reg[k]   <= 9'd0;
      end
    end else begin
      for (k = 0; k < GROUPS; k = k + 1) begin
        if (take_group && (alloc_group_reg == k[STAGE_W-1:0])) begin
          slot_busy_reg[k]  <= 1'b1;
          slot_group_reg[k] <= group;
          slot_got_reg[k]   <= 9'd0;
        end else if (copy_result && slot_busy_reg[k] && (slot_group_reg[k] == copy_group)) begin
          slot_got_reg[k] <= slot_got_reg[k] + 9'd1;
        end
        if (push_end && (pend_slot == k[STAGE_W-1:0])) slot_busy_reg[k] <= 1'b0;
      end
    end
  end

  assign push_valid = pend_copied;
  assign push_group = pend_data[PEND_W-1-:17];
  assign push_last  = pend_data[PEND_W-18] && (page_reg == 4'd15);
  assign push_stage = {pend_slot, page_reg};
  assign push_page  = page_reg;
  assign push_end   = push_fire && (page_reg == 4'd15);

  always @(posedge clk) begin
    if (!rst_n) page_reg <= 4'd0;
    else if (push_fire) page_reg <= page_reg + 4'd1;
  end

  assign scanned = (state_reg == PS_END) && (returned_reg == issued_reg);
  assign done    = scanned && !pend_valid;

endmodule
