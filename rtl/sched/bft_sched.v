// Die scheduler.
// Work from six sources (host reads, host and GC program groups, map/journal program groups,
// erases, journal operations and GC reads) is admitted per die into 64 die queues of 16
// entries; each channel takes one enqueue a cycle into its payload RAM. Every die queue
// decides its next action, each channel arbiter dispatches among its idle dies, and
// statuses come back by op id class.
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
    input  wire [              `BFT_OSB_W-1:0] prg_osb,
    input  wire                                prg_urgent,
    input  wire                                mjp_valid,
    output wire                                mjp_ready,
    input  wire [              `BFT_DIE_W-1:0] mjp_die,
    input  wire [             `BFT_PLANES-1:0] mjp_pmask,
    input  wire [            `BFT_BLOCK_W-1:0] mjp_block,
    input  wire [             `BFT_PAGE_W-1:0] mjp_page,
    input  wire [            `BFT_GROUP_W-1:0] mjp_group,
    input  wire                                mjp_urgent,
    input  wire                                mj_urgent,
    output wire [            `BFT_GROUP_W-1:0] gt_rd_group,
    output wire [            `BFT_GUNIT_W-1:0] gt_rd_index,
    output wire                                gt_rd_valid,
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
  localparam SRCS = 6;
  localparam SRC_HRD = 0;
  localparam SRC_PRG = 1;
  localparam SRC_ERS = 2;
  localparam SRC_JOP = 3;
  localparam SRC_GCR = 4;
  localparam SRC_MJP = 5;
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
    src_valid = {mjp_valid, gcr_valid, jop_valid, ers_valid, prg_valid, hrd_valid};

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
      21'd0,
      prg_osb,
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

    src_die[SRC_MJP] = mjp_die;
    src_list[SRC_MJP] = `BFT_SQ_MJ;
    src_urgent[SRC_MJP] = mjp_urgent;
    src_payload[SRC_MJP] = {
      1'b1,
      `BFT_REF_HANDLE,
      mjp_pmask,
      `BFT_OIC_PROGRAM,
      5'd0,
      mjp_group,
      21'd0,
      `BFT_OSB_MJ,
      mjp_group,
      mjp_die,
      2'd0,
      mjp_block,
      mjp_page,
      2'd0
    };
  end

  // -------------------------------------------------------------------------
  // Source slices
  // -------------------------------------------------------------------------
  // Each source is taken into a two-entry slice, so every ready is a flop and the
  // admission below starts from registers. The die is kept as a channel one-hot and a
  // one-hot of the die within its channel, which shortens the admission pick.
  localparam SLW = PW + KW + 1 + 3 + 8 + 8;
  localparam SL_LIST = PW;
  localparam SL_URGENT = PW + KW;
  localparam SL_LOCAL = PW + KW + 1;
  localparam SL_LOCAL_HOT = PW + KW + 4;
  localparam SL_CHAN_HOT = PW + KW + 12;

  reg  [     SRCS-1:0] src_pop;
  wire [     SRCS-1:0] src_ready;
  wire [     SRCS-1:0] head_valid;
  wire [ SRCS*SLW-1:0] head_data;
  // dies with a read in each slice; the program and erase slices never hold one
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SRCS*DIES-1:0] read_dies;
  /* verilator lint_on UNUSEDSIGNAL */
  // dies that an urgent map/journal group waits for at the head of a slice
  wire [SRCS*DIES-1:0] urgent_dies;

  function [DIES-1:0] die_vector;
    input [SLW-1:0] word;
    integer j;
    integer k;
    begin
      die_vector = {DIES{1'b0}};
      for (j = 0; j < 8; j = j + 1) begin
        for (k = 0; k < CH; k = k + 1) begin
          die_vector[j*CH+k] = word[SL_LOCAL_HOT+j] && word[SL_CHAN_HOT+k];
        end
      end
    end
  endfunction

  genvar gs;
  generate
    for (gs = 0; gs < SRCS; gs = gs + 1) begin : g_src
      reg head_valid_reg;
      reg [SLW-1:0] head_data_reg;
      reg skid_valid_reg;
      reg [SLW-1:0] skid_data_reg;
      wire [7:0] chan_hot = 8'd1 << src_die[gs][2:0];
      wire [7:0] local_hot = 8'd1 << src_die[gs][5:3];
      wire [SLW-1:0] word = {
        chan_hot, local_hot, src_die[gs][5:3], src_urgent[gs], src_list[gs], src_payload[gs]
      };
      wire take = src_valid[gs] && src_ready[gs];
      wire head_free = !head_valid_reg || src_pop[gs];
      wire head_read = head_valid_reg && (head_data_reg[SL_LIST+:KW] == `BFT_SQ_READ);
      wire head_urgent = head_valid_reg && (head_data_reg[SL_LIST+:KW] == `BFT_SQ_MJ) &&
                         (head_data_reg[SL_URGENT] || mj_urgent);
      wire skid_read = skid_valid_reg && (skid_data_reg[SL_LIST+:KW] == `BFT_SQ_READ);

      always @(posedge clk) begin
        if (!rst_n) begin
          head_valid_reg <= 1'b0;
          skid_valid_reg <= 1'b0;
        end else if (head_free) begin
          head_valid_reg <= skid_valid_reg || take;
          skid_valid_reg <= 1'b0;
        end else if (take) begin
          skid_valid_reg <= 1'b1;
        end
      end

      always @(posedge clk) begin
        if (head_free) head_data_reg <= skid_valid_reg ? skid_data_reg : word;
        if (!head_free && take) skid_data_reg <= word;
      end

      assign src_ready[gs] = port_open && !skid_valid_reg;
      assign head_valid[gs] = head_valid_reg;
      assign head_data[gs*SLW+:SLW] = head_data_reg;
      wire [DIES-1:0] head_dies = die_vector(head_data_reg);
      wire [DIES-1:0] skid_dies = die_vector(skid_data_reg);
      assign read_dies[gs*DIES+:DIES] = ({DIES{head_read}} & head_dies) |
                                        ({DIES{skid_read}} & skid_dies);
      assign urgent_dies[gs*DIES+:DIES] = {DIES{head_urgent}} & head_dies;
    end
  endgenerate

  assign hrd_ready = src_ready[SRC_HRD];
  assign prg_ready = src_ready[SRC_PRG];
  assign ers_ready = src_ready[SRC_ERS];
  assign jop_ready = src_ready[SRC_JOP];
  assign gcr_ready = src_ready[SRC_GCR];
  assign mjp_ready = src_ready[SRC_MJP];

  // -------------------------------------------------------------------------
  // Admission and per-channel enqueue arbitration
  // -------------------------------------------------------------------------
  wire    [DIES-1:0] adm_host;
  wire    [DIES-1:0] adm_read;
  wire    [DIES-1:0] adm_hg;
  wire    [DIES-1:0] adm_me;
  wire    [DIES-1:0] adm_erase;

  // registered enqueues, one per channel, written into the die queues a cycle later
  reg     [  CH-1:0] enq_valid_reg;
  reg     [  CH-1:0] enq_host_reg;
  reg     [     2:0] enq_local_reg    [0:CH-1];
  reg     [     7:0] enq_local_hot_reg[0:CH-1];
  reg     [  KW-1:0] enq_list_reg     [0:CH-1];
  reg     [  CH-1:0] enq_urgent_reg;
  reg     [  PW-1:0] enq_payload_reg  [0:CH-1];

  // A die that takes an enqueue this cycle has admission flags that do not count it yet,
  // so it is closed to every source for that cycle.
  reg     [DIES-1:0] enq_landing;
  reg     [DIES-1:0] host_landing;
  integer            c;
  integer            n;
  always @(*) begin
    for (n = 0; n < 8; n = n + 1) begin
      for (c = 0; c < CH; c = c + 1) begin
        enq_landing[n*CH+c]  = enq_valid_reg[c] && enq_local_hot_reg[c][n];
        host_landing[n*CH+c] = enq_valid_reg[c] && enq_host_reg[c] && enq_local_hot_reg[c][n];
      end
    end
  end

  // reads still in a slice, which an erase for the same die must not pass
  wire [DIES-1:0] hrd_held = read_dies[SRC_HRD*DIES+:DIES];
  wire [DIES-1:0] gcr_held = read_dies[SRC_GCR*DIES+:DIES];
  wire [DIES-1:0] jop_held = read_dies[SRC_JOP*DIES+:DIES];

  // A set bit is a credit for one host read. It drops while a host read for the die is in
  // the slice or landing, and the die queue keeps a slot and a read place for it.
  assign hrd_space = adm_host & ~hrd_held & ~host_landing;

  reg     [DIES-1:0] src_open   [0:SRCS-1];
  reg     [SRCS-1:0] enq_request[  0:CH-1];
  wire    [SRCS-1:0] enq_grant  [  0:CH-1];
  wire    [  CH-1:0] enq_any;
  reg     [     7:0] open_local;
  integer            s;

  reg     [DIES-1:0] mj_wait;
  always @(*) begin
    mj_wait = {DIES{1'b0}};
    for (s = 0; s < SRCS; s = s + 1) mj_wait = mj_wait | urgent_dies[s*DIES+:DIES];
  end

  always @(*) begin
    for (s = 0; s < SRCS; s = s + 1) begin
      case (head_data[s*SLW+SL_LIST+:KW])
        `BFT_SQ_READ: src_open[s] = (s == SRC_HRD) ? adm_host : adm_read;
        `BFT_SQ_MJ: src_open[s] = adm_me;
        `BFT_SQ_ERASE:
        src_open[s] = adm_erase & ~hrd_held & ~gcr_held &
                                     ((s == SRC_JOP) ? {DIES{1'b1}} : ~jop_held);
        default: src_open[s] = adm_hg;
      endcase
      src_open[s] = src_open[s] & ~enq_landing;
    end
    for (c = 0; c < CH; c = c + 1) begin
      for (s = 0; s < SRCS; s = s + 1) begin
        for (n = 0; n < 8; n = n + 1) open_local[n] = src_open[s][n*CH+c];
        enq_request[c][s] = head_valid[s] && head_data[s*SLW+SL_CHAN_HOT+c] &&
                            |(open_local & head_data[s*SLW+SL_LOCAL_HOT+:8]);
      end
    end
  end

  always @(*) begin
    src_pop = {SRCS{1'b0}};
    for (c = 0; c < CH; c = c + 1) src_pop = src_pop | enq_grant[c];
  end

  // winner of each channel
  reg [SLW-1:0] enq_word[0:CH-1];
  always @(*) begin
    for (c = 0; c < CH; c = c + 1) begin
      enq_word[c] = {SLW{1'b0}};
      for (s = 0; s < SRCS; s = s + 1) begin
        if (enq_grant[c][s]) enq_word[c] = enq_word[c] | head_data[s*SLW+:SLW];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) enq_valid_reg <= {CH{1'b0}};
    else enq_valid_reg <= enq_any;
  end

  always @(posedge clk) begin
    for (c = 0; c < CH; c = c + 1) begin
      if (enq_any[c]) begin
        enq_host_reg[c]      <= enq_grant[c][SRC_HRD];
        enq_local_reg[c]     <= enq_word[c][SL_LOCAL+:3];
        enq_local_hot_reg[c] <= enq_word[c][SL_LOCAL_HOT+:8];
        enq_list_reg[c]      <= enq_word[c][SL_LIST+:KW];
        enq_urgent_reg[c]    <= enq_word[c][SL_URGENT];
        enq_payload_reg[c]   <= enq_word[c][PW-1:0];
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
  wire [            CH-1:0] chan_abort_valid;
  wire [            CH-1:0] chan_abort_ready;
  wire [ CH*`BFT_NST_W-1:0] chan_abort_data;
  wire [          CH*8-1:0] chan_stripped;

  // statuses of dropped classes change no die state
  reg  [            CH-1:0] stat_routed;
  // A group program's PROGRAM_FAIL fences its block. It is applied while it waits at the head
  // of the skid, again each cycle, which leaves the status take off the path.
  reg  [            CH-1:0] stat_fail;
  always @(*) begin
    for (c = 0; c < CH; c = c + 1) begin
      case (stat_data[c*`BFT_NST_W+13+:3])
        `BFT_OIC_HOST_READ, `BFT_OIC_PROGRAM, `BFT_OIC_ERASE, `BFT_OIC_GC_READ, `BFT_OIC_JRNL:
        stat_routed[c] = 1'b1;
        default: stat_routed[c] = 1'b0;
      endcase
      stat_fail[c] = stat_valid[c] && (stat_data[c*`BFT_NST_W+13+:3] == `BFT_OIC_PROGRAM) &&
                     (stat_data[c*`BFT_NST_W+16+:4] == `BFT_NSTS_PROGRAM_FAIL);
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
          .mj_wait             (mj_wait[gd]),
          .enq_host            (host_landing[gd]),
          .enq_valid           (enq_valid_reg[CHN] && enq_local_hot_reg[CHN][LOCAL]),
          .enq_list            (enq_list_reg[CHN]),
          .enq_urgent          (enq_urgent_reg[CHN]),
          .enq_slot            (enq_slot[gd*SW+:SW]),
          .adm_host            (adm_host[gd]),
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
          if (enq_local_hot_reg[gc][j]) slot_for_enq = enq_slot[(j*CH+gc)*SW+:SW];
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
          .enq_valid  (enq_valid_reg[gc]),
          .enq_addr   ({enq_local_reg[gc], slot_for_enq}),
          .enq_payload(enq_payload_reg[gc]),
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
          .fail_valid (stat_fail[gc]),
          .fail_die   (stat_data[gc*`BFT_NST_W+23+:3]),
          .fail_plane (stat_data[gc*`BFT_NST_W+26+:`BFT_PLANE_W]),
          .abort_valid(chan_abort_valid[gc]),
          .abort_ready(chan_abort_ready[gc]),
          .abort_data (chan_abort_data[gc*`BFT_NST_W+:`BFT_NST_W]),
          .stripped   (chan_stripped[gc*8+:8]),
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

  // The address is registered, because it fans out to every RAM macro of the group table.
  // The unit reference then comes back two cycles after the grant.
  // The valid flag marks a read for a DATA beat that will be sent.
  reg [`BFT_GROUP_W-1:0] gt_rd_group_reg;
  reg [`BFT_GUNIT_W-1:0] gt_rd_index_reg;
  reg                    gt_rd_valid_reg;

  always @(posedge clk) begin
    gt_rd_group_reg <= gt_group_sel;
    gt_rd_index_reg <= gt_index_sel;
  end

  always @(posedge clk) begin
    if (!rst_n) gt_rd_valid_reg <= 1'b0;
    else gt_rd_valid_reg <= gt_any;
  end

  assign gt_rd_group = gt_rd_group_reg;
  assign gt_rd_index = gt_rd_index_reg;
  assign gt_rd_valid = gt_rd_valid_reg;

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
      .abort_valid  (chan_abort_valid),
      .abort_ready  (chan_abort_ready),
      .abort_data   (chan_abort_data),
      .stripped     (chan_stripped),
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
