// Map cache tags and line state: the tag RAM with the held word of the
// compare stage, valid, dirty and pending flags and pseudo-LRU bits of every
// line, and the table of write-backs still waiting for their response.
`include "bft_defs.vh"
`include "bft_mapc_defs.vh"

module bft_mapc_tag (
    input wire clk,
    input wire rst_n,

    // tag read and the set at the compare stage
    input  wire                           rd_en,
    input  wire [    `BFT_MAPC_SET_W-1:0] rd_set,
    input  wire [    `BFT_MAPC_SET_W-1:0] set,
    input  wire [         `BFT_SEG_W-1:0] seg,
    output wire [`BFT_MAPC_TAGWORD_W-1:0] tagword,
    output wire [                    7:0] set_valid,
    output wire [                    7:0] set_dirty,
    output wire [                    7:0] set_pending,
    output wire [                    6:0] set_plru,

    // writes of the select stage
    input wire [    `BFT_MAPC_SET_W-1:0] wr_set,
    input wire                           tag_we,
    input wire [`BFT_MAPC_TAGWORD_W-1:0] tag_wdata,
    input wire                           state_we,
    input wire [                    7:0] new_valid,
    input wire [                    7:0] new_dirty,
    input wire [                    7:0] new_pending,
    input wire [                    6:0] new_plru,

    // walk
    input  wire                       inval,
    input  wire [`BFT_MAPC_SET_W-1:0] walk_set,
    output wire [                7:0] walk_dirty,

    // write-backs in flight
    output reg                        wbt_hit,
    output reg  [`BFT_MAPC_WBT_W-1:0] wbt_hit_idx,
    output reg                        wbt_any_free,
    output reg  [`BFT_MAPC_WBT_W-1:0] wbt_free_pick,
    output wire [   `BFT_MAPC_WBT-1:0] wbt_live,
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
      .wr_addr(wr_set),
      .wr_data(tag_wdata)
  );

  // The RAM returns old data for a set written in the cycle it is read, and
  // its output holds while the compare stage waits. A word written meanwhile
  // replaces the RAM output, so the compare stage always sees the current tags.
  reg                           byp_valid_reg;
  reg [`BFT_MAPC_TAGWORD_W-1:0] byp_word_reg;
  wire held_write = tag_we && (rd_en ? wr_set == rd_set : wr_set == set);
  always @(posedge clk) begin
    if (!rst_n) begin
      byp_valid_reg <= 1'b0;
    end else if (rd_en) begin
      byp_valid_reg <= held_write;
    end else if (held_write) begin
      byp_valid_reg <= 1'b1;
    end
  end
  always @(posedge clk) begin
    if (held_write) byp_word_reg <= tag_wdata;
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
      if (state_we) begin
        valid_reg[{wr_set, 3'd0}+:8]   <= new_valid;
        dirty_reg[{wr_set, 3'd0}+:8]   <= new_dirty;
        pending_reg[{wr_set, 3'd0}+:8] <= new_pending;
      end
      if (inval) begin
        valid_reg <= {LINES{1'b0}};
        dirty_reg <= {LINES{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < `BFT_MAPC_SETS; i = i + 1) plru_reg[i] <= 7'd0;
    end else if (state_we) begin
      plru_reg[wr_set] <= new_plru;
    end
  end

  // write-back table
  reg [      NWBT-1:0] wbt_valid_reg;
  reg [`BFT_SEG_W-1:0] wbt_seg_reg   [0:NWBT-1];

  assign wbt_live = wbt_valid_reg;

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
