// Slot free list at eight ids, for the proof: free hand-out, and only owners
// give an id back
`include "bft_defs.vh"

module bft_formal_slot_owner (
    input wire                   clk,
    input wire                   active,
    input wire [  `BFT_SLOT_W:0] fresh_limit,
    input wire                   out_ready,
    input wire                   free_valid,
    input wire [`BFT_SLOT_W-1:0] free_id
);

  localparam BASE = 5;
  localparam COUNT = 8;
  localparam PTR_W = 3;
  localparam SW = `BFT_SLOT_W;
  localparam [SW-1:0] FIRST = BASE;
  localparam [SW:0] END = BASE + COUNT;

  // reset in the first cycle
  reg init_reg = 1'b0;
  always @(posedge clk) init_reg <= 1'b1;
  wire rst_n = init_reg;

  wire out_valid;
  wire [SW-1:0] out_id;

  bft_wbuf_free #(
      .BASE (BASE),
      .COUNT(COUNT),
      .PTR_W(PTR_W)
  ) u_free (
      .clk        (clk),
      .rst_n      (rst_n),
      .active     (active),
      .fresh_limit(fresh_limit),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_id     (out_id),
      .free_valid (free_valid),
      .free_id    (free_id)
  );

  // shadow of the ids handed out, and how many there are
  reg [COUNT-1:0] owned_reg;
  reg [PTR_W:0] owned_count_reg;
  wire take = out_valid && out_ready;
  wire [SW-1:0] take_index = out_id - FIRST;
  wire [SW-1:0] free_index = free_id - FIRST;
  wire take_in_range = (out_id >= FIRST) && ({1'b0, out_id} < END);
  wire free_in_range = (free_id >= FIRST) && ({1'b0, free_id} < END);

  always @(posedge clk) begin
    if (!rst_n) begin
      owned_reg <= {COUNT{1'b0}};
      owned_count_reg <= {(PTR_W + 1) {1'b0}};
    end else begin
      owned_count_reg <= owned_count_reg + {{PTR_W{1'b0}}, take} - {{PTR_W{1'b0}}, free_valid};
      if (take && take_in_range) owned_reg[take_index[PTR_W-1:0]] <= 1'b1;
      if (free_valid && free_in_range) owned_reg[free_index[PTR_W-1:0]] <= 1'b0;
    end
  end

  // only an owner frees, once
  always @(*) begin
    if (free_valid) assume (free_in_range && owned_reg[free_index[PTR_W-1:0]] && owned_count_reg != 0);
  end

  // list state
  wire [SW:0] fresh = u_free.fresh_reg;
  wire [PTR_W-1:0] rd_ptr = u_free.rd_ptr_reg;
  wire [PTR_W-1:0] wr_ptr = u_free.wr_ptr_reg;
  wire [PTR_W:0] recycle_count = u_free.recycle_count_reg;
  wire fetch_valid = u_free.fetch_valid_reg;
  wire fetch_fresh = u_free.fetch_fresh_reg;
  wire [SW-1:0] fetch_id = fetch_fresh ? u_free.fetch_id_reg : u_free.recycle_data;
  wire [2:0] pf_count = u_free.u_prefetch.g_flops.count_reg;
  wire [1:0] pf_rd_ptr = u_free.u_prefetch.g_flops.rd_ptr_reg;
  wire [1:0] pf_wr_ptr = u_free.u_prefetch.g_flops.wr_ptr_reg;

  wire [SW-1:0] ram_word[0:COUNT-1];
  wire [SW-1:0] pf_word[0:3];
  genvar w;
  generate
    for (w = 0; w < COUNT; w = w + 1) begin : g_ram
      assign ram_word[w] = u_free.u_recycle.mem[w];
    end
    for (w = 0; w < 4; w = w + 1) begin : g_pf
      assign pf_word[w] = u_free.u_prefetch.g_flops.mem_reg[w];
    end
  endgenerate

  // One watched id stands for every id, because the list moves ids without
  // looking at them. It is in exactly one place: the fresh range, the recycle
  // window, the fetch register, the prefetch queue or an owner.
  reg [PTR_W-1:0] watch_reg;
  always @(posedge clk) watch_reg <= watch_reg;
  wire [SW-1:0] watch_id = FIRST + {{(SW - PTR_W) {1'b0}}, watch_reg};

  reg [3:0] places;
  integer i;
  reg [PTR_W-1:0] pos;
  reg [1:0] pf_pos;
  always @(*) begin
    places = {3'd0, owned_reg[watch_reg]};
    if ({1'b0, watch_id} >= fresh) places = places + 4'd1;
    if (fetch_valid && (fetch_id == watch_id)) places = places + 4'd1;
    for (i = 0; i < COUNT; i = i + 1) begin
      pos = rd_ptr + i[PTR_W-1:0];
      if ((i < recycle_count) && (ram_word[pos] == watch_id)) places = places + 4'd1;
    end
    for (i = 0; i < 4; i = i + 1) begin
      pf_pos = pf_rd_ptr + i[1:0];
      if ((i < pf_count) && (pf_word[pf_pos] == watch_id)) places = places + 4'd1;
    end
  end

  wire [SW+1:0] listed = {1'b0, END - fresh} + {{(SW + 1 - PTR_W) {1'b0}}, recycle_count} +
      {{(SW + 1) {1'b0}}, fetch_valid} + {{(SW - 1) {1'b0}}, pf_count};

  always @(*) begin
    if (rst_n) begin
      // The watched id is never handed out twice and is held in exactly one
      // place. With the count below, which says there are exactly as many
      // places as ids, no place can hold an id out of range either.
      if (take && out_id == watch_id) assert (!owned_reg[watch_reg]);
      assert (listed + {{(SW + 1 - PTR_W) {1'b0}}, owned_count_reg} == COUNT);
      assert (places == 4'd1);

      // pointer invariants
      assert (fresh >= FIRST && fresh <= END);
      assert (wr_ptr == rd_ptr + recycle_count[PTR_W-1:0]);
      assert (pf_wr_ptr == pf_rd_ptr + pf_count[1:0]);
      assert ({1'b0, pf_count} + {3'd0, fetch_valid} <= 4'd3);
    end
  end

endmodule
