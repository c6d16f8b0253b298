// Active-trim table. A TRIM takes two entries at acceptance and gives one back
// when its range stays inside one extent. Once translated, each entry holds one
// contiguous GMI range that later commands check for overlap. An entry is sent
// on trq when every older READ and WRITE has had its last map operation
// accepted, which we tell by counting finishes up to the queue push count
// captured when the TRIM was armed.
`include "bft_defs.vh"

module bft_cmd_trim (
    input  wire                      clk,
    input  wire                      rst_n,
    // allocation at decode
    input  wire                      alloc_valid,
    input  wire [    `BFT_TAG_W-1:0] alloc_tag,
    input  wire [    `BFT_GEN_W-1:0] alloc_gen,
    output wire                      alloc_ok,
    output wire [`BFT_TRIM_ID_W-1:0] alloc_id0,
    output wire [`BFT_TRIM_ID_W-1:0] alloc_id1,
    // entries given back after translation
    input  wire                      rel0_valid,
    input  wire [`BFT_TRIM_ID_W-1:0] rel0_id,
    input  wire                      rel1_valid,
    input  wire [`BFT_TRIM_ID_W-1:0] rel1_id,
    // arming in the tracker stage
    input  wire                      arm_valid,
    input  wire                      arm_split,
    input  wire [`BFT_TRIM_ID_W-1:0] arm_id0,
    input  wire [`BFT_TRIM_ID_W-1:0] arm_id1,
    input  wire [    `BFT_GMI_W-1:0] arm_lo0,
    input  wire [    `BFT_GMI_W-1:0] arm_hi0,
    input  wire [              16:0] arm_count0,
    input  wire [    `BFT_GMI_W-1:0] arm_lo1,
    input  wire [    `BFT_GMI_W-1:0] arm_hi1,
    input  wire [              16:0] arm_count1,
    input  wire [     `BFT_GENS-1:0] arm_flush_wait,
    // overlap check of the command in the tracker stage
    input  wire                      chk_split,
    input  wire [    `BFT_GMI_W-1:0] chk_lo0,
    input  wire [    `BFT_GMI_W-1:0] chk_hi0,
    input  wire [    `BFT_GMI_W-1:0] chk_lo1,
    input  wire [    `BFT_GMI_W-1:0] chk_hi1,
    output wire [    `BFT_TRIMS-1:0] overlap,
    // order tracking
    input  wire                      rq_push,
    input  wire                      wq_push,
    input  wire                      fin_read,
    input  wire                      fin_write,
    input  wire                      fdone_valid,
    input  wire [    `BFT_GEN_W-1:0] fdone_gen,
    // bft_trim
    output wire                      trq_valid,
    input  wire                      trq_ready,
    output wire [`BFT_TRIM_ID_W-1:0] trq_id,
    output wire [    `BFT_GMI_W-1:0] trq_gmi,
    output wire [              16:0] trq_count,
    input  wire                      trdone_valid,
    input  wire [`BFT_TRIM_ID_W-1:0] trdone_id,
    // completion
    output wire                      done_valid,
    output wire [    `BFT_TAG_W-1:0] done_tag,
    output wire [    `BFT_GEN_W-1:0] done_gen,
    input  wire                      done_ready
);

  localparam N = `BFT_TRIMS;
  localparam ID_W = `BFT_TRIM_ID_W;
  localparam ORD_W = 6;

  reg     [         N-1:0] valid_reg;
  reg     [         N-1:0] armed_reg;
  reg     [         N-1:0] sent_reg;
  reg     [         N-1:0] done_reg;
  reg     [         N-1:0] second_reg;
  reg     [         N-1:0] split_reg;
  reg     [         N-1:0] older_read_reg;
  reg     [         N-1:0] older_write_reg;
  reg     [      ID_W-1:0] partner_reg                              [0:N-1];
  reg     [`BFT_TAG_W-1:0] tag_reg                                  [0:N-1];
  reg     [`BFT_GEN_W-1:0] gen_reg                                  [0:N-1];
  reg     [`BFT_GMI_W-1:0] lo_reg                                   [0:N-1];
  reg     [`BFT_GMI_W-1:0] hi_reg                                   [0:N-1];
  reg     [          16:0] count_reg                                [0:N-1];
  reg     [ `BFT_GENS-1:0] fwait_reg                                [0:N-1];
  reg     [     ORD_W-1:0] snap_read_reg                            [0:N-1];
  reg     [     ORD_W-1:0] snap_write_reg                           [0:N-1];
  reg     [     ORD_W-1:0] push_read_reg;
  reg     [     ORD_W-1:0] push_write_reg;
  reg     [     ORD_W-1:0] fin_read_reg;
  reg     [     ORD_W-1:0] fin_write_reg;

  reg                      trq_valid_reg;
  reg     [      ID_W-1:0] trq_id_reg;
  reg     [`BFT_GMI_W-1:0] trq_gmi_reg;
  reg     [          16:0] trq_count_reg;

  // free entry picks
  wire    [         N-1:0] free_vec = ~valid_reg;
  wire    [         N-1:0] free_rest = free_vec & (free_vec - 1'b1);
  reg     [      ID_W-1:0] pick0;
  reg     [      ID_W-1:0] pick1;
  integer                  e_free;
  integer                  e_overlap;
  integer                  e_ready;
  integer                  e_pick;
  integer                  e_state;
  integer                  e_data;
  always @(*) begin
    pick0 = {ID_W{1'b0}};
    pick1 = {ID_W{1'b0}};
    for (e_free = N - 1; e_free >= 0; e_free = e_free - 1) begin
      if (free_vec[e_free]) pick0 = e_free[ID_W-1:0];
      if (free_rest[e_free]) pick1 = e_free[ID_W-1:0];
    end
  end
  assign alloc_ok  = (free_rest != {N{1'b0}});
  assign alloc_id0 = pick0;
  assign alloc_id1 = pick1;

  // overlap with active ranges
  reg [N-1:0] overlap_vec;
  always @(*) begin
    for (e_overlap = 0; e_overlap < N; e_overlap = e_overlap + 1) begin
      overlap_vec[e_overlap] = valid_reg[e_overlap] && armed_reg[e_overlap] && !done_reg[e_overlap] &&
                       (((chk_lo0 <= hi_reg[e_overlap]) && (lo_reg[e_overlap] <= chk_hi0)) ||
                        (chk_split && (chk_lo1 <= hi_reg[e_overlap]) && (lo_reg[e_overlap] <= chk_hi1)));
    end
  end
  assign overlap = overlap_vec;

  // send and completion picks
  wire [`BFT_GENS-1:0] fclear = fdone_valid ? (`BFT_GENS'd1 << fdone_gen) : {`BFT_GENS{1'b0}};
  reg [N-1:0] send_ready;
  reg [N-1:0] done_ready_vec;
  always @(*) begin
    for (e_ready = 0; e_ready < N; e_ready = e_ready + 1) begin
      send_ready[e_ready] = valid_reg[e_ready] && armed_reg[e_ready] && !sent_reg[e_ready] && older_read_reg[e_ready] &&
                      older_write_reg[e_ready] && (fwait_reg[e_ready] == {`BFT_GENS{1'b0}});
      done_ready_vec[e_ready] = valid_reg[e_ready] && armed_reg[e_ready] && !second_reg[e_ready] && done_reg[e_ready] &&
                          (!split_reg[e_ready] || done_reg[partner_reg[e_ready]]);
    end
  end

  reg [ID_W-1:0] send_pick;
  reg [ID_W-1:0] done_pick;
  always @(*) begin
    send_pick = {ID_W{1'b0}};
    done_pick = {ID_W{1'b0}};
    for (e_pick = N - 1; e_pick >= 0; e_pick = e_pick - 1) begin
      if (send_ready[e_pick]) send_pick = e_pick[ID_W-1:0];
      if (done_ready_vec[e_pick]) done_pick = e_pick[ID_W-1:0];
    end
  end

  wire send_load = (send_ready != {N{1'b0}}) && (!trq_valid_reg || trq_ready);
  wire done_fire = (done_ready_vec != {N{1'b0}}) && done_ready;

  assign done_valid = (done_ready_vec != {N{1'b0}});
  assign done_tag = tag_reg[done_pick];
  assign done_gen = gen_reg[done_pick];

  assign trq_valid = trq_valid_reg;
  assign trq_id = trq_id_reg;
  assign trq_gmi = trq_gmi_reg;
  assign trq_count = trq_count_reg;

  // order counters
  always @(posedge clk) begin
    if (!rst_n) begin
      push_read_reg  <= {ORD_W{1'b0}};
      push_write_reg <= {ORD_W{1'b0}};
      fin_read_reg   <= {ORD_W{1'b0}};
      fin_write_reg  <= {ORD_W{1'b0}};
    end else begin
      if (rq_push) push_read_reg <= push_read_reg + 1'b1;
      if (wq_push) push_write_reg <= push_write_reg + 1'b1;
      if (fin_read) fin_read_reg <= fin_read_reg + 1'b1;
      if (fin_write) fin_write_reg <= fin_write_reg + 1'b1;
    end
  end

  // entry state
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg       <= {N{1'b0}};
      armed_reg       <= {N{1'b0}};
      sent_reg        <= {N{1'b0}};
      done_reg        <= {N{1'b0}};
      second_reg      <= {N{1'b0}};
      split_reg       <= {N{1'b0}};
      older_read_reg  <= {N{1'b0}};
      older_write_reg <= {N{1'b0}};
      for (e_state = 0; e_state < N; e_state = e_state + 1) fwait_reg[e_state] <= {`BFT_GENS{1'b0}};
    end else begin
      for (e_state = 0; e_state < N; e_state = e_state + 1) begin
        // the finish count passes the captured push count one step at a time
        if (fin_read_reg == snap_read_reg[e_state]) older_read_reg[e_state] <= 1'b1;
        if (fin_write_reg == snap_write_reg[e_state]) older_write_reg[e_state] <= 1'b1;
        fwait_reg[e_state] <= fwait_reg[e_state] & ~fclear;

        if (alloc_valid && ((pick0 == e_state[ID_W-1:0]) || (pick1 == e_state[ID_W-1:0]))) begin
          valid_reg[e_state] <= 1'b1;
          armed_reg[e_state] <= 1'b0;
          sent_reg[e_state]  <= 1'b0;
          done_reg[e_state]  <= 1'b0;
        end
        if ((rel0_valid && (rel0_id == e_state[ID_W-1:0])) || (rel1_valid && (rel1_id == e_state[ID_W-1:0]))) begin
          valid_reg[e_state] <= 1'b0;
        end
        if (arm_valid && ((arm_id0 == e_state[ID_W-1:0]) || (arm_split && (arm_id1 == e_state[ID_W-1:0])))) begin
          armed_reg[e_state]       <= 1'b1;
          second_reg[e_state]      <= (arm_id0 != e_state[ID_W-1:0]);
          split_reg[e_state]       <= arm_split && (arm_id0 == e_state[ID_W-1:0]);
          older_read_reg[e_state]  <= 1'b0;
          older_write_reg[e_state] <= 1'b0;
          fwait_reg[e_state]       <= arm_flush_wait & ~fclear;
        end
        if (send_load && (send_pick == e_state[ID_W-1:0])) sent_reg[e_state] <= 1'b1;
        if (trdone_valid && (trdone_id == e_state[ID_W-1:0])) done_reg[e_state] <= 1'b1;
        if (done_fire && ((done_pick == e_state[ID_W-1:0]) ||
                          (split_reg[done_pick] && (partner_reg[done_pick] == e_state[ID_W-1:0])))) begin
          valid_reg[e_state] <= 1'b0;
          armed_reg[e_state] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (e_data = 0; e_data < N; e_data = e_data + 1) begin
      if (alloc_valid && ((pick0 == e_data[ID_W-1:0]) || (pick1 == e_data[ID_W-1:0]))) begin
        tag_reg[e_data] <= alloc_tag;
        gen_reg[e_data] <= alloc_gen;
      end
      if (arm_valid && (arm_id0 == e_data[ID_W-1:0])) begin
        lo_reg[e_data]         <= arm_lo0;
        hi_reg[e_data]         <= arm_hi0;
        count_reg[e_data]      <= arm_count0;
        partner_reg[e_data]    <= arm_id1;
        snap_read_reg[e_data]  <= push_read_reg;
        snap_write_reg[e_data] <= push_write_reg;
      end
      if (arm_valid && arm_split && (arm_id1 == e_data[ID_W-1:0])) begin
        lo_reg[e_data]         <= arm_lo1;
        hi_reg[e_data]         <= arm_hi1;
        count_reg[e_data]      <= arm_count1;
        partner_reg[e_data]    <= arm_id0;
        snap_read_reg[e_data]  <= push_read_reg;
        snap_write_reg[e_data] <= push_write_reg;
      end
    end
  end

  // trq output register
  always @(posedge clk) begin
    if (!rst_n) begin
      trq_valid_reg <= 1'b0;
    end else if (!trq_valid_reg || trq_ready) begin
      trq_valid_reg <= (send_ready != {N{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (send_load) begin
      trq_id_reg    <= send_pick;
      trq_gmi_reg   <= lo_reg[send_pick];
      trq_count_reg <= count_reg[send_pick];
    end
  end

endmodule
