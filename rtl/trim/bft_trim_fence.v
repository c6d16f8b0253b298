// Command fence for namespace unmaps. We keep one bit per tag for every
// command accepted on s_cmd and not yet completed on m_cpl. A fence copies
// that set when it starts and clears once every copied command has completed,
// so a namespace unmap never passes a map operation of an older command.
`include "bft_defs.vh"

module bft_trim_fence (
    input wire clk,
    input wire rst_n,

    // host command acceptances and completions, as seen at the block ports
    input wire                  cmd_valid,
    input wire                  cmd_ready,
    input wire [`BFT_TAG_W-1:0] cmd_tag,
    input wire                  cpl_valid,
    input wire                  cpl_ready,
    input wire [`BFT_CPL_W-1:0] cpl_data,

    input  wire start,
    output wire clear
);

  localparam TAGS = 1 << `BFT_TAG_W;
  localparam PARTS = 32;
  localparam PART_W = TAGS / PARTS;

  // a command completes with its DONE (but a DUP_TAG DONE belongs to the
  // refused copy, not to the command in flight) or its last READ_UNIT
  wire accept = cmd_valid && cmd_ready;
  wire [3:0] cpl_type = cpl_data[`BFT_CPL_TYPE];
  wire finish = cpl_valid && cpl_ready &&
      (((cpl_type == `BFT_CPLT_DONE) && (cpl_data[`BFT_CPL_STATUS] != `BFT_ST_DUP_TAG)) ||
       ((cpl_type == `BFT_CPLT_UNIT) && cpl_data[`BFT_CPL_LAST]));
  wire [`BFT_TAG_W-1:0] finish_tag = cpl_data[`BFT_CPL_TAG];

  // The handshakes are registered before the tag decode, because the block's readies
  // settle late in the cycle. A start copies the set as it will be after the registered
  // acceptance, so it still covers every command accepted before it.
  reg accept_reg;
  reg finish_reg;
  reg [`BFT_TAG_W-1:0] accept_tag_reg;
  reg [`BFT_TAG_W-1:0] finish_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      accept_reg <= 1'b0;
      finish_reg <= 1'b0;
    end else begin
      accept_reg <= accept;
      finish_reg <= finish;
    end
  end

  always @(posedge clk) begin
    if (accept) accept_tag_reg <= cmd_tag;
    if (finish) finish_tag_reg <= finish_tag;
  end

  reg [TAGS-1:0] inflight_reg;
  reg [TAGS-1:0] older_reg;
  wire [TAGS-1:0] finish_mask = finish_reg ? ({{(TAGS - 1) {1'b0}}, 1'b1} << finish_tag_reg) :
                                             {TAGS{1'b0}};
  wire [TAGS-1:0] accept_mask = accept_reg ? ({{(TAGS - 1) {1'b0}}, 1'b1} << accept_tag_reg) :
                                             {TAGS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      inflight_reg <= {TAGS{1'b0}};
      older_reg    <= {TAGS{1'b0}};
    end else begin
      inflight_reg <= (inflight_reg & ~finish_mask) | accept_mask;
      if (start) older_reg <= (inflight_reg | accept_mask) & ~finish_mask;
      else older_reg <= older_reg & ~finish_mask;
    end
  end

  // emptiness in two registered steps; older bits only clear after the
  // start, so a stale answer is never wrong once the start has passed them
  reg [PARTS-1:0] part_any_reg;
  reg any_reg;
  reg [1:0] age_reg;
  reg busy_reg;
  integer p;

  always @(posedge clk) begin
    for (p = 0; p < PARTS; p = p + 1) part_any_reg[p] <= |older_reg[p*PART_W+:PART_W];
    any_reg <= |part_any_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
      age_reg  <= 2'd0;
    end else if (start) begin
      busy_reg <= 1'b1;
      age_reg  <= 2'd0;
    end else if (busy_reg) begin
      if (age_reg != 2'd3) age_reg <= age_reg + 2'd1;
      else if (!any_reg) busy_reg <= 1'b0;
    end
  end

  assign clear = !busy_reg;

  // only the type, status, last flag and tag of a record matter here
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_cpl = &{cpl_data[54:50], cpl_data[39:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
