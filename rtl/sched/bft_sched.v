// Die scheduler.
// Work from five sources (host reads, program groups, erases, journal operations and GC
// reads) is admitted per die into 64 die queues of 16 entries; each channel takes one
// enqueue a cycle into its payload RAM. Every die queue decides its next action, each
// channel arbiter dispatches among its idle dies, and statuses come back by op id class.
`include "bft_defs.vh"
`include "bft_sched_defs.vh"

module bft_sched (
    input  wire                                clk,
    input  wire                                rst_n,
    // the queues need no geometry: a die past it never receives work
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                         6:0] reg_geom_dies,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                        15:0] reg_suspend_wait,
    input  wire [                        15:0] reg_suspend_limit,
    input  wire [                        15:0] reg_starve_limit,
    input  wire [                         3:0] reg_urgent_suspends,
    input  wire [                         7:0] reg_host_share,
    input  wire [                         7:0] reg_map_share,
    input  wire                                hrd_valid,
    output wire                                hrd_ready,
    input  wire [              `BFT_PUA_W-1:0] hrd_pua,
    input  wire [             `BFT_OPID_W-1:0] hrd_opid,
    input  wire [           `BFT_HANDLE_W-1:0] hrd_handle,
    output wire [               `BFT_DIES-1:0] hrd_space,
    output wire                                hrst_valid,
    input  wire                                hrst_ready,
    output wire [             `BFT_OPID_W-1:0] hrst_opid,
    output wire [                         3:0] hrst_status,
    input  wire                                prg_valid,
    output wire                                prg_ready,
    input  wire [              `BFT_DIE_W-1:0] prg_die,
    input  wire [             `BFT_PLANES-1:0] prg_pmask,
    input  wire [            `BFT_BLOCK_W-1:0] prg_block,
    input  wire [             `BFT_PAGE_W-1:0] prg_page,
    input  wire [            `BFT_GROUP_W-1:0] prg_group,
    input  wire [             `BFT_PCLS_W-1:0] prg_class,
    input  wire                                prg_urgent,
    input  wire                                mj_urgent,
    output wire [            `BFT_GROUP_W-1:0] gt_rd_group,
    output wire [            `BFT_GUNIT_W-1:0] gt_rd_index,
    input  wire [           `BFT_HANDLE_W-1:0] gt_rd_ref,
    input  wire                                gt_rd_kind,
    output wire                                pst_valid,
    input  wire                                pst_ready,
    output wire [             `BFT_OPID_W-1:0] pst_opid,
    output wire [                         3:0] pst_status,
    output wire [              `BFT_DIE_W-1:0] pst_die,
    output wire [            `BFT_PLANE_W-1:0] pst_plane,
    input  wire                                ers_valid,
    output wire                                ers_ready,
    input  wire [              `BFT_DIE_W-1:0] ers_die,
    input  wire [            `BFT_BLOCK_W-1:0] ers_block,
    input  wire [             `BFT_PLANES-1:0] ers_pmask,
    input  wire [             `BFT_OPID_W-1:0] ers_opid,
    output wire                                est_valid,
    input  wire                                est_ready,
    output wire [             `BFT_OPID_W-1:0] est_opid,
    output wire [                         3:0] est_status,
    output wire [              `BFT_DIE_W-1:0] est_die,
    output wire [            `BFT_PLANE_W-1:0] est_plane,
    input  wire                                jop_valid,
    output wire                                jop_ready,
    input  wire [                         3:0] jop_kind,
    input  wire [              `BFT_PUA_W-1:0] jop_pua,
    input  wire [             `BFT_PLANES-1:0] jop_pmask,
    input  wire [           `BFT_HANDLE_W-1:0] jop_ref,
    input  wire [             `BFT_OPID_W-1:0] jop_opid,
    input  wire                                jop_urgent,
    output wire                                jst_valid,
    input  wire                                jst_ready,
    output wire [             `BFT_OPID_W-1:0] jst_opid,
    output wire [                         3:0] jst_status,
    input  wire                                gcr_valid,
    output wire                                gcr_ready,
    input  wire [              `BFT_PUA_W-1:0] gcr_pua,
    input  wire [             `BFT_OPID_W-1:0] gcr_opid,
    input  wire [           `BFT_HANDLE_W-1:0] gcr_ref,
    input  wire                                gcr_kind,
    output wire                                gst_valid,
    input  wire                                gst_ready,
    output wire [             `BFT_OPID_W-1:0] gst_opid,
    output wire [                         3:0] gst_status,
    output wire [           `BFT_CHANNELS-1:0] m_nand_valid,
    input  wire [           `BFT_CHANNELS-1:0] m_nand_ready,
    output wire [ `BFT_CHANNELS*`BFT_NB_W-1:0] m_nand_data,
    input  wire [           `BFT_CHANNELS-1:0] s_nstat_valid,
    output wire [           `BFT_CHANNELS-1:0] s_nstat_ready,
    input  wire [`BFT_CHANNELS*`BFT_NST_W-1:0] s_nstat_data,
    output wire [        `BFT_SCHED_EVT_W-1:0] sched_events
);

  localparam DIES = `BFT_DIES;
  localparam CH = `BFT_CHANNELS;
  localparam SRCS = 5;
  localparam SRC_HRD = 0;
  localparam SRC_PRG = 1;
  localparam SRC_ERS = 2;
  localparam SRC_JOP = 3;
  localparam SRC_GCR = 4;
  localparam KW = `BFT_SQ_KIND_W;
  localparam SW = `BFT_SQ_SLOT_W;
  localparam PW = `BFT_SQP_W;

  // The synchronous reset also closes the ports directly, so no transfer is taken in the
  // first cycle of a reset, before the registers behind them have cleared.
  wire                  port_open = rst_n;

  // -------------------------------------------------------------------------
  // Sources
  // -------------------------------------------------------------------------
  reg  [      SRCS-1:0] src_valid;
  reg  [`BFT_DIE_W-1:0] src_die           [0:SRCS-1];
  reg  [        KW-1:0] src_list          [0:SRCS-1];
  reg  [      SRCS-1:0] src_urgent;
  reg  [        PW-1:0] src_payload       [0:SRCS-1];

  reg  [        KW-1:0] prg_list;
  reg  [        KW-1:0] jop_list;
  always @(*) begin
    case (prg_class)
      `BFT_PCLS_GC: prg_list = `BFT_SQ_GC;
      `BFT_PCLS_MJ: prg_list = `BFT_SQ_MJ;
      default:      prg_list = `BFT_SQ_HOST;
    endcase
    case (jop_kind)
      `BFT_NK_PROGRAM: jop_list = `BFT_SQ_MJ;
      `BFT_NK_ERASE:   jop_list = `BFT_SQ_ERASE;
      default:         jop_list = `BFT_SQ_READ;
    endcase
  end

  wire [3:0] hrd_plane_mask = 4'd1 << hrd_pua[`BFT_PUA_PLANE];
  wire [3:0] gcr_plane_mask = 4'd1 << gcr_pua[`BFT_PUA_PLANE];

  always @(*) begin
    src_valid = {gcr_valid, jop_valid, ers_valid, prg_valid, hrd_valid};

    src_die[SRC_HRD] = hrd_pua[`BFT_PUA_DIE];
    src_list[SRC_HRD] = `BFT_SQ_READ;
    src_urgent[SRC_HRD] = 1'b0;
    src_payload[SRC_HRD] = {1'b0, `BFT_REF_HANDLE, hrd_plane_mask, hrd_opid, hrd_handle, hrd_pua};

    src_die[SRC_PRG] = prg_die;
    src_list[SRC_PRG] = prg_list;
    src_urgent[SRC_PRG] = prg_urgent;
    src_payload[SRC_PRG] = {
      1'b1,
      `BFT_REF_HANDLE,
      prg_pmask,
      `BFT_OIC_PROGRAM,
      5'd0,
      prg_group,
      24'd0,
      prg_group,
      prg_die,
      2'd0,
      prg_block,
      prg_page,
      2'd0
    };

    src_die[SRC_ERS] = ers_die;
    src_list[SRC_ERS] = `BFT_SQ_ERASE;
    src_urgent[SRC_ERS] = 1'b0;
    src_payload[SRC_ERS] = {
      1'b0, `BFT_REF_HANDLE, ers_pmask, ers_opid, 32'd0, ers_die, 2'd0, ers_block, 14'd0
    };

    src_die[SRC_JOP] = jop_pua[`BFT_PUA_DIE];
    src_list[SRC_JOP] = jop_list;
    src_urgent[SRC_JOP] = jop_urgent && (jop_list == `BFT_SQ_MJ);
    src_payload[SRC_JOP] = {1'b0, `BFT_REF_DDR, jop_pmask, jop_opid, jop_ref, jop_pua};

    src_die[SRC_GCR] = gcr_pua[`BFT_PUA_DIE];
    src_list[SRC_GCR] = `BFT_SQ_READ;
    src_urgent[SRC_GCR] = 1'b0;
    src_payload[SRC_GCR] = {1'b0, gcr_kind, gcr_plane_mask, gcr_opid, gcr_ref, gcr_pua};
  end

  // -------------------------------------------------------------------------
  // Admission and per-channel enqueue arbitration
  // -------------------------------------------------------------------------
  wire [DIES-1:0] adm_read;
  wire [DIES-1:0] adm_hg;
  wire [DIES-1:0] adm_me;
  wire [DIES-1:0] adm_erase;

  reg [SRCS-1:0] src_adm;
  integer s;
  always @(*) begin
    for (s = 0; s < SRCS; s = s + 1) begin
      case (src_list[s])
        `BFT_SQ_READ:  src_adm[s] = adm_read[src_die[s]];
        `BFT_SQ_MJ:    src_adm[s] = adm_me[src_die[s]];
        `BFT_SQ_ERASE: src_adm[s] = adm_erase[src_die[s]];
        default:       src_adm[s] = adm_hg[src_die[s]];
      endcase
    end
  end

  reg  [SRCS-1:0] enq_request [0:CH-1];
  wire [SRCS-1:0] enq_grant   [0:CH-1];
  wire [CH-1:0]   enq_any;
  integer c;
  always @(*) begin
    for (c = 0; c < CH; c = c + 1) begin
      for (s = 0; s < SRCS; s = s + 1) begin
        enq_request[c][s] = port_open && src_valid[s] && src_adm[s] && (src_die[s][2:0] == c[2:0]);
      end
    end
  end

  reg [SRCS-1:0] src_ready;
  always @(*) begin
    src_ready = {SRCS{1'b0}};
    for (c = 0; c < CH; c = c + 1) src_ready = src_ready | enq_grant[c];
  end

  assign hrd_ready = src_ready[SRC_HRD];
  assign prg_ready = src_ready[SRC_PRG];
  assign ers_ready = src_ready[SRC_ERS];
  assign jop_ready = src_ready[SRC_JOP];
  assign gcr_ready = src_ready[SRC_GCR];
  assign hrd_space = adm_read;

  // winner of each channel
  reg [`BFT_DIE_W-1:0] enq_die    [0:CH-1];
  reg [        KW-1:0] enq_list   [0:CH-1];
  reg [        CH-1:0] enq_urgent;
  reg [        PW-1:0] enq_payload[0:CH-1];
  always @(*) begin
    for (c = 0; c < CH; c = c + 1) begin
      enq_die[c]     = {`BFT_DIE_W{1'b0}};
      enq_list[c]    = `BFT_SQ_READ;
      enq_urgent[c]  = 1'b0;
      enq_payload[c] = {PW{1'b0}};
      for (s = 0; s < SRCS; s = s + 1) begin
        if (enq_grant[c][s]) begin
          enq_die[c]     = src_die[s];
          enq_list[c]    = src_list[s];
          enq_urgent[c]  = src_urgent[s];
          enq_payload[c] = src_payload[s];
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Die queues
  // -------------------------------------------------------------------------
  wire [          DIES-1:0] dec_ok;
  wire [       DIES*KW-1:0] dec_kind;
  wire [       DIES*SW-1:0] dec_slot;
  wire [       DIES*SW-1:0] enq_slot;
  wire [          DIES-1:0] die_pick;
  // die state for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          DIES-1:0] die_busy;
  wire [          DIES-1:0] die_suspended;
  wire [          DIES-1:0] die_fenced;
  wire [        DIES*4-1:0] die_urgent_suspends;
  wire [            CH-1:0] chan_in_program;
  wire                      stat_drop;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [            CH-1:0] stat_valid;
  wire [ CH*`BFT_NST_W-1:0] stat_data;
  wire [            CH-1:0] stat_take;
  wire [          CH*8-1:0] chan_pick;
  wire [            CH-1:0] chan_opid_valid;
  wire [          CH*3-1:0] chan_opid_die;
  wire [CH*`BFT_OPID_W-1:0] chan_opid;

  // statuses of dropped classes change no die state
  reg  [            CH-1:0] stat_routed;
  always @(*) begin
    for (c = 0; c < CH; c = c + 1) begin
      case (stat_data[c*`BFT_NST_W+13+:3])
        `BFT_OIC_HOST_READ, `BFT_OIC_PROGRAM, `BFT_OIC_ERASE, `BFT_OIC_GC_READ, `BFT_OIC_JRNL:
        stat_routed[c] = 1'b1;
        default: stat_routed[c] = 1'b0;
      endcase
    end
  end

  genvar gd;
  generate
    for (gd = 0; gd < DIES; gd = gd + 1) begin : g_die
      localparam CHN = gd % CH;
      localparam LOCAL = gd / CH;
      localparam [2:0] LOCAL_W = LOCAL[2:0];
      wire [`BFT_OPID_W-1:0] die_stat_opid = stat_data[CHN*`BFT_NST_W+:`BFT_OPID_W];
      wire [`BFT_DIE_W-1:0] die_stat_die = stat_data[CHN*`BFT_NST_W+20+:`BFT_DIE_W];
      wire die_stat_hit = stat_valid[CHN] && stat_routed[CHN] &&
                          (die_stat_die == gd[`BFT_DIE_W-1:0]);

      bft_sched_dieq u_dieq (
          .clk                 (clk),
          .rst_n               (rst_n),
          .reg_suspend_wait    (reg_suspend_wait),
          .reg_suspend_limit   (reg_suspend_limit),
          .reg_starve_limit    (reg_starve_limit),
          .reg_urgent_suspends (reg_urgent_suspends),
          .reg_host_share      (reg_host_share),
          .reg_map_share       (reg_map_share),
          .mj_urgent           (mj_urgent),
          .enq_valid           (enq_any[CHN] && (enq_die[CHN] == gd[`BFT_DIE_W-1:0])),
          .enq_list            (enq_list[CHN]),
          .enq_urgent          (enq_urgent[CHN]),
          .enq_slot            (enq_slot[gd*SW+:SW]),
          .adm_read            (adm_read[gd]),
          .adm_hg              (adm_hg[gd]),
          .adm_me              (adm_me[gd]),
          .adm_erase           (adm_erase[gd]),
          .dec_ok              (dec_ok[gd]),
          .dec_kind            (dec_kind[gd*KW+:KW]),
          .dec_slot            (dec_slot[gd*SW+:SW]),
          .pick                (die_pick[gd]),
          .opid_valid          (chan_opid_valid[CHN] && (chan_opid_die[CHN*3+:3] == LOCAL_W)),
          .opid                (chan_opid[CHN*`BFT_OPID_W+:`BFT_OPID_W]),
          .stat_pending        (die_stat_hit),
          .stat_valid          (die_stat_hit && stat_take[CHN]),
          .stat_opid           (die_stat_opid),
          .busy                (die_busy[gd]),
          .suspended           (die_suspended[gd]),
          .urgent_suspend_count(die_urgent_suspends[gd*4+:4]),
          .erase_fenced        (die_fenced[gd])
      );

      assign die_pick[gd] = chan_pick[CHN*8+LOCAL];
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Channels
  // -------------------------------------------------------------------------
  wire [                 CH-1:0] gt_req;
  wire [    CH*`BFT_GROUP_W-1:0] gt_group;
  wire [    CH*`BFT_GUNIT_W-1:0] gt_index;
  wire [                 CH-1:0] gt_grant;
  wire                           gt_any;
  wire [CH*`BFT_SCHED_EVT_W-1:0] chan_events;

  genvar gc;
  generate
    for (gc = 0; gc < CH; gc = gc + 1) begin : g_chan
      reg  [8-1:0]    local_ok;
      reg  [8*KW-1:0] local_kind;
      reg  [8*SW-1:0] local_slot;
      reg  [SW-1:0]   slot_for_enq;
      integer j;
      always @(*) begin
        slot_for_enq = {SW{1'b0}};
        for (j = 0; j < 8; j = j + 1) begin
          local_ok[j]          = dec_ok[j*CH+gc];
          local_kind[j*KW+:KW] = dec_kind[(j*CH+gc)*KW+:KW];
          local_slot[j*SW+:SW] = dec_slot[(j*CH+gc)*SW+:SW];
          if (enq_die[gc][5:3] == j[2:0]) slot_for_enq = enq_slot[(j*CH+gc)*SW+:SW];
        end
      end

      bft_rr_arb #(
          .N(SRCS)
      ) u_enq_arb (
          .clk        (clk),
          .rst_n      (rst_n),
          .request    (enq_request[gc]),
          .accept     (enq_any[gc]),
          .grant      (enq_grant[gc]),
          .grant_valid(enq_any[gc])
      );

      bft_sched_chan #(
          .CHANNEL(gc[2:0])
      ) u_chan (
          .clk        (clk),
          .rst_n      (rst_n),
          .enq_valid  (enq_any[gc]),
          .enq_addr   ({enq_die[gc][5:3], slot_for_enq}),
          .enq_payload(enq_payload[gc]),
          .dec_ok     (local_ok),
          .dec_kind   (local_kind),
          .dec_slot   (local_slot),
          .pick       (chan_pick[gc*8+:8]),
          .opid_valid (chan_opid_valid[gc]),
          .opid_die   (chan_opid_die[gc*3+:3]),
          .opid       (chan_opid[gc*`BFT_OPID_W+:`BFT_OPID_W]),
          .gt_req     (gt_req[gc]),
          .gt_group   (gt_group[gc*`BFT_GROUP_W+:`BFT_GROUP_W]),
          .gt_index   (gt_index[gc*`BFT_GUNIT_W+:`BFT_GUNIT_W]),
          .gt_grant   (gt_grant[gc]),
          .gt_ref     (gt_rd_ref),
          .gt_kind    (gt_rd_kind),
          .m_valid    (m_nand_valid[gc]),
          .m_ready    (m_nand_ready[gc]),
          .m_data     (m_nand_data[gc*`BFT_NB_W+:`BFT_NB_W]),
          .in_program (chan_in_program[gc]),
          .events     (chan_events[gc*`BFT_SCHED_EVT_W+:`BFT_SCHED_EVT_W])
      );
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Group table read port, one channel a cycle
  // -------------------------------------------------------------------------
  bft_rr_arb #(
      .N(CH)
  ) u_gt_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (gt_req),
      .accept     (gt_any),
      .grant      (gt_grant),
      .grant_valid(gt_any)
  );

  reg [`BFT_GROUP_W-1:0] gt_group_sel;
  reg [`BFT_GUNIT_W-1:0] gt_index_sel;
  always @(*) begin
    gt_group_sel = {`BFT_GROUP_W{1'b0}};
    gt_index_sel = {`BFT_GUNIT_W{1'b0}};
    for (c = 0; c < CH; c = c + 1) begin
      if (gt_grant[c]) begin
        gt_group_sel = gt_group[c*`BFT_GROUP_W+:`BFT_GROUP_W];
        gt_index_sel = gt_index[c*`BFT_GUNIT_W+:`BFT_GUNIT_W];
      end
    end
  end

  assign gt_rd_group = gt_group_sel;
  assign gt_rd_index = gt_index_sel;

  // -------------------------------------------------------------------------
  // Status return
  // -------------------------------------------------------------------------
  bft_sched_status u_status (
      .clk          (clk),
      .rst_n        (rst_n),
      .live         (port_open),
      .s_nstat_valid(s_nstat_valid),
      .s_nstat_ready(s_nstat_ready),
      .s_nstat_data (s_nstat_data),
      .stat_valid   (stat_valid),
      .stat_data    (stat_data),
      .stat_take    (stat_take),
      .hrst_valid   (hrst_valid),
      .hrst_ready   (hrst_ready),
      .hrst_opid    (hrst_opid),
      .hrst_status  (hrst_status),
      .pst_valid    (pst_valid),
      .pst_ready    (pst_ready),
      .pst_opid     (pst_opid),
      .pst_status   (pst_status),
      .pst_die      (pst_die),
      .pst_plane    (pst_plane),
      .est_valid    (est_valid),
      .est_ready    (est_ready),
      .est_opid     (est_opid),
      .est_status   (est_status),
      .est_die      (est_die),
      .est_plane    (est_plane),
      .jst_valid    (jst_valid),
      .jst_ready    (jst_ready),
      .jst_opid     (jst_opid),
      .jst_status   (jst_status),
      .gst_valid    (gst_valid),
      .gst_ready    (gst_ready),
      .gst_opid     (gst_opid),
      .gst_status   (gst_status),
      .drop         (stat_drop)
  );

  // -------------------------------------------------------------------------
  // Events: up to eight channels can report one kind in a cycle, so each kind keeps a
  // small backlog and pulses once a cycle until it drains
  // -------------------------------------------------------------------------
  reg [4:0] event_backlog_reg[0:`BFT_SCHED_EVT_W-1];
  reg [`BFT_SCHED_EVT_W-1:0] events_reg;
  reg [5:0] event_sum[0:`BFT_SCHED_EVT_W-1];
  integer e;
  always @(*) begin
    for (e = 0; e < `BFT_SCHED_EVT_W; e = e + 1) begin
      event_sum[e] = {1'b0, event_backlog_reg[e]};
      for (c = 0; c < CH; c = c + 1) begin
        event_sum[e] = event_sum[e] + {5'd0, chan_events[c*`BFT_SCHED_EVT_W+e]};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      events_reg <= {`BFT_SCHED_EVT_W{1'b0}};
      for (e = 0; e < `BFT_SCHED_EVT_W; e = e + 1) event_backlog_reg[e] <= 5'd0;
    end else begin
      for (e = 0; e < `BFT_SCHED_EVT_W; e = e + 1) begin
        events_reg[e] <= event_sum[e] != 6'd0;
        if (event_sum[e] > 6'd31) event_backlog_reg[e] <= 5'd31;
        else if (event_sum[e] != 6'd0) event_backlog_reg[e] <= event_sum[e][4:0] - 5'd1;
      end
    end
  end

  assign sched_events = events_reg;

endmodule
