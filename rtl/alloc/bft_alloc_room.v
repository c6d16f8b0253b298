// Host deficit: superblocks the host streams still have to take for units already admitted.
// Each host context counts the units admitted to it and not yet placed, including replacement
// units of a failed group, and compares them with the data positions left in its open superblock.
// What does not fit is turned into whole superblocks against multiples of the latest data
// capacity, so pacing can stop the host while every admitted unit still finds a superblock.
// While every host context still has room past its pending units, a new unit needs no
// superblock at all, whichever stream it comes on. A context that no unit has used since reset
// is left out, so streams the host never writes do not hold the others back. Its first unit is
// owed a superblock like any other, so such contexts, and those with no room left and nothing
// pending, are counted for pacing on their own.
`include "bft_defs.vh"

module bft_alloc_room (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        adm_valid,
    input  wire [ 1:0] adm_osb,
    input  wire        place_valid,
    input  wire [ 1:0] place_osb,
    input  wire        retry_push,
    input  wire [ 1:0] retry_push_osb,
    input  wire        retry_pop,
    input  wire [ 1:0] retry_pop_osb,
    input  wire [23:0] room0,
    input  wire [23:0] room1,
    input  wire [23:0] room2,
    input  wire [23:0] room3,
    input  wire        cap_valid,
    input  wire [23:0] cap_units,
    output wire        host_idle,
    // no admitted unit waits for the context
    output wire [ 3:0] host_empty,
    output wire        host_fit,
    output wire [ 4:0] host_need,
    // contexts with nothing pending whose next unit owes a superblock
    output wire [ 2:0] host_owe
);

  localparam HOSTS = 4;
  localparam COUNT_W = 14;
  localparam MULTIPLES = 6;
  localparam [2:0] NEED_MAX = 3'd7;
  // Units admitted in the cycles before a count is seen, and one failed group to reprogram
  localparam [24:0] MARGIN = 25'd24;
  localparam [23:0] RETRY_ROOM = 24'd16;

  // -------------------------------------------------------------------------
  // Admitted units not yet placed, per host context
  // -------------------------------------------------------------------------
  reg [COUNT_W-1:0] pend_reg[0:HOSTS-1];
  reg [COUNT_W-1:0] total_reg;

  // The placement and the retry pop settle late in the cycle, so every count they can lead
  // to is ready before them and they only select one.
  wire total_up = adm_valid || retry_push;
  wire [COUNT_W-1:0] total_kept = total_reg + {{(COUNT_W - 1) {1'b0}}, adm_valid} +
      {{(COUNT_W - 1) {1'b0}}, retry_push};
  wire [COUNT_W-1:0] total_less1 = total_kept - {{(COUNT_W - 2) {1'b0}}, 2'd1};
  wire [COUNT_W-1:0] total_less2 = total_kept - {{(COUNT_W - 2) {1'b0}}, 2'd2};
  wire [COUNT_W-1:0] total_next = place_valid ? (retry_pop ? total_less2 : total_less1) :
      (retry_pop ? total_less1 : total_kept);
  wire total_idle = (total_reg == {COUNT_W{1'b0}}) && !total_up;

  reg [COUNT_W-1:0] pend_next[0:HOSTS-1];
  reg [        1:0] up_count;
  reg [COUNT_W-1:0] pend_sum;
  reg [COUNT_W-1:0] pend_less1;
  reg [COUNT_W-1:0] pend_less2;
  reg [COUNT_W-1:0] pend_base;
  reg [COUNT_W-1:0] pend_placed;
  reg               pop_here;

  // A STREAM_MAP commit can move a stream while its units wait, so a context may be counted
  // for a unit that lands elsewhere. Counts are cleared whenever nothing is pending at all.
  integer k;
  always @(*) begin
    for (k = 0; k < HOSTS; k = k + 1) begin
      up_count = {1'b0, adm_valid && (adm_osb == k[1:0])} +
          {1'b0, retry_push && (retry_push_osb == k[1:0])};
      pend_sum = pend_reg[k] + {{(COUNT_W - 2) {1'b0}}, up_count};
      pend_less1 = (pend_sum != {COUNT_W{1'b0}}) ? pend_sum - 1'b1 : {COUNT_W{1'b0}};
      pend_less2 = (pend_sum > {{(COUNT_W - 2) {1'b0}}, 2'd1}) ?
          pend_sum - {{(COUNT_W - 2) {1'b0}}, 2'd2} : {COUNT_W{1'b0}};
      pop_here = retry_pop && (retry_pop_osb == k[1:0]);
      pend_base = pop_here ? pend_less1 : pend_sum;
      pend_placed = pop_here ? pend_less2 : pend_less1;
      if (place_valid) pend_next[k] = (place_osb == k[1:0]) ? pend_placed : pend_base;
      else if (total_idle && !retry_pop) pend_next[k] = {COUNT_W{1'b0}};
      else pend_next[k] = pend_base;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      total_reg <= {COUNT_W{1'b0}};
      for (k = 0; k < HOSTS; k = k + 1) pend_reg[k] <= {COUNT_W{1'b0}};
    end else begin
      total_reg <= total_next;
      for (k = 0; k < HOSTS; k = k + 1) pend_reg[k] <= pend_next[k];
    end
  end

  // -------------------------------------------------------------------------
  // Multiples of the data capacity, one add per stage
  // -------------------------------------------------------------------------
  reg [23:0] cap_reg;
  reg [24:0] multiple_reg[1:MULTIPLES];

  always @(posedge clk) begin
    if (!rst_n) cap_reg <= 24'd0;
    else if (cap_valid) cap_reg <= (cap_units > RETRY_ROOM) ? cap_units - RETRY_ROOM : 24'd0;
  end

  integer m;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (m = 1; m <= MULTIPLES; m = m + 1) multiple_reg[m] <= 25'd0;
    end else begin
      multiple_reg[1] <= {1'b0, cap_reg};
      for (m = 2; m <= MULTIPLES; m = m + 1) multiple_reg[m] <= multiple_reg[m-1] + {1'b0, cap_reg};
    end
  end

  // -------------------------------------------------------------------------
  // Excess over the room left, then whole superblocks, then the sum
  // -------------------------------------------------------------------------
  wire [23:0] room[0:HOSTS-1];
  assign room[0] = room0;
  assign room[1] = room1;
  assign room[2] = room2;
  assign room[3] = room3;

  reg     [     25:0] excess_reg  [0:HOSTS-1];
  reg     [      2:0] need_reg    [0:HOSTS-1];
  reg     [      2:0] need        [0:HOSTS-1];
  reg     [      4:0] sum_reg;
  reg     [HOSTS-1:0] owe_reg;
  reg     [      2:0] owe_sum_reg;
  reg                 fit_reg;
  reg     [HOSTS-1:0] used_reg;
  wire    [HOSTS-1:0] short_now;

  // A context with nothing pending needs nothing, whatever the margin says
  integer             h;
  integer             step;
  always @(*) begin
    for (h = 0; h < HOSTS; h = h + 1) begin
      need[h] = 3'd0;
      if (!excess_reg[h][25] && (excess_reg[h] != 26'd0) && (pend_reg[h] != {COUNT_W{1'b0}})) begin
        need[h] = (cap_reg == 24'd0) ? NEED_MAX : 3'd1;
        for (step = 1; step <= MULTIPLES; step = step + 1) begin
          if ((cap_reg != 24'd0) && (excess_reg[h][24:0] > multiple_reg[step]))
            need[h] = need[h] + 3'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (h = 0; h < HOSTS; h = h + 1) begin
        excess_reg[h] <= 26'd0;
        need_reg[h]   <= 3'd0;
      end
      sum_reg     <= 5'd0;
      owe_reg     <= {HOSTS{1'b0}};
      owe_sum_reg <= 3'd0;
      fit_reg     <= 1'b0;
      used_reg    <= {HOSTS{1'b0}};
    end else begin
      if (adm_valid) used_reg[adm_osb] <= 1'b1;
      for (h = 0; h < HOSTS; h = h + 1) begin
        excess_reg[h] <= {1'b0, {(25 - COUNT_W) {1'b0}}, pend_reg[h]} + {1'b0, MARGIN} -
            {2'd0, room[h]};
        need_reg[h] <= need[h];
        // Staged with need_reg, so a unit that lands in such a context moves it from one count
        // to the other in the same cycle. A context no unit has used yet counts too.
        owe_reg[h] <= !excess_reg[h][25] && (excess_reg[h] != 26'd0) &&
            (pend_reg[h] == {COUNT_W{1'b0}});
      end
      sum_reg <= {2'd0, need_reg[0]} + {2'd0, need_reg[1]} + {2'd0, need_reg[2]} +
          {2'd0, need_reg[3]};
      owe_sum_reg <= {2'd0, owe_reg[0]} + {2'd0, owe_reg[1]} + {2'd0, owe_reg[2]} +
          {2'd0, owe_reg[3]};
      fit_reg <= (short_now == {HOSTS{1'b0}});
    end
  end

  genvar g;
  generate
    for (g = 0; g < HOSTS; g = g + 1) begin : g_short
      assign short_now[g] = used_reg[g] && !excess_reg[g][25];
    end
  endgenerate

  assign host_need = sum_reg;
  assign host_owe  = owe_sum_reg;
  assign host_idle = (total_reg == {COUNT_W{1'b0}});

  genvar e;
  generate
    for (e = 0; e < HOSTS; e = e + 1) begin : g_empty
      assign host_empty[e] = (pend_reg[e] == {COUNT_W{1'b0}});
    end
  endgenerate
  assign host_fit = fit_reg;

endmodule
