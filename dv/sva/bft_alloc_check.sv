// Allocator invariants: slots held once, groups issued once, one take at a time, durable prefix,
// summary rewrites
module bft_alloc_check (
    input wire        clk,
    input wire        rst_n,
    input wire        wa_valid,
    input wire        wa_ready,
    input wire [11:0] wa_slot,
    input wire        wa_gc_valid,
    input wire        wa_gc_ready,
    input wire [11:0] wa_gc_slot,
    input wire        flip_valid,
    input wire        flip_ready,
    input wire [11:0] flip_slot,
    input wire        prg_valid,
    input wire        prg_ready,
    input wire [ 7:0] prg_group,
    input wire [ 3:0] prg_pmask,
    input wire        mjp_valid,
    input wire        mjp_ready,
    input wire [ 7:0] mjp_group,
    input wire [ 3:0] mjp_pmask,
    input wire        pst_valid,
    input wire        pst_ready,
    input wire [15:0] pst_opid,
    input wire        take_valid,
    input wire        take_ready,
    input wire        got_valid,
    input wire [31:0] mj_durable_pos,
    input wire        jal_ready,
    input wire [ 1:0] prg_class,
    input wire [ 2:0] prg_osb,
    input wire [31:0] prg_posfirst,
    input wire [ 4:0] prg_mjcnt,
    input wire [ 3:0] pst_status,
    input wire        jpos_valid,
    input wire [31:0] jpos_pos,
    input wire [ 7:0] jpos_id,
    input wire [27:0] reg_p2l_base,
    input wire        srw_valid,
    input wire        srw_ready,
    input wire [ 9:0] srw_sb,
    input wire [31:0] srw_ref,
    input wire        srw_done_valid,
    input wire [ 9:0] srw_done_sb,
    input wire        close_valid,
    input wire [ 9:0] close_sb,
    input wire        m_ddr_aw_valid,
    input wire        m_ddr_aw_ready,
    input wire [39:0] m_ddr_aw_addr,
    input wire        retry_push,
    input wire [ 5:0] retry_count,
    input wire        park_push,
    input wire        park_push_ready
);

  localparam WINDOW = 4096;
  localparam ST_OK = 2'd1;
  localparam ST_FAIL = 2'd2;

  bit  [4095:0] held;
  bit  [ 255:0] issued;
  bit           taking;

  wire          wa_take = wa_valid && wa_ready;
  wire          wa_gc_take = wa_gc_valid && wa_gc_ready;
  wire          flip_take = flip_valid && flip_ready;
  wire          prg_take = prg_valid && prg_ready;
  wire          mjp_take = mjp_valid && mjp_ready;
  wire          pst_take = pst_valid && pst_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      held   <= '0;
      issued <= '0;
      taking <= 1'b0;
    end else begin
      if (wa_take) held[wa_slot] <= 1'b1;
      if (wa_gc_take) held[wa_gc_slot] <= 1'b1;
      if (flip_take) held[flip_slot] <= 1'b0;
      if (prg_take) issued[prg_group] <= 1'b1;
      if (mjp_take) issued[mjp_group] <= 1'b1;
      if (pst_take) issued[pst_opid[7:0]] <= 1'b0;
      if (take_valid && take_ready) taking <= 1'b1;
      else if (got_valid) taking <= 1'b0;
    end
  end

  a_wa_new_slot :
  assert property (@(posedge clk) disable iff (!rst_n) wa_take |-> !held[wa_slot]);
  a_wa_gc_new_slot :
  assert property (@(posedge clk) disable iff (!rst_n) wa_gc_take |-> !held[wa_gc_slot]);
  a_wa_gc_share :
  assert property (@(posedge clk) disable iff (!rst_n) wa_gc_take |-> wa_gc_slot >= 12'd3840);
  a_wa_host_share :
  assert property (@(posedge clk) disable iff (!rst_n) wa_take |-> wa_slot < 12'd3840);
  a_flip_held :
  assert property (@(posedge clk) disable iff (!rst_n) flip_take |-> held[flip_slot]);
  a_group_once :
  assert property (@(posedge clk) disable iff (!rst_n) prg_take |-> !issued[prg_group]);
  a_mj_group_once :
  assert property (@(posedge clk) disable iff (!rst_n) mjp_take |-> !issued[mjp_group]);
  a_groups_differ :
  assert property (@(posedge clk) disable iff (!rst_n) prg_take && mjp_take |-> prg_group != mjp_group);
  a_status_issued :
  assert property (@(posedge clk) disable iff (!rst_n) pst_take |-> issued[pst_opid[7:0]]);
  a_pmask :
  assert property (@(posedge clk) disable iff (!rst_n) prg_valid |-> prg_pmask != 4'd0);
  a_mj_pmask :
  assert property (@(posedge clk) disable iff (!rst_n) mjp_valid |-> mjp_pmask != 4'd0);
  a_mj_own_port :
  assert property (@(posedge clk) disable iff (!rst_n) prg_valid |-> prg_class != 2'd2);
  // The scheduler's fences rely on one list per context: host contexts 0 to 3, GC 4 and 5.
  a_prg_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      prg_valid |-> (prg_osb < 3'd4) ? prg_class == 2'd0 : (prg_osb < 3'd6 && prg_class == 2'd1));
  a_one_take :
  assert property (@(posedge clk) disable iff (!rst_n) taking |-> !take_valid);
  // Map/journal positions: announced id and program status, by position. The
  // durable prefix may pass a position only if it programmed or a later
  // position below the prefix holds a programmed copy of the same unit.
  bit [31:0] group_first[   256];
  bit [ 4:0] group_count[   256];
  bit [31:0] id_tag     [WINDOW];
  bit [ 7:0] pos_id     [WINDOW];
  bit [31:0] status_tag [WINDOW];
  bit [ 1:0] pos_status [WINDOW];
  bit [31:0] checked;
  bit        hole;

  function automatic bit programmed(input bit [31:0] p);
    return (status_tag[p%WINDOW] == p) && (pos_status[p%WINDOW] == ST_OK);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      group_count <= '{default: '0};
    end else begin
      if (mjp_take) begin
        group_first[mjp_group] <= prg_posfirst;
        group_count[mjp_group] <= prg_mjcnt;
      end
      if (pst_take) begin
        for (int i = 0; i < 16; i++) begin
          if (i < group_count[pst_opid[7:0]]) begin
            automatic bit [31:0] p = group_first[pst_opid[7:0]] + i;
            status_tag[p%WINDOW] <= p;
            pos_status[p%WINDOW] <= (pst_status == 4'd0) ? ST_OK : ST_FAIL;
          end
        end
        if (!(mjp_take && (mjp_group == pst_opid[7:0]))) group_count[pst_opid[7:0]] <= '0;
      end
      if (jpos_valid) begin
        id_tag[jpos_pos%WINDOW] <= jpos_pos;
        pos_id[jpos_pos%WINDOW] <= jpos_id;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      checked <= 32'd0;
      hole    <= 1'b0;
    end else begin
      hole <= 1'b0;
      // A step past the window is not walked: a move backwards fails
      // a_durable_monotonic, and a walk of it would not end in simulation time.
      if ((mj_durable_pos - checked) >= WINDOW) begin
        checked <= mj_durable_pos;
      end else if (mj_durable_pos != checked) begin
        for (bit [31:0] p = checked; p != mj_durable_pos; p++) begin
          if (!programmed(p)) begin
            automatic bit covered = 1'b0;
            for (bit [31:0] q = p + 1; q != mj_durable_pos; q++) begin
              if ((id_tag[q%WINDOW] == q) && (id_tag[p%WINDOW] == p) &&
                  (pos_id[q%WINDOW] == pos_id[p%WINDOW]) && programmed(
                      q
                  ))
                covered = 1'b1;
            end
            if (!covered) hole <= 1'b1;
          end
        end
        checked <= mj_durable_pos;
      end
    end
  end

  a_durable_programmed :
  assert property (@(posedge clk) disable iff (!rst_n) !hole);

  a_durable_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (mj_durable_pos - $past(
      mj_durable_pos
  )) < 32'h8000_0000);

  // The retry queue and the parked queue push without a handshake, so neither may be full.
  a_retry_fits :
  assert property (@(posedge clk) disable iff (!rst_n) retry_push |-> retry_count < 6'd32);
  a_park_fits :
  assert property (@(posedge clk) disable iff (!rst_n) park_push |-> park_push_ready);

  // Summary rewrites: one request per superblock, answers in request order, no close before
  // the answer, and no P2L write into an area between its request and its close.
  bit [9:0] srw_order  [16];
  bit [4:0] srw_head;
  bit [4:0] srw_tail;
  bit [1023:0] srw_waiting;
  bit [15:0] area_frozen;
  bit [9:0] area_sb    [16];

  wire srw_take = srw_valid && srw_ready;
  wire [31:0] srw_offset = srw_ref - {4'd0, reg_p2l_base};
  wire [39:0] aw_offset = m_ddr_aw_addr - {reg_p2l_base, 12'd0};
  wire [3:0] aw_area = aw_offset[27:24];

  always @(posedge clk) begin
    if (!rst_n) begin
      srw_head    <= '0;
      srw_tail    <= '0;
      srw_waiting <= '0;
      area_frozen <= '0;
    end else begin
      if (srw_take) begin
        srw_order[srw_tail[3:0]] <= srw_sb;
        srw_tail <= srw_tail + 1'b1;
        srw_waiting[srw_sb] <= 1'b1;
        area_frozen[srw_offset[15:12]] <= 1'b1;
        area_sb[srw_offset[15:12]] <= srw_sb;
      end
      if (srw_done_valid) begin
        srw_head <= srw_head + 1'b1;
        srw_waiting[srw_done_sb] <= 1'b0;
      end
      if (close_valid) begin
        for (int a = 0; a < 16; a++) begin
          if (area_frozen[a] && (area_sb[a] == close_sb)) area_frozen[a] <= 1'b0;
        end
      end
    end
  end

  a_srw_once :
  assert property (@(posedge clk) disable iff (!rst_n) srw_take |-> !srw_waiting[srw_sb]);
  a_srw_ref_area :
  assert property (@(posedge clk) disable iff (!rst_n)
      srw_valid |-> (srw_offset[11:0] == 12'd0) && (srw_offset[31:16] == 16'd0) &&
      (srw_offset[15:13] < 3'd6));
  a_srw_answer_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      srw_done_valid |-> (srw_head != srw_tail) && (srw_order[srw_head[3:0]] == srw_done_sb));
  a_srw_close_after_answer :
  assert property (@(posedge clk) disable iff (!rst_n) close_valid |-> !srw_waiting[close_sb]);
  a_srw_area_untouched :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ddr_aw_valid && m_ddr_aw_ready |-> !area_frozen[aw_area]);

endmodule
