// Write-buffer slot free list: fresh ids after reset, then recycled ids in free order
`include "bft_defs.vh"

module bft_wbuf_free #(
    parameter BASE  = 0,
    parameter COUNT = 4096,
    parameter PTR_W = 12
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   active,
    input  wire [  `BFT_SLOT_W:0] fresh_limit,
    output wire                   out_valid,
    input  wire                   out_ready,
    output wire [`BFT_SLOT_W-1:0] out_id,
    input  wire                   free_valid,
    input  wire [`BFT_SLOT_W-1:0] free_id
);

  localparam PREFETCH = 4;
  localparam integer LAST = BASE + COUNT;
  localparam [`BFT_SLOT_W:0] FIRST = BASE[`BFT_SLOT_W:0];
  localparam [`BFT_SLOT_W:0] END = LAST[`BFT_SLOT_W:0];

  // Fresh ids cover the range after reset, so nothing has to be written
  // into the recycle RAM before the first slot is handed out.
  reg [`BFT_SLOT_W:0] fresh_reg;
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [PTR_W:0] recycle_count_reg;
  reg fetch_valid_reg;
  reg fetch_fresh_reg;
  reg [`BFT_SLOT_W-1:0] fetch_id_reg;

  wire [`BFT_SLOT_W-1:0] recycle_data;
  wire [2:0] prefetch_count;
  // The room check keeps the prefetch queue from filling.
  /* verilator lint_off UNUSEDSIGNAL */
  wire prefetch_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  wire fresh_left = (fresh_reg != END);
  wire fresh_ready = (fresh_reg < fresh_limit);
  wire room = ({1'b0, prefetch_count} + {3'b000, fetch_valid_reg}) < (PREFETCH - 1);
  wire fetch_fresh = active && room && fresh_left && fresh_ready;
  wire fetch_recycle = active && room && !fresh_left && (recycle_count_reg != 0);
  wire fetch = fetch_fresh || fetch_recycle;

  bft_ram_1r1w #(
      .WIDTH(`BFT_SLOT_W),
      .DEPTH(1 << PTR_W)
  ) u_recycle (
      .clk    (clk),
      .rd_en  (fetch_recycle),
      .rd_addr(rd_ptr_reg),
      .rd_data(recycle_data),
      .wr_en  (free_valid),
      .wr_addr(wr_ptr_reg),
      .wr_data(free_id)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      fresh_reg         <= FIRST;
      wr_ptr_reg        <= {PTR_W{1'b0}};
      rd_ptr_reg        <= {PTR_W{1'b0}};
      recycle_count_reg <= {(PTR_W + 1) {1'b0}};
      fetch_valid_reg   <= 1'b0;
      fetch_fresh_reg   <= 1'b0;
    end else begin
      fetch_valid_reg <= fetch;
      fetch_fresh_reg <= fetch_fresh;
      if (fetch_fresh) fresh_reg <= fresh_reg + 1'b1;
      if (fetch_recycle) rd_ptr_reg <= rd_ptr_reg + 1'b1;
      if (free_valid) wr_ptr_reg <= wr_ptr_reg + 1'b1;
      if (free_valid && !fetch_recycle) recycle_count_reg <= recycle_count_reg + 1'b1;
      else if (!free_valid && fetch_recycle) recycle_count_reg <= recycle_count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (fetch_fresh) fetch_id_reg <= fresh_reg[`BFT_SLOT_W-1:0];
  end

  // prefetched ids
  bft_fifo #(
      .WIDTH(`BFT_SLOT_W),
      .DEPTH(PREFETCH)
  ) u_prefetch (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fetch_valid_reg),
      .s_ready(prefetch_ready),
      .s_data (fetch_fresh_reg ? fetch_id_reg : recycle_data),
      .m_valid(out_valid),
      .m_ready(out_ready),
      .m_data (out_id),
      .count  (prefetch_count)
  );

endmodule
