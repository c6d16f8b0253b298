// Pipelined find-first-set over a wide vector: 64-bit groups in stage one, group pick in stage two
module bft_ffs #(
    parameter N = 1024,
    parameter IDX_W = $clog2(N),
    parameter GROUP = 64
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    input  wire [    N-1:0] in_vector,
    output reg              out_valid,
    output reg              out_found,
    output reg  [IDX_W-1:0] out_index
);

  localparam GROUPS = (N + GROUP - 1) / GROUP;
  localparam GIDX_W = (GROUPS <= 1) ? 1 : $clog2(GROUPS);
  localparam LIDX_W = $clog2(GROUP);

  // stage one: per-group any and lowest index
  reg                  s1_valid_reg;
  reg     [GROUPS-1:0] s1_any_reg;
  reg     [LIDX_W-1:0] s1_low_reg   [0:GROUPS-1];

  integer              g;
  integer              b;
  reg     [LIDX_W-1:0] low_next     [0:GROUPS-1];
  reg     [GROUPS-1:0] any_next;

  always @(*) begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      any_next[g] = 1'b0;
      low_next[g] = {LIDX_W{1'b0}};
      for (b = GROUP - 1; b >= 0; b = b - 1) begin
        if (g * GROUP + b < N) begin
          if (in_vector[g*GROUP+b]) begin
            any_next[g] = 1'b1;
            low_next[g] = b[LIDX_W-1:0];
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    s1_any_reg <= any_next;
    for (g = 0; g < GROUPS; g = g + 1) s1_low_reg[g] <= low_next[g];
  end

  // stage two: lowest occupied group
  reg [GIDX_W-1:0] group_pick;
  reg              group_found;

  always @(*) begin
    group_pick  = {GIDX_W{1'b0}};
    group_found = 1'b0;
    for (g = GROUPS - 1; g >= 0; g = g - 1) begin
      if (s1_any_reg[g]) begin
        group_pick  = g[GIDX_W-1:0];
        group_found = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_found <= 1'b0;
      out_index <= {IDX_W{1'b0}};
    end else begin
      out_valid <= s1_valid_reg;
      out_found <= group_found;
      out_index <= (GROUPS == 1) ? {{(IDX_W - LIDX_W){1'b0}}, s1_low_reg[0]}
                                 : {group_pick, s1_low_reg[group_pick]};
    end
  end

endmodule
