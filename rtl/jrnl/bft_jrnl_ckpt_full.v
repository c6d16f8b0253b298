// Marks for a full or a reclaim checkpoint round
//
// A full round rewrites every map page that the live directory names, and a
// reclaim round every page that lies in one map/journal superblock, so that
// the superblock stays unreferenced. Before such a round we read the index
// word of every covered extent and, for an extent with a directory unit, its
// directory one map page group (two beats) at a time, and mark each group
// that names a page (full) or a page in the target (reclaim). A reclaim also
// marks group 0 of an extent whose directory unit sits in the target, so the
// round writes that directory unit again. The marks join the dirty bitmap
// through the mark queue, in cycles where the collector has no mark of its own.
`include "bft_defs.vh"

module bft_jrnl_ckpt_full (
    input wire        clk,
    input wire        rst_n,
    input wire [27:0] reg_ckpt_base,
    input wire [11:0] extents,

    input  wire                 start,
    input  wire                 reclaim,
    input  wire [`BFT_SB_W-1:0] target,
    output reg                  done,
    output wire                 busy,

    // DDR reads of index and directory beats
    output wire                       ar_valid,
    input  wire                       ar_ready,
    output wire [`BFT_DDR_ADDR_W-1:0] ar_addr,
    output wire [ `BFT_DDR_LEN_W-1:0] ar_len,
    input  wire                       r_valid,
    input  wire [`BFT_DDR_DATA_W-1:0] r_data,

    // group marks
    output wire        mark_valid,
    output wire [16:0] mark_group,
    input  wire        mark_room,
    input  wire        mark_other
);

  localparam [31:0] UNMAPPED = 32'hFFFF_FFFF;
  localparam [27:0] INDEX_OFF = 28'd126;
  localparam [27:0] DIR_OFF = 28'd128;

  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_EXTENT = 3'd1;
  localparam [2:0] S_IASK = 3'd2;
  localparam [2:0] S_IDATA = 3'd3;
  localparam [2:0] S_GASK = 3'd4;
  localparam [2:0] S_GDATA0 = 3'd5;
  localparam [2:0] S_GDATA1 = 3'd6;
  localparam [2:0] S_MARK = 3'd7;

  reg  [          2:0] state_reg;
  reg  [         11:0] extent_reg;
  reg  [          5:0] group_reg;
  reg                  named_reg;
  reg                  reclaim_reg;
  reg  [`BFT_SB_W-1:0] target_reg;
  reg                  dir_hit_reg;

  reg  [         27:0] index_page_reg;
  reg  [         27:0] dir_page_reg;

  // Both pages are registered, so the adds stay off the DDR address path. The extent only
  // changes on the way into S_EXTENT, so it has settled for a cycle before every ask.
  always @(posedge clk) begin
    index_page_reg <= reg_ckpt_base + INDEX_OFF + {27'd0, extent_reg[10]};
    dir_page_reg   <= reg_ckpt_base + DIR_OFF + {16'd0, extent_reg};
  end

  assign busy = (state_reg != S_IDLE);
  assign ar_valid = (state_reg == S_IASK) || (state_reg == S_GASK);
  assign ar_addr    = (state_reg == S_IASK) ? {index_page_reg, extent_reg[9:3], 5'd0} :
                                              {dir_page_reg, group_reg, 1'b0, 5'd0};
  assign ar_len = (state_reg == S_IASK) ? `BFT_DDR_LEN_W'd0 : `BFT_DDR_LEN_W'd1;
  assign mark_valid = (state_reg == S_MARK) && mark_room && !mark_other;
  assign mark_group = {extent_reg[10:0], group_reg};

  // index word of the extent in the beat
  reg [31:0] index_word;
  integer i;
  always @(*) begin
    index_word = 32'd0;
    for (i = 0; i < 8; i = i + 1) if (extent_reg[2:0] == i[2:0]) index_word = r_data[32*i+:32];
  end

  // a word names a page of the target unless its page field is the special 4,095
  function automatic in_target;
    input [23:2] word;
    input [`BFT_SB_W-1:0] sb;
    begin
      in_target = (word[`BFT_PUA_BLOCK] == sb) && !(&word[`BFT_PUA_PAGE]);
    end
  endfunction

  reg [7:0] word_hit;
  integer w;
  always @(*) begin
    for (w = 0; w < 8; w = w + 1) word_hit[w] = in_target(r_data[32*w+2+:22], target_reg);
  end

  // a beat names a page unless all eight words are UNMAPPED
  wire beat_named = reclaim_reg ? (|word_hit) : !(&r_data);
  wire dir_hit = reclaim_reg && in_target(index_word[23:2], target_reg);
  wire group_forced = dir_hit_reg && (group_reg == 6'd0);
  wire group_last = (group_reg == 6'd63);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg   <= S_IDLE;
      extent_reg  <= 12'd0;
      group_reg   <= 6'd0;
      named_reg   <= 1'b0;
      reclaim_reg <= 1'b0;
      target_reg  <= {`BFT_SB_W{1'b0}};
      dir_hit_reg <= 1'b0;
      done        <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state_reg)
        S_IDLE: begin
          if (start) begin
            extent_reg  <= 12'd0;
            reclaim_reg <= reclaim;
            target_reg  <= target;
            state_reg   <= S_EXTENT;
          end
        end
        S_EXTENT: begin
          if (extent_reg == extents) begin
            done      <= 1'b1;
            state_reg <= S_IDLE;
          end else begin
            state_reg <= S_IASK;
          end
        end
        S_IASK: begin
          if (ar_ready) state_reg <= S_IDATA;
        end
        S_IDATA: begin
          if (r_valid) begin
            group_reg   <= 6'd0;
            dir_hit_reg <= dir_hit;
            if (index_word == UNMAPPED) begin
              extent_reg <= extent_reg + 12'd1;
              state_reg  <= S_EXTENT;
            end else begin
              state_reg <= S_GASK;
            end
          end
        end
        S_GASK: begin
          if (ar_ready) state_reg <= S_GDATA0;
        end
        S_GDATA0: begin
          if (r_valid) begin
            named_reg <= beat_named;
            state_reg <= S_GDATA1;
          end
        end
        S_GDATA1: begin
          if (r_valid) begin
            if (named_reg || beat_named || group_forced) begin
              state_reg <= S_MARK;
            end else if (group_last) begin
              extent_reg <= extent_reg + 12'd1;
              state_reg  <= S_EXTENT;
            end else begin
              group_reg <= group_reg + 6'd1;
              state_reg <= S_GASK;
            end
          end
        end
        S_MARK: begin
          if (mark_valid) begin
            if (group_last) begin
              extent_reg <= extent_reg + 12'd1;
              state_reg  <= S_EXTENT;
            end else begin
              group_reg <= group_reg + 6'd1;
              state_reg <= S_GASK;
            end
          end
        end
        default: state_reg <= S_IDLE;
      endcase
    end
  end

endmodule
