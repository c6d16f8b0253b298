// Die queue with and without the mutant, from reset, with every output compared
`include "bft_defs.vh"
`include "bft_sched_defs.vh"

module miter (
    input wire                      clk,
    input wire                      rst_n,
    input wire [              15:0] reg_suspend_wait,
    input wire [              15:0] reg_suspend_limit,
    input wire [              15:0] reg_starve_limit,
    input wire [               3:0] reg_urgent_suspends,
    input wire [               7:0] reg_host_share,
    input wire [               7:0] reg_map_share,
    input wire                      mj_urgent,
    input wire                      mj_wait,
    input wire                      enq_host,
    input wire                      enq_valid,
    input wire [`BFT_SQ_KIND_W-1:0] enq_list,
    input wire                      enq_urgent,
    input wire                      pick,
    input wire                      opid_valid,
    input wire [   `BFT_OPID_W-1:0] opid,
    input wire                      stat_pending,
    input wire                      stat_valid,
    input wire [   `BFT_OPID_W-1:0] stat_opid
);

  wire [`BFT_SQ_SLOT_W-1:0] gold_enq_slot, gate_enq_slot;
  wire gold_adm_host, gate_adm_host;
  wire gold_adm_read, gate_adm_read;
  wire gold_adm_hg, gate_adm_hg;
  wire gold_adm_me, gate_adm_me;
  wire gold_adm_erase, gate_adm_erase;
  wire gold_dec_ok, gate_dec_ok;
  wire [`BFT_SQ_KIND_W-1:0] gold_dec_kind, gate_dec_kind;
  wire [`BFT_SQ_SLOT_W-1:0] gold_dec_slot, gate_dec_slot;
  wire gold_busy, gate_busy;
  wire gold_suspended, gate_suspended;
  wire [3:0] gold_urgent, gate_urgent;
  wire gold_fenced, gate_fenced;

  bft_sched_dieq gold (
      .clk                 (clk),
      .rst_n               (rst_n),
      .reg_suspend_wait    (reg_suspend_wait),
      .reg_suspend_limit   (reg_suspend_limit),
      .reg_starve_limit    (reg_starve_limit),
      .reg_urgent_suspends (reg_urgent_suspends),
      .reg_host_share      (reg_host_share),
      .reg_map_share       (reg_map_share),
      .mj_urgent           (mj_urgent),
      .mj_wait             (mj_wait),
      .enq_host            (enq_host),
      .enq_valid           (enq_valid),
      .enq_list            (enq_list),
      .enq_urgent          (enq_urgent),
      .enq_slot            (gold_enq_slot),
      .adm_host            (gold_adm_host),
      .adm_read            (gold_adm_read),
      .adm_hg              (gold_adm_hg),
      .adm_me              (gold_adm_me),
      .adm_erase           (gold_adm_erase),
      .dec_ok              (gold_dec_ok),
      .dec_kind            (gold_dec_kind),
      .dec_slot            (gold_dec_slot),
      .pick                (pick),
      .opid_valid          (opid_valid),
      .opid                (opid),
      .stat_pending        (stat_pending),
      .stat_valid          (stat_valid),
      .stat_opid           (stat_opid),
      .busy                (gold_busy),
      .suspended           (gold_suspended),
      .urgent_suspend_count(gold_urgent),
      .erase_fenced        (gold_fenced)
  );

  bft_sched_dieq_mutant gate (
      .clk                 (clk),
      .rst_n               (rst_n),
      .reg_suspend_wait    (reg_suspend_wait),
      .reg_suspend_limit   (reg_suspend_limit),
      .reg_starve_limit    (reg_starve_limit),
      .reg_urgent_suspends (reg_urgent_suspends),
      .reg_host_share      (reg_host_share),
      .reg_map_share       (reg_map_share),
      .mj_urgent           (mj_urgent),
      .mj_wait             (mj_wait),
      .enq_host            (enq_host),
      .enq_valid           (enq_valid),
      .enq_list            (enq_list),
      .enq_urgent          (enq_urgent),
      .enq_slot            (gate_enq_slot),
      .adm_host            (gate_adm_host),
      .adm_read            (gate_adm_read),
      .adm_hg              (gate_adm_hg),
      .adm_me              (gate_adm_me),
      .adm_erase           (gate_adm_erase),
      .dec_ok              (gate_dec_ok),
      .dec_kind            (gate_dec_kind),
      .dec_slot            (gate_dec_slot),
      .pick                (pick),
      .opid_valid          (opid_valid),
      .opid                (opid),
      .stat_pending        (stat_pending),
      .stat_valid          (stat_valid),
      .stat_opid           (stat_opid),
      .busy                (gate_busy),
      .suspended           (gate_suspended),
      .urgent_suspend_count(gate_urgent),
      .erase_fenced        (gate_fenced)
  );

  // both copies leave the same reset
  reg reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;
  always @(*) if (!reset_seen) assume (!rst_n);

  // the channel arbiter grants only a die whose decision is still good
  always @(*) if (reset_seen) assume (!pick || gold_dec_ok);

  wire same = gold_enq_slot == gate_enq_slot && gold_adm_host == gate_adm_host &&
      gold_adm_read == gate_adm_read &&
      gold_adm_hg == gate_adm_hg && gold_adm_me == gate_adm_me &&
      gold_adm_erase == gate_adm_erase && gold_dec_ok == gate_dec_ok &&
      gold_dec_kind == gate_dec_kind && gold_dec_slot == gate_dec_slot &&
      gold_busy == gate_busy && gold_suspended == gate_suspended &&
      gold_urgent == gate_urgent && gold_fenced == gate_fenced;

  always @(*) if (reset_seen) assert (same);

  // both copies power up in the same state
  integer s;
  reg links_same;
  always @(*) begin
    links_same = 1'b1;
    for (s = 0; s < 16; s = s + 1) links_same = links_same && gold.next_reg[s] == gate.next_reg[s];
  end

  // Induction strengthening: the copies differ at most in the opid of a
  // suspended operation, and only while none is suspended.
  reg lists_same;
  always @(*) begin
    lists_same = links_same;
    for (s = 0; s < 4; s = s + 1) begin
      lists_same = lists_same && gold.head_reg[s] == gate.head_reg[s] &&
          gold.tail_reg[s] == gate.tail_reg[s] && gold.count_reg[s] == gate.count_reg[s];
    end
  end
  wire state_same =
      gold.slot_valid_reg == gate.slot_valid_reg &&
      gold.slot_urgent_reg == gate.slot_urgent_reg &&
      gold.alloc_slot_reg == gate.alloc_slot_reg &&
      gold.adm_host_reg == gate.adm_host_reg &&
      gold.adm_read_reg == gate.adm_read_reg &&
      gold.adm_hg_reg == gate.adm_hg_reg &&
      gold.adm_me_reg == gate.adm_me_reg &&
      gold.adm_erase_reg == gate.adm_erase_reg &&
      gold.erase_valid_reg == gate.erase_valid_reg &&
      gold.erase_slot_reg == gate.erase_slot_reg &&
      gold.erase_fence_reg == gate.erase_fence_reg &&
      gold.urgent_count_reg == gate.urgent_count_reg &&
      gold.run_valid_reg == gate.run_valid_reg &&
      gold.run_write_reg == gate.run_write_reg &&
      gold.run_erase_reg == gate.run_erase_reg &&
      gold.run_urgent_reg == gate.run_urgent_reg &&
      gold.run_opid_reg == gate.run_opid_reg &&
      gold.susp_valid_reg == gate.susp_valid_reg &&
      gold.susp_erase_reg == gate.susp_erase_reg &&
      gold.susp_urgent_reg == gate.susp_urgent_reg &&
      gold.urgent_susp_reg == gate.urgent_susp_reg &&
      gold.timer_reg == gate.timer_reg &&
      gold.phase_reg == gate.phase_reg &&
      gold.gc_credit_reg == gate.gc_credit_reg &&
      gold.map_credit_reg == gate.map_credit_reg &&
      gold.dec_valid_reg == gate.dec_valid_reg &&
      gold.dec_kind_reg == gate.dec_kind_reg &&
      gold.dec_slot_reg == gate.dec_slot_reg &&
      (!gold.susp_valid_reg || gold.susp_opid_reg == gate.susp_opid_reg);
  always @(*) begin
    if (!reset_seen) assume (lists_same && state_same && gold.susp_opid_reg == gate.susp_opid_reg);
    else assert (lists_same && state_same);
  end


endmodule
