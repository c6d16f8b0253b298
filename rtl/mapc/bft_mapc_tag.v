// Map cache tags and line state: the tag RAM with its same-cycle bypass,
// valid, dirty and pending flags and pseudo-LRU bits of every line, and the
// table of write-backs still waiting for their response.
`include "bft_defs.vh"
`include "bft_mapc_defs.vh"

module bft_mapc_tag (
    input wire clk,
    input wire rst_n,

    // tag read and the set at the way compare
    input  wire                           rd_en,
    input  wire [    `BFT_MAPC_SET_W-1:0] rd_set,
    input  wire [    `BFT_MAPC_SET_W-1:0] set,
    input  wire [         `BFT_SEG_W-1:0] seg,
    input  wire                           tag_we,
    input  wire [`BFT_MAPC_TAGWORD_W-1:0] tag_wdata,
    output wire [`BFT_MAPC_TAGWORD_W-1:0] tagword,
    output wire [                    7:0] set_valid,
    output wire [                    7:0] set_dirty,
    output wire [                    7:0] set_pending,
    output wire [                    6:0] set_plru,

    // line updates of the way compare
    input  wire                       line_we,
    input  wire [`BFT_MAPC_WAY_W-1:0] line_way,
    input  wire                       line_evict,
    input  wire                       dirty_clear,
    input  wire                       dirty_set,
    input  wire                       plru_we,
    input  wire [                6:0] plru_next,
    input  wire                       fill_we,
    input  wire [`BFT_MAPC_SET_W-1:0] fill_set,
    input  wire [`BFT_MAPC_WAY_W-1:0] fill_way,
    input  wire                       line_free,
    input  wire [`BFT_MAPC_SET_W-1:0] line_free_set,
    input  wire [`BFT_MAPC_WAY_W-1:0] line_free_way,
    input  wire                       inval,
    input  wire [`BFT_MAPC_SET_W-1:0] walk_set,
    output wire [                7:0] walk_dirty,

    // write-backs in flight
    output reg                        wbt_hit,
    output reg  [`BFT_MAPC_WBT_W-1:0] wbt_hit_idx,
    output reg                        wbt_any_free,
    output reg  [`BFT_MAPC_WBT_W-1:0] wbt_free_pick,
    input  wire                       wbt_alloc,
    input  wire [     `BFT_SEG_W-1:0] wbt_alloc_seg,
    input  wire                       wbt_free,
    input  wire [`BFT_MAPC_WBT_W-1:0] wbt_free_idx
);

  localparam NWBT = `BFT_MAPC_WBT;
  localparam LINES = `BFT_MAPC_LINES;

  integer i;

  // tags
  wire [`BFT_MAPC_TAGWORD_W-1:0] tag_rdata;

  bft_ram_1r1w #(
      .WIDTH(`BFT_MAPC_TAGWORD_W),
      .DEPTH(`BFT_MAPC_SETS)
  ) u_tags (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_set),
      .rd_data(tag_rdata),
      .wr_en  (tag_we),
      .wr_addr(set),
      .wr_data(tag_wdata)
  );

  // the tag RAM returns old data for a set written in the cycle it is read
  reg                           byp_valid_reg;
  reg [`BFT_MAPC_TAGWORD_W-1:0] byp_word_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      byp_valid_reg <= 1'b0;
    end else if (rd_en) begin
      byp_valid_reg <= tag_we && set == rd_set;
    end
  end
  always @(posedge clk) begin
    if (rd_en) byp_word_reg <= tag_wdata;
  end

  assign tagword = byp_valid_reg ? byp_word_reg : tag_rdata;

  // line state
  reg [LINES-1:0] valid_reg;
  reg [LINES-1:0] dirty_reg;
  reg [LINES-1:0] pending_reg;
  reg [      6:0] plru_reg    [0:`BFT_MAPC_SETS-1];

  assign set_valid = valid_reg[{set, 3'd0}+:8];
  assign set_dirty = dirty_reg[{set, 3'd0}+:8];
  assign set_pending = pending_reg[{set, 3'd0}+:8];
  assign set_plru = plru_reg[set];
  assign walk_dirty = valid_reg[{walk_set, 3'd0}+:8] & dirty_reg[{walk_set, 3'd0}+:8];

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg   <= {LINES{1'b0}};
      dirty_reg   <= {LINES{1'b0}};
      pending_reg <= {LINES{1'b0}};
    end else begin
      if (line_we) begin
        if (line_evict) begin
          valid_reg[{set, line_way}]   <= 1'b0;
          dirty_reg[{set, line_way}]   <= 1'b0;
          pending_reg[{set, line_way}] <= 1'b1;
        end else if (dirty_clear) begin
          dirty_reg[{set, line_way}] <= 1'b0;
        end else if (dirty_set) begin
          dirty_reg[{set, line_way}] <= 1'b1;
        end
      end
      // the engine fills a pending line, which the way compare never writes
      if (fill_we) begin
        valid_reg[{fill_set, fill_way}] <= 1'b1;
        dirty_reg[{fill_set, fill_way}] <= 1'b0;
      end
      if (line_free) pending_reg[{line_free_set, line_free_way}] <= 1'b0;
      if (inval) begin
        valid_reg <= {LINES{1'b0}};
        dirty_reg <= {LINES{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < `BFT_MAPC_SETS; i = i + 1) plru_reg[i] <= 7'd0;
    end else if (plru_we) begin
      plru_reg[set] <= plru_next;
    end
  end

  // write-back table
  reg [      NWBT-1:0] wbt_valid_reg;
  reg [`BFT_SEG_W-1:0] wbt_seg_reg   [0:NWBT-1];

  always @(*) begin
    wbt_hit = 1'b0;
    wbt_hit_idx = {`BFT_MAPC_WBT_W{1'b0}};
    wbt_any_free = 1'b0;
    wbt_free_pick = {`BFT_MAPC_WBT_W{1'b0}};
    for (i = NWBT - 1; i >= 0; i = i - 1) begin
      if (wbt_valid_reg[i] && wbt_seg_reg[i] == seg) begin
        wbt_hit = 1'b1;
        wbt_hit_idx = i[`BFT_MAPC_WBT_W-1:0];
      end
      if (!wbt_valid_reg[i]) begin
        wbt_any_free  = 1'b1;
        wbt_free_pick = i[`BFT_MAPC_WBT_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wbt_valid_reg <= {NWBT{1'b0}};
    end else begin
      if (wbt_free) wbt_valid_reg[wbt_free_idx] <= 1'b0;
      if (wbt_alloc) begin
        wbt_valid_reg[wbt_free_pick] <= 1'b1;
        wbt_seg_reg[wbt_free_pick]   <= wbt_alloc_seg;
      end
    end
  end

endmodule
