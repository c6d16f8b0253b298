// Journal walk of REPLAY
//
// We read the map/journal stream in stripe order (page, die, plane, unit)
// from the root's start unit, up to 64 positions ahead into the checkpoint
// staging pages, and judge the positions in order. An unreadable position,
// one without the journal magic and a journal unit that is not the next
// expected sequence are skipped. An accepted unit's records are applied in
// order: map sets as RAW_WRITE, trims as UNMAP, config records on crep,
// superblock records on sbrec and grown bad blocks on bad as marks to
// bft_sbt. NEXT_MAP_SB names the superblock that follows
// the current one. The walk ends after a full stripe of positions that read
// with status ERASED, or at the end of a superblock with no successor.
`include "bft_defs.vh"

module bft_jrnl_rpl_walk (
    input wire        clk,
    input wire        rst_n,
    input wire [ 6:0] reg_geom_dies,
    input wire [ 2:0] reg_geom_planes,
    input wire [11:0] reg_geom_pages,
    input wire [27:0] reg_ckpt_base,

    input  wire        start,
    input  wire [31:0] start_pua,
    input  wire [31:0] start_seq,
    input  wire [31:0] start_record,
    output reg         done,
    output reg  [31:0] units_applied,
    output reg  [31:0] records_applied,

    // NAND reads, tagged with the staging slot
    output wire                     op_valid,
    input  wire                     op_ready,
    output wire [   `BFT_PUA_W-1:0] op_pua,
    output wire [`BFT_HANDLE_W-1:0] op_ref,
    output wire [              5:0] op_tag,
    input  wire                     st_valid,
    input  wire [              5:0] st_tag,
    input  wire [              3:0] st_status,

    // DDR reads of the staged units, taken as they come
    output wire                       ar_valid,
    input  wire                       ar_ready,
    output wire [`BFT_DDR_ADDR_W-1:0] ar_addr,
    output wire [ `BFT_DDR_LEN_W-1:0] ar_len,
    input  wire                       r_valid,
    input  wire [`BFT_DDR_DATA_W-1:0] r_data,

    // record effects
    output wire                  map_valid,
    input  wire                  map_ready,
    output wire [`BFT_MOP_W-1:0] map_op,
    output wire [`BFT_GMI_W-1:0] map_gmi,
    output wire [`BFT_PUA_W-1:0] map_value,
    output wire                  mark_valid,
    output wire [          16:0] mark_group,
    input  wire                  mark_room,
    output wire                  crep_valid,
    input  wire                  crep_ready,
    output wire [`BFT_REC_W-1:0] crep_data,
    output wire                  sbrec_valid,
    input  wire                  sbrec_ready,
    output wire [`BFT_REC_W-1:0] sbrec_data,
    output wire                  bad_valid,
    input  wire                  bad_ready,
    output wire [ `BFT_SB_W-1:0] bad_sb,
    output wire [           7:0] bad_index
);

  localparam [31:0] JOURNAL_MAGIC = 32'h4A52_4E4C;
  localparam [5:0] SLOTS_MAX = 6'd63;

  localparam [2:0] HS_IDLE = 3'd0;
  localparam [2:0] HS_WAIT = 3'd1;
  localparam [2:0] HS_HEAD = 3'd2;
  localparam [2:0] HS_JUDGE = 3'd3;
  localparam [2:0] HS_RECORDS = 3'd4;
  localparam [2:0] HS_DRAIN = 3'd5;

  // -------------------------------------------------------------------------
  // Issue side: positions in stripe order into staging slots
  // -------------------------------------------------------------------------
  reg  [ 9:0] sb_reg;
  reg  [11:0] page_reg;
  reg  [ 5:0] die_reg;
  reg  [ 1:0] plane_reg;
  reg  [ 1:0] unit_reg;
  reg  [ 5:0] issue_reg;
  reg  [ 5:0] head_reg;
  reg  [ 6:0] held_reg;
  reg  [63:0] slot_done_reg;
  reg  [63:0] slot_ok_reg;
  reg  [63:0] slot_erased_reg;
  reg         issuing_reg;
  reg         at_end_reg;
  reg         chain_end_reg;
  reg  [ 9:0] next_sb_reg;
  reg         next_sb_valid_reg;
  reg  [ 2:0] head_state_reg;
  reg  [10:0] stripe_reg;
  reg  [10:0] erased_run_reg;
  reg         stop_reg;
  reg  [27:0] base_reg;
  reg  [27:0] issue_page_reg;
  reg  [27:0] head_page_reg;

  wire        last_unit = (unit_reg == 2'd3);
  wire        last_plane = ({1'b0, plane_reg} + 3'd1 >= reg_geom_planes);
  wire        last_die = ({1'b0, die_reg} + 7'd1 >= reg_geom_dies);
  wire        last_page = (page_reg + 12'd1 >= reg_geom_pages);
  wire        sb_end = last_unit && last_plane && last_die && last_page;

  // a read once offered stays up until taken, even when the walk stops meanwhile
  reg         op_offer_reg;
  assign op_valid = op_offer_reg ||
                    (issuing_reg && !at_end_reg && !stop_reg && (held_reg <= {1'b0, SLOTS_MAX}));
  assign op_pua = {die_reg, plane_reg, sb_reg, page_reg, unit_reg};
  assign op_ref = {4'd0, issue_page_reg};
  assign op_tag = issue_reg;

  wire op_fire = op_valid && op_ready;
  wire head_pop;

  // crossing into the next superblock waits until every position of this one
  // was judged, because its NEXT_MAP_SB record may still be ahead
  wire sb_cross = at_end_reg && (held_reg == 7'd0) && (head_state_reg == HS_WAIT) && next_sb_valid_reg;

  // The staging pages of the issue and head slots are kept as CKPT_BASE sums in registers, so
  // no add of that port sits on op_ref or ar_addr. CKPT_BASE changes only while REPLAY is idle.
  always @(posedge clk) base_reg <= reg_ckpt_base;

  always @(posedge clk) begin
    if (!rst_n) begin
      sb_reg          <= 10'd0;
      page_reg        <= 12'd0;
      die_reg         <= 6'd0;
      plane_reg       <= 2'd0;
      unit_reg        <= 2'd0;
      issue_reg       <= 6'd0;
      held_reg        <= 7'd0;
      slot_done_reg   <= 64'd0;
      slot_ok_reg     <= 64'd0;
      slot_erased_reg <= 64'd0;
      issuing_reg     <= 1'b0;
      at_end_reg      <= 1'b0;
      chain_end_reg   <= 1'b0;
      stripe_reg      <= 11'd0;
      op_offer_reg    <= 1'b0;
    end else begin
      op_offer_reg <= op_valid && !op_ready;
      held_reg <= held_reg + {6'd0, op_fire} - {6'd0, head_pop};
      if (head_pop) slot_done_reg[head_reg] <= 1'b0;
      if (st_valid) begin
        slot_done_reg[st_tag] <= 1'b1;
        slot_ok_reg[st_tag] <= (st_status == `BFT_NSTS_OK);
        slot_erased_reg[st_tag] <= (st_status == `BFT_NSTS_ERASED);
      end

      if (start) begin
        sb_reg         <= start_pua[23:14];
        page_reg       <= start_pua[13:2];
        die_reg        <= start_pua[31:26];
        plane_reg      <= start_pua[25:24];
        unit_reg       <= start_pua[1:0];
        issue_reg      <= 6'd0;
        issue_page_reg <= base_reg;
        issuing_reg    <= 1'b1;
        at_end_reg     <= 1'b0;
        chain_end_reg  <= 1'b0;
        case (reg_geom_planes)
          3'd1: stripe_reg <= {2'd0, reg_geom_dies, 2'd0};
          3'd2: stripe_reg <= {1'd0, reg_geom_dies, 3'd0};
          3'd3: stripe_reg <= {1'd0, reg_geom_dies, 3'd0} + {2'd0, reg_geom_dies, 2'd0};
          default: stripe_reg <= {reg_geom_dies, 4'd0};
        endcase
      end else if (done) begin
        issuing_reg <= 1'b0;
      end else if (op_fire) begin
        issue_reg <= issue_reg + 6'd1;
        issue_page_reg <= base_reg + {22'd0, issue_reg + 6'd1};
        if (sb_end) begin
          at_end_reg <= 1'b1;
        end else begin
          unit_reg <= unit_reg + 2'd1;
          if (last_unit) begin
            plane_reg <= last_plane ? 2'd0 : plane_reg + 2'd1;
            if (last_plane) begin
              die_reg <= last_die ? 6'd0 : die_reg + 6'd1;
              if (last_die) page_reg <= page_reg + 12'd1;
            end
          end
        end
      end else if (sb_cross) begin
        sb_reg     <= next_sb_reg;
        page_reg   <= 12'd0;
        die_reg    <= 6'd0;
        plane_reg  <= 2'd0;
        unit_reg   <= 2'd0;
        at_end_reg <= 1'b0;
      end else if (at_end_reg && (held_reg == 7'd0) && (head_state_reg == HS_WAIT)) begin
        chain_end_reg <= 1'b1;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Head side: judge positions in order
  // -------------------------------------------------------------------------
  reg  [255:0] header_reg;
  reg  [ 31:0] expect_seq_reg;
  reg  [  9:0] rec_index_reg;
  reg  [  9:0] rec_count_reg;
  reg  [ 31:0] rec_first_reg;
  reg  [  6:0] beats_asked_reg;
  reg  [  6:0] beats_last_reg;
  reg          ar_pending_reg;
  reg  [  6:0] ar_beat_reg;
  reg  [  3:0] ar_len_reg;
  reg  [  3:0] inflight_reg;

  wire         head_ready = (held_reg != 7'd0) && slot_done_reg[head_reg];
  wire         head_ok = slot_ok_reg[head_reg];
  wire         head_erased = slot_erased_reg[head_reg];

  // beat buffer: record beats are taken as they come
  wire         fifo_valid;
  wire [255:0] fifo_data;
  wire         fifo_pop;
  wire         fifo_room;
  wire [  4:0] fifo_count;

  bft_fifo #(
      .WIDTH(256),
      .DEPTH(16)
  ) u_beats (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(r_valid && (head_state_reg == HS_RECORDS)),
      .s_ready(fifo_room),
      .s_data (r_data),
      .m_valid(fifo_valid),
      .m_ready(fifo_pop),
      .m_data (fifo_data),
      .count  (fifo_count)
  );

  // the buffer never refuses: a burst is asked only with room for it
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_room = fifo_room;
  /* verilator lint_on UNUSEDSIGNAL */

  // header fields
  wire [31:0] hdr_magic = header_reg[31:0];
  wire [31:0] hdr_seq = header_reg[63:32];
  wire [15:0] hdr_count = header_reg[79:64];
  wire [15:1] hdr_flags = header_reg[95:81];
  // the forced flag does not change how a unit is replayed
  /* verilator lint_off UNUSEDSIGNAL */
  wire hdr_forced = header_reg[80];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] hdr_first = header_reg[127:96];
  wire        hdr_accept = (hdr_magic == JOURNAL_MAGIC) && (hdr_seq == expect_seq_reg) &&
                           (hdr_count != 16'd0) && (hdr_count <= 16'd510) && (hdr_flags[15:1] == 15'd0);

  // the record under the head: records 0 and 1 share the header beat, record
  // i >= 2 is word (2 + i) mod 4 of beat (2 + i) / 4
  wire [1:0] rec_slot = rec_index_reg[1:0] + 2'd2;
  wire rec_in_header = (rec_index_reg < 10'd2);
  wire rec_avail = rec_in_header || fifo_valid;
  reg [63:0] rec;
  always @(*) begin
    if (rec_in_header) rec = rec_index_reg[0] ? header_reg[255:192] : header_reg[191:128];
    else begin
      case (rec_slot[1:0])
        2'd0: rec = fifo_data[63:0];
        2'd1: rec = fifo_data[127:64];
        2'd2: rec = fifo_data[191:128];
        default: rec = fifo_data[255:192];
      endcase
    end
  end

  // only the sign of a wrapping distance matters
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] rec_number = rec_first_reg + {22'd0, rec_index_reg};
  wire [31:0] rec_gap = rec_number - start_record;
  /* verilator lint_on UNUSEDSIGNAL */
  wire rec_live = !rec_gap[31];
  wire rec_mapset = rec[63];
  wire [4:0] rec_type = rec[62:58];
  wire rec_trim = !rec_mapset && (rec_type == `BFT_RT_TRIM);
  wire rec_config = !rec_mapset && (rec_type == `BFT_RT_CONFIG);
  wire        rec_sb = !rec_mapset && ((rec_type == `BFT_RT_SB_OPEN) || (rec_type == `BFT_RT_SB_CLOSE) ||
                                       (rec_type == `BFT_RT_SB_ERASE) ||
                                       (rec_type == `BFT_RT_SUMMARY_SET));
  wire rec_bad = !rec_mapset && (rec_type == `BFT_RT_BAD_BLOCK);
  // NEXT_MAP_SB, or the one that a round-start record repeats
  wire        rec_next = !rec_mapset && ((rec_type == `BFT_RT_NEXT_MAP_SB) ||
                                         ((rec_type == `BFT_RT_CKPT_START) && rec[42])) &&
                         (rec[9:0] != sb_reg);
  // after a config record, bft_cfg applies it whole (with any map page fill)
  // before a later record may touch the map
  reg [1:0] crep_hold_reg;
  reg crep_pending_reg;
  reg crep_ready_reg;
  wire crep_busy = (crep_hold_reg != 2'd0) || crep_pending_reg;
  wire in_records = (head_state_reg == HS_RECORDS) && rec_avail && !crep_busy;
  wire want_map = in_records && rec_live && (rec_mapset || rec_trim);
  wire want_crep = in_records && rec_live && rec_config;
  wire want_sb = in_records && rec_live && rec_sb;
  wire want_bad = in_records && rec_live && rec_bad;
  wire        rec_done = in_records &&
                         (want_map ? (map_ready && mark_room) :
                          want_crep ? crep_ready : want_sb ? sbrec_ready :
                          want_bad ? bad_ready : 1'b1);
  wire rec_last = (rec_index_reg + 10'd1 == rec_count_reg);

  assign map_valid   = want_map && mark_room;
  assign map_op      = rec_mapset ? `BFT_MOP_RAW_WRITE : `BFT_MOP_UNMAP;
  assign map_gmi     = rec_mapset ? rec[62:32] : {rec[57:33], rec[11:6]};
  assign map_value   = rec_mapset ? rec[31:0] : {26'd0, rec[5:0]};
  assign mark_valid  = map_valid && map_ready;
  assign mark_group  = rec_mapset ? rec[62:46] : rec[57:41];
  assign crep_valid  = want_crep;
  assign crep_data   = rec;
  assign sbrec_valid = want_sb;
  assign sbrec_data  = rec;
  assign bad_valid   = want_bad;
  assign bad_sb      = rec[`BFT_SB_W-1:0];
  assign bad_index   = rec[17:10];

  // a beat leaves the buffer after its last record
  assign fifo_pop    = rec_done && !rec_in_header && ((rec_slot[1:0] == 2'd3) || rec_last);

  wire head_accept = (head_state_reg == HS_JUDGE) && hdr_accept;
  assign head_pop = ((head_state_reg == HS_JUDGE) && !head_accept) ||
                    ((head_state_reg == HS_WAIT) && head_ready && !head_ok && !stop_reg && !chain_end_reg) ||
                    ((head_state_reg == HS_DRAIN) && head_ready) || (rec_done && rec_last);

  // DDR: the header beat, then the record beats in bursts of up to eight
  wire [6:0] beats_left = beats_last_reg - beats_asked_reg;
  wire [3:0] chunk = (beats_left > 7'd8) ? 4'd8 : beats_left[3:0];
  wire        ask_records = (head_state_reg == HS_RECORDS) && (beats_left != 7'd0) &&
                            (inflight_reg == 4'd0) && (fifo_count <= 5'd8) && !ar_pending_reg;

  assign ar_valid = ar_pending_reg;
  assign ar_addr  = {head_page_reg, ar_beat_reg[6:0], 5'd0};
  assign ar_len   = {{(`BFT_DDR_LEN_W - 4) {1'b0}}, ar_len_reg};

  wire stop_now = (head_state_reg == HS_WAIT) && head_ready && head_erased &&
                  (erased_run_reg + 11'd1 >= stripe_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      head_state_reg    <= HS_IDLE;
      crep_hold_reg     <= 2'd0;
      crep_pending_reg  <= 1'b0;
      crep_ready_reg    <= 1'b0;
      head_reg          <= 6'd0;
      header_reg        <= 256'd0;
      expect_seq_reg    <= 32'd0;
      rec_index_reg     <= 10'd0;
      rec_count_reg     <= 10'd0;
      rec_first_reg     <= 32'd0;
      beats_asked_reg   <= 7'd0;
      beats_last_reg    <= 7'd0;
      ar_pending_reg    <= 1'b0;
      ar_beat_reg       <= 7'd0;
      ar_len_reg        <= 4'd0;
      inflight_reg      <= 4'd0;
      erased_run_reg    <= 11'd0;
      stop_reg          <= 1'b0;
      next_sb_reg       <= 10'd0;
      next_sb_valid_reg <= 1'b0;
      done              <= 1'b0;
      units_applied     <= 32'd0;
      records_applied   <= 32'd0;
    end else begin
      done <= 1'b0;
      crep_ready_reg <= crep_ready;
      if (crep_hold_reg != 2'd0) crep_hold_reg <= crep_hold_reg - 2'd1;
      else if (crep_pending_reg && crep_ready_reg) crep_pending_reg <= 1'b0;
      if (crep_valid && crep_ready) begin
        crep_hold_reg    <= 2'd2;
        crep_pending_reg <= 1'b1;
      end
      if (ar_pending_reg && ar_ready) ar_pending_reg <= 1'b0;
      if (r_valid && (head_state_reg == HS_RECORDS)) inflight_reg <= inflight_reg - 4'd1;
      if (head_pop) begin
        head_reg      <= head_reg + 6'd1;
        head_page_reg <= base_reg + {22'd0, head_reg + 6'd1};
      end
      if (sb_cross) next_sb_valid_reg <= 1'b0;

      case (head_state_reg)
        HS_IDLE: begin
          if (start) begin
            head_state_reg    <= HS_WAIT;
            head_reg          <= 6'd0;
            head_page_reg     <= base_reg;
            expect_seq_reg    <= start_seq;
            erased_run_reg    <= 11'd0;
            stop_reg          <= 1'b0;
            next_sb_valid_reg <= 1'b0;
            units_applied     <= 32'd0;
            records_applied   <= 32'd0;
          end
        end
        HS_WAIT: begin
          if (stop_reg || chain_end_reg) begin
            head_state_reg <= HS_DRAIN;
          end else if (head_ready) begin
            if (head_erased) begin
              erased_run_reg <= erased_run_reg + 11'd1;
              if (stop_now) stop_reg <= 1'b1;
            end else if (!head_ok) begin
              // unreadable: neither erased nor a unit
              erased_run_reg <= 11'd0;
            end else begin
              ar_pending_reg <= 1'b1;
              ar_beat_reg    <= 7'd0;
              ar_len_reg     <= 4'd0;
              head_state_reg <= HS_HEAD;
            end
          end
        end
        HS_HEAD: begin
          if (r_valid) begin
            header_reg     <= r_data;
            head_state_reg <= HS_JUDGE;
          end
        end
        // content never makes a position erased: map pages of UNMAPPED
        // entries and pad words read as all ones too
        HS_JUDGE: begin
          head_state_reg <= HS_WAIT;
          erased_run_reg <= 11'd0;
        end
        HS_RECORDS: begin
          if (ask_records) begin
            ar_pending_reg  <= 1'b1;
            ar_beat_reg     <= beats_asked_reg + 7'd1;
            ar_len_reg      <= chunk - 4'd1;
            inflight_reg    <= chunk - {3'd0, r_valid};
            beats_asked_reg <= beats_asked_reg + {3'd0, chunk};
          end
          if (rec_done) begin
            rec_index_reg <= rec_index_reg + 10'd1;
            if (want_map || want_crep || want_sb || want_bad)
              records_applied <= records_applied + 32'd1;
            if (rec_live && rec_next) begin
              next_sb_reg       <= rec[9:0];
              next_sb_valid_reg <= 1'b1;
            end
            if (rec_last) begin
              expect_seq_reg <= expect_seq_reg + 32'd1;
              units_applied  <= units_applied + 32'd1;
              head_state_reg <= HS_WAIT;
            end
          end
        end
        // Reads issued past the end still return their status. A config
        // record may still be applying in bft_cfg, and the closing round
        // must not snapshot the tables before it is done.
        HS_DRAIN: begin
          if (held_reg == 7'd0 && !op_valid && !crep_busy) begin
            done           <= 1'b1;
            head_state_reg <= HS_IDLE;
          end
        end
        default: head_state_reg <= HS_IDLE;
      endcase

      // an accepted unit: its record beats follow
      if (head_accept) begin
        head_state_reg  <= HS_RECORDS;
        rec_index_reg   <= 10'd0;
        rec_count_reg   <= hdr_count[9:0];
        rec_first_reg   <= hdr_first;
        beats_asked_reg <= 7'd0;
        beats_last_reg  <= hdr_count[8:2] + {6'd0, &hdr_count[1:0]};
        erased_run_reg  <= 11'd0;
      end
    end
  end

endmodule
