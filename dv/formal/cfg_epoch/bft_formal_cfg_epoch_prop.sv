// Epoch commit properties as immediate assertions, bound into the unit. The
// state invariants at the end make them inductive.
`include "bft_defs.vh"

module bft_formal_cfg_epoch_prop (
    input wire                    clk,
    input wire                    rst_n,
    input wire [`BFT_EPOCH_W-1:0] cfg_epoch,
    input wire                    cfg_bank,
    input wire                    cfgrec_valid,
    input wire                    cfgrec_ready,
    input wire [  `BFT_REC_W-1:0] cfgrec_data,
    input wire [             5:0] state,
    input wire                    release_path,
    input wire                    replay,
    input wire                    post_op,
    input wire                    build_valid,
    input wire [             1:0] build_banks
);

  localparam EW = `BFT_EPOCH_W;

  // states of the unit
  localparam [5:0] ST_IDLE = 6'd0;
  localparam [5:0] ST_LOAD = 6'd1;
  localparam [5:0] ST_COMMIT = 6'd10;
  localparam [5:0] ST_TARGET = 6'd11;
  localparam [5:0] ST_DURABLE = 6'd12;
  localparam [5:0] ST_DONE = 6'd17;
  localparam [5:0] ST_REL_START = 6'd24;
  localparam [5:0] ST_REL_REC = 6'd25;
  localparam [5:0] ST_REL_BUILD = 6'd30;
  localparam [5:0] ST_REL_DONE = 6'd31;
  localparam [5:0] ST_CLD = 6'd32;
  localparam [5:0] ST_CLD_DONE = 6'd33;
  localparam [5:0] ST_COPYBACK = 6'd37;
  localparam [5:0] ST_COPYBACK_END = 6'd38;

  reg after_reset_reg;
  always @(posedge clk) after_reset_reg <= rst_n;
  wire check = rst_n && after_reset_reg;

  wire [EW-1:0] rec_epoch = cfgrec_data[53:46];
  wire rec_fire = cfgrec_valid && cfgrec_ready;
  wire rec_commit = rec_fire && !release_path;

  reg bank_prev_reg;
  reg [EW-1:0] epoch_prev_reg;
  reg commit_prev_reg;
  reg commit_open_reg;
  always @(posedge clk) begin
    bank_prev_reg   <= cfg_bank;
    epoch_prev_reg  <= cfg_epoch;
    commit_prev_reg <= rec_commit;
    if (!rst_n) commit_open_reg <= 1'b0;
    else if (rec_commit) commit_open_reg <= 1'b1;
    else if (post_op) commit_open_reg <= 1'b0;
  end

  wire active_build = build_valid && build_banks[cfg_bank];
  wire release_state = state >= ST_REL_START && state <= ST_REL_DONE;
  wire commit_state = state == ST_TARGET || state == ST_DURABLE || state == ST_DONE ||
      state == ST_COPYBACK || state == ST_COPYBACK_END;

  always @(posedge clk) begin
    if (check) begin
      // the bank flips exactly in the cycle after a commit record is accepted
      assert ((cfg_bank != bank_prev_reg) == commit_prev_reg);

      // the epoch advances by one per commit and holds otherwise
      assert (cfg_epoch == epoch_prev_reg + (commit_prev_reg ? 1'b1 : 1'b0));

      // a commit record carries the next epoch, a release record the current one
      if (rec_commit) assert (rec_epoch == cfg_epoch + 1'b1);
      if (rec_fire && release_path) assert (rec_epoch == cfg_epoch);

      // one operation in commit at a time: no record is offered from a
      // commit until that operation completes
      if (commit_open_reg) assert (!cfgrec_valid);

      // translations of the current bank see the table of the last commit:
      // only a release rewrites an entry of the active bank
      if (active_build) assert (state == ST_REL_BUILD);

      // invariants
      assert (!replay);
      assert (state != ST_CLD && state != ST_CLD_DONE);
      if (cfgrec_valid)
        assert ((state == ST_COMMIT && !release_path) || (state == ST_REL_REC && release_path));
      if (release_path) assert (state == ST_IDLE || state == ST_LOAD || release_state);
      if (commit_open_reg) assert (commit_state);
    end
  end

endmodule

bind bft_cfg bft_formal_cfg_epoch_prop u_formal_prop (
    .clk         (clk),
    .rst_n       (rst_n),
    .cfg_epoch   (cfg_epoch),
    .cfg_bank    (cfg_bank),
    .cfgrec_valid(cfgrec_valid),
    .cfgrec_ready(cfgrec_ready),
    .cfgrec_data (cfgrec_data),
    .state       (ctl_state),
    .release_path(release_path),
    .replay      (replay),
    .post_op     (op_leave),
    .build_valid (build_valid),
    .build_banks (build_banks)
);
