// P2L rebuild of REPLAY
//
// We choose up to 16 data superblocks from the choice pass (open after the walk, or closed or
// victim without a summary address), give superblock i the P2L area at reg_p2l_base + i * 4096 and
// fill the first reg_geom_pages units of each used area with all ones. The count rebuild then runs,
// and every map entry of its beats that points into a chosen superblock writes its GMI into the
// area word of its position. Words that share a 256-bit beat go out as one strobed single-beat
// write, and consecutive writes to one beat are merged first. Once every write has its response,
// the superblocks that got a word are offered on rbl.
`include "bft_defs.vh"
`include "bft_sbt_defs.vh"

module bft_jrnl_rpl_p2l (
    input wire        clk,
    input wire        rst_n,
    input wire [11:0] reg_geom_pages,
    input wire [27:0] reg_p2l_base,

    // the superblock that the root's walk starts in
    input wire [`BFT_SB_W-1:0] root_sb,

    // the count rebuild phase of the sequencer
    input  wire start,
    output reg  done,

    // choice pass of the shadow table
    output reg                      choose_start,
    input  wire                     pick_valid,
    input  wire [    `BFT_SB_W-1:0] pick_sb,
    input  wire                     pick_last,
    input  wire [   `BFT_SBS_W-1:0] pick_state,
    input  wire                     pick_mj,
    input  wire [`BFT_ECOUNT_W-1:0] pick_ecount,
    input  wire                     pick_summed,

    // area fills
    output wire        fill_valid,
    input  wire        fill_ready,
    output wire [27:0] fill_page,
    output wire [11:0] fill_count,
    input  wire        fill_done,

    // the count rebuild and its beats
    output reg          scan_start,
    input  wire         scan_done,
    input  wire         beat_valid,
    output wire         beat_room,
    input  wire [ 27:0] beat_gmi,
    input  wire [255:0] beat_data,

    // DDR writes
    output wire                       m_ddr_aw_valid,
    input  wire                       m_ddr_aw_ready,
    output wire [`BFT_DDR_ADDR_W-1:0] m_ddr_aw_addr,
    output wire [ `BFT_DDR_LEN_W-1:0] m_ddr_aw_len,
    output wire                       m_ddr_w_valid,
    input  wire                       m_ddr_w_ready,
    output wire [`BFT_DDR_DATA_W-1:0] m_ddr_w_data,
    output wire [`BFT_DDR_STRB_W-1:0] m_ddr_w_strb,
    output wire                       m_ddr_w_last,
    input  wire                       m_ddr_b_valid,

    // rebuilt superblocks to the sequencer
    output wire                     rbl_valid,
    input  wire                     rbl_ready,
    output wire [    `BFT_SB_W-1:0] rbl_sb,
    output wire [`BFT_HANDLE_W-1:0] rbl_ref,
    output wire [`BFT_ECOUNT_W-1:0] rbl_ecount,
    output wire                     rbl_last,
    output wire                     rbl_none
);

  localparam SET = 16;
  localparam KEY_W = 23;
  localparam OUT_W = `BFT_DDR_ADDR_W + `BFT_DDR_DATA_W + `BFT_DDR_STRB_W;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_CHOOSE = 3'd1;
  localparam [2:0] ST_FILL_REQ = 3'd2;
  localparam [2:0] ST_FILL_WAIT = 3'd3;
  localparam [2:0] ST_SCAN = 3'd4;
  localparam [2:0] ST_DRAIN = 3'd5;
  localparam [2:0] ST_LIST = 3'd6;

  reg [2:0] state_reg;
  reg [4:0] members_reg;
  reg [3:0] fill_slot_reg;
  reg [SET-1:0] member_valid_reg;
  reg [`BFT_SB_W-1:0] member_sb_reg[0:SET-1];
  reg [`BFT_ECOUNT_W-1:0] member_ecount_reg[0:SET-1];
  reg [SET-1:0] member_used_reg;
  reg [SET-1:0] list_reg;
  integer i;
  integer k;

  // -------------------------------------------------------------------------
  // Choice: a registered pick, then the member test
  // -------------------------------------------------------------------------
  reg cand_valid_reg;
  reg [`BFT_SB_W-1:0] cand_sb_reg;
  reg [`BFT_ECOUNT_W-1:0] cand_ecount_reg;
  reg cand_ok_reg;
  wire pick_closed = (pick_state == `BFT_SBS_CLOSED) || (pick_state == `BFT_SBS_VICTIM);
  wire pick_data = !pick_mj && (pick_sb != {`BFT_SB_W{1'b0}}) && (pick_sb != root_sb);
  wire pick_ok = pick_data && ((pick_state == `BFT_SBS_OPEN) || (pick_closed && !pick_summed));

  always @(posedge clk) begin
    if (!rst_n) begin
      cand_valid_reg <= 1'b0;
      cand_ok_reg    <= 1'b0;
    end else begin
      cand_valid_reg <= pick_valid && (state_reg == ST_CHOOSE);
      cand_ok_reg    <= pick_ok;
    end
  end

  always @(posedge clk) begin
    cand_sb_reg     <= pick_sb;
    cand_ecount_reg <= pick_ecount;
  end

  wire take_member = cand_valid_reg && cand_ok_reg && !members_reg[4];

  always @(posedge clk) begin
    if (take_member) begin
      member_sb_reg[members_reg[3:0]]     <= cand_sb_reg;
      member_ecount_reg[members_reg[3:0]] <= cand_ecount_reg;
    end
  end

  // the pick of superblock 1,023 is a candidate two cycles after pick_last
  reg [1:0] last_reg;

  always @(posedge clk) begin
    if (!rst_n) last_reg <= 2'd0;
    else last_reg <= {last_reg[0], pick_valid && pick_last && (state_reg == ST_CHOOSE)};
  end

  // -------------------------------------------------------------------------
  // Fill requests, one area each
  // -------------------------------------------------------------------------
  assign fill_valid = (state_reg == ST_FILL_REQ);
  assign fill_page  = reg_p2l_base + {12'd0, fill_slot_reg, 12'd0};
  assign fill_count = reg_geom_pages;

  // -------------------------------------------------------------------------
  // Scatter. S1 matches the eight entries of a beat against the members.
  // -------------------------------------------------------------------------
  wire         in_valid;
  wire         in_pop;
  wire [ 27:0] in_gmi;
  wire [255:0] in_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  1:0] in_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bft_fifo #(
      .WIDTH(284),
      .DEPTH(2)
  ) u_in (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(beat_valid),
      .s_ready(beat_room),
      .s_data ({beat_gmi, beat_data}),
      .m_valid(in_valid),
      .m_ready(in_pop),
      .m_data ({in_gmi, in_data}),
      .count  (in_count)
  );

  reg [SET-1:0] match[0:7];
  always @(*) begin
    for (i = 0; i < 8; i = i + 1) begin
      for (k = 0; k < SET; k = k + 1) begin
        match[i][k] = member_valid_reg[k] && (in_data[32*i+14+:10] == member_sb_reg[k]) &&
                      (in_data[32*i+2+:12] != 12'hFFF) && (in_data[32*i+2+:12] < reg_geom_pages);
      end
    end
  end

  reg            s1_valid_reg;
  reg  [   27:0] s1_gmi_reg;
  reg  [  255:0] s1_data_reg;
  reg  [SET-1:0] s1_match_reg [0:7];
  wire           s1_move;
  wire           s2_load;
  assign in_pop  = in_valid && s1_move;
  assign s1_move = !s1_valid_reg || s2_load;

  always @(posedge clk) begin
    if (!rst_n) s1_valid_reg <= 1'b0;
    else if (s1_move) s1_valid_reg <= in_valid;
  end

  always @(posedge clk) begin
    if (in_pop) begin
      s1_gmi_reg  <= in_gmi;
      s1_data_reg <= in_data;
      for (i = 0; i < 8; i = i + 1) s1_match_reg[i] <= match[i];
    end
  end

  // S2: slot, beat key and lane of each hit entry
  reg [7:0] s1_hit;
  reg [3:0] s1_slot[0:7];
  reg [SET-1:0] s1_any;
  always @(*) begin
    s1_any = {SET{1'b0}};
    for (i = 0; i < 8; i = i + 1) begin
      s1_hit[i]  = |s1_match_reg[i];
      s1_slot[i] = 4'd0;
      for (k = 0; k < SET; k = k + 1) if (s1_match_reg[i][k]) s1_slot[i] = k[3:0];
      s1_any = s1_any | s1_match_reg[i];
    end
  end

  reg [7:0] rem_reg;
  reg [KEY_W-1:0] s2_key_reg[0:7];
  reg [2:0] s2_lane_reg[0:7];
  reg [27:0] s2_gmi_reg;
  wire [7:0] rem_next;
  wire emit;
  assign s2_load = s1_valid_reg && ((rem_reg == 8'd0) || (emit && (rem_next == 8'd0)));

  always @(posedge clk) begin
    if (!rst_n) rem_reg <= 8'd0;
    else if (s2_load) rem_reg <= s1_hit;
    else if (emit) rem_reg <= rem_next;
  end

  // key: {slot, page, die, plane bit 1}; lane: {plane bit 0, unit}
  always @(posedge clk) begin
    if (s2_load) begin
      s2_gmi_reg <= s1_gmi_reg;
      for (i = 0; i < 8; i = i + 1) begin
        s2_key_reg[i] <= {
          s1_slot[i], s1_data_reg[32*i+2+:12], s1_data_reg[32*i+26+:6], s1_data_reg[32*i+25]
        };
        s2_lane_reg[i] <= {s1_data_reg[32*i+24], s1_data_reg[32*i+:2]};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) member_used_reg <= {SET{1'b0}};
    else if (state_reg == ST_CHOOSE) member_used_reg <= {SET{1'b0}};
    else if (s2_load) member_used_reg <= member_used_reg | s1_any;
  end

  // S3: the lowest remaining entry leads, and every remaining entry of its beat goes with it
  reg [2:0] lead;
  reg [7:0] same;
  reg [`BFT_DDR_DATA_W-1:0] group_data;
  reg [`BFT_DDR_STRB_W-1:0] group_strb;
  always @(*) begin
    lead = 3'd0;
    for (i = 7; i >= 0; i = i - 1) if (rem_reg[i]) lead = i[2:0];
    group_data = {`BFT_DDR_DATA_W{1'b1}};
    group_strb = {`BFT_DDR_STRB_W{1'b0}};
    for (i = 0; i < 8; i = i + 1) begin
      same[i] = rem_reg[i] && (s2_key_reg[i] == s2_key_reg[lead]);
      for (k = 0; k < 8; k = k + 1) begin
        if (same[i] && (s2_lane_reg[i] == k[2:0])) begin
          group_data[32*k+:32] = {1'b0, s2_gmi_reg, i[2:0]};
          group_strb[4*k+:4]   = 4'hF;
        end
      end
    end
  end

  reg w_valid_reg;
  reg [KEY_W-1:0] w_key_reg;
  reg [`BFT_DDR_DATA_W-1:0] w_data_reg;
  reg [`BFT_DDR_STRB_W-1:0] w_strb_reg;
  wire w_take;
  assign emit = (rem_reg != 8'd0) && (!w_valid_reg || w_take);
  assign rem_next = rem_reg & ~same;

  always @(posedge clk) begin
    if (!rst_n) w_valid_reg <= 1'b0;
    else if (emit) w_valid_reg <= 1'b1;
    else if (w_take) w_valid_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (emit) begin
      w_key_reg  <= s2_key_reg[lead];
      w_data_reg <= group_data;
      w_strb_reg <= group_strb;
    end
  end

  // S4: merge into the pending beat while the key holds
  reg pend_valid_reg;
  reg [KEY_W-1:0] pend_key_reg;
  reg [`BFT_DDR_DATA_W-1:0] pend_data_reg;
  reg [`BFT_DDR_STRB_W-1:0] pend_strb_reg;
  wire out_room;
  wire merge = pend_valid_reg && (w_key_reg == pend_key_reg);
  wire scatter_idle = !in_valid && !s1_valid_reg && (rem_reg == 8'd0) && !w_valid_reg;
  wire flush = (state_reg == ST_DRAIN) && scatter_idle && pend_valid_reg && out_room;
  assign w_take = w_valid_reg && (merge || !pend_valid_reg || out_room);
  wire out_push = (w_take && !merge && pend_valid_reg) || flush;

  reg [`BFT_DDR_DATA_W-1:0] merged_data;
  always @(*) begin
    for (i = 0; i < `BFT_DDR_STRB_W; i = i + 1)
    merged_data[8*i+:8] = w_strb_reg[i] ? w_data_reg[8*i+:8] : pend_data_reg[8*i+:8];
  end

  always @(posedge clk) begin
    if (!rst_n) pend_valid_reg <= 1'b0;
    else if (w_take) pend_valid_reg <= 1'b1;
    else if (flush) pend_valid_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (w_take) begin
      pend_key_reg  <= w_key_reg;
      pend_data_reg <= merge ? merged_data : w_data_reg;
      pend_strb_reg <= merge ? (pend_strb_reg | w_strb_reg) : w_strb_reg;
    end
  end

  // area unit {slot, page}, beat {die, plane bit 1}
  wire [27:0] pend_unit = reg_p2l_base + {12'd0, pend_key_reg[22:7]};
  wire [`BFT_DDR_ADDR_W-1:0] pend_addr = {pend_unit, pend_key_reg[6:0], 5'd0};

  // -------------------------------------------------------------------------
  // DDR writes, address and data of a beat together
  // -------------------------------------------------------------------------
  wire out_valid;
  wire [OUT_W-1:0] out_head;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */
  reg aw_done_reg;
  reg w_done_reg;
  reg [7:0] owed_reg;
  wire aw_fire = m_ddr_aw_valid && m_ddr_aw_ready;
  wire w_fire = m_ddr_w_valid && m_ddr_w_ready;
  wire out_pop = out_valid && (aw_done_reg || aw_fire) && (w_done_reg || w_fire);

  bft_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(4)
  ) u_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(out_push),
      .s_ready(out_room),
      .s_data ({pend_addr, pend_data_reg, pend_strb_reg}),
      .m_valid(out_valid),
      .m_ready(out_pop),
      .m_data (out_head),
      .count  (out_count)
  );

  assign m_ddr_aw_valid = out_valid && !aw_done_reg;
  assign m_ddr_aw_addr  = out_head[OUT_W-1-:`BFT_DDR_ADDR_W];
  assign m_ddr_aw_len   = {`BFT_DDR_LEN_W{1'b0}};
  assign m_ddr_w_valid  = out_valid && !w_done_reg;
  assign m_ddr_w_data   = out_head[`BFT_DDR_STRB_W+:`BFT_DDR_DATA_W];
  assign m_ddr_w_strb   = out_head[`BFT_DDR_STRB_W-1:0];
  assign m_ddr_w_last   = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_done_reg <= 1'b0;
      w_done_reg  <= 1'b0;
      owed_reg    <= 8'd0;
    end else begin
      if (out_pop) begin
        aw_done_reg <= 1'b0;
        w_done_reg  <= 1'b0;
      end else begin
        if (aw_fire) aw_done_reg <= 1'b1;
        if (w_fire) w_done_reg <= 1'b1;
      end
      owed_reg <= owed_reg + {7'd0, aw_fire} - {7'd0, m_ddr_b_valid};
    end
  end

  wire writes_over = scatter_idle && !pend_valid_reg && !out_valid && (owed_reg == 8'd0);

  // -------------------------------------------------------------------------
  // The list: members that got a word, lowest area first
  // -------------------------------------------------------------------------
  reg [3:0] list_slot;
  always @(*) begin
    list_slot = 4'd0;
    for (i = SET - 1; i >= 0; i = i - 1) if (list_reg[i]) list_slot = i[3:0];
  end
  wire [SET-1:0] list_rest = list_reg & (list_reg - {{(SET - 1) {1'b0}}, 1'b1});

  // The entry offered is registered, so it goes out a cycle after the list changes.
  reg  [    3:0] offer_slot_reg;
  reg  [   27:0] offer_ref_reg;
  reg            offer_settled_reg;

  always @(posedge clk) begin
    offer_slot_reg <= list_slot;
    offer_ref_reg  <= reg_p2l_base + {12'd0, list_slot, 12'd0};
  end

  always @(posedge clk) begin
    if (!rst_n) offer_settled_reg <= 1'b0;
    else offer_settled_reg <= (state_reg == ST_LIST) && !(rbl_valid && rbl_ready);
  end

  assign rbl_valid = (state_reg == ST_LIST) && offer_settled_reg && (list_reg != {SET{1'b0}});
  assign rbl_none = ((state_reg == ST_IDLE) || (state_reg == ST_LIST)) && (list_reg == {SET{1'b0}});
  assign rbl_sb = member_sb_reg[offer_slot_reg];
  assign rbl_ecount = member_ecount_reg[offer_slot_reg];
  assign rbl_ref = {4'd0, offer_ref_reg};
  assign rbl_last = (list_rest == {SET{1'b0}});

  // -------------------------------------------------------------------------
  // Control
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= ST_IDLE;
      members_reg      <= 5'd0;
      member_valid_reg <= {SET{1'b0}};
      fill_slot_reg    <= 4'd0;
      list_reg         <= {SET{1'b0}};
      choose_start     <= 1'b0;
      scan_start       <= 1'b0;
      done             <= 1'b0;
    end else begin
      choose_start <= 1'b0;
      scan_start   <= 1'b0;
      done         <= 1'b0;
      if (take_member) begin
        members_reg                        <= members_reg + 5'd1;
        member_valid_reg[members_reg[3:0]] <= 1'b1;
      end

      case (state_reg)
        ST_IDLE, ST_LIST: begin
          if (rbl_valid && rbl_ready) list_reg <= list_rest;
          if (start) begin
            members_reg      <= 5'd0;
            member_valid_reg <= {SET{1'b0}};
            list_reg         <= {SET{1'b0}};
            choose_start     <= 1'b1;
            state_reg        <= ST_CHOOSE;
          end
        end

        ST_CHOOSE: begin
          if (last_reg[1]) begin
            fill_slot_reg <= 4'd0;
            if (members_reg == 5'd0) begin
              scan_start <= 1'b1;
              state_reg  <= ST_SCAN;
            end else begin
              state_reg <= ST_FILL_REQ;
            end
          end
        end

        ST_FILL_REQ: begin
          if (fill_ready) state_reg <= ST_FILL_WAIT;
        end
        ST_FILL_WAIT: begin
          if (fill_done) begin
            fill_slot_reg <= fill_slot_reg + 4'd1;
            if ({1'b0, fill_slot_reg} + 5'd1 == members_reg) begin
              scan_start <= 1'b1;
              state_reg  <= ST_SCAN;
            end else begin
              state_reg <= ST_FILL_REQ;
            end
          end
        end

        ST_SCAN: begin
          if (scan_done) state_reg <= ST_DRAIN;
        end
        ST_DRAIN: begin
          if (writes_over) begin
            done      <= 1'b1;
            list_reg  <= member_used_reg & member_valid_reg;
            state_reg <= ST_LIST;
          end
        end
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

endmodule
