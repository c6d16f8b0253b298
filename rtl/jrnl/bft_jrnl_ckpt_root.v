// Root candidates and the root write of a checkpoint round
//
// The root candidates are block 0 of plane 0 on dies 0 to 3. We write roots
// alternately to the two lowest good candidates, each to the next free page
// of its block, and erase a candidate only while another good candidate holds
// the newest root (after a format, no root of ours exists and every candidate
// is erased once). A failed program or erase retires the candidate, and the
// next good one takes its place.
`include "bft_defs.vh"

module bft_jrnl_ckpt_root (
    input wire        clk,
    input wire        rst_n,
    input wire [ 6:0] reg_geom_dies,
    input wire [11:0] reg_geom_pages,
    input wire [27:0] root_base,
    input wire [ 3:0] avoid,

    input wire        format,
    input wire        resume,
    input wire [ 1:0] resume_die,
    input wire [27:0] resume_seq,
    input wire [47:0] resume_next,
    input wire        prep,
    input wire        write,
    input wire        go,

    // header fields
    input wire [ 31:0] journal_pua,
    input wire [ 31:0] journal_seq,
    input wire [ 31:0] start_record,
    input wire [ 31:0] round,
    input wire [ 31:0] extents,
    input wire [ 31:0] index_pua0,
    input wire [ 31:0] index_pua1,
    input wire [ 31:0] sbt_pua0,
    input wire [ 31:0] sbt_pua1,
    input wire [ 31:0] cfg_pua0,
    input wire [ 31:0] cfg_pua1,
    input wire [ 31:0] flags,
    input wire [ 31:0] sbt_pua2,
    input wire [255:0] bad_puas,

    output reg         done,
    output reg  [ 3:0] done_status,
    output reg  [27:0] done_seq,
    output wire        idle,

    // root program and erase
    output reg                      jop_valid,
    input  wire                     jop_ready,
    output reg  [              3:0] jop_kind,
    output reg  [   `BFT_PUA_W-1:0] jop_pua,
    output wire [  `BFT_PLANES-1:0] jop_pmask,
    output wire [`BFT_HANDLE_W-1:0] jop_ref,
    output reg  [  `BFT_OPID_W-1:0] jop_opid,
    output wire                     jop_urgent,
    input  wire                     jst_valid,
    output wire                     jst_ready,
    // statuses on jst are ours, so only the index bits are decoded
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `BFT_OPID_W-1:0] jst_opid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [              3:0] jst_status,

    // staging writes
    output wire                       w_valid,
    input  wire                       w_ready,
    output wire [               34:0] w_addr,
    output wire [`BFT_DDR_DATA_W-1:0] w_data,
    output wire [`BFT_DDR_STRB_W-1:0] w_strb,
    input  wire [               15:0] w_push_count,
    input  wire [               15:0] w_ack_count,

    // candidate state, for the checker
    output wire [3:0] cand_good,
    output wire       newest_valid,
    output wire [1:0] newest
);

  localparam [31:0] ROOT_MAGIC = 32'h5254_4642;
  localparam [31:0] ROOT_VERSION = 32'd3;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_CRC = 3'd1;
  localparam [2:0] ST_STAGE = 3'd2;
  localparam [2:0] ST_FENCE = 3'd3;
  localparam [2:0] ST_WAIT = 3'd4;
  localparam [2:0] ST_PROG = 3'd5;
  localparam [2:0] ST_STATUS = 3'd6;

  reg     [ 2:0] state_reg;
  reg     [ 3:0] good_reg;
  reg     [ 3:0] clean_reg;
  reg     [ 3:0] erasing_reg;
  reg     [ 3:0] want_reg;
  reg     [11:0] page_reg         [0:3];
  reg            newest_valid_reg;
  reg     [ 1:0] newest_reg;
  reg     [27:0] seq_reg;
  reg     [ 4:0] word_reg;
  reg     [31:0] crc_reg;
  reg     [ 1:0] beat_reg;
  reg     [ 1:0] copy_reg;
  reg     [15:0] fence_reg;
  reg     [ 1:0] target_reg;

  integer        d;

  assign cand_good    = good_reg;
  assign newest_valid = newest_valid_reg;
  assign newest       = newest_reg;
  assign jop_pmask    = 4'b0001;
  assign jop_ref      = {4'd0, root_base};
  assign jop_urgent   = 1'b0;
  assign jst_ready    = rst_n;

  // -------------------------------------------------------------------------
  // Target: the lowest good candidate that does not hold the newest root.
  // A candidate on a retired die takes no new root, but the root it holds
  // still counts for the erase rule, since the die can still be read.
  // -------------------------------------------------------------------------
  reg [1:0] target;
  reg       target_found;
  always @(*) begin
    target       = newest_reg;
    target_found = newest_valid_reg && good_reg[newest_reg] && !avoid[newest_reg];
    for (d = 3; d >= 0; d = d - 1) begin
      if (good_reg[d] && !avoid[d] && !(newest_valid_reg && newest_reg == d[1:0])) begin
        target       = d[1:0];
        target_found = 1'b1;
      end
    end
  end

  reg [3:0] erase_allowed;
  reg [3:0] needs_erase;
  always @(*) begin
    for (d = 0; d < 4; d = d + 1) begin
      erase_allowed[d] = good_reg[d] &&
          (!newest_valid_reg || (good_reg[newest_reg] && newest_reg != d[1:0]));
      needs_erase[d] = !clean_reg[d] || (page_reg[d] == reg_geom_pages);
    end
  end

  // -------------------------------------------------------------------------
  // Root header and its check word
  // -------------------------------------------------------------------------
  function [31:0] crc32_word;
    input [31:0] crc;
    input [31:0] data;
    integer i;
    reg [31:0] c;
    begin
      c = crc;
      for (i = 0; i < 32; i = i + 1) c = (c >> 1) ^ (32'hEDB8_8320 & {32{c[0] ^ data[i]}});
      crc32_word = c;
    end
  endfunction

  reg [31:0] header_word;
  always @(*) begin
    case (word_reg[3:0])
      4'd0: header_word = ROOT_MAGIC;
      4'd1: header_word = ROOT_VERSION;
      4'd2: header_word = {4'd0, seq_reg + 28'd1};
      4'd3: header_word = journal_pua;
      4'd4: header_word = journal_seq;
      4'd5: header_word = start_record;
      4'd6: header_word = round;
      4'd7: header_word = extents;
      4'd8: header_word = index_pua0;
      4'd9: header_word = index_pua1;
      4'd10: header_word = sbt_pua0;
      4'd11: header_word = sbt_pua1;
      4'd12: header_word = cfg_pua0;
      4'd13: header_word = cfg_pua1;
      4'd14: header_word = flags;
      default: header_word = sbt_pua2;
    endcase
    // words 16 to 23: the bad-map units
    if (word_reg[4]) header_word = bad_puas[{word_reg[2:0], 5'd0}+:32];
  end

  wire [`BFT_DDR_DATA_W-1:0] beat_low = {
    extents,
    round,
    start_record,
    journal_seq,
    journal_pua,
    4'd0,
    seq_reg + 28'd1,
    ROOT_VERSION,
    ROOT_MAGIC
  };
  wire [`BFT_DDR_DATA_W-1:0] beat_high = {
    sbt_pua2, flags, cfg_pua1, cfg_pua0, sbt_pua1, sbt_pua0, index_pua1, index_pua0
  };
  wire [`BFT_DDR_DATA_W-1:0] beat_check = {224'd0, ~crc_reg};

  // The root and three copies fill the four units of the page. Only the
  // first four beats of each unit are written.
  assign w_valid = (state_reg == ST_STAGE);
  assign w_addr = {root_base + {26'd0, copy_reg}, 5'd0, beat_reg};
  assign w_data  = (beat_reg == 2'd0) ? beat_low : (beat_reg == 2'd1) ? beat_high :
                   (beat_reg == 2'd2) ? bad_puas : beat_check;
  assign w_strb = {`BFT_DDR_STRB_W{1'b1}};

  // -------------------------------------------------------------------------
  // Operations on jop
  // -------------------------------------------------------------------------
  wire       target_ready = target_found && good_reg[target] && clean_reg[target] &&
                            !needs_erase[target] && !erasing_reg[target];
  wire issue_prog = (state_reg == ST_WAIT) && go && target_ready && !jop_valid;
  wire [3:0] erase_pick = want_reg & ~erasing_reg & erase_allowed;
  reg [1:0] erase_die;
  always @(*) begin
    erase_die = 2'd0;
    for (d = 3; d >= 0; d = d - 1) if (erase_pick[d]) erase_die = d[1:0];
  end
  wire issue_erase = !issue_prog && !jop_valid && (erase_pick != 4'd0);
  wire jst_prog = jst_valid && jst_opid[2];
  wire jst_erase = jst_valid && !jst_opid[2];
  wire [1:0] jst_die = jst_opid[1:0];
  wire jst_ok = (jst_status == `BFT_NSTS_OK);
  // only the sign of a wrapping distance matters
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] fence_gap = w_ack_count - fence_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      jop_valid <= 1'b0;
      jop_kind  <= 4'd0;
      jop_pua   <= {`BFT_PUA_W{1'b0}};
      jop_opid  <= {`BFT_OPID_W{1'b0}};
    end else if (issue_prog) begin
      jop_valid <= 1'b1;
      jop_kind  <= `BFT_NK_PROGRAM;
      jop_pua   <= {4'd0, target, 2'd0, 10'd0, page_reg[target], 2'd0};
      jop_opid  <= {`BFT_OIC_JRNL, 10'd0, 1'b1, target};
    end else if (issue_erase) begin
      jop_valid <= 1'b1;
      jop_kind  <= `BFT_NK_ERASE;
      jop_pua   <= {4'd0, erase_die, 2'd0, 10'd0, 12'd0, 2'd0};
      jop_opid  <= {`BFT_OIC_JRNL, 10'd0, 1'b0, erase_die};
    end else if (jop_ready) begin
      jop_valid <= 1'b0;
    end
  end

  // -------------------------------------------------------------------------
  // Candidate state
  // -------------------------------------------------------------------------
  wire [3:0] erase_issued = issue_erase ? (4'd1 << erase_die) : 4'd0;
  wire want_target = (prep || (state_reg == ST_WAIT)) && target_found && needs_erase[target] &&
                     erase_allowed[target] && !erasing_reg[target] &&
                     !(issue_erase && (erase_die == target));
  wire [3:0] want_add = want_target ? (4'd1 << target) : 4'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      good_reg         <= 4'd0;
      clean_reg        <= 4'd0;
      erasing_reg      <= 4'd0;
      want_reg         <= 4'd0;
      newest_valid_reg <= 1'b0;
      newest_reg       <= 2'd0;
      seq_reg          <= 28'd0;
      for (d = 0; d < 4; d = d + 1) page_reg[d] <= 12'd0;
    end else if (format) begin
      // every candidate on a populated die is erased once
      for (d = 0; d < 4; d = d + 1) begin
        good_reg[d] <= (reg_geom_dies > d[6:0]);
        want_reg[d] <= (reg_geom_dies > d[6:0]);
      end
      clean_reg        <= 4'd0;
      newest_valid_reg <= 1'b0;
      newest_reg       <= 2'd0;
      seq_reg          <= 28'd0;
    end else if (resume) begin
      // after a rebuild: the root search found the newest root and the first
      // erased page of every candidate
      for (d = 0; d < 4; d = d + 1) begin
        good_reg[d]  <= (reg_geom_dies > d[6:0]);
        clean_reg[d] <= (reg_geom_dies > d[6:0]);
        page_reg[d]  <= resume_next[12*d+:12];
      end
      want_reg         <= 4'd0;
      newest_valid_reg <= 1'b1;
      newest_reg       <= resume_die;
      seq_reg          <= resume_seq;
    end else begin
      if (issue_erase) erasing_reg[erase_die] <= 1'b1;
      want_reg <= (want_reg & erase_allowed & ~erase_issued) | want_add;

      if (jst_erase) begin
        erasing_reg[jst_die] <= 1'b0;
        if (jst_ok) begin
          clean_reg[jst_die] <= 1'b1;
          page_reg[jst_die]  <= 12'd0;
        end else begin
          good_reg[jst_die]  <= 1'b0;
          clean_reg[jst_die] <= 1'b0;
        end
      end
      if (jst_prog && (state_reg == ST_STATUS)) begin
        if (jst_ok) begin
          page_reg[target_reg] <= page_reg[target_reg] + 12'd1;
          newest_valid_reg     <= 1'b1;
          newest_reg           <= target_reg;
          seq_reg              <= seq_reg + 28'd1;
        end else begin
          good_reg[target_reg]  <= 1'b0;
          clean_reg[target_reg] <= 1'b0;
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Root write sequence
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg   <= ST_IDLE;
      word_reg    <= 5'd0;
      crc_reg     <= 32'hFFFF_FFFF;
      beat_reg    <= 2'd0;
      copy_reg    <= 2'd0;
      fence_reg   <= 16'd0;
      target_reg  <= 2'd0;
      done        <= 1'b0;
      done_status <= `BFT_CFGS_OK;
      done_seq    <= 28'd0;
    end else begin
      done <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (write) begin
            state_reg <= ST_CRC;
            word_reg  <= 5'd0;
            crc_reg   <= 32'hFFFF_FFFF;
          end
        end
        ST_CRC: begin
          crc_reg  <= crc32_word(crc_reg, header_word);
          word_reg <= word_reg + 5'd1;
          if (word_reg == 5'd23) begin
            state_reg <= ST_STAGE;
            beat_reg  <= 2'd0;
            copy_reg  <= 2'd0;
          end
        end
        ST_STAGE: begin
          if (w_ready) begin
            beat_reg <= beat_reg + 2'd1;
            if (beat_reg == 2'd3) copy_reg <= copy_reg + 2'd1;
            if ((beat_reg == 2'd3) && (copy_reg == 2'd3)) begin
              state_reg <= ST_FENCE;
              fence_reg <= w_push_count + 16'd1;
            end
          end
        end
        ST_FENCE: begin
          if (!fence_gap[15]) state_reg <= ST_WAIT;
        end
        ST_WAIT: begin
          if (issue_prog) begin
            state_reg  <= ST_PROG;
            target_reg <= target;
          end else if (!target_found || (needs_erase[target] && !erase_allowed[target])) begin
            // no good candidate can take the root
            done        <= 1'b1;
            done_status <= `BFT_CFGS_FATAL;
            done_seq    <= seq_reg;
            state_reg   <= ST_IDLE;
          end
        end
        ST_PROG: begin
          if (jop_ready) state_reg <= ST_STATUS;
        end
        ST_STATUS: begin
          if (jst_prog) begin
            if (jst_ok) begin
              done        <= 1'b1;
              done_status <= `BFT_CFGS_OK;
              done_seq    <= seq_reg + 28'd1;
              state_reg   <= ST_IDLE;
            end else begin
              state_reg <= ST_WAIT;
            end
          end
        end
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  assign idle = (state_reg == ST_IDLE) && (erasing_reg == 4'd0) && (want_reg == 4'd0) && !jop_valid;

endmodule
