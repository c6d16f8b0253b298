// Background unmap of removed namespace ranges. We take the lowest namespace
// whose entry is flagged unmapping, walk its range [size, end) one extent at a
// time through its extent table entries, and hand each piece to bft_trim, the
// first piece of a namespace with the fence flag so that it waits for every
// older command. When every piece is done the control side is asked to
// release the range, which journals the release and frees the extents.
`include "bft_defs.vh"

module bft_cfg_unmap (
    input wire clk,
    input wire rst_n,

    input wire enable,

    // namespaces flagged unmapping in the active bank, and the entry of one
    input  wire [`BFT_NAMESPACES-1:0] pending,
    output wire [      `BFT_NS_W-1:0] ns,
    input  wire [     `BFT_LBA_W-1:0] ns_size,
    input  wire [  `BFT_EXTENT_W-1:0] ns_base,
    input  wire [     `BFT_LBA_W-1:0] ns_end,
    input  wire                       table_change,

    // extent table read, data the cycle after the grant
    output wire                     ext_rd_valid,
    input  wire                     ext_rd_grant,
    output wire [`BFT_EXTENT_W-1:0] ext_rd_index,
    input  wire [`BFT_EXTENT_W-1:0] ext_rd_extent,

    // pieces to bft_trim
    output wire                  nsq_valid,
    input  wire                  nsq_ready,
    output wire [`BFT_GMI_W-1:0] nsq_gmi,
    output wire [          20:0] nsq_count,
    output wire                  nsq_fence,
    input  wire                  nsdone_valid,

    // release by the control side
    output wire                 release_valid,
    input  wire                 release_ready,
    output wire [`BFT_NS_W-1:0] release_ns
);

  localparam EXT_W = `BFT_EXTENT_W;
  localparam SHIFT = `BFT_EXTENT_SHIFT;
  localparam NS = `BFT_NAMESPACES;

  localparam [2:0] U_IDLE = 3'd0;
  localparam [2:0] U_LOAD = 3'd1;
  localparam [2:0] U_READ = 3'd2;
  localparam [2:0] U_DATA = 3'd3;
  localparam [2:0] U_SEND = 3'd4;
  localparam [2:0] U_WAIT = 3'd5;
  localparam [2:0] U_RELEASE = 3'd6;

  reg [2:0] state_reg;
  reg [`BFT_NS_W-1:0] ns_reg;
  reg [`BFT_LBA_W-1:0] cursor_reg;
  reg [`BFT_LBA_W-1:0] end_reg;
  reg [`BFT_GMI_W-1:0] gmi_reg;
  reg [20:0] count_reg;
  reg [`BFT_LBA_W-1:0] stop_reg;
  reg fence_reg;
  reg [12:0] outstanding_reg;
  reg [EXT_W-1:0] index_reg;
  reg index_fresh_reg;

  // lowest pending namespace
  reg [`BFT_NS_W-1:0] pick;
  integer n;
  always @(*) begin
    pick = {`BFT_NS_W{1'b0}};
    for (n = NS - 1; n >= 0; n = n - 1) begin
      if (pending[n]) pick = n[`BFT_NS_W-1:0];
    end
  end

  // end of the current piece: the range end or the next extent boundary
  wire [`BFT_LBA_W-1:0] boundary = {cursor_reg[`BFT_LBA_W-1:SHIFT] + 1'b1, {SHIFT{1'b0}}};
  wire boundary_wraps = (cursor_reg[`BFT_LBA_W-1:SHIFT] == {(`BFT_LBA_W - SHIFT) {1'b1}});
  wire [`BFT_LBA_W-1:0] stop = (boundary_wraps || (end_reg < boundary)) ? end_reg : boundary;

  wire send_fire = (state_reg == U_SEND) && nsq_ready;
  wire last_piece = (stop_reg == end_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= U_IDLE;
      ns_reg    <= {`BFT_NS_W{1'b0}};
      fence_reg <= 1'b0;
    end else begin
      case (state_reg)
        U_IDLE: begin
          if (enable && (pending != {NS{1'b0}})) begin
            ns_reg    <= pick;
            state_reg <= U_LOAD;
          end
        end
        U_LOAD: begin
          fence_reg <= 1'b1;
          state_reg <= U_READ;
        end
        U_READ: if (ext_rd_valid && ext_rd_grant) state_reg <= U_DATA;
        U_DATA: state_reg <= U_SEND;
        U_SEND: begin
          if (nsq_ready) begin
            fence_reg <= 1'b0;
            state_reg <= last_piece ? U_WAIT : U_READ;
          end
        end
        U_WAIT: begin
          if (outstanding_reg == 13'd0) state_reg <= U_RELEASE;
        end
        U_RELEASE: if (release_ready) state_reg <= U_IDLE;
        default: state_reg <= U_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (state_reg == U_LOAD) begin
      cursor_reg <= ns_size;
      end_reg    <= ns_end;
    end
    if (ext_rd_valid && ext_rd_grant) stop_reg <= stop;
    if (state_reg == U_DATA) begin
      gmi_reg   <= {ext_rd_extent, cursor_reg[SHIFT-1:0]};
      count_reg <= stop_reg[20:0] - cursor_reg[20:0];
    end
    if (send_fire) cursor_reg <= stop_reg;
  end

  // The extent read address is registered, because the namespace select and
  // the add would otherwise reach the 32 snapshot macro pins in one cycle.
  // The base is taken live (a compaction can move the list while the unmap
  // runs), so a read waits for an address computed after the last change of
  // the namespace table or the bank.
  always @(posedge clk) begin
    index_reg <= ns_base + cursor_reg[SHIFT+EXT_W-1:SHIFT];
  end

  always @(posedge clk) begin
    if (!rst_n) index_fresh_reg <= 1'b0;
    else index_fresh_reg <= (state_reg == U_READ) && !table_change;
  end

  // pieces handed over and not yet done
  always @(posedge clk) begin
    if (!rst_n) outstanding_reg <= 13'd0;
    else if (send_fire && !nsdone_valid) outstanding_reg <= outstanding_reg + 1'b1;
    else if (!send_fire && nsdone_valid) outstanding_reg <= outstanding_reg - 1'b1;
  end

  assign ns            = ns_reg;
  assign ext_rd_valid  = (state_reg == U_READ) && index_fresh_reg;
  assign ext_rd_index  = index_reg;
  assign nsq_valid     = (state_reg == U_SEND);
  assign nsq_gmi       = gmi_reg;
  assign nsq_count     = count_reg;
  assign nsq_fence     = fence_reg;
  assign release_valid = (state_reg == U_RELEASE);
  assign release_ns    = ns_reg;

endmodule
