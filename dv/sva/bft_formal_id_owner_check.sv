// Exclusive ownership of write-buffer slot ids and free superblocks, with a
// shadow bitmap of the ids handed out
`include "bft_defs.vh"

module bft_formal_slot_owner_check #(
    parameter BASE  = 0,
    parameter COUNT = 4096,
    parameter PTR_W = 12
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   out_valid,
    input wire                   out_ready,
    input wire [`BFT_SLOT_W-1:0] out_id,
    input wire                   free_valid,
    input wire [`BFT_SLOT_W-1:0] free_id,
    input wire [  `BFT_SLOT_W:0] fresh,
    input wire [        PTR_W:0] recycle_count,
    input wire                   fetch_valid,
    input wire [            2:0] prefetch_count
);

  localparam integer LAST = BASE + COUNT;
  localparam [`BFT_SLOT_W:0] END = LAST[`BFT_SLOT_W:0];

  reg  [      COUNT-1:0] owned_reg;
  reg  [`BFT_SLOT_W:0] owned_count_reg;

  wire                 take = out_valid && out_ready;
  wire [`BFT_SLOT_W:0] take_index = {1'b0, out_id} - BASE[`BFT_SLOT_W:0];
  wire [`BFT_SLOT_W:0] free_index = {1'b0, free_id} - BASE[`BFT_SLOT_W:0];
  wire take_in_range = ({1'b0, out_id} >= BASE[`BFT_SLOT_W:0]) && ({1'b0, out_id} < END);
  wire free_in_range = ({1'b0, free_id} >= BASE[`BFT_SLOT_W:0]) && ({1'b0, free_id} < END);
  wire take_owned = take_in_range && owned_reg[take_index[`BFT_SLOT_W-1:0]];
  wire free_owned = free_in_range && owned_reg[free_index[`BFT_SLOT_W-1:0]];

  // every id not handed out is in the list exactly once
  wire [`BFT_SLOT_W+1:0] listed = {1'b0, END - fresh} + {{(`BFT_SLOT_W + 1 - PTR_W) {1'b0}}, recycle_count} +
      {{(`BFT_SLOT_W + 1) {1'b0}}, fetch_valid} + {{(`BFT_SLOT_W - 1) {1'b0}}, prefetch_count};
  wire [`BFT_SLOT_W+1:0] held = listed + {1'b0, owned_count_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      owned_reg       <= {COUNT{1'b0}};
      owned_count_reg <= {(`BFT_SLOT_W + 1) {1'b0}};
    end else begin
      if (take && take_in_range) owned_reg[take_index[`BFT_SLOT_W-1:0]] <= 1'b1;
      if (free_valid && free_in_range) owned_reg[free_index[`BFT_SLOT_W-1:0]] <= 1'b0;
      owned_count_reg <= owned_count_reg + {{`BFT_SLOT_W{1'b0}}, take} -
          {{`BFT_SLOT_W{1'b0}}, free_valid};
    end
  end

  a_take_range :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> take_in_range);
  a_take_once :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !take_owned);
  a_free_owned :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> free_owned);
  a_none_lost :
  assert property (@(posedge clk) disable iff (!rst_n) held == COUNT);

endmodule

module bft_formal_pool_owner_check (
    input wire                  clk,
    input wire                  rst_n,
    input wire [          10:0] geom_blocks,
    input wire                  fmt_apply,
    input wire                  holding,
    input wire [ `BFT_SB_W-1:0] sb,
    input wire [  `BFT_SBS-1:0] pool,
    input wire                  classes_overlap,
    input wire [   `BFT_SB_W:0] free_count,
    input wire                  got_valid,
    input wire [ `BFT_SB_W-1:0] got_sb,
    input wire                  retire,
    input wire                  ret_valid,
    input wire [ `BFT_SB_W-1:0] ret_sb,
    input wire                  ld_valid,
    input wire [ `BFT_SB_W-1:0] ld_sb,
    input wire                  ld_free
);

  localparam SBS = `BFT_SBS;

  // handed out (or loaded as in use) and retired by a take
  reg [SBS-1:0] owned_reg;
  reg [SBS-1:0] retired_reg;
  reg [SBS-1:0] held;
  reg [SBS-1:0] range;
  integer i;
  always @(*) begin
    held = {SBS{1'b0}};
    if (holding) held[sb] = 1'b1;
    for (i = 0; i < SBS; i = i + 1) range[i] = (i != 0) && ($unsigned(i) < {21'd0, geom_blocks});
  end

  always @(posedge clk) begin
    if (!rst_n || fmt_apply) begin
      owned_reg   <= {SBS{1'b0}};
      retired_reg <= {SBS{1'b0}};
    end else begin
      if (got_valid) owned_reg[got_sb] <= 1'b1;
      if (retire) retired_reg[sb] <= 1'b1;
      if (ret_valid) owned_reg[ret_sb] <= 1'b0;
      if (ld_valid) begin
        owned_reg[ld_sb]   <= !ld_free;
        retired_reg[ld_sb] <= 1'b0;
      end
    end
  end

  // checked from the cycle after a format, when the pool holds its start set
  reg formatted_reg;
  always @(posedge clk) begin
    if (!rst_n) formatted_reg <= 1'b0;
    else if (fmt_apply) formatted_reg <= 1'b1;
  end

  wire check = formatted_reg && !fmt_apply;

  a_pool_once :
  assert property (@(posedge clk) disable iff (!rst_n) check |-> !classes_overlap);
  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) check |-> free_count == $countones(pool));
  a_got_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      check && got_valid |-> !owned_reg[got_sb] && !pool[got_sb] && !retired_reg[got_sb]);
  a_return_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      check && ret_valid |-> owned_reg[ret_sb] && !pool[ret_sb]);
  a_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      check |-> ((pool & (owned_reg | retired_reg | held)) | (owned_reg & (retired_reg | held)) |
                 (retired_reg & held)) == {SBS{1'b0}});
  a_none_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      check |-> ((pool | owned_reg | retired_reg | held) & range) == range);

endmodule
