// Epoch commit properties of the formal proof, with a namespace model that
// checks the answer of every translation against the last commit
`include "bft_defs.vh"

module bft_formal_cfg_check (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    s_cfg_valid,
    input wire                    s_cfg_ready,
    input wire [ `BFT_CFGD_W-1:0] s_cfg_data,
    input wire [`BFT_EPOCH_W-1:0] cfg_epoch,
    input wire                    cfg_bank,
    input wire                    xlat_valid,
    input wire                    xlat_bank,
    input wire [   `BFT_NS_W-1:0] xlat_ns,
    input wire [  `BFT_LBA_W-1:0] xlat_lba_first,
    input wire [  `BFT_LBA_W-1:0] xlat_lba_last,
    input wire                    xlat_rsp_valid,
    input wire [             3:0] xlat_rsp_status,
    input wire                    cfgrec_valid,
    input wire                    cfgrec_ready,
    input wire [  `BFT_REC_W-1:0] cfgrec_data,
    input wire [             5:0] state,
    input wire                    release_path,
    input wire                    replay_flip,
    input wire                    post_op,
    input wire                    sync_pending,
    input wire                    build_valid,
    input wire [             1:0] build_banks
);

  localparam NS = `BFT_NAMESPACES;
  localparam EW = `BFT_EPOCH_W;
  localparam QD = 8;
  localparam [5:0] ST_TARGET = 6'd11;
  localparam [5:0] ST_DURABLE = 6'd12;
  localparam [5:0] ST_DONE = 6'd17;
  localparam [5:0] ST_REL_BUILD = 6'd30;
  localparam [5:0] ST_CLD = 6'd32;
  localparam [5:0] ST_COPYBACK = 6'd37;
  localparam [5:0] ST_COPYBACK_END = 6'd38;

  wire [EW-1:0] rec_epoch = cfgrec_data[53:46];
  wire rec_fire = cfgrec_valid && cfgrec_ready;
  wire rec_commit = rec_fire && !release_path;
  wire cld_apply = state == ST_CLD;

  // flips and epochs
  a_bank_flip :
  assert property (@(posedge clk) disable iff (!rst_n) rec_commit |=> cfg_bank != $past(cfg_bank));
  a_bank_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rec_commit && !replay_flip |=> cfg_bank == $past(
      cfg_bank
  ));
  a_epoch_step :
  assert property (@(posedge clk) disable iff (!rst_n) rec_commit |=> cfg_epoch == $past(
      cfg_epoch
  ) + 1'b1);
  a_epoch_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rec_commit && !replay_flip && !cld_apply |=> cfg_epoch == $past(
      cfg_epoch
  ));
  a_record_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) rec_commit |-> rec_epoch == cfg_epoch + 1'b1);
  a_release_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_fire && release_path |-> rec_epoch == cfg_epoch);

  // one operation in commit at a time
  a_one_commit :
  assert property (@(posedge clk) disable iff (!rst_n) rec_commit |=> !cfgrec_valid until post_op);
  a_commit_states :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_commit |=> (state == ST_TARGET || state == ST_DURABLE || state == ST_DONE ||
                      state == ST_COPYBACK || state == ST_COPYBACK_END) until post_op);

  // the active bank is rewritten only by a release or a snapshot load
  a_active_bank_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      build_valid && build_banks[cfg_bank] |-> state == ST_REL_BUILD || cld_apply);

  // operations in queue order; the head is the one being processed
  reg [7:0] q_op_reg[0:QD-1];
  reg [`BFT_NS_W-1:0] q_ns_reg[0:QD-1];
  reg [31:0] q_size_reg[0:QD-1];
  reg [3:0] q_count_reg;
  wire q_push = s_cfg_valid && s_cfg_ready;
  wire [3:0] q_slot = q_count_reg - (post_op ? 4'd1 : 4'd0);
  integer i;
  always @(posedge clk) begin
    if (!rst_n) q_count_reg <= 4'd0;
    else q_count_reg <= q_count_reg + (q_push ? 4'd1 : 4'd0) - (post_op ? 4'd1 : 4'd0);
    if (post_op) begin
      for (i = 0; i < QD - 1; i = i + 1) begin
        q_op_reg[i]   <= q_op_reg[i+1];
        q_ns_reg[i]   <= q_ns_reg[i+1];
        q_size_reg[i] <= q_size_reg[i+1];
      end
    end
    if (q_push) begin
      q_op_reg[q_slot[2:0]]   <= s_cfg_data[`BFT_CFGD_OP];
      q_ns_reg[q_slot[2:0]]   <= s_cfg_data[`BFT_CFGD_NS];
      q_size_reg[q_slot[2:0]] <= s_cfg_data[`BFT_CFGD_ARG0];
    end
  end

  wire [7:0] head_op = q_op_reg[0];
  wire [`BFT_NS_W-1:0] head_ns = q_ns_reg[0];
  a_record_of_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_commit |-> q_count_reg != 4'd0 && {4'd0, cfgrec_data[57:54]} == head_op &&
      cfgrec_data[45:41] == head_ns);

  // committed namespace state, and the state before the last flip; a replayed
  // record or a snapshot load leaves the model unknown
  reg [NS-1:0] known_reg;
  reg [NS-1:0] active_reg;
  reg [NS-1:0] prev_known_reg;
  reg [NS-1:0] prev_active_reg;
  reg [31:0] size_reg[0:NS-1];
  reg [31:0] prev_size_reg[0:NS-1];
  always @(posedge clk) begin
    if (!rst_n) begin
      known_reg <= {NS{1'b1}};
      active_reg <= {NS{1'b0}};
      prev_known_reg <= {NS{1'b0}};
    end else if (replay_flip || cld_apply) begin
      known_reg <= {NS{1'b0}};
      prev_known_reg <= {NS{1'b0}};
    end else if (rec_commit) begin
      prev_known_reg  <= known_reg;
      prev_active_reg <= active_reg;
      for (i = 0; i < NS; i = i + 1) prev_size_reg[i] <= size_reg[i];
      if (head_op == `BFT_CFGOP_NS_CREATE) begin
        known_reg[head_ns]  <= 1'b1;
        active_reg[head_ns] <= 1'b1;
        size_reg[head_ns]   <= q_size_reg[0];
      end
      if (head_op == `BFT_CFGOP_NS_RESIZE) size_reg[head_ns] <= q_size_reg[0];
      if (head_op == `BFT_CFGOP_NS_DELETE) begin
        known_reg[head_ns]  <= 1'b1;
        active_reg[head_ns] <= 1'b0;
      end
    end
  end

  // translations: a request of the current bank follows the last commit, one
  // of the old bank follows the commit before it until the banks are synced
  wire req_new = xlat_valid && xlat_bank == cfg_bank && known_reg[xlat_ns];
  wire req_old = xlat_valid && xlat_bank != cfg_bank && sync_pending && prev_known_reg[xlat_ns];
  wire exp_active = req_new ? active_reg[xlat_ns] : prev_active_reg[xlat_ns];
  wire [31:0] exp_size = req_new ? size_reg[xlat_ns] : prev_size_reg[xlat_ns];
  wire [3:0] exp_status = !exp_active ? `BFT_ST_NS_INACTIVE :
      (xlat_lba_last >= exp_size || xlat_lba_last < xlat_lba_first) ? `BFT_ST_LBA_RANGE :
      `BFT_ST_OK;

  a_xlat_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      (req_new || req_old) |-> ##2 xlat_rsp_valid && xlat_rsp_status == $past(
      exp_status, 2
  ));

endmodule
