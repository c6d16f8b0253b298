// Scheduler checks: handshakes, beat framing, busy dies, erase read fence, suspend bound
`include "bft_defs.vh"

module bft_sched_check (
    input wire                                clk,
    input wire                                rst_n,
    input wire [                         3:0] reg_urgent_suspends,
    input wire                                hrd_valid,
    input wire                                hrd_ready,
    input wire [              `BFT_PUA_W-1:0] hrd_pua,
    input wire [             `BFT_OPID_W-1:0] hrd_opid,
    input wire [           `BFT_HANDLE_W-1:0] hrd_handle,
    input wire [               `BFT_DIES-1:0] hrd_space,
    input wire                                hrst_valid,
    input wire                                hrst_ready,
    input wire [             `BFT_OPID_W-1:0] hrst_opid,
    input wire [                         3:0] hrst_status,
    input wire                                prg_valid,
    input wire                                prg_ready,
    input wire [              `BFT_DIE_W-1:0] prg_die,
    input wire [             `BFT_PLANES-1:0] prg_pmask,
    input wire [            `BFT_BLOCK_W-1:0] prg_block,
    input wire [             `BFT_PAGE_W-1:0] prg_page,
    input wire [            `BFT_GROUP_W-1:0] prg_group,
    input wire [             `BFT_PCLS_W-1:0] prg_class,
    input wire                                prg_urgent,
    input wire                                mjp_valid,
    input wire                                mjp_ready,
    input wire [              `BFT_DIE_W-1:0] mjp_die,
    input wire [             `BFT_PLANES-1:0] mjp_pmask,
    input wire [            `BFT_BLOCK_W-1:0] mjp_block,
    input wire [             `BFT_PAGE_W-1:0] mjp_page,
    input wire [            `BFT_GROUP_W-1:0] mjp_group,
    input wire                                mjp_urgent,
    input wire                                pst_valid,
    input wire                                pst_ready,
    input wire [             `BFT_OPID_W-1:0] pst_opid,
    input wire [                         3:0] pst_status,
    input wire [              `BFT_DIE_W-1:0] pst_die,
    input wire [            `BFT_PLANE_W-1:0] pst_plane,
    input wire                                ers_valid,
    input wire                                ers_ready,
    input wire [              `BFT_DIE_W-1:0] ers_die,
    input wire [            `BFT_BLOCK_W-1:0] ers_block,
    input wire [             `BFT_PLANES-1:0] ers_pmask,
    input wire [             `BFT_OPID_W-1:0] ers_opid,
    input wire                                est_valid,
    input wire                                est_ready,
    input wire [             `BFT_OPID_W-1:0] est_opid,
    input wire [                         3:0] est_status,
    input wire                                jop_valid,
    input wire                                jop_ready,
    input wire [                         3:0] jop_kind,
    input wire [              `BFT_PUA_W-1:0] jop_pua,
    input wire [             `BFT_PLANES-1:0] jop_pmask,
    input wire [           `BFT_HANDLE_W-1:0] jop_ref,
    input wire [             `BFT_OPID_W-1:0] jop_opid,
    input wire                                jst_valid,
    input wire                                jst_ready,
    input wire [             `BFT_OPID_W-1:0] jst_opid,
    input wire [                         3:0] jst_status,
    input wire                                gcr_valid,
    input wire                                gcr_ready,
    input wire [              `BFT_PUA_W-1:0] gcr_pua,
    input wire [             `BFT_OPID_W-1:0] gcr_opid,
    input wire [           `BFT_HANDLE_W-1:0] gcr_ref,
    input wire                                gst_valid,
    input wire                                gst_ready,
    input wire [             `BFT_OPID_W-1:0] gst_opid,
    input wire [                         3:0] gst_status,
    input wire [           `BFT_CHANNELS-1:0] m_nand_valid,
    input wire [           `BFT_CHANNELS-1:0] m_nand_ready,
    input wire [ `BFT_CHANNELS*`BFT_NB_W-1:0] m_nand_data,
    input wire [           `BFT_CHANNELS-1:0] s_nstat_valid,
    input wire [           `BFT_CHANNELS-1:0] s_nstat_ready,
    input wire [`BFT_CHANNELS*`BFT_NST_W-1:0] s_nstat_data,
    input wire [             `BFT_DIES*4-1:0] die_urgent_suspends
);

  localparam CH = `BFT_CHANNELS;
  localparam DIES = `BFT_DIES;

  // -------------------------------------------------------------------------
  // Handshakes
  // -------------------------------------------------------------------------
  bft_hs_check #(
      .WIDTH(96)
  ) u_hrd (
      .clk(clk),
      .rst_n(rst_n),
      .valid(hrd_valid),
      .ready(hrd_ready),
      .payload({hrd_pua, hrd_opid, hrd_handle, 16'd0})
  );
  bft_hs_check #(
      .WIDTH(43)
  ) u_prg (
      .clk(clk),
      .rst_n(rst_n),
      .valid(prg_valid),
      .ready(prg_ready),
      .payload({prg_die, prg_pmask, prg_block, prg_page, prg_group, prg_class, prg_urgent})
  );
  bft_hs_check #(
      .WIDTH(41)
  ) u_mjp (
      .clk(clk),
      .rst_n(rst_n),
      .valid(mjp_valid),
      .ready(mjp_ready),
      .payload({mjp_die, mjp_pmask, mjp_block, mjp_page, mjp_group, mjp_urgent})
  );
  bft_hs_check #(
      .WIDTH(36)
  ) u_ers (
      .clk(clk),
      .rst_n(rst_n),
      .valid(ers_valid),
      .ready(ers_ready),
      .payload({ers_die, ers_block, ers_pmask, ers_opid})
  );
  bft_hs_check #(
      .WIDTH(88)
  ) u_jop (
      .clk(clk),
      .rst_n(rst_n),
      .valid(jop_valid),
      .ready(jop_ready),
      .payload({jop_kind, jop_pua, jop_pmask, jop_ref, jop_opid})
  );
  bft_hs_check #(
      .WIDTH(80)
  ) u_gcr (
      .clk(clk),
      .rst_n(rst_n),
      .valid(gcr_valid),
      .ready(gcr_ready),
      .payload({gcr_pua, gcr_opid, gcr_ref})
  );
  bft_hs_check #(
      .WIDTH(20)
  ) u_hrst (
      .clk(clk),
      .rst_n(rst_n),
      .valid(hrst_valid),
      .ready(hrst_ready),
      .payload({hrst_opid, hrst_status})
  );
  bft_hs_check #(
      .WIDTH(28)
  ) u_pst (
      .clk(clk),
      .rst_n(rst_n),
      .valid(pst_valid),
      .ready(pst_ready),
      .payload({pst_opid, pst_status, pst_die, pst_plane})
  );
  bft_hs_check #(
      .WIDTH(20)
  ) u_est (
      .clk(clk),
      .rst_n(rst_n),
      .valid(est_valid),
      .ready(est_ready),
      .payload({est_opid, est_status})
  );
  bft_hs_check #(
      .WIDTH(20)
  ) u_jst (
      .clk(clk),
      .rst_n(rst_n),
      .valid(jst_valid),
      .ready(jst_ready),
      .payload({jst_opid, jst_status})
  );
  bft_hs_check #(
      .WIDTH(20)
  ) u_gst (
      .clk(clk),
      .rst_n(rst_n),
      .valid(gst_valid),
      .ready(gst_ready),
      .payload({gst_opid, gst_status})
  );

  genvar gc;
  generate
    for (gc = 0; gc < CH; gc = gc + 1) begin : g_port
      bft_hs_check #(
          .WIDTH(`BFT_NB_W)
      ) u_nand (
          .clk(clk),
          .rst_n(rst_n),
          .valid(m_nand_valid[gc]),
          .ready(m_nand_ready[gc]),
          .payload(m_nand_data[gc*`BFT_NB_W+:`BFT_NB_W])
      );
      bft_hs_check #(
          .WIDTH(`BFT_NST_W)
      ) u_nstat (
          .clk(clk),
          .rst_n(rst_n),
          .valid(s_nstat_valid[gc]),
          .ready(s_nstat_ready[gc]),
          .payload(s_nstat_data[gc*`BFT_NST_W+:`BFT_NST_W])
      );
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Admission and status routing
  // -------------------------------------------------------------------------
  a_hrd_space :
  assert property (@(posedge clk) disable iff (!rst_n)
      hrd_valid && hrd_ready |-> hrd_space[hrd_pua[`BFT_PUA_DIE]]);
  a_hrst_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      hrst_valid |-> hrst_opid[`BFT_OPID_CLASS] == `BFT_OIC_HOST_READ);
  a_pst_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      pst_valid |-> pst_opid[`BFT_OPID_CLASS] == `BFT_OIC_PROGRAM);
  a_est_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      est_valid |-> est_opid[`BFT_OPID_CLASS] == `BFT_OIC_ERASE);
  a_jst_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      jst_valid |-> jst_opid[`BFT_OPID_CLASS] == `BFT_OIC_JRNL);
  a_gst_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      gst_valid |-> gst_opid[`BFT_OPID_CLASS] == `BFT_OIC_GC_READ);

  // -------------------------------------------------------------------------
  // Beat framing per channel, kept by this checker
  // -------------------------------------------------------------------------
  logic [4:0] beats_left[CH];
  logic [CH-1:0] fire;
  logic [CH-1:0] head_fire;
  logic [CH-1:0] data_fire;
  logic [3:0] beat_kind[CH];
  logic [`BFT_DIE_W-1:0] beat_die[CH];

  always_comb begin
    for (int c = 0; c < CH; c++) begin
      fire[c]      = m_nand_valid[c] && m_nand_ready[c];
      beat_kind[c] = m_nand_data[c*`BFT_NB_W+60+:4];
      beat_die[c]  = m_nand_data[c*`BFT_NB_W+26+:6];
      head_fire[c] = fire[c] && beats_left[c] == 5'd0;
      data_fire[c] = fire[c] && beats_left[c] != 5'd0;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CH; c++) begin
      if (!rst_n) beats_left[c] <= 5'd0;
      else if (head_fire[c] && beat_kind[c] == `BFT_NK_READ) beats_left[c] <= 5'd1;
      else if (head_fire[c] && beat_kind[c] == `BFT_NK_PROGRAM)
        beats_left[c] <= 5'($countones(m_nand_data[c*`BFT_NB_W+56+:4])) * 5'd4;
      else if (data_fire[c]) beats_left[c] <= beats_left[c] - 5'd1;
    end
  end

  generate
    for (gc = 0; gc < CH; gc = gc + 1) begin : g_frame
      // a header never lands inside another operation's data beats
      a_head_kind :
      assert property (@(posedge clk) disable iff (!rst_n)
          head_fire[gc] |-> beat_kind[gc] inside {`BFT_NK_READ, `BFT_NK_PROGRAM, `BFT_NK_ERASE,
                                                 `BFT_NK_SUSPEND, `BFT_NK_RESUME});
      a_head_channel :
      assert property (@(posedge clk) disable iff (!rst_n)
          head_fire[gc] |-> beat_die[gc][2:0] == gc);
      a_data_kind :
      assert property (@(posedge clk) disable iff (!rst_n)
          data_fire[gc] |-> beat_kind[gc] == `BFT_NK_DATA);
      a_data_last :
      assert property (@(posedge clk) disable iff (!rst_n)
          data_fire[gc] |-> m_nand_data[gc*`BFT_NB_W+58] == (beats_left[gc] == 5'd1));
      a_program_mask :
      assert property (@(posedge clk) disable iff (!rst_n)
          head_fire[gc] && beat_kind[gc] == `BFT_NK_PROGRAM |->
          m_nand_data[gc*`BFT_NB_W+56+:4] != 4'd0);
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Busy dies: operations out per die and whether the die was told to suspend
  // -------------------------------------------------------------------------
  logic [1:0] out_ops[DIES];
  logic [DIES-1:0] susp;
  logic [CH-1:0] st_fire;
  logic [`BFT_DIE_W-1:0] st_die[CH];
  logic [2:0] st_class[CH];

  always_comb begin
    for (int c = 0; c < CH; c++) begin
      st_fire[c]  = s_nstat_valid[c] && s_nstat_ready[c];
      st_die[c]   = s_nstat_data[c*`BFT_NST_W+20+:6];
      st_class[c] = s_nstat_data[c*`BFT_NST_W+13+:3];
    end
  end

  function automatic logic counted(input logic [2:0] cls);
    counted = cls inside {`BFT_OIC_HOST_READ, `BFT_OIC_PROGRAM, `BFT_OIC_ERASE,
                          `BFT_OIC_GC_READ, `BFT_OIC_JRNL};
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int d = 0; d < DIES; d++) out_ops[d] <= 2'd0;
      susp <= '0;
    end else begin
      for (int d = 0; d < DIES; d++) begin
        automatic int c = d % CH;
        automatic
        logic
        up = head_fire[c] && beat_die[c] == d &&
            beat_kind[c] inside {`BFT_NK_READ, `BFT_NK_PROGRAM, `BFT_NK_ERASE};
        automatic logic down = st_fire[c] && st_die[c] == d && counted(st_class[c]);
        out_ops[d] <= out_ops[d] + 2'(up) - 2'(down);
        if (head_fire[c] && beat_die[c] == d && beat_kind[c] == `BFT_NK_SUSPEND) susp[d] <= 1'b1;
        if (head_fire[c] && beat_die[c] == d && beat_kind[c] == `BFT_NK_RESUME) susp[d] <= 1'b0;
        if (!up && down && out_ops[d] == 2'd1) susp[d] <= 1'b0;
      end
    end
  end

  logic [CH-1:0] head_allowed;
  always_comb begin
    for (int c = 0; c < CH; c++) begin
      head_allowed[c] = 1'b1;
      if (beat_kind[c] inside {`BFT_NK_READ, `BFT_NK_PROGRAM, `BFT_NK_ERASE}) begin
        head_allowed[c] = out_ops[beat_die[c]] == 2'd0 ||
            (susp[beat_die[c]] && out_ops[beat_die[c]] == 2'd1 && beat_kind[c] != `BFT_NK_ERASE);
      end
    end
  end

  generate
    for (gc = 0; gc < CH; gc = gc + 1) begin : g_busy
      a_no_beat_busy_die :
      assert property (@(posedge clk) disable iff (!rst_n) head_fire[gc] |-> head_allowed[gc]);
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Program fences: once a group program has returned PROGRAM_FAIL for a plane, no group
  // PROGRAM with that plane in its mask goes to the block on that die until an ERASE of the
  // block has gone out. A die runs one group program at a time, so a PROGRAM_FAIL is for the
  // block of the die's last group PROGRAM header.
  // -------------------------------------------------------------------------
  logic [`BFT_BLOCK_W-1:0] last_block[DIES];
  logic [3:0] failed_planes[int];
  logic program_fence_ok;

  always @(posedge clk) begin
    program_fence_ok <= 1'b1;
    if (!rst_n) begin
      failed_planes.delete();
    end else begin
      for (int c = 0; c < CH; c++) begin
        automatic logic [`BFT_NB_W-1:0] word = m_nand_data[c*`BFT_NB_W+:`BFT_NB_W];
        automatic int head_key = {word[`BFT_PUA_DIE], word[`BFT_PUA_BLOCK]};
        automatic logic group_head = head_fire[c] && beat_kind[c] == `BFT_NK_PROGRAM &&
            word[32+`BFT_OPID_W-1-:3] == `BFT_OIC_PROGRAM;
        automatic int fail_key = {st_die[c], last_block[st_die[c]]};
        automatic logic group_fail = st_fire[c] && st_class[c] == `BFT_OIC_PROGRAM &&
            s_nstat_data[c*`BFT_NST_W+16+:4] == `BFT_NSTS_PROGRAM_FAIL;
        if (group_head) begin
          if (failed_planes.exists(head_key) && (failed_planes[head_key] & word[56+:4]) != 4'd0)
            program_fence_ok <= 1'b0;
          last_block[word[`BFT_PUA_DIE]] = word[`BFT_PUA_BLOCK];
        end
        if (head_fire[c] && beat_kind[c] == `BFT_NK_ERASE) failed_planes.delete(head_key);
        if (group_fail) begin
          if (!failed_planes.exists(fail_key)) failed_planes[fail_key] = 4'd0;
          failed_planes[fail_key] |= 4'd1 << s_nstat_data[c*`BFT_NST_W+26+:2];
        end
      end
    end
  end

  a_program_fence :
  assert property (@(posedge clk) disable iff (!rst_n) program_fence_ok);

  // -------------------------------------------------------------------------
  // Read fence: an erase leaves only after every read accepted before it on its die. An
  // erase is counted from its acceptance to its header on the port, so a die can have
  // erases in the source slices, one queued and one picked but still waiting for the port.
  // -------------------------------------------------------------------------
  localparam FENCES = 8;

  logic [4:0] reads_queued[DIES];
  logic [4:0] fence[DIES][FENCES];
  logic [3:0] erases[DIES];
  logic [1:0] read_in[DIES];
  logic [DIES-1:0] erase_in;
  logic [DIES-1:0] read_out;
  logic [DIES-1:0] erase_out;

  // Reads of several sources can be accepted for one die in a cycle. A read and an erase
  // accepted in the same cycle count the read as the older one.
  always_comb begin
    for (int d = 0; d < DIES; d++) read_in[d] = 2'd0;
    erase_in  = '0;
    read_out  = '0;
    erase_out = '0;
    if (hrd_valid && hrd_ready) read_in[hrd_pua[`BFT_PUA_DIE]] += 2'd1;
    if (gcr_valid && gcr_ready) read_in[gcr_pua[`BFT_PUA_DIE]] += 2'd1;
    if (jop_valid && jop_ready && jop_kind == `BFT_NK_READ) read_in[jop_pua[`BFT_PUA_DIE]] += 2'd1;
    if (jop_valid && jop_ready && jop_kind == `BFT_NK_ERASE) erase_in[jop_pua[`BFT_PUA_DIE]] = 1'b1;
    if (ers_valid && ers_ready) erase_in[ers_die] = 1'b1;
    for (int c = 0; c < CH; c++) begin
      if (head_fire[c] && beat_kind[c] == `BFT_NK_READ) read_out[beat_die[c]] = 1'b1;
      if (head_fire[c] && beat_kind[c] == `BFT_NK_ERASE) erase_out[beat_die[c]] = 1'b1;
    end
  end

  function automatic logic [4:0] less_one(input logic [4:0] v, input logic dec);
    less_one = (dec && v != 5'd0) ? v - 5'd1 : v;
  endfunction

  logic [DIES-1:0] erase_two_in;
  always_comb begin
    erase_two_in = '0;
    if (ers_valid && ers_ready && jop_valid && jop_ready && jop_kind == `BFT_NK_ERASE &&
        ers_die == jop_pua[`BFT_PUA_DIE])
      erase_two_in[ers_die] = 1'b1;
  end

  // One block per die, so that every array index is a constant
  generate
    genvar gq;
    for (gq = 0; gq < DIES; gq = gq + 1) begin : g_queue
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          reads_queued[gq] <= 5'd0;
          for (int f = 0; f < FENCES; f++) fence[gq][f] <= 5'd0;
          erases[gq] <= 4'd0;
        end else begin
          automatic logic [4:0] next_fence[FENCES];
          automatic logic [3:0] left = erases[gq] - 4'(erase_out[gq]);
          automatic logic [4:0] ahead = reads_queued[gq] + 5'(read_in[gq]) - 5'(read_out[gq]);
          reads_queued[gq] <= ahead;
          for (int f = 0; f < FENCES; f++) next_fence[f] = less_one(fence[gq][f], read_out[gq]);
          if (erase_out[gq]) begin
            for (int f = 0; f < FENCES - 1; f++) next_fence[f] = next_fence[f+1];
            next_fence[FENCES-1] = 5'd0;
          end
          if (erase_in[gq] && left < 4'(FENCES)) next_fence[left] = ahead;
          if (erase_two_in[gq] && left + 4'd1 < 4'(FENCES)) next_fence[left+1] = ahead;
          for (int f = 0; f < FENCES; f++) fence[gq][f] <= next_fence[f];
          erases[gq] <= left + 4'(erase_in[gq]) + 4'(erase_two_in[gq]);
        end
      end
    end
  endgenerate

  generate
    genvar gd;
    for (gd = 0; gd < DIES; gd = gd + 1) begin : g_die
      a_erase_fence :
      assert property (@(posedge clk) disable iff (!rst_n) erase_out[gd] |-> fence[gd][0] == 5'd0);
      a_erase_count :
      assert property (@(posedge clk) disable iff (!rst_n) erases[gd] <= 4'(FENCES - 2));
      a_urgent_suspends :
      assert property (@(posedge clk) disable iff (!rst_n)
          die_urgent_suspends[gd*4+:4] <= reg_urgent_suspends);
    end
  endgenerate

endmodule
