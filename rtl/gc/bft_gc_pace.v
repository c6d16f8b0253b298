// Host write pacing and pool floors. Pacing looks at the free count less the superblocks that
// host units already admitted still have to take, so an admitted unit never waits for a
// superblock that GC must free first. Above the low watermark the host runs free. Between the
// reserve and low each relocated unit earns host credits by the free fraction of its victim,
// taken from a constant table in sixteenths, so no divide is needed. At the reserve the host
// stops, except for units that fit in the open host superblocks, and once it has been held
// back for a while bft_alloc is asked to pad its partial groups.
`include "bft_defs.vh"

module bft_gc_pace (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [              6:0] reg_geom_dies,
    input  wire [              2:0] reg_geom_planes,
    input  wire [             11:0] reg_geom_pages,
    input  wire [              7:0] gc_low,
    input  wire [              7:0] gc_high,
    input  wire [              7:0] gc_reserve,
    input  wire [      `BFT_SB_W:0] sbt_free_count,
    input  wire [              4:0] host_need,
    // host contexts with nothing pending whose next unit owes a superblock
    input  wire [              2:0] host_owe,
    // every host stream in use has room for one more unit in its open superblock
    input  wire                     host_fit,
    // the map/journal stream holds its next superblock already
    input  wire                     mj_parked,
    // victim selection, for the earn rate
    input  wire                     vic_valid,
    input  wire                     vic_slot,
    input  wire [             23:0] vic_count,
    // relocated units and host spending
    input  wire                     placed_valid,
    input  wire                     placed_victim,
    // no victim in flight, so nothing can earn credits
    input  wire                     gc_idle,
    // GC found no victim worth relocating
    input  wire                     gc_starved,
    input  wire                     pace_spend,
    // a host unit waits for admission and nothing but pacing holds it
    input  wire                     pace_wait,
    output wire                     pace_allow,
    output wire                     pace_stop,
    output wire [      `BFT_SB_W:0] floor_host,
    output wire [      `BFT_SB_W:0] floor_gc,
    output wire                     gc_run,
    // the pool can still give each GC stream its next superblock and leave one over
    output wire                     gc_room_two,
    // a drain victim waits to start
    input  wire                     drain_wait,
    // a drain victim may start: the pool stays above the reserve if it takes a superblock
    output wire                     drain_room,
    // least number of units an ordinary victim must free
    output wire [`BFT_VCOUNT_W-1:0] min_gain,
    // nominal superblock capacity
    output wire [`BFT_VCOUNT_W-1:0] full_gain,
    output reg                      ev_stall
);

  // Host takes only serve units already admitted, and stop at one free superblock, which is
  // kept for the map/journal stream. GC takes leave every superblock the host still owes to
  // admitted units, so the host never waits on GC for a unit it took in, and the last one
  // unless the map/journal stream already holds its next superblock.
  localparam [`BFT_SB_W:0] FLOOR_HOST = 1;
  localparam [`BFT_SB_W:0] FLOOR_GC = 1;
  localparam [7:0] RESERVE_MIN = 8'd2;
  localparam CREDIT_W = 16;
  localparam UNIT_CREDIT = 16;
  localparam STALL_W = 10;

  // -------------------------------------------------------------------------
  // Watermarks, kept above the floors. Low stays at least two above the reserve, so
  // there is always a band of one superblock in which the host runs on credits
  // instead of stopping.
  // -------------------------------------------------------------------------
  reg [7:0] reserve_reg;
  reg [8:0] low_reg;
  reg [9:0] high_reg;
  reg [`BFT_SB_W:0] floor_gc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      reserve_reg  <= 8'd3;
      low_reg      <= 9'd8;
      high_reg     <= 10'd12;
      floor_gc_reg <= FLOOR_GC;
    end else begin
      reserve_reg <= (gc_reserve > RESERVE_MIN) ? gc_reserve : RESERVE_MIN;
      floor_gc_reg <= {{(`BFT_SB_W - 4) {1'b0}}, host_need} + {{`BFT_SB_W{1'b0}}, !mj_parked};
      low_reg <= ({1'b0, gc_low} > {1'b0, reserve_reg} + 1'b1) ? {1'b0, gc_low} : {1'b0, reserve_reg} + 9'd2;
      high_reg <= ({2'd0, gc_high} > {1'b0, low_reg}) ? {2'd0, gc_high} : {1'b0, low_reg} + 1'b1;
    end
  end

  reg above_low_reg;
  reg above_reserve_reg;
  reg above_floor_reg;
  reg room_two_reg;
  reg run_reg;
  reg owe_safe_reg;
  reg drain_room_reg;
  reg drain_hold_reg;

  // Free count less what the host still owes. A successor that the map/journal stream already
  // holds is its reserve, which counts inside the GC_TUNE reserve as if it were still free.
  reg [11:0] free_count;
  wire [11:0] pool_count = {1'b0, sbt_free_count};
  wire [11:0] held_count = pool_count + {11'd0, mj_parked};
  wire [11:0] owed_count = {7'd0, host_need};

  always @(posedge clk) begin
    if (!rst_n) free_count <= 12'd0;
    else if (held_count > owed_count) free_count <= held_count - owed_count;
    else free_count <= 12'd0;
  end

  // Pacing sees an admission several cycles late, and in that time every host context that has
  // run out of room can take a unit and with it a whole superblock. While the pool would not
  // give GC its take after all of them did (and after the map/journal stream opened a parked
  // successor, which the spendable count holds as free), we count the admissions of the last
  // ADMIT_LAG cycles as if each took a superblock. Another unit is let in only while the
  // spendable count covers that too, and at least one at a time.
  localparam ADMIT_LAG = 10;
  localparam UNSEEN_W = 4;

  reg [          2:0] owe_reg;
  reg [ADMIT_LAG-1:0] spend_hist_reg;
  reg [ UNSEEN_W-1:0] unseen_reg;
  reg [ UNSEEN_W-1:0] headroom_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      owe_reg        <= 3'd0;
      spend_hist_reg <= {ADMIT_LAG{1'b0}};
      unseen_reg     <= {UNSEEN_W{1'b0}};
    end else begin
      owe_reg <= host_owe;
      spend_hist_reg <= {spend_hist_reg[ADMIT_LAG-2:0], pace_spend};
      unseen_reg     <= unseen_reg + {{(UNSEEN_W - 1) {1'b0}}, pace_spend} -
          {{(UNSEEN_W - 1) {1'b0}}, spend_hist_reg[ADMIT_LAG-1]};
    end
  end

  wire [11:0] low_count = {3'd0, low_reg};
  wire [11:0] high_count = {2'd0, high_reg};
  wire [11:0] reserve_count = {4'd0, reserve_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      above_low_reg     <= 1'b0;
      above_reserve_reg <= 1'b0;
      above_floor_reg   <= 1'b0;
      room_two_reg      <= 1'b0;
      run_reg           <= 1'b0;
      owe_safe_reg      <= 1'b0;
      drain_room_reg    <= 1'b0;
      drain_hold_reg    <= 1'b0;
      headroom_reg      <= {UNSEEN_W{1'b0}};
    end else begin
      above_low_reg <= free_count >= low_count;
      above_reserve_reg <= free_count > reserve_count;
      above_floor_reg <= pool_count > {{(11 - `BFT_SB_W) {1'b0}}, floor_gc_reg} + 12'd1;
      room_two_reg <= pool_count > {{(11 - `BFT_SB_W) {1'b0}}, floor_gc_reg} + 12'd2;
      drain_room_reg <= (free_count > reserve_count + 12'd1) || gc_starved;
      // A drain frees nothing until GC takes the drained superblocks, so it is paced like host
      // writes: while its next victim waits for room above the reserve, the host waits too.
      drain_hold_reg <= drain_wait && !drain_room_reg;
      // Both on the spendable count, so GC never rests while the host waits at the reserve.
      // Victims that would free less than min_gain are turned down, so GC does not compact
      // nearly full superblocks for units that an idle stream only might still owe.
      owe_safe_reg      <= (owe_reg == 3'd0) ||
          (free_count > {9'd0, owe_reg} + {11'd0, mj_parked} + 12'd1);
      if (free_count > {11'd0, mj_parked} + 12'd17) headroom_reg <= {UNSEEN_W{1'b1}};
      else if (free_count > {11'd0, mj_parked} + 12'd2)
        headroom_reg <= free_count[UNSEEN_W-1:0] - {{(UNSEEN_W - 1) {1'b0}}, mj_parked} - 4'd2;
      else headroom_reg <= {UNSEEN_W{1'b0}};
      if (free_count > high_count) run_reg <= 1'b0;
      else if (free_count < low_count) run_reg <= 1'b1;
    end
  end

  assign gc_run      = run_reg;
  assign gc_room_two = room_two_reg;
  assign drain_room  = drain_room_reg;
  assign floor_gc    = floor_gc_reg;
  assign floor_host  = FLOOR_HOST;

  // -------------------------------------------------------------------------
  // Nominal superblock capacity, recomputed by shift and add every 16 cycles
  // -------------------------------------------------------------------------
  reg [3:0] mul_step_reg;
  reg [8:0] die_planes_reg;
  reg [21:0] mul_acc_reg;
  reg [23:0] capacity_reg;

  wire [ 8:0] die_planes = (reg_geom_planes[0] ? {2'd0, reg_geom_dies} : 9'd0) +
      (reg_geom_planes[1] ? {1'b0, reg_geom_dies, 1'b0} : 9'd0) +
      (reg_geom_planes[2] ? {reg_geom_dies, 2'b00} : 9'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      mul_step_reg <= 4'd0;
      capacity_reg <= 24'd0;
    end else begin
      mul_step_reg <= mul_step_reg + 1'b1;
      if (mul_step_reg == 4'd15) capacity_reg <= {mul_acc_reg[21:0], 2'b00};
    end
  end

  // A victim must free a sixteenth of the nominal capacity (32 units of a 512-unit
  // superblock). Relocating one that frees less costs about a superblock of GC stream for
  // little more than the padding of its last group. Once the host has been let in and sent
  // nothing for a while, only victims that free half a superblock are worth the work, so GC
  // comes to rest soon after the host stops.
  localparam IDLE_W = 13;
  reg [ IDLE_W-1:0] idle_reg;
  reg [STALL_W-1:0] stall_reg;

  always @(posedge clk) begin
    if (!rst_n || pace_spend || !pace_allow) idle_reg <= {IDLE_W{1'b0}};
    else if (!idle_reg[IDLE_W-1]) idle_reg <= idle_reg + 1'b1;
  end

  // When pacing holds the host back even at the GC floor, a sixty-fourth will do, because then
  // only GC can bring room back. The summary units (one a page) are part of the nominal
  // capacity but never hold data, so they are added on top.
  wire [23:0] gain_share = idle_reg[IDLE_W-1] ? {1'b0, capacity_reg[23:1]} :
                           (stall_reg[STALL_W-1] && !above_floor_reg) ? {6'd0, capacity_reg[23:6]} :
                           {4'd0, capacity_reg[23:4]};
  // the capacity fits the count width, so the top bits are zero
  /* verilator lint_off UNUSEDSIGNAL */
  reg [23:0] gain_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) gain_reg <= 24'd0;
    else gain_reg <= gain_share + {12'd0, reg_geom_pages};
  end

  assign min_gain  = gain_reg[`BFT_VCOUNT_W-1:0];
  assign full_gain = capacity_reg[`BFT_VCOUNT_W-1:0];

  always @(posedge clk) begin
    if (mul_step_reg == 4'd15) begin
      die_planes_reg <= die_planes;
      mul_acc_reg    <= 22'd0;
    end else if (mul_step_reg < 4'd12) begin
      if (reg_geom_pages[4'd11-mul_step_reg])
        mul_acc_reg <= {mul_acc_reg[20:0], 1'b0} + {13'd0, die_planes_reg};
      else mul_acc_reg <= {mul_acc_reg[20:0], 1'b0};
    end
  end

  // -------------------------------------------------------------------------
  // Valid fraction of a new victim in sixteenths, by successive approximation
  // -------------------------------------------------------------------------
  reg         frac_busy_reg;
  reg  [ 2:0] frac_bit_reg;
  reg         frac_slot_reg;
  reg  [27:0] frac_target_reg;
  reg  [27:0] frac_acc_reg;
  reg  [ 3:0] frac_reg;
  reg  [ 7:0] rate_reg                                                                    [0:1];

  wire [27:0] frac_trial = frac_acc_reg + ({4'd0, capacity_reg} << frac_bit_reg[1:0]);
  wire        frac_take = frac_trial <= frac_target_reg;
  wire [ 3:0] frac_next = frac_take ? (frac_reg | (4'd1 << frac_bit_reg[1:0])) : frac_reg;

  // host units per relocated unit, (16 - f - 1/2) / (f + 1/2), in sixteenths
  function [7:0] earn_rate;
    input [3:0] frac;
    begin
      case (frac)
        4'd0:    earn_rate = 8'd255;
        4'd1:    earn_rate = 8'd155;
        4'd2:    earn_rate = 8'd86;
        4'd3:    earn_rate = 8'd57;
        4'd4:    earn_rate = 8'd41;
        4'd5:    earn_rate = 8'd31;
        4'd6:    earn_rate = 8'd23;
        4'd7:    earn_rate = 8'd18;
        4'd8:    earn_rate = 8'd14;
        4'd9:    earn_rate = 8'd11;
        4'd10:   earn_rate = 8'd8;
        4'd11:   earn_rate = 8'd6;
        4'd12:   earn_rate = 8'd4;
        4'd13:   earn_rate = 8'd3;
        4'd14:   earn_rate = 8'd2;
        default: earn_rate = 8'd1;
      endcase
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      frac_busy_reg <= 1'b0;
      rate_reg[0]   <= 8'd16;
      rate_reg[1]   <= 8'd16;
    end else if (vic_valid) begin
      frac_busy_reg <= 1'b1;
    end else if (frac_busy_reg) begin
      if (frac_bit_reg == 3'd0) begin
        frac_busy_reg           <= 1'b0;
        rate_reg[frac_slot_reg] <= earn_rate(frac_next);
      end
    end
  end

  always @(posedge clk) begin
    if (vic_valid) begin
      frac_slot_reg   <= vic_slot;
      frac_target_reg <= {vic_count, 4'd0};
      frac_acc_reg    <= 28'd0;
      frac_reg        <= 4'd0;
      frac_bit_reg    <= 3'd3;
    end else if (frac_busy_reg) begin
      frac_reg     <= frac_next;
      frac_bit_reg <= frac_bit_reg - 1'b1;
      if (frac_take) frac_acc_reg <= frac_trial;
    end
  end

  // -------------------------------------------------------------------------
  // Credits
  // -------------------------------------------------------------------------
  reg [CREDIT_W-1:0] credit_reg;
  wire [CREDIT_W-1:0] earn = placed_valid ? {8'd0, rate_reg[placed_victim]} : {CREDIT_W{1'b0}};
  wire [CREDIT_W:0] credit_sum = {1'b0, credit_reg} + {1'b0, earn};
  wire [CREDIT_W-1:0] credit_sat = credit_sum[CREDIT_W] ? {CREDIT_W{1'b1}} : credit_sum[CREDIT_W-1:0];
  wire credit_ok = credit_reg >= UNIT_CREDIT;

  // Inside the band the host waits for credits only while a victim earns them. With none
  // relocating there is nothing to earn credits from, and holding the host back would stop it
  // for good. A unit that finds room in its stream's open superblock takes nothing from the
  // pool and lowers the counts of the victims, so it is let in on credits even at the reserve.
  // While GC finds no victim worth moving, the room it could free is locked in open superblocks,
  // and only host writes that fill them and let them close can bring it out. The host then runs
  // until one superblock is left above the GC floor, so GC still has one for its stream once a
  // closed superblock is worth moving.
  assign pace_allow = rst_n && (owe_safe_reg || (unseen_reg == {UNSEEN_W{1'b0}}) ||
      (unseen_reg < headroom_reg)) && !drain_hold_reg && (above_low_reg ||
      ((above_reserve_reg || host_fit || (gc_starved && above_floor_reg)) && (credit_ok || gc_idle)));

  // Once pacing has held the host back for a while, bft_alloc pads the partial host groups as
  // soon as every admitted unit is placed. Units waiting in a partial group would otherwise
  // keep the counts of the victims whose relocations earn the credits.
  always @(posedge clk) begin
    if (!rst_n) stall_reg <= {STALL_W{1'b0}};
    else if (pace_allow) stall_reg <= {STALL_W{1'b0}};
    else if (!stall_reg[STALL_W-1]) stall_reg <= stall_reg + 1'b1;
  end

  assign pace_stop = stall_reg[STALL_W-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg <= {CREDIT_W{1'b0}};
      ev_stall   <= 1'b0;
    end else begin
      if (above_low_reg) credit_reg <= {CREDIT_W{1'b0}};
      else if (pace_spend) credit_reg <= credit_sat - UNIT_CREDIT;
      else credit_reg <= credit_sat;
      ev_stall <= pace_wait && !pace_allow;
    end
  end

endmodule
