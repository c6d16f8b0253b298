// Config snapshot port. A request for a namespace entry, an unmapping end,
// the GC_TUNE values, the retired-die mask or the stream map is answered from
// flops of the active bank. A request for
// an extent table entry reads the snapshot copy of the extent RAM together
// with the clean mark of the extent with the same number, once the extent read
// port and the mark RAM are free. After each answer we wait for valid to drop,
// so one valid period gets one answer.
`include "bft_defs.vh"

module bft_cfg_snap (
    input wire clk,
    input wire rst_n,

    input  wire        csnap_valid,
    input  wire [11:0] csnap_addr,
    output wire        csnap_done,
    output wire [63:0] csnap_data,

    // namespace entry of the active bank, combinational
    output wire [`BFT_NS_W-1:0] ns_index,
    input  wire [         63:0] ns_entry,
    input  wire [         31:0] ns_end,
    input  wire [         63:0] gc_entry,
    input  wire [`BFT_DIES-1:0] retired_entry,
    input  wire [         31:0] smap_entry,

    // extent table entry of the active bank, data the cycle after the read
    input  wire                     ext_free,
    output wire                     ext_rd_en,
    output wire [`BFT_EXTENT_W-1:0] ext_rd_index,
    input  wire [`BFT_EXTENT_W-1:0] ext_rd_extent,

    // clean mark, data the cycle after the grant
    output wire                     mark_rd_valid,
    input  wire                     mark_rd_ready,
    output wire [`BFT_EXTENT_W-1:0] mark_rd_extent,
    input  wire [             10:0] mark_rd_mark
);

  localparam EXT_W = `BFT_EXTENT_W;

  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_READ = 3'd1;
  localparam [2:0] S_DATA = 3'd2;
  localparam [2:0] S_GAP = 3'd3;

  reg [2:0] state_reg;
  reg [EXT_W-1:0] index_reg;
  reg done_reg;
  reg [63:0] data_reg;

  // addresses 32 to 2,079 are extent table entries; anything above reads zero
  wire [11:0] ext_offset = csnap_addr - 12'd32;
  wire is_ns = (csnap_addr[11:5] == 7'd0);
  wire is_ext = !is_ns && !ext_offset[11];
  localparam [11:0] UNMAP_BASE = `BFT_CSNAP_UNMAP;
  wire is_end = (csnap_addr[11:5] == UNMAP_BASE[11:5]);
  wire is_gc = (csnap_addr == `BFT_CSNAP_GC);
  wire is_retired = (csnap_addr == `BFT_CSNAP_RETIRED);
  localparam [11:0] SMAP_ADDR = `BFT_CSNAP_RETIRED + 12'd1;
  wire is_smap = (csnap_addr == SMAP_ADDR);
  reg [63:0] flop_answer;

  always @(*) begin
    if (is_ns) flop_answer = ns_entry;
    else if (is_end) flop_answer = {32'd0, ns_end};
    else if (is_gc) flop_answer = gc_entry;
    else if (is_retired) flop_answer = retired_entry;
    else if (is_smap) flop_answer = {32'd0, smap_entry};
    else flop_answer = 64'd0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= S_IDLE;
      done_reg  <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      case (state_reg)
        S_IDLE: begin
          if (csnap_valid) begin
            if (is_ext) begin
              state_reg <= S_READ;
            end else begin
              done_reg  <= 1'b1;
              state_reg <= S_GAP;
            end
          end
        end
        S_READ:  if (ext_free && mark_rd_ready) state_reg <= S_DATA;
        S_DATA: begin
          done_reg  <= 1'b1;
          state_reg <= S_GAP;
        end
        S_GAP:   if (!csnap_valid) state_reg <= S_IDLE;
        default: state_reg <= S_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if ((state_reg == S_IDLE) && csnap_valid) begin
      index_reg <= ext_offset[EXT_W-1:0];
      data_reg  <= flop_answer;
    end
    if (state_reg == S_DATA) data_reg <= {21'd0, mark_rd_mark, 21'd0, ext_rd_extent};
  end

  assign ns_index       = csnap_addr[`BFT_NS_W-1:0];
  assign ext_rd_en      = (state_reg == S_READ) && ext_free && mark_rd_ready;
  assign ext_rd_index   = index_reg;
  assign mark_rd_valid  = (state_reg == S_READ) && ext_free;
  assign mark_rd_extent = index_reg;
  assign csnap_done     = done_reg;
  assign csnap_data     = data_reg;

endmodule
