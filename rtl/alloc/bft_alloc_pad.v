// Allocator flush and pad control: which partial group is padded next. Host groups are padded
// while pacing stops the host and every admitted host unit has been placed. GC groups are padded
// when bft_gc asks, because a victim waits for the flips of its last relocations and no other
// victim may be left to fill the group.
`include "bft_defs.vh"

module bft_alloc_pad (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [          23:0] reg_group_timeout,
    input  wire                  flush_pad,
    input  wire                  pace_stop,
    input  wire                  host_idle,
    input  wire                  gc_pad,
    input  wire                  mj_urgent,
    input  wire                  wa_valid,
    input  wire                  wq_valid,
    input  wire [           7:0] started,
    input  wire [           7:0] padable,
    input  wire                  go,
    input  wire [`BFT_OSB_W-1:0] go_osb,
    input  wire                  go_completes,
    output wire                  pad_any,
    output reg  [`BFT_OSB_W-1:0] pad_osb
);

  localparam OSBS = 8;
  localparam MJ_INDEX = 6;

  reg [    23:0] osb_timer_reg  [0:OSBS-1];
  reg [OSBS-1:0] flush_req_reg;
  reg [     2:0] flush_hold_reg;
  reg [OSBS-1:0] pad_want;

  localparam GC_HOT = 4;
  localparam GC_COLD = 5;

  integer osb;
  always @(*) begin
    for (osb = 0; osb < OSBS; osb = osb + 1) begin
      pad_want[osb] = started[osb] && (((reg_group_timeout != 24'd0) &&
          (osb_timer_reg[osb] == 24'd0)) || flush_req_reg[osb] ||
          ((osb < GC_HOT) && pace_stop && host_idle) ||
          (((osb == GC_HOT) || (osb == GC_COLD)) && gc_pad) || ((osb == MJ_INDEX) && mj_urgent));
    end
  end

  wire [OSBS-1:0] pad_cand = pad_want & padable;

  assign pad_any = |pad_cand;

  integer pick;
  always @(*) begin
    pad_osb = {`BFT_OSB_W{1'b0}};
    for (pick = OSBS - 1; pick >= 0; pick = pick - 1) begin
      if (pad_cand[pick]) pad_osb = pick[`BFT_OSB_W-1:0];
    end
  end

  wire pad_flush_idle = (flush_hold_reg == 3'd0) && !wa_valid && !wq_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (osb = 0; osb < OSBS; osb = osb + 1) osb_timer_reg[osb] <= 24'd0;
      flush_req_reg  <= {OSBS{1'b0}};
      flush_hold_reg <= 3'd0;
    end else begin

      // flush requests hold until the units already on their way are placed
      if (flush_pad) flush_hold_reg <= 3'd7;
      else if (flush_hold_reg != 3'd0) flush_hold_reg <= flush_hold_reg - 1'b1;
      for (osb = 0; osb < OSBS; osb = osb + 1) begin
        if (flush_pad && (osb < MJ_INDEX)) flush_req_reg[osb] <= 1'b1;
        else if (!started[osb] && pad_flush_idle) flush_req_reg[osb] <= 1'b0;
        if (started[osb] && (osb_timer_reg[osb] != 24'd0))
          osb_timer_reg[osb] <= osb_timer_reg[osb] - 1'b1;
      end

      // the timer counts from the first unit of a group
      if (go) begin
        if (!started[go_osb]) osb_timer_reg[go_osb] <= reg_group_timeout;
        if (go_completes) flush_req_reg[go_osb] <= 1'b0;
      end
    end
  end

endmodule
