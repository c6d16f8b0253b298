// Deep synchronous FIFO on a two-port RAM with a two-entry output buffer, first-word fall-through
module bft_fifo_ram #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 1024,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              s_valid,
    output wire              s_ready,
    input  wire [ WIDTH-1:0] s_data,
    output wire              m_valid,
    input  wire              m_ready,
    output wire [ WIDTH-1:0] m_data,
    output wire [ADDR_W+1:0] count
);

  // entries held anywhere: RAM, read in flight and output buffer
  reg  [ADDR_W+1:0] total_reg;
  reg  [  ADDR_W:0] ram_count_reg;
  reg  [ADDR_W-1:0] wr_ptr_reg;
  reg  [ADDR_W-1:0] rd_ptr_reg;
  reg               read_pending_reg;

  wire              push = s_valid && s_ready;
  wire              pop = m_valid && m_ready;
  wire [ WIDTH-1:0] ram_rdata;
  wire [       1:0] out_count;

  // read ahead only while the output buffer has room for the data in flight
  wire              room = (out_count + {1'b0, read_pending_reg}) < 2'd2;
  wire              read = (ram_count_reg != {(ADDR_W + 1) {1'b0}}) && (room || pop);

  assign s_ready = (total_reg < DEPTH[ADDR_W+1:0]);
  assign count   = total_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      total_reg        <= {(ADDR_W + 2) {1'b0}};
      ram_count_reg    <= {(ADDR_W + 1) {1'b0}};
      wr_ptr_reg       <= {ADDR_W{1'b0}};
      rd_ptr_reg       <= {ADDR_W{1'b0}};
      read_pending_reg <= 1'b0;
    end else begin
      if (push && !pop) total_reg <= total_reg + 1'b1;
      else if (pop && !push) total_reg <= total_reg - 1'b1;
      if (push && !read) ram_count_reg <= ram_count_reg + 1'b1;
      else if (read && !push) ram_count_reg <= ram_count_reg - 1'b1;
      if (push) wr_ptr_reg <= wr_ptr_reg + 1'b1;
      if (read) rd_ptr_reg <= rd_ptr_reg + 1'b1;
      read_pending_reg <= read;
    end
  end

  bft_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .rd_en  (read),
      .rd_addr(rd_ptr_reg),
      .rd_data(ram_rdata),
      .wr_en  (push),
      .wr_addr(wr_ptr_reg),
      .wr_data(s_data)
  );

  // two-entry output buffer
  reg  [WIDTH-1:0] out_data_reg                 [0:1];
  reg              out_wr_reg;
  reg              out_rd_reg;
  reg  [      1:0] out_count_reg;
  wire             out_pop = m_valid && m_ready;

  assign out_count = out_count_reg;
  assign m_valid   = (out_count_reg != 2'd0);
  assign m_data    = out_data_reg[out_rd_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      out_wr_reg    <= 1'b0;
      out_rd_reg    <= 1'b0;
      out_count_reg <= 2'd0;
    end else begin
      if (read_pending_reg) out_wr_reg <= !out_wr_reg;
      if (out_pop) out_rd_reg <= !out_rd_reg;
      if (read_pending_reg && !out_pop) out_count_reg <= out_count_reg + 2'd1;
      else if (out_pop && !read_pending_reg) out_count_reg <= out_count_reg - 2'd1;
    end
  end

  always @(posedge clk) begin
    if (read_pending_reg) out_data_reg[out_wr_reg] <= ram_rdata;
  end

endmodule
