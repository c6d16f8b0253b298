// Allocator flush and pad control: which partial group is padded next. Host and map/journal
// groups are padded on GROUP_TIMEOUT, a host group only while no admitted unit waits for its
// context, and host groups also on FLUSH and while pacing stops the host with every admitted
// host unit placed. GC groups are padded only when bft_gc asks, once no
// relocation is on its way, because a padded GC group costs free space that the victim has not
// yet given back.
`include "bft_defs.vh"

module bft_alloc_pad (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [          23:0] reg_group_timeout,
    input  wire                  flush_pad,
    input  wire                  pace_stop,
    input  wire                  host_idle,
    // no admitted unit waits for the host context
    input  wire [           3:0] host_empty,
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
  reg [OSBS-1:0] timer_zero_reg;
  reg [OSBS-1:0] flush_req_reg;
  reg [     2:0] flush_hold_reg;
  reg [OSBS-1:0] pad_want;
  reg            timeout_on_reg;
  reg            host_pad_reg;
  reg            gc_pad_reg;
  reg            mj_pad_reg;
  reg [     3:0] empty_reg;

  // The timer load at the first unit of a group is applied a cycle late, because go settles
  // too late in the cycle to steer 192 timer bits. Until then the loaded value stands in for
  // the timer. Zero flags of both are kept in flops, so pad_want needs no compare. Whether
  // go started the group is decided a cycle late too, from the started flags of its cycle, and
  // so is the flush clear of a completed group.
  reg            go_reg;
  reg            done_reg;
  reg [OSBS-1:0] started_reg;
  reg [     2:0] load_osb_reg;
  reg [    23:0] load_value_reg;
  reg            load_zero_reg;
  reg [OSBS-1:0] timer_zero;
  reg [    23:0] timer_now      [0:OSBS-1];
  reg [    23:0] timer_next     [0:OSBS-1];

  localparam GC_HOT = 4;
  localparam GC_COLD = 5;

  // the timer counts from the first unit of a group
  wire load_now = go_reg && !started_reg[load_osb_reg];

  integer osb;
  always @(*) begin
    for (osb = 0; osb < OSBS; osb = osb + 1) begin
      timer_zero[osb] = (load_now && (load_osb_reg == osb[2:0])) ? load_zero_reg :
          timer_zero_reg[osb];
      if ((osb == GC_HOT) || (osb == GC_COLD)) pad_want[osb] = started[osb] && gc_pad_reg;
      else if (osb < GC_HOT)
        pad_want[osb] = started[osb] && ((timeout_on_reg && timer_zero[osb] &&
            empty_reg[osb%GC_HOT]) || flush_req_reg[osb] || host_pad_reg);
      else
        pad_want[osb] = started[osb] && ((timeout_on_reg && timer_zero[osb]) ||
            flush_req_reg[osb] || ((osb == MJ_INDEX) && mj_pad_reg));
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

  always @(*) begin
    for (osb = 0; osb < OSBS; osb = osb + 1) begin
      timer_now[osb] = (load_now && (load_osb_reg == osb[2:0])) ? load_value_reg :
          osb_timer_reg[osb];
      timer_next[osb] = (started[osb] && (timer_now[osb] != 24'd0)) ? timer_now[osb] - 1'b1 :
          timer_now[osb];
    end
  end

  // Pad reasons are taken from flops, because they arrive late from other units and the pick
  // steers the cursor registers of every stream. A pad a cycle late only issues a partial group
  // a cycle later.
  always @(posedge clk) begin
    if (!rst_n) begin
      timeout_on_reg <= 1'b0;
      host_pad_reg   <= 1'b0;
      gc_pad_reg     <= 1'b0;
      mj_pad_reg     <= 1'b0;
      empty_reg      <= 4'd0;
    end else begin
      timeout_on_reg <= (reg_group_timeout != 24'd0);
      host_pad_reg   <= pace_stop && host_idle;
      gc_pad_reg     <= gc_pad;
      mj_pad_reg     <= mj_urgent;
      empty_reg      <= host_empty;
    end
  end

  always @(posedge clk) begin
    started_reg    <= started;
    load_osb_reg   <= go_osb;
    load_value_reg <= reg_group_timeout;
    load_zero_reg  <= (reg_group_timeout == 24'd0);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (osb = 0; osb < OSBS; osb = osb + 1) osb_timer_reg[osb] <= 24'd0;
      timer_zero_reg <= {OSBS{1'b1}};
      go_reg         <= 1'b0;
      done_reg       <= 1'b0;
      flush_req_reg  <= {OSBS{1'b0}};
      flush_hold_reg <= 3'd0;
    end else begin

      // flush requests hold until the units already on their way are placed
      if (flush_pad) flush_hold_reg <= 3'd7;
      else if (flush_hold_reg != 3'd0) flush_hold_reg <= flush_hold_reg - 1'b1;
      go_reg   <= go;
      done_reg <= go && go_completes;
      for (osb = 0; osb < OSBS; osb = osb + 1) begin
        // A FLUSH needs no GC unit to be durable, so it pads host groups only.
        if (flush_pad && (osb < GC_HOT)) flush_req_reg[osb] <= 1'b1;
        else if (!started[osb] && pad_flush_idle) flush_req_reg[osb] <= 1'b0;
        osb_timer_reg[osb]  <= timer_next[osb];
        timer_zero_reg[osb] <= (timer_next[osb] == 24'd0);
      end

      // a flush that arrives in the cycle after the completion is kept
      if (done_reg && !flush_pad) flush_req_reg[load_osb_reg] <= 1'b0;
    end
  end

endmodule
