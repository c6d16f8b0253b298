// Summary rewrites: which summary the writer takes next
//
// A rewrite that bft_alloc asks for goes first, between any two steps of a
// pass. A pass reads the table entry of every superblock in turn and hands the
// writer each CLOSED or VICTIM superblock whose summary must move: for REPLAY
// every summary held by another superblock, then the rebuilt P2L list; for a
// die drain every summary with a unit on the die, which the writer decides by
// a dry walk; for a reclaim every summary held by the superblock reclaimed.
`include "bft_defs.vh"
`include "bft_sbt_defs.vh"

module bft_jrnl_sumw_seq (
    input wire        clk,
    input wire        rst_n,
    input wire [10:0] reg_geom_blocks,

    // summary rewrites for bft_alloc
    input  wire                     srw_valid,
    output wire                     srw_ready,
    input  wire [    `BFT_SB_W-1:0] srw_sb,
    input  wire [`BFT_HANDLE_W-1:0] srw_ref,
    output reg                      srw_done_valid,
    output reg  [    `BFT_SB_W-1:0] srw_done_sb,
    output reg                      srw_done_ok,
    output reg  [   `BFT_PUA_W-1:0] srw_done_pua,

    // passes: REPLAY, die drain, map/journal reclaim
    input  wire                  rpl_start,
    output reg                   rpl_done,
    input  wire                  drain_req,
    input  wire [`BFT_DIE_W-1:0] drain_die,
    output reg                   drain_copied,
    input  wire                  reclaim_valid,
    input  wire [ `BFT_SB_W-1:0] reclaim_sb,
    output reg                   reclaim_done,

    // superblocks whose P2L REPLAY rebuilt
    input  wire                     rbl_valid,
    output wire                     rbl_ready,
    input  wire [    `BFT_SB_W-1:0] rbl_sb,
    input  wire [`BFT_HANDLE_W-1:0] rbl_ref,
    input  wire [`BFT_ECOUNT_W-1:0] rbl_ecount,
    input  wire                     rbl_last,
    input  wire                     rbl_none,

    // table entries
    output wire                 snap_valid,
    output wire [`BFT_SB_W-1:0] snap_sb,
    input  wire                 snap_done,
    input  wire [         63:0] snap_data,
    input  wire [         31:0] snap_sum,

    // writer
    output wire                     wr_valid,
    input  wire                     wr_ready,
    output wire [    `BFT_SB_W-1:0] wr_sb,
    output wire [`BFT_ECOUNT_W-1:0] wr_ecount,
    output wire                     wr_nand,
    output wire [   `BFT_PUA_W-1:0] wr_addr,
    output wire                     wr_return,
    output wire                     wr_filter,
    output wire [   `BFT_DIE_W-1:0] wr_die,
    input  wire                     wr_done_valid,
    input  wire                     wr_done_ok,
    input  wire [   `BFT_PUA_W-1:0] wr_done_pua,

    output wire busy
);

  localparam [1:0] P_NONE = 2'd0;
  localparam [1:0] P_REPLAY = 2'd1;
  localparam [1:0] P_DRAIN = 2'd2;
  localparam [1:0] P_RECLAIM = 2'd3;

  localparam [3:0] Q_IDLE = 4'd0;
  localparam [3:0] Q_SNAP = 4'd1;
  localparam [3:0] Q_JUDGE = 4'd2;
  localparam [3:0] Q_WRITE = 4'd3;
  localparam [3:0] Q_WAIT = 4'd4;
  localparam [3:0] Q_NEXT = 4'd5;
  localparam [3:0] Q_SRW = 4'd6;
  localparam [3:0] Q_SRW_WAIT = 4'd7;
  localparam [3:0] Q_RBL = 4'd8;
  localparam [3:0] Q_RBL_WRITE = 4'd9;
  localparam [3:0] Q_RBL_WAIT = 4'd10;
  localparam [3:0] Q_RBL_TAKE = 4'd11;


  reg [3:0] state_reg;
  reg [1:0] pass_reg;
  reg [`BFT_SB_W-1:0] sb_reg;
  reg [`BFT_SB_W-1:0] target_reg;
  reg [`BFT_DIE_W-1:0] die_reg;
  reg rpl_pend_reg;
  reg [`BFT_SBS_W-1:0] entry_state_reg;
  reg [`BFT_ECOUNT_W-1:0] entry_ecount_reg;
  reg [`BFT_PUA_W-1:0] entry_sum_reg;
  reg entry_empty_reg;

  // A superblock without valid units needs no summary, since GC erases it at once. After a cut
  // that lost its SB_ERASE record it may even be free on NAND.
  wire entry_live = ((entry_state_reg == `BFT_SBS_CLOSED) || (entry_state_reg == `BFT_SBS_VICTIM)) &&
                    (entry_sum_reg != `BFT_MAP_UNMAPPED) && !entry_empty_reg;
  wire [`BFT_SB_W-1:0] holder = entry_sum_reg[`BFT_PUA_BLOCK];
  wire entry_moves = entry_live && ((pass_reg == P_DRAIN) ||
                                    ((pass_reg == P_RECLAIM) && (holder == target_reg)) ||
                                    ((pass_reg == P_REPLAY) && (holder != sb_reg)));

  assign busy       = (state_reg != Q_IDLE) || rpl_pend_reg;
  assign snap_valid = (state_reg == Q_SNAP);
  assign snap_sb    = sb_reg;
  assign srw_ready  = (state_reg == Q_SRW) && wr_ready;
  assign rbl_ready  = (state_reg == Q_RBL_TAKE);

  // writer request: the rewrite of bft_alloc, a rebuilt P2L or a table entry
  wire from_srw = (state_reg == Q_SRW);
  wire from_rbl = (state_reg == Q_RBL_WRITE);
  assign wr_valid  = (from_srw && srw_valid) || from_rbl || (state_reg == Q_WRITE);
  assign wr_sb     = from_srw ? srw_sb : from_rbl ? rbl_sb : sb_reg;
  assign wr_ecount = from_rbl ? rbl_ecount : entry_ecount_reg;
  assign wr_nand   = !from_srw && !from_rbl;
  assign wr_addr   = from_srw ? srw_ref : from_rbl ? rbl_ref : entry_sum_reg;
  assign wr_return = from_srw;
  assign wr_filter = !from_srw && !from_rbl && (pass_reg == P_DRAIN);
  assign wr_die    = die_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= Q_IDLE;
      pass_reg       <= P_NONE;
      sb_reg         <= {`BFT_SB_W{1'b0}};
      rpl_pend_reg   <= 1'b0;
      rpl_done       <= 1'b0;
      drain_copied   <= 1'b0;
      reclaim_done   <= 1'b0;
      srw_done_valid <= 1'b0;
    end else begin
      rpl_done       <= 1'b0;
      reclaim_done   <= 1'b0;
      srw_done_valid <= 1'b0;
      if (rpl_start) rpl_pend_reg <= 1'b1;
      if (!drain_req) drain_copied <= 1'b0;

      case (state_reg)
        Q_IDLE: begin
          sb_reg <= {{(`BFT_SB_W - 1) {1'b0}}, 1'b1};
          if (srw_valid) begin
            pass_reg  <= P_NONE;
            state_reg <= Q_SRW;
          end else if (rpl_pend_reg) begin
            rpl_pend_reg <= 1'b0;
            pass_reg     <= P_REPLAY;
            state_reg    <= Q_SNAP;
          end else if (drain_req && !drain_copied) begin
            pass_reg  <= P_DRAIN;
            state_reg <= Q_SNAP;
          end else if (reclaim_valid && !reclaim_done) begin
            pass_reg  <= P_RECLAIM;
            state_reg <= Q_SNAP;
          end
        end

        Q_SNAP: begin
          if (snap_done) state_reg <= Q_JUDGE;
        end
        Q_JUDGE: state_reg <= entry_moves ? Q_WRITE : Q_NEXT;
        Q_WRITE: if (wr_ready) state_reg <= Q_WAIT;
        Q_WAIT:  if (wr_done_valid) state_reg <= Q_NEXT;

        Q_NEXT: begin
          if (srw_valid) begin
            state_reg <= Q_SRW;
          end else if ({1'b0, sb_reg} + 11'd1 < reg_geom_blocks) begin
            sb_reg    <= sb_reg + 1'b1;
            state_reg <= Q_SNAP;
          end else begin
            state_reg <= (pass_reg == P_REPLAY) ? Q_RBL : Q_IDLE;
            if (pass_reg == P_DRAIN) drain_copied <= 1'b1;
            if (pass_reg == P_RECLAIM) reclaim_done <= 1'b1;
          end
        end

        Q_SRW: if (srw_valid && wr_ready) state_reg <= Q_SRW_WAIT;
        Q_SRW_WAIT: begin
          if (wr_done_valid) begin
            srw_done_valid <= 1'b1;
            state_reg      <= (pass_reg == P_NONE) ? Q_IDLE : Q_NEXT;
          end
        end

        // the rebuilt P2L areas, each in mode SET
        Q_RBL: begin
          if (rbl_none) begin
            rpl_done  <= 1'b1;
            state_reg <= Q_IDLE;
          end else if (rbl_valid) begin
            state_reg <= Q_RBL_WRITE;
          end
        end
        Q_RBL_WRITE: if (wr_ready) state_reg <= Q_RBL_WAIT;
        Q_RBL_WAIT: if (wr_done_valid) state_reg <= Q_RBL_TAKE;
        Q_RBL_TAKE: begin
          state_reg <= rbl_last ? Q_IDLE : Q_RBL;
          if (rbl_last) rpl_done <= 1'b1;
        end
        default: state_reg <= Q_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (state_reg == Q_IDLE) begin
      die_reg    <= drain_die;
      target_reg <= reclaim_sb;
    end
    if ((state_reg == Q_SNAP) && snap_done) begin
      entry_state_reg  <= snap_data[23:20];
      entry_ecount_reg <= snap_data[47:32];
      entry_sum_reg    <= snap_sum;
      entry_empty_reg  <= (snap_data[19:0] == 20'd0);
    end
    if (srw_valid && srw_ready) srw_done_sb <= srw_sb;
    if ((state_reg == Q_SRW_WAIT) && wr_done_valid) begin
      srw_done_ok  <= wr_done_ok;
      srw_done_pua <= wr_done_pua;
    end
  end

  // the rest of an entry is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_entry = &{1'b0, snap_data[63:48], snap_data[31:24]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
