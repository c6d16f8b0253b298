// Bressay-FTL top level: unit instances and their interconnect only
`include "bft_defs.vh"
`include "bft_sbt_defs.vh"

module bft_top (
    input wire clk,
    input wire rst_n,

    // host commands
    input  wire                  s_cmd_valid,
    output wire                  s_cmd_ready,
    input  wire [`BFT_CMD_W-1:0] s_cmd_data,

    // completions
    output wire                  m_cpl_valid,
    input  wire                  m_cpl_ready,
    output wire [`BFT_CPL_W-1:0] m_cpl_data,

    // config queue
    input  wire                   s_cfg_valid,
    output wire                   s_cfg_ready,
    input  wire [`BFT_CFGD_W-1:0] s_cfg_data,

    // registers
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,
    output wire        irq,

    // map memory
    output wire [  `BFT_AXI_ID_W-1:0] m_axi_awid,
    output wire [`BFT_DDR_ADDR_W-1:0] m_axi_awaddr,
    output wire [                7:0] m_axi_awlen,
    output wire [                2:0] m_axi_awsize,
    output wire [                1:0] m_axi_awburst,
    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    output wire [`BFT_DDR_DATA_W-1:0] m_axi_wdata,
    output wire [`BFT_DDR_STRB_W-1:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    input  wire [  `BFT_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                1:0] m_axi_bresp,
    input  wire                       m_axi_bvalid,
    output wire                       m_axi_bready,
    output wire [  `BFT_AXI_ID_W-1:0] m_axi_arid,
    output wire [`BFT_DDR_ADDR_W-1:0] m_axi_araddr,
    output wire [                7:0] m_axi_arlen,
    output wire [                2:0] m_axi_arsize,
    output wire [                1:0] m_axi_arburst,
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    input  wire [  `BFT_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`BFT_DDR_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    input  wire                       m_axi_rlast,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,

    // flash channels, channel c in bits [c*W +: W]
    output wire [           `BFT_CHANNELS-1:0] m_nand_valid,
    input  wire [           `BFT_CHANNELS-1:0] m_nand_ready,
    output wire [ `BFT_CHANNELS*`BFT_NB_W-1:0] m_nand_data,
    input  wire [           `BFT_CHANNELS-1:0] s_nstat_valid,
    output wire [           `BFT_CHANNELS-1:0] s_nstat_ready,
    input  wire [`BFT_CHANNELS*`BFT_NST_W-1:0] s_nstat_data
);

  // -------------------------------------------------------------------------
  // Register block outputs
  // -------------------------------------------------------------------------
  wire [                 6:0] reg_geom_dies;
  wire [                 2:0] reg_geom_planes;
  wire [                10:0] reg_geom_blocks;
  wire [                11:0] reg_geom_pages;
  wire [                27:0] reg_l2p_base;
  wire [                27:0] reg_p2l_base;
  wire [                27:0] reg_jrnl_base;
  wire [                27:0] reg_ckpt_base;
  wire [   `BFT_HANDLE_W-1:0] reg_gc_buf_base;
  wire [                15:0] reg_gc_buf_count;
  wire [   `BFT_HANDLE_W-1:0] reg_pad_handle;
  wire [                23:0] reg_group_timeout;
  wire [                15:0] reg_suspend_wait;
  wire [                15:0] reg_suspend_limit;
  wire [                15:0] reg_starve_limit;
  wire [                 3:0] reg_urgent_suspends;
  wire [                 7:0] reg_host_share;
  wire [                 7:0] reg_map_share;
  wire [                23:0] reg_ckpt_length;
  wire [                30:0] reg_user_capacity;
  wire                        bad_wr_valid;
  wire [       `BFT_SB_W-1:0] bad_wr_sb;
  wire [                 7:0] bad_wr_index;
  wire                        bad_wr_bad;
  wire                        dbg_sbt_valid;
  wire [       `BFT_SB_W-1:0] dbg_sbt_sb;
  wire                        dbg_sbt_done;
  wire [                63:0] dbg_sbt_data;
  wire                        csr_map_valid;
  wire                        csr_map_ready;
  wire [      `BFT_MOP_W-1:0] csr_map_op;
  wire [      `BFT_GMI_W-1:0] csr_map_gmi;
  wire [      `BFT_PUA_W-1:0] csr_map_value;
  wire [      `BFT_PUA_W-1:0] csr_map_expect;
  wire [     `BFT_MCTX_W-1:0] csr_map_ctx;
  wire                        csr_mres_ready;

  // -------------------------------------------------------------------------
  // Config unit
  // -------------------------------------------------------------------------
  wire [    `BFT_EPOCH_W-1:0] cfg_epoch;
  wire                        cfg_bank;
  wire                        cfg_io_enable;
  wire                        cfg_host_enable;
  wire                        cfg_write_protect;
  wire [                31:0] cap_limit;
  wire [                31:0] cap_floor;
  wire [                31:0] cap_active;
  wire [                 3:0] cap_status;
  wire [                17:0] pool_bad_blocks;
  wire [                10:0] pool_retired;
  wire                        xlat_valid;
  wire                        xlat_bank;
  wire                        xlat_old_wait;
  wire [       `BFT_NS_W-1:0] xlat_ns;
  wire [      `BFT_LBA_W-1:0] xlat_lba_first;
  wire [      `BFT_LBA_W-1:0] xlat_lba_last;
  wire                        xlat_rsp_valid;
  wire [                 3:0] xlat_rsp_status;
  wire [      `BFT_GMI_W-1:0] xlat_rsp_gmi_first;
  wire [      `BFT_GMI_W-1:0] xlat_rsp_gmi_last;
  wire                        cfgrec_valid;
  wire                        cfgrec_ready;
  wire [      `BFT_REC_W-1:0] cfgrec_data;
  wire                        cfgc_valid;
  wire                        cfgc_ready;
  wire [     `BFT_CFGC_W-1:0] cfgc_data;
  wire                        smap_wr_valid;
  wire [   `BFT_STREAM_W-1:0] smap_wr_stream;
  wire [                 1:0] smap_wr_slot;
  wire                        rpl_req_valid;
  wire                        rpl_req_ready;
  wire                        rpl_done_valid;
  wire [                 3:0] rpl_done_status;
  // REPLAY outcome, for the config completion once bft_cfg takes it
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                31:0] rpl_done_info;
  /* verilator lint_on UNUSEDSIGNAL */
  // config snapshot loads and replayed config records
  wire                        cld_valid;
  wire                        cld_ready;
  wire [                11:0] cld_addr;
  wire [                63:0] cld_data;
  wire [                 7:0] cld_epoch;
  wire                        cld_done;
  wire                        crep_valid;
  wire                        crep_ready;
  wire [      `BFT_REC_W-1:0] crep_data;
  wire                        nsq_valid;
  wire                        nsq_ready;
  wire [      `BFT_GMI_W-1:0] nsq_gmi;
  wire [                20:0] nsq_count;
  wire                        nsq_fence;
  wire                        nsdone_valid;
  wire [  `BFT_CFG_EVT_W-1:0] cfg_events;
  wire                        ckpt_req_valid;
  wire                        ckpt_req_ready;
  wire                        ckpt_start_valid;
  wire [                31:0] ckpt_start_count;
  wire                        ckpt_root_valid;
  wire [                31:0] ckpt_root_info;

  // -------------------------------------------------------------------------
  // Front end
  // -------------------------------------------------------------------------
  wire                        host_map_valid;
  wire                        host_map_ready;
  wire [      `BFT_MOP_W-1:0] host_map_op;
  wire [      `BFT_GMI_W-1:0] host_map_gmi;
  wire [      `BFT_PUA_W-1:0] host_map_value;
  wire [      `BFT_PUA_W-1:0] host_map_expect;
  wire [     `BFT_MCTX_W-1:0] host_map_ctx;
  wire                        cmd_mres_ready;
  wire                        hrd_valid;
  wire                        hrd_ready;
  wire [      `BFT_PUA_W-1:0] hrd_pua;
  wire [     `BFT_OPID_W-1:0] hrd_opid;
  wire [   `BFT_HANDLE_W-1:0] hrd_handle;
  wire                        trq_valid;
  wire                        trq_ready;
  wire [  `BFT_TRIM_ID_W-1:0] trq_id;
  wire [      `BFT_GMI_W-1:0] trq_gmi;
  wire [                16:0] trq_count;
  wire                        flush_pad;
  wire                        jforce_host;
  wire [  `BFT_CMD_EVT_W-1:0] cmd_events;

  // -------------------------------------------------------------------------
  // Map cache and its result stream
  // -------------------------------------------------------------------------
  wire                        mres_valid;
  wire [      `BFT_MCL_W-1:0] mres_client;
  wire [      `BFT_MOP_W-1:0] mres_op;
  wire [      `BFT_GMI_W-1:0] mres_gmi;
  wire [      `BFT_PUA_W-1:0] mres_old;
  wire [      `BFT_PUA_W-1:0] mres_new;
  wire                        mres_ok;
  wire [     `BFT_MCTX_W-1:0] mres_ctx;
  wire [      `BFT_ROW_W-1:0] mres_row;
  wire [`BFT_ROW_ENTRIES-1:0] mres_row_mask;
  wire                        mres_last;
  wire                        mapc_fatal;
  wire                        jrnl_fatal;
  wire                        alloc_fatal;
  // DDR errors of the map cache, the allocator and the journal are all fatal
  wire                        ddr_fatal = mapc_fatal || jrnl_fatal || alloc_fatal;
  wire [ `BFT_MAPC_EVT_W-1:0] mapc_events;
  wire                        pv_rd_valid;
  wire [     `BFT_SLOT_W-1:0] pv_rd_slot;
  wire [      `BFT_PUA_W-1:0] pv_rd_value;

  // -------------------------------------------------------------------------
  // Write buffer
  // -------------------------------------------------------------------------
  wire                        wslot_valid;
  wire                        wslot_ready;
  wire [     `BFT_SLOT_W-1:0] wslot_id;
  wire                        wsinit_valid;
  wire [     `BFT_SLOT_W-1:0] wsinit_slot;
  wire [      `BFT_GMI_W-1:0] wsinit_gmi;
  wire [   `BFT_HANDLE_W-1:0] wsinit_handle;
  wire [      `BFT_GEN_W-1:0] wsinit_gen;
  wire [   `BFT_STREAM_W-1:0] wsinit_stream;
  wire                        whrd_valid;
  wire [     `BFT_SLOT_W-1:0] whrd_slot;
  wire [   `BFT_HANDLE_W-1:0] whrd_handle;
  wire [       `BFT_GENS-1:0] wbuf_gen_busy;
  wire [       `BFT_SLOT_W:0] wbuf_live_count;
  wire                        wbuf_map_valid;
  wire                        wbuf_map_ready;
  wire [      `BFT_MOP_W-1:0] wbuf_map_op;
  wire [      `BFT_GMI_W-1:0] wbuf_map_gmi;
  wire [      `BFT_PUA_W-1:0] wbuf_map_value;
  wire [      `BFT_PUA_W-1:0] wbuf_map_expect;
  wire [     `BFT_MCTX_W-1:0] wbuf_map_ctx;
  wire                        wbuf_mres_ready;
  wire                        wa_valid;
  wire                        wa_ready;
  wire [     `BFT_SLOT_W-1:0] wa_slot;
  wire [   `BFT_STREAM_W-1:0] wa_stream;
  wire [   `BFT_HANDLE_W-1:0] wa_handle;
  wire [      `BFT_GMI_W-1:0] wa_gmi;
  wire                        wa_gc_valid;
  wire                        wa_gc_ready;
  wire [     `BFT_SLOT_W-1:0] wa_gc_slot;
  wire                        wa_gc_cold;
  wire [   `BFT_HANDLE_W-1:0] wa_gc_handle;
  wire [      `BFT_GMI_W-1:0] wa_gc_gmi;
  wire                        wcnt_valid;
  wire                        wcnt_ready;
  wire [       `BFT_SB_W-1:0] wcnt_sb;
  wire [      `BFT_WCO_W-1:0] wcnt_op;
  wire [                15:0] wcnt_flips;
  wire [                15:0] wcnt_pairs_in;
  wire [                15:0] wcnt_pairs_out;
  wire [ `BFT_WBUF_EVT_W-1:0] wbuf_events;

  // -------------------------------------------------------------------------
  // Allocator
  // -------------------------------------------------------------------------
  wire                        flip_valid;
  wire                        flip_ready;
  wire [     `BFT_SLOT_W-1:0] flip_slot;
  wire [      `BFT_PUA_W-1:0] flip_pua;
  wire                        prg_valid;
  wire                        prg_ready;
  wire [      `BFT_DIE_W-1:0] prg_die;
  wire [     `BFT_PLANES-1:0] prg_pmask;
  wire [    `BFT_BLOCK_W-1:0] prg_block;
  wire [     `BFT_PAGE_W-1:0] prg_page;
  wire [    `BFT_GROUP_W-1:0] prg_group;
  wire [     `BFT_PCLS_W-1:0] prg_class;
  wire [      `BFT_OSB_W-1:0] prg_osb;
  wire                        prg_urgent;
  wire                        mjp_valid;
  wire                        mjp_ready;
  wire [      `BFT_DIE_W-1:0] mjp_die;
  wire [     `BFT_PLANES-1:0] mjp_pmask;
  wire [    `BFT_BLOCK_W-1:0] mjp_block;
  wire [     `BFT_PAGE_W-1:0] mjp_page;
  wire [    `BFT_GROUP_W-1:0] mjp_group;
  wire                        mjp_urgent;
  wire [    `BFT_GROUP_W-1:0] gt_rd_group;
  wire [    `BFT_GUNIT_W-1:0] gt_rd_index;
  wire                        gt_rd_valid;
  wire [   `BFT_HANDLE_W-1:0] gt_rd_ref;
  wire                        gt_rd_kind;
  wire                        take_valid;
  wire                        take_ready;
  wire                        take_cold;
  wire [      `BFT_TKC_W-1:0] take_class;
  wire                        got_valid;
  wire [       `BFT_SB_W-1:0] got_sb;
  wire                        close_valid;
  wire [       `BFT_SB_W-1:0] close_sb;
  wire                        close_sum_ok;
  wire                        close_mj;
  wire                        close_dead;
  wire [      `BFT_PUA_W-1:0] close_sum_pua;
  wire                        srw_valid;
  wire                        srw_ready;
  wire [       `BFT_SB_W-1:0] srw_sb;
  wire [   `BFT_HANDLE_W-1:0] srw_ref;
  wire                        srw_done_valid;
  wire [       `BFT_SB_W-1:0] srw_done_sb;
  wire                        srw_done_ok;
  wire [      `BFT_PUA_W-1:0] srw_done_pua;
  wire                        badrd_valid;
  wire [       `BFT_SB_W-1:0] badrd_sb;
  wire [   `BFT_BADMAP_W-1:0] badrd_map;
  wire                        badmark_valid;
  wire                        badmark_ready;
  wire [       `BFT_SB_W-1:0] badmark_sb;
  wire [                 7:0] badmark_index;
  wire                        arec_valid;
  wire                        arec_ready;
  wire [      `BFT_REC_W-1:0] arec_data;
  wire                        jpos_valid;
  wire [                 7:0] jpos_id;
  wire [                31:0] jpos_pos;
  wire [      `BFT_PUA_W-1:0] jpos_pua;
  wire [                31:0] mj_durable_pos;
  wire [`BFT_ALLOC_EVT_W-1:0] alloc_events;

  // -------------------------------------------------------------------------
  // Superblock table
  // -------------------------------------------------------------------------
  wire                        ers_valid;
  wire                        ers_ready;
  wire [      `BFT_DIE_W-1:0] ers_die;
  wire [    `BFT_BLOCK_W-1:0] ers_block;
  wire [     `BFT_PLANES-1:0] ers_pmask;
  wire [     `BFT_OPID_W-1:0] ers_opid;
  wire                        srec_valid;
  wire                        srec_ready;
  wire [      `BFT_REC_W-1:0] srec_data;
  wire                        gprio_valid;
  wire [       `BFT_SB_W-1:0] gprio_sb;
  wire                        prio_wait;
  wire                        gbad_done;
  wire                        sld_valid;
  wire                        sld_ready;
  wire                        rcnt_ready;
  wire [       `BFT_SB_W-1:0] sld_sb;
  wire [                 3:0] sld_state;
  wire [   `BFT_ECOUNT_W-1:0] sld_ecount;
  wire                        sld_unclean;
  wire                        sld_sum_ok;
  wire [      `BFT_PUA_W-1:0] sld_sum_pua;
  wire                        rcnt_valid;
  wire [       `BFT_SB_W-1:0] rcnt_sb;
  wire [   `BFT_VCOUNT_W-1:0] rcnt_add;
  wire                        fmt_done;
  wire [         `BFT_SB_W:0] sbt_free_count;
  wire [  `BFT_SBT_EVT_W-1:0] sbt_events;

  // -------------------------------------------------------------------------
  // Scheduler
  // -------------------------------------------------------------------------
  wire [       `BFT_DIES-1:0] hrd_space;
  wire                        hrst_valid;
  wire                        hrst_ready;
  wire [     `BFT_OPID_W-1:0] hrst_opid;
  wire [                 3:0] hrst_status;
  wire                        pst_valid;
  wire                        pst_ready;
  wire [     `BFT_OPID_W-1:0] pst_opid;
  wire [                 3:0] pst_status;
  wire [      `BFT_DIE_W-1:0] pst_die;
  wire [    `BFT_PLANE_W-1:0] pst_plane;
  wire                        est_valid;
  wire                        est_ready;
  wire [     `BFT_OPID_W-1:0] est_opid;
  wire [                 3:0] est_status;
  wire [      `BFT_DIE_W-1:0] est_die;
  wire [    `BFT_PLANE_W-1:0] est_plane;
  wire                        jst_valid;
  wire                        jst_ready;
  wire [     `BFT_OPID_W-1:0] jst_opid;
  wire [                 3:0] jst_status;
  wire                        gst_valid;
  wire [     `BFT_OPID_W-1:0] gst_opid;
  wire [                 3:0] gst_status;
  wire [`BFT_SCHED_EVT_W-1:0] sched_events;

  // -------------------------------------------------------------------------
  // Journal
  // -------------------------------------------------------------------------
  wire [                31:0] jrnl_append_count;
  wire [                31:0] jrnl_durable_count;
  wire                        jrnl_mres_ready;
  wire                        jrnl_map_valid;
  wire                        jrnl_map_ready;
  wire [      `BFT_MOP_W-1:0] jrnl_map_op;
  wire [      `BFT_GMI_W-1:0] jrnl_map_gmi;
  wire [      `BFT_PUA_W-1:0] jrnl_map_value;
  wire [      `BFT_PUA_W-1:0] jrnl_map_expect;
  wire [     `BFT_MCTX_W-1:0] jrnl_map_ctx;
  wire                        jal_valid;
  wire                        jal_ready;
  wire [   `BFT_HANDLE_W-1:0] jal_ref;
  wire [                 7:0] jal_id;
  wire                        jal_urgent;
  wire                        jop_valid;
  wire                        jop_ready;
  wire [                 3:0] jop_kind;
  wire [      `BFT_PUA_W-1:0] jop_pua;
  wire [     `BFT_PLANES-1:0] jop_pmask;
  wire [   `BFT_HANDLE_W-1:0] jop_ref;
  wire [     `BFT_OPID_W-1:0] jop_opid;
  wire                        jop_urgent;
  wire                        fmt_start;
  wire                        mj_urgent;
  wire                        mj_pad;
  wire [ `BFT_JRNL_EVT_W-1:0] jrnl_events;

  // -------------------------------------------------------------------------
  // Trim engine
  // -------------------------------------------------------------------------
  wire                        trdone_valid;
  wire [  `BFT_TRIM_ID_W-1:0] trdone_id;
  wire                        trim_map_valid;
  wire                        trim_map_ready;
  wire [      `BFT_MOP_W-1:0] trim_map_op;
  wire [      `BFT_GMI_W-1:0] trim_map_gmi;
  wire [      `BFT_PUA_W-1:0] trim_map_value;
  wire [      `BFT_PUA_W-1:0] trim_map_expect;
  wire [     `BFT_MCTX_W-1:0] trim_map_ctx;
  wire                        trim_mres_ready;
  wire                        tcnt_valid;
  wire                        tcnt_ready;
  wire [       `BFT_SB_W-1:0] tcnt_sb;
  wire                        tdrop_valid;
  wire                        tdrop_ready;
  wire [     `BFT_SLOT_W-1:0] tdrop_slot;
  wire [ `BFT_TRIM_EVT_W-1:0] trim_events;

  // summary address sets, table reads and bad maps of the summary writer
  wire                        sset_valid;
  wire                        sset_ready;
  wire [       `BFT_SB_W-1:0] sset_sb;
  wire [      `BFT_PUA_W-1:0] sset_pua;
  wire [   `BFT_ECOUNT_W-1:0] sset_ecount;
  wire                        sset_done_valid;
  wire                        sset_done_ok;
  wire                        jsnap_valid;
  wire [       `BFT_SB_W-1:0] jsnap_sb;
  wire                        jsnap_done;
  wire                        jbad_valid;
  wire [       `BFT_SB_W-1:0] jbad_sb;
  wire                        jbad_done;
  wire [   `BFT_BADMAP_W-1:0] jbad_map;

  // -------------------------------------------------------------------------
  // Snapshots and map region clean
  // -------------------------------------------------------------------------
  wire                        ssnap_valid;
  wire [       `BFT_SB_W-1:0] ssnap_sb;
  wire                        ssnap_done;
  wire [                63:0] ssnap_data;
  wire [                31:0] ssnap_sum;
  wire                        bsnap_valid;
  wire [       `BFT_SB_W-1:0] bsnap_sb;
  wire                        bsnap_done;
  wire [   `BFT_BADMAP_W-1:0] bsnap_map;
  wire                        bld_valid;
  wire                        bld_ready;
  wire [       `BFT_SB_W-1:0] bld_sb;
  wire [   `BFT_BADMAP_W-1:0] bld_map;
  wire                        rmark_valid;
  wire                        rmark_ready;
  wire [       `BFT_SB_W-1:0] rmark_sb;
  wire [                 7:0] rmark_index;
  wire                        csnap_valid;
  wire [                11:0] csnap_addr;
  wire                        csnap_done;
  wire [                63:0] csnap_data;
  wire                        xfill_valid;
  wire                        xfill_ready;
  wire [   `BFT_EXTENT_W-1:0] xfill_extent;
  wire [                10:0] xfill_first;
  wire [                10:0] xfill_end;
  wire                        xfill_done;

  // -------------------------------------------------------------------------
  // Garbage collector
  // -------------------------------------------------------------------------
  wire [                 7:0] gc_low;
  wire [                 7:0] gc_high;
  wire [                 7:0] gc_reserve;
  wire                        gc_policy;
  wire                        vic_req_valid;
  wire                        vic_req_ready;
  wire                        vic_req_policy;
  wire                        vic_req_prio;
  wire                        vic_rsp_valid;
  wire                        vic_rsp_none;
  wire [       `BFT_SB_W-1:0] vic_rsp_sb;
  wire [   `BFT_VCOUNT_W-1:0] vic_rsp_count;
  wire                        vic_rsp_cold;
  wire                        vic_rsp_sum_ok;
  wire [      `BFT_PUA_W-1:0] vic_rsp_sum_pua;
  wire                        vzero_valid;
  wire [       `BFT_SB_W-1:0] vzero_sb;
  wire                        gce_valid;
  wire                        gce_ready;
  wire [       `BFT_SB_W-1:0] gce_sb;
  wire                        gbad_valid;
  wire [       `BFT_SB_W-1:0] gbad_sb;
  wire [   `BFT_BADMAP_W-1:0] gbad_map;
  wire                        gcnt_valid;
  wire                        gcnt_ready;
  wire [       `BFT_SB_W-1:0] gcnt_sb;
  wire [         `BFT_SB_W:0] floor_host;
  wire [         `BFT_SB_W:0] floor_gc;
  wire                        gslot_valid;
  wire                        gslot_ready;
  wire [     `BFT_SLOT_W-1:0] gslot_id;
  wire                        gsinit_valid;
  wire                        gsinit_ready;
  wire [     `BFT_SLOT_W-1:0] gsinit_slot;
  wire [      `BFT_GMI_W-1:0] gsinit_gmi;
  wire [   `BFT_HANDLE_W-1:0] gsinit_handle;
  wire [      `BFT_PUA_W-1:0] gsinit_expect;
  wire                        gsinit_cold;
  wire                        gc_map_valid;
  wire                        gc_map_ready;
  wire [      `BFT_MOP_W-1:0] gc_map_op;
  wire [      `BFT_GMI_W-1:0] gc_map_gmi;
  wire [      `BFT_PUA_W-1:0] gc_map_value;
  wire [      `BFT_PUA_W-1:0] gc_map_expect;
  wire [     `BFT_MCTX_W-1:0] gc_map_ctx;
  wire                        gc_mres_ready;
  wire                        gcr_valid;
  wire                        gcr_ready;
  wire [      `BFT_PUA_W-1:0] gcr_pua;
  wire [     `BFT_OPID_W-1:0] gcr_opid;
  wire [   `BFT_HANDLE_W-1:0] gcr_ref;
  wire                        gcr_kind;
  wire                        gst_ready;
  wire                        rfence_req;
  wire                        rfence_done;
  wire                        pace_allow;
  wire                        pace_wait;
  wire                        pace_stop;
  wire [                 4:0] host_need;
  wire [                 2:0] host_owe;
  wire                        host_fit;
  wire                        gc_pad;
  wire                        mj_parked;
  wire [   `BFT_GC_EVT_W-1:0] gc_events;
  wire                        gc_ddr_ar_valid;
  wire                        gc_ddr_ar_ready;
  wire [ `BFT_DDR_ADDR_W-1:0] gc_ddr_ar_addr;
  wire [  `BFT_DDR_LEN_W-1:0] gc_ddr_ar_len;
  wire                        gc_ddr_r_valid;
  wire                        gc_ddr_r_ready;
  wire [ `BFT_DDR_DATA_W-1:0] gc_ddr_r_data;
  wire                        gc_ddr_r_last;
  wire                        gc_ddr_r_err;
  wire                        gc_ddr_aw_valid;
  wire                        gc_ddr_aw_ready;
  wire [ `BFT_DDR_ADDR_W-1:0] gc_ddr_aw_addr;
  wire [  `BFT_DDR_LEN_W-1:0] gc_ddr_aw_len;
  wire                        gc_ddr_w_valid;
  wire                        gc_ddr_w_ready;
  wire [ `BFT_DDR_DATA_W-1:0] gc_ddr_w_data;
  wire [ `BFT_DDR_STRB_W-1:0] gc_ddr_w_strb;
  wire                        gc_ddr_w_last;
  wire                        gc_ddr_b_valid;
  wire                        gc_ddr_b_ready;
  wire                        gc_ddr_b_err;

  // a host unit spends one pacing credit when it takes its write-buffer slot
  wire                        pace_spend = wslot_valid && wslot_ready;

  // -------------------------------------------------------------------------
  // Wear leveling and die drain
  // -------------------------------------------------------------------------
  wire [                15:0] reg_wl_threshold;
  wire                        reg_wl_enable;
  wire [                23:0] reg_wl_rate;
  wire [                 3:0] reg_mj_reclaim;
  wire                        mjrel_valid;
  wire                        mjrel_ready;
  wire [       `BFT_SB_W-1:0] mjrel_sb;
  wire                        mjrel_dead;
  wire                        vic_req_named;
  wire [       `BFT_SB_W-1:0] vic_req_sb;
  wire [   `BFT_VCOUNT_W-1:0] vic_req_gain;
  wire                        vrel_valid;
  wire                        vrel_ready;
  wire [       `BFT_SB_W-1:0] vrel_sb;
  wire                        swp_valid;
  wire [       `BFT_SB_W-1:0] swp_sb;
  wire [      `BFT_SBS_W-1:0] swp_state;
  wire [   `BFT_ECOUNT_W-1:0] swp_ecount;
  wire [                15:0] swp_close;
  wire                        wlv_valid;
  wire                        wlv_ready;
  wire [       `BFT_SB_W-1:0] wlv_sb;
  wire                        wlv_drain;
  wire                        wlv_done;
  wire                        wlv_taken;
  wire                        drain_unit;
  wire                        dret_valid;
  wire [      `BFT_DIE_W-1:0] dret_die;
  wire                        drain_busy;
  wire                        drain_done;
  wire                        drain_done_flag;
  wire [      `BFT_DIE_W-1:0] drain_die;
  wire [                15:0] drain_left;
  wire [                15:0] wl_spread;
  wire [       `BFT_DIES-1:0] cfg_retired_mask;
  wire                        wl_ckpt_req;
  wire [      `BFT_DIE_W-1:0] wl_ckpt_die;
  wire                        wl_ckpt_done;
  wire                        wl_ckpt_fail;
  wire [   `BFT_WL_EVT_W-1:0] wl_events;
  wire                        open_clear;
  wire                        ret_chk_valid;
  wire [                31:0] ret_chk_die;
  wire                        ret_chk_done;
  wire [                 3:0] ret_chk_status;
  wire                        ret_commit;
  wire                        ret_load_valid;
  wire [       `BFT_DIES-1:0] ret_load_mask;
  wire                        retire_mark;

  // a failed full round still ends the drain, with its roots where they are
  /* verilator lint_off UNUSEDSIGNAL */
  wire drain_unused = wl_ckpt_fail;
  /* verilator lint_on UNUSEDSIGNAL */


  // -------------------------------------------------------------------------
  // DDR clients of bft_ddr_arb
  // -------------------------------------------------------------------------
  wire                       mapc_ddr_ar_valid;
  wire                       mapc_ddr_ar_ready;
  wire [`BFT_DDR_ADDR_W-1:0] mapc_ddr_ar_addr;
  wire [ `BFT_DDR_LEN_W-1:0] mapc_ddr_ar_len;
  wire                       mapc_ddr_r_valid;
  wire                       mapc_ddr_r_ready;
  wire [`BFT_DDR_DATA_W-1:0] mapc_ddr_r_data;
  wire                       mapc_ddr_r_last;
  wire                       mapc_ddr_r_err;
  wire                       mapc_ddr_aw_valid;
  wire                       mapc_ddr_aw_ready;
  wire [`BFT_DDR_ADDR_W-1:0] mapc_ddr_aw_addr;
  wire [ `BFT_DDR_LEN_W-1:0] mapc_ddr_aw_len;
  wire                       mapc_ddr_w_valid;
  wire                       mapc_ddr_w_ready;
  wire [`BFT_DDR_DATA_W-1:0] mapc_ddr_w_data;
  wire [`BFT_DDR_STRB_W-1:0] mapc_ddr_w_strb;
  wire                       mapc_ddr_w_last;
  wire                       mapc_ddr_b_valid;
  wire                       mapc_ddr_b_ready;
  wire                       mapc_ddr_b_err;

  wire                       alloc_ddr_ar_valid;
  wire                       alloc_ddr_ar_ready;
  wire [`BFT_DDR_ADDR_W-1:0] alloc_ddr_ar_addr;
  wire [ `BFT_DDR_LEN_W-1:0] alloc_ddr_ar_len;
  wire                       alloc_ddr_r_valid;
  wire                       alloc_ddr_r_ready;
  wire [`BFT_DDR_DATA_W-1:0] alloc_ddr_r_data;
  wire                       alloc_ddr_r_last;
  wire                       alloc_ddr_r_err;
  wire                       alloc_ddr_aw_valid;
  wire                       alloc_ddr_aw_ready;
  wire [`BFT_DDR_ADDR_W-1:0] alloc_ddr_aw_addr;
  wire [ `BFT_DDR_LEN_W-1:0] alloc_ddr_aw_len;
  wire                       alloc_ddr_w_valid;
  wire                       alloc_ddr_w_ready;
  wire [`BFT_DDR_DATA_W-1:0] alloc_ddr_w_data;
  wire [`BFT_DDR_STRB_W-1:0] alloc_ddr_w_strb;
  wire                       alloc_ddr_w_last;
  wire                       alloc_ddr_b_valid;
  wire                       alloc_ddr_b_ready;
  wire                       alloc_ddr_b_err;

  wire                       jrnl_ddr_ar_valid;
  wire                       jrnl_ddr_ar_ready;
  wire [`BFT_DDR_ADDR_W-1:0] jrnl_ddr_ar_addr;
  wire [ `BFT_DDR_LEN_W-1:0] jrnl_ddr_ar_len;
  wire                       jrnl_ddr_r_valid;
  wire                       jrnl_ddr_r_ready;
  wire [`BFT_DDR_DATA_W-1:0] jrnl_ddr_r_data;
  wire                       jrnl_ddr_r_last;
  wire                       jrnl_ddr_r_err;
  wire                       jrnl_ddr_aw_valid;
  wire                       jrnl_ddr_aw_ready;
  wire [`BFT_DDR_ADDR_W-1:0] jrnl_ddr_aw_addr;
  wire [ `BFT_DDR_LEN_W-1:0] jrnl_ddr_aw_len;
  wire                       jrnl_ddr_w_valid;
  wire                       jrnl_ddr_w_ready;
  wire [`BFT_DDR_DATA_W-1:0] jrnl_ddr_w_data;
  wire [`BFT_DDR_STRB_W-1:0] jrnl_ddr_w_strb;
  wire                       jrnl_ddr_w_last;
  wire                       jrnl_ddr_b_valid;
  wire                       jrnl_ddr_b_ready;
  wire                       jrnl_ddr_b_err;

  // =========================================================================
  // Instances
  // =========================================================================
  bft_csr u_csr (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_apb_psel         (s_apb_psel),
      .s_apb_penable      (s_apb_penable),
      .s_apb_pwrite       (s_apb_pwrite),
      .s_apb_paddr        (s_apb_paddr),
      .s_apb_pwdata       (s_apb_pwdata),
      .s_apb_prdata       (s_apb_prdata),
      .s_apb_pready       (s_apb_pready),
      .s_apb_pslverr      (s_apb_pslverr),
      .irq                (irq),
      .reg_geom_dies      (reg_geom_dies),
      .reg_geom_planes    (reg_geom_planes),
      .reg_geom_blocks    (reg_geom_blocks),
      .reg_geom_pages     (reg_geom_pages),
      .reg_l2p_base       (reg_l2p_base),
      .reg_p2l_base       (reg_p2l_base),
      .reg_jrnl_base      (reg_jrnl_base),
      .reg_ckpt_base      (reg_ckpt_base),
      .reg_gc_buf_base    (reg_gc_buf_base),
      .reg_gc_buf_count   (reg_gc_buf_count),
      .reg_pad_handle     (reg_pad_handle),
      .reg_group_timeout  (reg_group_timeout),
      .reg_suspend_wait   (reg_suspend_wait),
      .reg_suspend_limit  (reg_suspend_limit),
      .reg_starve_limit   (reg_starve_limit),
      .reg_urgent_suspends(reg_urgent_suspends),
      .reg_host_share     (reg_host_share),
      .reg_map_share      (reg_map_share),
      .reg_ckpt_length    (reg_ckpt_length),
      .reg_user_capacity  (reg_user_capacity),
      .cfgc_valid         (cfgc_valid),
      .cfgc_ready         (cfgc_ready),
      .cfgc_data          (cfgc_data),
      .bad_wr_valid       (bad_wr_valid),
      .bad_wr_sb          (bad_wr_sb),
      .bad_wr_index       (bad_wr_index),
      .bad_wr_bad         (bad_wr_bad),
      .dbg_sbt_valid      (dbg_sbt_valid),
      .dbg_sbt_sb         (dbg_sbt_sb),
      .dbg_sbt_done       (dbg_sbt_done),
      .dbg_sbt_data       (dbg_sbt_data),
      .csr_map_valid      (csr_map_valid),
      .csr_map_ready      (csr_map_ready),
      .csr_map_op         (csr_map_op),
      .csr_map_gmi        (csr_map_gmi),
      .csr_map_value      (csr_map_value),
      .csr_map_expect     (csr_map_expect),
      .csr_map_ctx        (csr_map_ctx),
      .mres_valid         (mres_valid),
      .mres_client        (mres_client),
      .mres_op            (mres_op),
      .csr_mres_ready     (csr_mres_ready),
      .wbuf_live_count    (wbuf_live_count),
      .sbt_free_count     (sbt_free_count),
      .cfg_epoch          (cfg_epoch),
      .cfg_io_enable      (cfg_io_enable),
      .jrnl_append_count  (jrnl_append_count),
      .jrnl_durable_count (jrnl_durable_count),
      .mj_durable_pos     (mj_durable_pos),
      .mapc_fatal         (ddr_fatal),
      .cmd_events         (cmd_events),
      .mapc_events        (mapc_events),
      .wbuf_events        (wbuf_events),
      .alloc_events       (alloc_events),
      .sbt_events         (sbt_events),
      .sched_events       (sched_events),
      .jrnl_events        (jrnl_events),
      .trim_events        (trim_events),
      .gc_events          (gc_events),
      .cfg_events         (cfg_events),
      .reg_wl_threshold   (reg_wl_threshold),
      .reg_wl_enable      (reg_wl_enable),
      .reg_wl_rate        (reg_wl_rate),
      .reg_mj_reclaim     (reg_mj_reclaim),
      .wl_spread          (wl_spread),
      .drain_busy         (drain_busy),
      .drain_done_flag    (drain_done_flag),
      .drain_die          (drain_die),
      .drain_left         (drain_left),
      .retired_mask       (cfg_retired_mask),
      .wl_events          (wl_events),
      .summary_write      (jrnl_events[`BFT_JEV_SUMMARY]),
      .cap_limit          (cap_limit),
      .cap_floor          (cap_floor),
      .cap_active         (cap_active),
      .cap_status         (cap_status),
      .cfg_host_enable    (cfg_host_enable)
  );

  bft_cfg u_cfg (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_cfg_valid       (s_cfg_valid),
      .s_cfg_ready       (s_cfg_ready),
      .s_cfg_data        (s_cfg_data),
      .reg_user_capacity (reg_user_capacity),
      .reg_geom_dies     (reg_geom_dies),
      .reg_geom_planes   (reg_geom_planes),
      .reg_geom_blocks   (reg_geom_blocks),
      .reg_geom_pages    (reg_geom_pages),
      .reg_mj_reclaim    (reg_mj_reclaim),
      .pool_bad_blocks   (pool_bad_blocks),
      .pool_retired      (pool_retired),
      .cap_limit         (cap_limit),
      .cap_floor         (cap_floor),
      .cap_active        (cap_active),
      .cap_status        (cap_status),
      .cfg_host_enable   (cfg_host_enable),
      .cfg_write_protect (cfg_write_protect),
      .cfg_epoch         (cfg_epoch),
      .cfg_bank          (cfg_bank),
      .cfg_io_enable     (cfg_io_enable),
      .xlat_valid        (xlat_valid),
      .xlat_bank         (xlat_bank),
      .xlat_ns           (xlat_ns),
      .xlat_lba_first    (xlat_lba_first),
      .xlat_lba_last     (xlat_lba_last),
      .xlat_old_wait     (xlat_old_wait),
      .xlat_rsp_valid    (xlat_rsp_valid),
      .xlat_rsp_status   (xlat_rsp_status),
      .xlat_rsp_gmi_first(xlat_rsp_gmi_first),
      .xlat_rsp_gmi_last (xlat_rsp_gmi_last),
      .cfgrec_valid      (cfgrec_valid),
      .cfgrec_ready      (cfgrec_ready),
      .cfgrec_data       (cfgrec_data),
      .jrnl_append_count (jrnl_append_count),
      .jrnl_durable_count(jrnl_durable_count),
      .cfgc_valid        (cfgc_valid),
      .cfgc_ready        (cfgc_ready),
      .cfgc_data         (cfgc_data),
      .smap_wr_valid     (smap_wr_valid),
      .smap_wr_stream    (smap_wr_stream),
      .smap_wr_slot      (smap_wr_slot),
      .gc_low            (gc_low),
      .gc_high           (gc_high),
      .gc_reserve        (gc_reserve),
      .gc_policy         (gc_policy),
      .rpl_req_valid     (rpl_req_valid),
      .rpl_req_ready     (rpl_req_ready),
      .rpl_done_valid    (rpl_done_valid),
      .rpl_done_status   (rpl_done_status),
      .ckpt_req_valid    (ckpt_req_valid),
      .ckpt_req_ready    (ckpt_req_ready),
      .ckpt_start_valid  (ckpt_start_valid),
      .ckpt_start_count  (ckpt_start_count),
      .ckpt_root_valid   (ckpt_root_valid),
      .ckpt_root_info    (ckpt_root_info),
      .mapc_fatal        (ddr_fatal),
      .xfill_valid       (xfill_valid),
      .xfill_ready       (xfill_ready),
      .xfill_extent      (xfill_extent),
      .xfill_first       (xfill_first),
      .xfill_end         (xfill_end),
      .xfill_done        (xfill_done),
      .cld_valid         (cld_valid),
      .cld_ready         (cld_ready),
      .cld_addr          (cld_addr),
      .cld_data          (cld_data),
      .cld_epoch         (cld_epoch),
      .cld_done          (cld_done),
      .crep_valid        (crep_valid),
      .crep_ready        (crep_ready),
      .crep_data         (crep_data),
      .nsq_valid         (nsq_valid),
      .nsq_ready         (nsq_ready),
      .nsq_gmi           (nsq_gmi),
      .nsq_count         (nsq_count),
      .nsq_fence         (nsq_fence),
      .nsdone_valid      (nsdone_valid),
      .csnap_valid       (csnap_valid),
      .csnap_addr        (csnap_addr),
      .csnap_done        (csnap_done),
      .csnap_data        (csnap_data),
      .ret_chk_valid     (ret_chk_valid),
      .ret_chk_die       (ret_chk_die),
      .ret_chk_done      (ret_chk_done),
      .ret_chk_status    (ret_chk_status),
      .ret_commit        (ret_commit),
      .dret_valid        (dret_valid),
      .dret_die          (dret_die),
      .ret_load_valid    (ret_load_valid),
      .ret_load_mask     (ret_load_mask),
      .retired_mask      (cfg_retired_mask),
      .drain_done        (drain_done),
      .cfg_events        (cfg_events)
  );

  bft_cmd_in u_cmd_in (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_cmd_valid       (s_cmd_valid),
      .s_cmd_ready       (s_cmd_ready),
      .s_cmd_data        (s_cmd_data),
      .m_cpl_valid       (m_cpl_valid),
      .m_cpl_ready       (m_cpl_ready),
      .m_cpl_data        (m_cpl_data),
      .cfg_epoch         (cfg_epoch),
      .cfg_bank          (cfg_bank),
      .cfg_io_enable     (cfg_host_enable),
      .cfg_write_protect (cfg_write_protect),
      .mapc_fatal        (ddr_fatal),
      .xlat_valid        (xlat_valid),
      .xlat_bank         (xlat_bank),
      .xlat_old_wait     (xlat_old_wait),
      .xlat_ns           (xlat_ns),
      .xlat_lba_first    (xlat_lba_first),
      .xlat_lba_last     (xlat_lba_last),
      .xlat_rsp_valid    (xlat_rsp_valid),
      .xlat_rsp_status   (xlat_rsp_status),
      .xlat_rsp_gmi_first(xlat_rsp_gmi_first),
      .xlat_rsp_gmi_last (xlat_rsp_gmi_last),
      .host_map_valid    (host_map_valid),
      .host_map_ready    (host_map_ready),
      .host_map_op       (host_map_op),
      .host_map_gmi      (host_map_gmi),
      .host_map_value    (host_map_value),
      .host_map_expect   (host_map_expect),
      .host_map_ctx      (host_map_ctx),
      .mres_valid        (mres_valid),
      .mres_client       (mres_client),
      .mres_op           (mres_op),
      .mres_gmi          (mres_gmi),
      .mres_old          (mres_old),
      .mres_new          (mres_new),
      .mres_ok           (mres_ok),
      .mres_ctx          (mres_ctx),
      .cmd_mres_ready    (cmd_mres_ready),
      .wslot_valid       (wslot_valid),
      .wslot_ready       (wslot_ready),
      .wslot_id          (wslot_id),
      .wsinit_valid      (wsinit_valid),
      .wsinit_slot       (wsinit_slot),
      .wsinit_gmi        (wsinit_gmi),
      .wsinit_handle     (wsinit_handle),
      .wsinit_gen        (wsinit_gen),
      .wsinit_stream     (wsinit_stream),
      .whrd_valid        (whrd_valid),
      .whrd_slot         (whrd_slot),
      .whrd_handle       (whrd_handle),
      .wbuf_gen_busy     (wbuf_gen_busy),
      .pace_allow        (pace_allow),
      .pace_wait         (pace_wait),
      .hrd_valid         (hrd_valid),
      .hrd_ready         (hrd_ready),
      .hrd_pua           (hrd_pua),
      .hrd_opid          (hrd_opid),
      .hrd_handle        (hrd_handle),
      .hrd_space         (hrd_space),
      .hrst_valid        (hrst_valid),
      .hrst_ready        (hrst_ready),
      .hrst_opid         (hrst_opid),
      .hrst_status       (hrst_status),
      .trq_valid         (trq_valid),
      .trq_ready         (trq_ready),
      .trq_id            (trq_id),
      .trq_gmi           (trq_gmi),
      .trq_count         (trq_count),
      .trdone_valid      (trdone_valid),
      .trdone_id         (trdone_id),
      .flush_pad         (flush_pad),
      .jforce_host       (jforce_host),
      .jrnl_append_count (jrnl_append_count),
      .jrnl_durable_count(jrnl_durable_count),
      .rfence_req        (rfence_req),
      .rfence_done       (rfence_done),
      .cmd_events        (cmd_events)
  );

  bft_mapc u_mapc (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_l2p_base   (reg_l2p_base),
      .host_map_valid (host_map_valid),
      .host_map_ready (host_map_ready),
      .host_map_op    (host_map_op),
      .host_map_gmi   (host_map_gmi),
      .host_map_value (host_map_value),
      .host_map_expect(host_map_expect),
      .host_map_ctx   (host_map_ctx),
      .wbuf_map_valid (wbuf_map_valid),
      .wbuf_map_ready (wbuf_map_ready),
      .wbuf_map_op    (wbuf_map_op),
      .wbuf_map_gmi   (wbuf_map_gmi),
      .wbuf_map_value (wbuf_map_value),
      .wbuf_map_expect(wbuf_map_expect),
      .wbuf_map_ctx   (wbuf_map_ctx),
      .trim_map_valid (trim_map_valid),
      .trim_map_ready (trim_map_ready),
      .trim_map_op    (trim_map_op),
      .trim_map_gmi   (trim_map_gmi),
      .trim_map_value (trim_map_value),
      .trim_map_expect(trim_map_expect),
      .trim_map_ctx   (trim_map_ctx),
      .jrnl_map_valid (jrnl_map_valid),
      .jrnl_map_ready (jrnl_map_ready),
      .jrnl_map_op    (jrnl_map_op),
      .jrnl_map_gmi   (jrnl_map_gmi),
      .jrnl_map_value (jrnl_map_value),
      .jrnl_map_expect(jrnl_map_expect),
      .jrnl_map_ctx   (jrnl_map_ctx),
      .gc_map_valid   (gc_map_valid),
      .gc_map_ready   (gc_map_ready),
      .gc_map_op      (gc_map_op),
      .gc_map_gmi     (gc_map_gmi),
      .gc_map_value   (gc_map_value),
      .gc_map_expect  (gc_map_expect),
      .gc_map_ctx     (gc_map_ctx),
      .csr_map_valid  (csr_map_valid),
      .csr_map_ready  (csr_map_ready),
      .csr_map_op     (csr_map_op),
      .csr_map_gmi    (csr_map_gmi),
      .csr_map_value  (csr_map_value),
      .csr_map_expect (csr_map_expect),
      .csr_map_ctx    (csr_map_ctx),
      .mres_valid     (mres_valid),
      .mres_client    (mres_client),
      .mres_op        (mres_op),
      .mres_gmi       (mres_gmi),
      .mres_old       (mres_old),
      .mres_new       (mres_new),
      .mres_ok        (mres_ok),
      .mres_ctx       (mres_ctx),
      .mres_row       (mres_row),
      .mres_row_mask  (mres_row_mask),
      .mres_last      (mres_last),
      .cmd_mres_ready (cmd_mres_ready),
      .wbuf_mres_ready(wbuf_mres_ready),
      .trim_mres_ready(trim_mres_ready),
      .jrnl_mres_ready(jrnl_mres_ready),
      .gc_mres_ready  (gc_mres_ready),
      .csr_mres_ready (csr_mres_ready),
      .pv_rd_valid    (pv_rd_valid),
      .pv_rd_slot     (pv_rd_slot),
      .pv_rd_value    (pv_rd_value),
      .m_ddr_ar_valid (mapc_ddr_ar_valid),
      .m_ddr_ar_ready (mapc_ddr_ar_ready),
      .m_ddr_ar_addr  (mapc_ddr_ar_addr),
      .m_ddr_ar_len   (mapc_ddr_ar_len),
      .m_ddr_r_valid  (mapc_ddr_r_valid),
      .m_ddr_r_ready  (mapc_ddr_r_ready),
      .m_ddr_r_data   (mapc_ddr_r_data),
      .m_ddr_r_last   (mapc_ddr_r_last),
      .m_ddr_r_err    (mapc_ddr_r_err),
      .m_ddr_aw_valid (mapc_ddr_aw_valid),
      .m_ddr_aw_ready (mapc_ddr_aw_ready),
      .m_ddr_aw_addr  (mapc_ddr_aw_addr),
      .m_ddr_aw_len   (mapc_ddr_aw_len),
      .m_ddr_w_valid  (mapc_ddr_w_valid),
      .m_ddr_w_ready  (mapc_ddr_w_ready),
      .m_ddr_w_data   (mapc_ddr_w_data),
      .m_ddr_w_strb   (mapc_ddr_w_strb),
      .m_ddr_w_last   (mapc_ddr_w_last),
      .m_ddr_b_valid  (mapc_ddr_b_valid),
      .m_ddr_b_ready  (mapc_ddr_b_ready),
      .m_ddr_b_err    (mapc_ddr_b_err),
      .mapc_fatal     (mapc_fatal),
      .mapc_events    (mapc_events)
  );

  bft_wbuf u_wbuf (
      .clk            (clk),
      .rst_n          (rst_n),
      .wslot_valid    (wslot_valid),
      .wslot_ready    (wslot_ready),
      .wslot_id       (wslot_id),
      .wsinit_valid   (wsinit_valid),
      .wsinit_slot    (wsinit_slot),
      .wsinit_gmi     (wsinit_gmi),
      .wsinit_handle  (wsinit_handle),
      .wsinit_gen     (wsinit_gen),
      .wsinit_stream  (wsinit_stream),
      .gslot_valid    (gslot_valid),
      .gslot_ready    (gslot_ready),
      .gslot_id       (gslot_id),
      .gsinit_valid   (gsinit_valid),
      .gsinit_ready   (gsinit_ready),
      .gsinit_slot    (gsinit_slot),
      .gsinit_gmi     (gsinit_gmi),
      .gsinit_handle  (gsinit_handle),
      .gsinit_expect  (gsinit_expect),
      .gsinit_cold    (gsinit_cold),
      .whrd_valid     (whrd_valid),
      .whrd_slot      (whrd_slot),
      .whrd_handle    (whrd_handle),
      .wbuf_gen_busy  (wbuf_gen_busy),
      .wbuf_live_count(wbuf_live_count),
      .mres_valid     (mres_valid),
      .mres_client    (mres_client),
      .mres_op        (mres_op),
      .mres_gmi       (mres_gmi),
      .mres_old       (mres_old),
      .mres_new       (mres_new),
      .mres_ok        (mres_ok),
      .mres_ctx       (mres_ctx),
      .wbuf_mres_ready(wbuf_mres_ready),
      .wbuf_map_valid (wbuf_map_valid),
      .wbuf_map_ready (wbuf_map_ready),
      .wbuf_map_op    (wbuf_map_op),
      .wbuf_map_gmi   (wbuf_map_gmi),
      .wbuf_map_value (wbuf_map_value),
      .wbuf_map_expect(wbuf_map_expect),
      .wbuf_map_ctx   (wbuf_map_ctx),
      .wa_valid       (wa_valid),
      .wa_ready       (wa_ready),
      .wa_slot        (wa_slot),
      .wa_stream      (wa_stream),
      .wa_handle      (wa_handle),
      .wa_gmi         (wa_gmi),
      .wa_gc_valid    (wa_gc_valid),
      .wa_gc_ready    (wa_gc_ready),
      .wa_gc_slot     (wa_gc_slot),
      .wa_gc_cold     (wa_gc_cold),
      .wa_gc_handle   (wa_gc_handle),
      .wa_gc_gmi      (wa_gc_gmi),
      .flip_valid     (flip_valid),
      .flip_ready     (flip_ready),
      .flip_slot      (flip_slot),
      .flip_pua       (flip_pua),
      .wcnt_valid     (wcnt_valid),
      .wcnt_ready     (wcnt_ready),
      .wcnt_sb        (wcnt_sb),
      .wcnt_op        (wcnt_op),
      .wcnt_flips     (wcnt_flips),
      .wcnt_pairs_in  (wcnt_pairs_in),
      .wcnt_pairs_out (wcnt_pairs_out),
      .tdrop_valid    (tdrop_valid),
      .tdrop_ready    (tdrop_ready),
      .tdrop_slot     (tdrop_slot),
      .pv_rd_valid    (pv_rd_valid),
      .pv_rd_slot     (pv_rd_slot),
      .pv_rd_value    (pv_rd_value),
      .wbuf_events    (wbuf_events)
  );

  bft_alloc u_alloc (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg_geom_dies    (reg_geom_dies),
      .reg_geom_planes  (reg_geom_planes),
      .reg_geom_pages   (reg_geom_pages),
      .reg_p2l_base     (reg_p2l_base),
      .reg_pad_handle   (reg_pad_handle),
      .reg_group_timeout(reg_group_timeout),
      .wa_valid         (wa_valid),
      .wa_ready         (wa_ready),
      .wa_slot          (wa_slot),
      .wa_stream        (wa_stream),
      .wa_handle        (wa_handle),
      .wa_gmi           (wa_gmi),
      .wa_gc_valid      (wa_gc_valid),
      .wa_gc_ready      (wa_gc_ready),
      .wa_gc_slot       (wa_gc_slot),
      .wa_gc_cold       (wa_gc_cold),
      .wa_gc_handle     (wa_gc_handle),
      .wa_gc_gmi        (wa_gc_gmi),
      .flip_valid       (flip_valid),
      .flip_ready       (flip_ready),
      .flip_slot        (flip_slot),
      .flip_pua         (flip_pua),
      .wcnt_flips       (wcnt_flips),
      .smap_wr_valid    (smap_wr_valid),
      .smap_wr_stream   (smap_wr_stream),
      .smap_wr_slot     (smap_wr_slot),
      .flush_pad        (flush_pad),
      .pace_stop        (pace_stop),
      .gc_pad           (gc_pad),
      .retired_mask     (cfg_retired_mask),
      .open_clear       (open_clear),
      .retire_mark      (retire_mark),
      .hadm_valid       (wsinit_valid),
      .hadm_stream      (wsinit_stream),
      .host_need        (host_need),
      .host_owe         (host_owe),
      .host_fit         (host_fit),
      .mj_parked        (mj_parked),
      .jal_valid        (jal_valid),
      .jal_ready        (jal_ready),
      .jal_ref          (jal_ref),
      .jal_id           (jal_id),
      .jal_urgent       (jal_urgent),
      .mj_urgent        (mj_pad),
      .jpos_valid       (jpos_valid),
      .jpos_id          (jpos_id),
      .jpos_pos         (jpos_pos),
      .jpos_pua         (jpos_pua),
      .mj_durable_pos   (mj_durable_pos),
      .prg_valid        (prg_valid),
      .prg_ready        (prg_ready),
      .prg_die          (prg_die),
      .prg_pmask        (prg_pmask),
      .prg_block        (prg_block),
      .prg_page         (prg_page),
      .prg_group        (prg_group),
      .prg_class        (prg_class),
      .prg_osb          (prg_osb),
      .prg_urgent       (prg_urgent),
      .mjp_valid        (mjp_valid),
      .mjp_ready        (mjp_ready),
      .mjp_die          (mjp_die),
      .mjp_pmask        (mjp_pmask),
      .mjp_block        (mjp_block),
      .mjp_page         (mjp_page),
      .mjp_group        (mjp_group),
      .mjp_urgent       (mjp_urgent),
      .gt_rd_group      (gt_rd_group),
      .gt_rd_index      (gt_rd_index),
      .gt_rd_valid      (gt_rd_valid),
      .gt_rd_ref        (gt_rd_ref),
      .gt_rd_kind       (gt_rd_kind),
      .pst_valid        (pst_valid),
      .pst_ready        (pst_ready),
      .pst_opid         (pst_opid),
      .pst_status       (pst_status),
      .pst_die          (pst_die),
      .pst_plane        (pst_plane),
      .take_valid       (take_valid),
      .take_ready       (take_ready),
      .take_cold        (take_cold),
      .take_class       (take_class),
      .got_valid        (got_valid),
      .got_sb           (got_sb),
      .close_valid      (close_valid),
      .close_sb         (close_sb),
      .close_sum_ok     (close_sum_ok),
      .close_mj         (close_mj),
      .close_sum_pua    (close_sum_pua),
      .close_dead       (close_dead),
      .srw_valid        (srw_valid),
      .srw_ready        (srw_ready),
      .srw_sb           (srw_sb),
      .srw_ref          (srw_ref),
      .srw_done_valid   (srw_done_valid),
      .srw_done_sb      (srw_done_sb),
      .srw_done_ok      (srw_done_ok),
      .srw_done_pua     (srw_done_pua),
      .gprio_valid      (gprio_valid),
      .gprio_sb         (gprio_sb),
      .badrd_valid      (badrd_valid),
      .badrd_sb         (badrd_sb),
      .badrd_map        (badrd_map),
      .badmark_valid    (badmark_valid),
      .badmark_ready    (badmark_ready),
      .badmark_sb       (badmark_sb),
      .badmark_index    (badmark_index),
      .arec_valid       (arec_valid),
      .arec_ready       (arec_ready),
      .arec_data        (arec_data),
      .m_ddr_ar_valid   (alloc_ddr_ar_valid),
      .m_ddr_ar_ready   (alloc_ddr_ar_ready),
      .m_ddr_ar_addr    (alloc_ddr_ar_addr),
      .m_ddr_ar_len     (alloc_ddr_ar_len),
      .m_ddr_r_valid    (alloc_ddr_r_valid),
      .m_ddr_r_ready    (alloc_ddr_r_ready),
      .m_ddr_r_data     (alloc_ddr_r_data),
      .m_ddr_r_last     (alloc_ddr_r_last),
      .m_ddr_r_err      (alloc_ddr_r_err),
      .m_ddr_aw_valid   (alloc_ddr_aw_valid),
      .m_ddr_aw_ready   (alloc_ddr_aw_ready),
      .m_ddr_aw_addr    (alloc_ddr_aw_addr),
      .m_ddr_aw_len     (alloc_ddr_aw_len),
      .m_ddr_w_valid    (alloc_ddr_w_valid),
      .m_ddr_w_ready    (alloc_ddr_w_ready),
      .m_ddr_w_data     (alloc_ddr_w_data),
      .m_ddr_w_strb     (alloc_ddr_w_strb),
      .m_ddr_w_last     (alloc_ddr_w_last),
      .m_ddr_b_valid    (alloc_ddr_b_valid),
      .m_ddr_b_ready    (alloc_ddr_b_ready),
      .m_ddr_b_err      (alloc_ddr_b_err),
      .alloc_fatal      (alloc_fatal),
      .alloc_events     (alloc_events)
  );

  bft_sbt u_sbt (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_geom_dies  (reg_geom_dies),
      .reg_geom_planes(reg_geom_planes),
      .reg_geom_blocks(reg_geom_blocks),
      .reg_geom_pages (reg_geom_pages),
      .retired_mask   (cfg_retired_mask),
      .wcnt_valid     (wcnt_valid),
      .wcnt_ready     (wcnt_ready),
      .wcnt_sb        (wcnt_sb),
      .wcnt_op        (wcnt_op),
      .tcnt_valid     (tcnt_valid),
      .tcnt_ready     (tcnt_ready),
      .tcnt_sb        (tcnt_sb),
      .take_valid     (take_valid),
      .take_ready     (take_ready),
      .take_cold      (take_cold),
      .take_class     (take_class),
      .floor_host     (floor_host),
      .floor_gc       (floor_gc),
      .got_valid      (got_valid),
      .got_sb         (got_sb),
      .close_valid    (close_valid),
      .close_sb       (close_sb),
      .close_sum_ok   (close_sum_ok),
      .close_mj       (close_mj),
      .close_sum_pua  (close_sum_pua),
      .badrd_valid    (badrd_valid),
      .badrd_sb       (badrd_sb),
      .badrd_map      (badrd_map),
      .badmark_valid  (badmark_valid),
      .badmark_ready  (badmark_ready),
      .badmark_sb     (badmark_sb),
      .badmark_index  (badmark_index),
      .bad_wr_valid   (bad_wr_valid),
      .bad_wr_sb      (bad_wr_sb),
      .bad_wr_index   (bad_wr_index),
      .bad_wr_bad     (bad_wr_bad),
      .ers_valid      (ers_valid),
      .ers_ready      (ers_ready),
      .ers_die        (ers_die),
      .ers_block      (ers_block),
      .ers_pmask      (ers_pmask),
      .ers_opid       (ers_opid),
      .est_valid      (est_valid),
      .est_ready      (est_ready),
      .est_opid       (est_opid),
      .est_status     (est_status),
      .est_die        (est_die),
      .est_plane      (est_plane),
      .srec_valid     (srec_valid),
      .srec_ready     (srec_ready),
      .srec_data      (srec_data),
      .vic_req_valid  (vic_req_valid),
      .vic_req_ready  (vic_req_ready),
      .vic_req_policy (vic_req_policy),
      .vic_req_prio   (vic_req_prio),
      .vic_req_named  (vic_req_named),
      .vic_req_sb     (vic_req_sb),
      .vic_req_gain   (vic_req_gain),
      .vrel_valid     (vrel_valid),
      .vrel_ready     (vrel_ready),
      .vrel_sb        (vrel_sb),
      .mjrel_valid    (mjrel_valid),
      .mjrel_ready    (mjrel_ready),
      .mjrel_sb       (mjrel_sb),
      .mjrel_dead     (mjrel_dead),
      .swp_valid      (swp_valid),
      .swp_sb         (swp_sb),
      .swp_state      (swp_state),
      .swp_ecount     (swp_ecount),
      .swp_close      (swp_close),
      .vic_rsp_valid  (vic_rsp_valid),
      .vic_rsp_none   (vic_rsp_none),
      .vic_rsp_sb     (vic_rsp_sb),
      .vic_rsp_count  (vic_rsp_count),
      .vic_rsp_cold   (vic_rsp_cold),
      .vic_rsp_sum_ok (vic_rsp_sum_ok),
      .vic_rsp_sum_pua(vic_rsp_sum_pua),
      .vzero_valid    (vzero_valid),
      .vzero_sb       (vzero_sb),
      .gce_valid      (gce_valid),
      .gce_ready      (gce_ready),
      .gce_sb         (gce_sb),
      .gbad_valid     (gbad_valid),
      .gbad_sb        (gbad_sb),
      .gbad_done      (gbad_done),
      .gbad_map       (gbad_map),
      .gcnt_valid     (gcnt_valid),
      .gcnt_ready     (gcnt_ready),
      .gcnt_sb        (gcnt_sb),
      .gprio_valid    (gprio_valid),
      .gprio_sb       (gprio_sb),
      .prio_wait      (prio_wait),
      .sld_valid      (sld_valid),
      .sld_ready      (sld_ready),
      .sld_sb         (sld_sb),
      .sld_state      (sld_state),
      .sld_ecount     (sld_ecount),
      .sld_unclean    (sld_unclean),
      .sld_sum_ok     (sld_sum_ok),
      .sld_sum_pua    (sld_sum_pua),
      .rcnt_valid     (rcnt_valid),
      .rcnt_ready     (rcnt_ready),
      .rcnt_sb        (rcnt_sb),
      .rcnt_add       (rcnt_add),
      .fmt_start      (fmt_start),
      .fmt_done       (fmt_done),
      .dbg_sbt_valid  (dbg_sbt_valid),
      .dbg_sbt_sb     (dbg_sbt_sb),
      .dbg_sbt_done   (dbg_sbt_done),
      .dbg_sbt_data   (dbg_sbt_data),
      .sbt_free_count (sbt_free_count),
      .sbt_events     (sbt_events),
      .pool_bad_blocks(pool_bad_blocks),
      .pool_retired   (pool_retired),
      .ssnap_valid    (ssnap_valid),
      .ssnap_sb       (ssnap_sb),
      .ssnap_done     (ssnap_done),
      .ssnap_data     (ssnap_data),
      .ssnap_sum      (ssnap_sum),
      .sset_valid     (sset_valid),
      .sset_ready     (sset_ready),
      .sset_sb        (sset_sb),
      .sset_pua       (sset_pua),
      .sset_ecount    (sset_ecount),
      .sset_done_valid(sset_done_valid),
      .sset_done_ok   (sset_done_ok),
      .jsnap_valid    (jsnap_valid),
      .jsnap_sb       (jsnap_sb),
      .jsnap_done     (jsnap_done),
      .jbad_valid     (jbad_valid),
      .jbad_sb        (jbad_sb),
      .jbad_done      (jbad_done),
      .jbad_map       (jbad_map),
      .bsnap_valid    (bsnap_valid),
      .bsnap_sb       (bsnap_sb),
      .bsnap_done     (bsnap_done),
      .bsnap_map      (bsnap_map),
      .bld_valid      (bld_valid),
      .bld_ready      (bld_ready),
      .bld_sb         (bld_sb),
      .bld_map        (bld_map),
      .rmark_valid    (rmark_valid),
      .rmark_ready    (rmark_ready),
      .rmark_sb       (rmark_sb),
      .rmark_index    (rmark_index)
  );

  bft_sched u_sched (
      .clk                (clk),
      .rst_n              (rst_n),
      .reg_geom_dies      (reg_geom_dies),
      .reg_suspend_wait   (reg_suspend_wait),
      .reg_suspend_limit  (reg_suspend_limit),
      .reg_starve_limit   (reg_starve_limit),
      .reg_urgent_suspends(reg_urgent_suspends),
      .reg_host_share     (reg_host_share),
      .reg_map_share      (reg_map_share),
      .hrd_valid          (hrd_valid),
      .hrd_ready          (hrd_ready),
      .hrd_pua            (hrd_pua),
      .hrd_opid           (hrd_opid),
      .hrd_handle         (hrd_handle),
      .hrd_space          (hrd_space),
      .hrst_valid         (hrst_valid),
      .hrst_ready         (hrst_ready),
      .hrst_opid          (hrst_opid),
      .hrst_status        (hrst_status),
      .prg_valid          (prg_valid),
      .prg_ready          (prg_ready),
      .prg_die            (prg_die),
      .prg_pmask          (prg_pmask),
      .prg_block          (prg_block),
      .prg_page           (prg_page),
      .prg_group          (prg_group),
      .prg_class          (prg_class),
      .prg_osb            (prg_osb),
      .prg_urgent         (prg_urgent),
      .mjp_valid          (mjp_valid),
      .mjp_ready          (mjp_ready),
      .mjp_die            (mjp_die),
      .mjp_pmask          (mjp_pmask),
      .mjp_block          (mjp_block),
      .mjp_page           (mjp_page),
      .mjp_group          (mjp_group),
      .mjp_urgent         (mjp_urgent),
      .mj_urgent          (mj_urgent),
      .gt_rd_group        (gt_rd_group),
      .gt_rd_index        (gt_rd_index),
      .gt_rd_valid        (gt_rd_valid),
      .gt_rd_ref          (gt_rd_ref),
      .gt_rd_kind         (gt_rd_kind),
      .pst_valid          (pst_valid),
      .pst_ready          (pst_ready),
      .pst_opid           (pst_opid),
      .pst_status         (pst_status),
      .pst_die            (pst_die),
      .pst_plane          (pst_plane),
      .ers_valid          (ers_valid),
      .ers_ready          (ers_ready),
      .ers_die            (ers_die),
      .ers_block          (ers_block),
      .ers_pmask          (ers_pmask),
      .ers_opid           (ers_opid),
      .est_valid          (est_valid),
      .est_ready          (est_ready),
      .est_opid           (est_opid),
      .est_status         (est_status),
      .est_die            (est_die),
      .est_plane          (est_plane),
      .jop_valid          (jop_valid),
      .jop_ready          (jop_ready),
      .jop_kind           (jop_kind),
      .jop_pua            (jop_pua),
      .jop_pmask          (jop_pmask),
      .jop_ref            (jop_ref),
      .jop_opid           (jop_opid),
      .jop_urgent         (jop_urgent),
      .jst_valid          (jst_valid),
      .jst_ready          (jst_ready),
      .jst_opid           (jst_opid),
      .jst_status         (jst_status),
      .gcr_valid          (gcr_valid),
      .gcr_ready          (gcr_ready),
      .gcr_pua            (gcr_pua),
      .gcr_opid           (gcr_opid),
      .gcr_ref            (gcr_ref),
      .gcr_kind           (gcr_kind),
      .gst_valid          (gst_valid),
      .gst_ready          (gst_ready),
      .gst_opid           (gst_opid),
      .gst_status         (gst_status),
      .m_nand_valid       (m_nand_valid),
      .m_nand_ready       (m_nand_ready),
      .m_nand_data        (m_nand_data),
      .s_nstat_valid      (s_nstat_valid),
      .s_nstat_ready      (s_nstat_ready),
      .s_nstat_data       (s_nstat_data),
      .sched_events       (sched_events)
  );

  bft_jrnl u_jrnl (
      .clk               (clk),
      .rst_n             (rst_n),
      .wl_ckpt_req       (wl_ckpt_req),
      .wl_ckpt_die       (wl_ckpt_die),
      .wl_ckpt_done      (wl_ckpt_done),
      .wl_ckpt_fail      (wl_ckpt_fail),
      .root_retired      (cfg_retired_mask[3:0]),
      .mjc_valid         (close_valid),
      .mjc_mj            (close_mj),
      .mjc_dead          (close_dead),
      .mjc_sb            (close_sb),
      .mjrel_valid       (mjrel_valid),
      .mjrel_ready       (mjrel_ready),
      .mjrel_sb          (mjrel_sb),
      .mjrel_dead        (mjrel_dead),
      .reg_mj_reclaim    (reg_mj_reclaim),
      .reg_geom_dies     (reg_geom_dies),
      .reg_geom_planes   (reg_geom_planes),
      .reg_geom_blocks   (reg_geom_blocks),
      .reg_geom_pages    (reg_geom_pages),
      .reg_l2p_base      (reg_l2p_base),
      .reg_jrnl_base     (reg_jrnl_base),
      .reg_ckpt_base     (reg_ckpt_base),
      .reg_p2l_base      (reg_p2l_base),
      .reg_ckpt_length   (reg_ckpt_length),
      .reg_user_capacity (reg_user_capacity),
      .mres_valid        (mres_valid),
      .mres_client       (mres_client),
      .mres_op           (mres_op),
      .mres_gmi          (mres_gmi),
      .mres_old          (mres_old),
      .mres_new          (mres_new),
      .mres_ok           (mres_ok),
      .mres_ctx          (mres_ctx),
      .mres_row          (mres_row),
      .mres_row_mask     (mres_row_mask),
      .mres_last         (mres_last),
      .jrnl_mres_ready   (jrnl_mres_ready),
      .cfgrec_valid      (cfgrec_valid),
      .cfgrec_ready      (cfgrec_ready),
      .cfgrec_data       (cfgrec_data),
      .arec_valid        (arec_valid),
      .arec_ready        (arec_ready),
      .arec_data         (arec_data),
      .srec_valid        (srec_valid),
      .srec_ready        (srec_ready),
      .srec_data         (srec_data),
      .jforce_host       (jforce_host),
      .jrnl_append_count (jrnl_append_count),
      .jrnl_durable_count(jrnl_durable_count),
      .jrnl_map_valid    (jrnl_map_valid),
      .jrnl_map_ready    (jrnl_map_ready),
      .jrnl_map_op       (jrnl_map_op),
      .jrnl_map_gmi      (jrnl_map_gmi),
      .jrnl_map_value    (jrnl_map_value),
      .jrnl_map_expect   (jrnl_map_expect),
      .jrnl_map_ctx      (jrnl_map_ctx),
      .jal_valid         (jal_valid),
      .jal_ready         (jal_ready),
      .jal_ref           (jal_ref),
      .jal_id            (jal_id),
      .jal_urgent        (jal_urgent),
      .mj_urgent         (mj_urgent),
      .mj_pad            (mj_pad),
      .jpos_valid        (jpos_valid),
      .jpos_id           (jpos_id),
      .jpos_pos          (jpos_pos),
      .jpos_pua          (jpos_pua),
      .mj_durable_pos    (mj_durable_pos),
      .jop_valid         (jop_valid),
      .jop_ready         (jop_ready),
      .jop_kind          (jop_kind),
      .jop_pua           (jop_pua),
      .jop_pmask         (jop_pmask),
      .jop_ref           (jop_ref),
      .jop_opid          (jop_opid),
      .jop_urgent        (jop_urgent),
      .jst_valid         (jst_valid),
      .jst_ready         (jst_ready),
      .jst_opid          (jst_opid),
      .jst_status        (jst_status),
      .rpl_req_valid     (rpl_req_valid),
      .rpl_req_ready     (rpl_req_ready),
      .rpl_done_valid    (rpl_done_valid),
      .rpl_done_status   (rpl_done_status),
      .rpl_done_info     (rpl_done_info),
      .ckpt_req_valid    (ckpt_req_valid),
      .ckpt_req_ready    (ckpt_req_ready),
      .ckpt_start_valid  (ckpt_start_valid),
      .ckpt_start_count  (ckpt_start_count),
      .ckpt_root_valid   (ckpt_root_valid),
      .ckpt_root_info    (ckpt_root_info),
      .fmt_start         (fmt_start),
      .fmt_done          (fmt_done),
      .sld_valid         (sld_valid),
      .sld_ready         (sld_ready),
      .sld_sb            (sld_sb),
      .sld_state         (sld_state),
      .sld_ecount        (sld_ecount),
      .sld_unclean       (sld_unclean),
      .sld_sum_ok        (sld_sum_ok),
      .sld_sum_pua       (sld_sum_pua),
      .rcnt_valid        (rcnt_valid),
      .rcnt_ready        (rcnt_ready),
      .rcnt_sb           (rcnt_sb),
      .rcnt_add          (rcnt_add),
      .m_ddr_ar_valid    (jrnl_ddr_ar_valid),
      .m_ddr_ar_ready    (jrnl_ddr_ar_ready),
      .m_ddr_ar_addr     (jrnl_ddr_ar_addr),
      .m_ddr_ar_len      (jrnl_ddr_ar_len),
      .m_ddr_r_valid     (jrnl_ddr_r_valid),
      .m_ddr_r_ready     (jrnl_ddr_r_ready),
      .m_ddr_r_data      (jrnl_ddr_r_data),
      .m_ddr_r_last      (jrnl_ddr_r_last),
      .m_ddr_r_err       (jrnl_ddr_r_err),
      .m_ddr_aw_valid    (jrnl_ddr_aw_valid),
      .m_ddr_aw_ready    (jrnl_ddr_aw_ready),
      .m_ddr_aw_addr     (jrnl_ddr_aw_addr),
      .m_ddr_aw_len      (jrnl_ddr_aw_len),
      .m_ddr_w_valid     (jrnl_ddr_w_valid),
      .m_ddr_w_ready     (jrnl_ddr_w_ready),
      .m_ddr_w_data      (jrnl_ddr_w_data),
      .m_ddr_w_strb      (jrnl_ddr_w_strb),
      .m_ddr_w_last      (jrnl_ddr_w_last),
      .m_ddr_b_valid     (jrnl_ddr_b_valid),
      .m_ddr_b_ready     (jrnl_ddr_b_ready),
      .m_ddr_b_err       (jrnl_ddr_b_err),
      .jrnl_fatal        (jrnl_fatal),
      .cld_valid         (cld_valid),
      .cld_ready         (cld_ready),
      .cld_addr          (cld_addr),
      .cld_data          (cld_data),
      .cld_epoch         (cld_epoch),
      .cld_done          (cld_done),
      .crep_valid        (crep_valid),
      .crep_ready        (crep_ready),
      .crep_data         (crep_data),
      .jrnl_events       (jrnl_events),
      .ssnap_valid       (ssnap_valid),
      .ssnap_sb          (ssnap_sb),
      .ssnap_done        (ssnap_done),
      .ssnap_data        (ssnap_data),
      .ssnap_sum         (ssnap_sum),
      .csnap_valid       (csnap_valid),
      .csnap_addr        (csnap_addr),
      .csnap_done        (csnap_done),
      .csnap_data        (csnap_data),
      .bsnap_valid       (bsnap_valid),
      .bsnap_sb          (bsnap_sb),
      .bsnap_done        (bsnap_done),
      .bsnap_map         (bsnap_map),
      .bld_valid         (bld_valid),
      .bld_ready         (bld_ready),
      .bld_sb            (bld_sb),
      .bld_map           (bld_map),
      .rmark_valid       (rmark_valid),
      .rmark_ready       (rmark_ready),
      .rmark_sb          (rmark_sb),
      .rmark_index       (rmark_index),
      .xfill_valid       (xfill_valid),
      .xfill_ready       (xfill_ready),
      .xfill_extent      (xfill_extent),
      .xfill_first       (xfill_first),
      .xfill_end         (xfill_end),
      .xfill_done        (xfill_done),
      // bft_alloc's summary rewrites are not connected yet
      .srw_valid         (srw_valid),
      .srw_ready         (srw_ready),
      .srw_sb            (srw_sb),
      .srw_ref           (srw_ref),
      .srw_done_valid    (srw_done_valid),
      .srw_done_sb       (srw_done_sb),
      .srw_done_ok       (srw_done_ok),
      .srw_done_pua      (srw_done_pua),
      .sset_valid        (sset_valid),
      .sset_ready        (sset_ready),
      .sset_sb           (sset_sb),
      .sset_pua          (sset_pua),
      .sset_ecount       (sset_ecount),
      .sset_done_valid   (sset_done_valid),
      .sset_done_ok      (sset_done_ok),
      .jsnap_valid       (jsnap_valid),
      .jsnap_sb          (jsnap_sb),
      .jsnap_done        (jsnap_done),
      .jbad_valid        (jbad_valid),
      .jbad_sb           (jbad_sb),
      .jbad_done         (jbad_done),
      .jbad_map          (jbad_map)
  );

  bft_trim u_trim (
      .clk            (clk),
      .rst_n          (rst_n),
      .trq_valid      (trq_valid),
      .trq_ready      (trq_ready),
      .trq_id         (trq_id),
      .trq_gmi        (trq_gmi),
      .trq_count      (trq_count),
      .trdone_valid   (trdone_valid),
      .trdone_id      (trdone_id),
      .nsq_valid      (nsq_valid),
      .nsq_ready      (nsq_ready),
      .nsq_gmi        (nsq_gmi),
      .nsq_count      (nsq_count),
      .nsq_fence      (nsq_fence),
      .nsdone_valid   (nsdone_valid),
      .host_cmd_valid (s_cmd_valid),
      .host_cmd_ready (s_cmd_ready),
      .host_cmd_tag   (s_cmd_data[`BFT_CMD_TAG]),
      .host_cpl_valid (m_cpl_valid),
      .host_cpl_ready (m_cpl_ready),
      .host_cpl_data  (m_cpl_data),
      .trim_map_valid (trim_map_valid),
      .trim_map_ready (trim_map_ready),
      .trim_map_op    (trim_map_op),
      .trim_map_gmi   (trim_map_gmi),
      .trim_map_value (trim_map_value),
      .trim_map_expect(trim_map_expect),
      .trim_map_ctx   (trim_map_ctx),
      .mres_valid     (mres_valid),
      .mres_client    (mres_client),
      .mres_op        (mres_op),
      .mres_gmi       (mres_gmi),
      .mres_ctx       (mres_ctx),
      .mres_row       (mres_row),
      .mres_row_mask  (mres_row_mask),
      .mres_last      (mres_last),
      .trim_mres_ready(trim_mres_ready),
      .tcnt_valid     (tcnt_valid),
      .tcnt_ready     (tcnt_ready),
      .tcnt_sb        (tcnt_sb),
      .tdrop_valid    (tdrop_valid),
      .tdrop_ready    (tdrop_ready),
      .tdrop_slot     (tdrop_slot),
      .trim_events    (trim_events)
  );

  bft_gc u_gc (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_geom_dies     (reg_geom_dies),
      .reg_geom_planes   (reg_geom_planes),
      .reg_geom_pages    (reg_geom_pages),
      .reg_l2p_base      (reg_l2p_base),
      .reg_p2l_base      (reg_p2l_base),
      .reg_gc_buf_base   (reg_gc_buf_base),
      .reg_gc_buf_count  (reg_gc_buf_count),
      .reg_user_capacity (reg_user_capacity),
      .cfg_io_enable     (cfg_io_enable),
      .gc_low            (gc_low),
      .gc_high           (gc_high),
      .gc_reserve        (gc_reserve),
      .gc_policy         (gc_policy),
      .sbt_free_count    (sbt_free_count),
      .prio_wait         (prio_wait),
      .vic_req_valid     (vic_req_valid),
      .vic_req_ready     (vic_req_ready),
      .vic_req_policy    (vic_req_policy),
      .vic_req_prio      (vic_req_prio),
      .vic_req_named     (vic_req_named),
      .vic_req_sb        (vic_req_sb),
      .vic_req_gain      (vic_req_gain),
      .vic_rsp_valid     (vic_rsp_valid),
      .vic_rsp_none      (vic_rsp_none),
      .vic_rsp_sb        (vic_rsp_sb),
      .vic_rsp_count     (vic_rsp_count),
      .vic_rsp_cold      (vic_rsp_cold),
      .vic_rsp_sum_ok    (vic_rsp_sum_ok),
      .vic_rsp_sum_pua   (vic_rsp_sum_pua),
      .vzero_valid       (vzero_valid),
      .vzero_sb          (vzero_sb),
      .wlv_valid         (wlv_valid),
      .wlv_ready         (wlv_ready),
      .wlv_sb            (wlv_sb),
      .wlv_drain         (wlv_drain),
      .retired_mask      (cfg_retired_mask),
      .wlv_done          (wlv_done),
      .wlv_taken         (wlv_taken),
      .drain_unit        (drain_unit),
      .vrel_valid        (vrel_valid),
      .vrel_ready        (vrel_ready),
      .vrel_sb           (vrel_sb),
      .gce_valid         (gce_valid),
      .gce_ready         (gce_ready),
      .gce_sb            (gce_sb),
      .gbad_valid        (gbad_valid),
      .gbad_sb           (gbad_sb),
      .gbad_done         (gbad_done),
      .gbad_map          (gbad_map),
      .gcnt_valid        (gcnt_valid),
      .gcnt_ready        (gcnt_ready),
      .gcnt_sb           (gcnt_sb),
      .floor_host        (floor_host),
      .floor_gc          (floor_gc),
      .gslot_valid       (gslot_valid),
      .gslot_ready       (gslot_ready),
      .gslot_id          (gslot_id),
      .gsinit_valid      (gsinit_valid),
      .gsinit_ready      (gsinit_ready),
      .gsinit_slot       (gsinit_slot),
      .gsinit_gmi        (gsinit_gmi),
      .gsinit_handle     (gsinit_handle),
      .gsinit_expect     (gsinit_expect),
      .gsinit_cold       (gsinit_cold),
      .gc_map_valid      (gc_map_valid),
      .gc_map_ready      (gc_map_ready),
      .gc_map_op         (gc_map_op),
      .gc_map_gmi        (gc_map_gmi),
      .gc_map_value      (gc_map_value),
      .gc_map_expect     (gc_map_expect),
      .gc_map_ctx        (gc_map_ctx),
      .mres_valid        (mres_valid),
      .mres_client       (mres_client),
      .mres_op           (mres_op),
      .mres_gmi          (mres_gmi),
      .mres_old          (mres_old),
      .mres_ok           (mres_ok),
      .mres_ctx          (mres_ctx),
      .gc_mres_ready     (gc_mres_ready),
      .gcr_valid         (gcr_valid),
      .gcr_ready         (gcr_ready),
      .gcr_pua           (gcr_pua),
      .gcr_opid          (gcr_opid),
      .gcr_ref           (gcr_ref),
      .gcr_kind          (gcr_kind),
      .gst_valid         (gst_valid),
      .gst_ready         (gst_ready),
      .gst_opid          (gst_opid),
      .gst_status        (gst_status),
      .m_ddr_ar_valid    (gc_ddr_ar_valid),
      .m_ddr_ar_ready    (gc_ddr_ar_ready),
      .m_ddr_ar_addr     (gc_ddr_ar_addr),
      .m_ddr_ar_len      (gc_ddr_ar_len),
      .m_ddr_r_valid     (gc_ddr_r_valid),
      .m_ddr_r_ready     (gc_ddr_r_ready),
      .m_ddr_r_data      (gc_ddr_r_data),
      .m_ddr_r_last      (gc_ddr_r_last),
      .m_ddr_r_err       (gc_ddr_r_err),
      .m_ddr_aw_valid    (gc_ddr_aw_valid),
      .m_ddr_aw_ready    (gc_ddr_aw_ready),
      .m_ddr_aw_addr     (gc_ddr_aw_addr),
      .m_ddr_aw_len      (gc_ddr_aw_len),
      .m_ddr_w_valid     (gc_ddr_w_valid),
      .m_ddr_w_ready     (gc_ddr_w_ready),
      .m_ddr_w_data      (gc_ddr_w_data),
      .m_ddr_w_strb      (gc_ddr_w_strb),
      .m_ddr_w_last      (gc_ddr_w_last),
      .m_ddr_b_valid     (gc_ddr_b_valid),
      .m_ddr_b_ready     (gc_ddr_b_ready),
      .m_ddr_b_err       (gc_ddr_b_err),
      .rfence_req        (rfence_req),
      .rfence_done       (rfence_done),
      .jrnl_append_count (jrnl_append_count),
      .jrnl_durable_count(jrnl_durable_count),
      .wcnt_pairs_in     (wcnt_pairs_in),
      .wcnt_pairs_out    (wcnt_pairs_out),
      .pace_allow        (pace_allow),
      .pace_spend        (pace_spend),
      .pace_wait         (pace_wait),
      .pace_stop         (pace_stop),
      .host_need         (host_need),
      .host_owe          (host_owe),
      .host_fit          (host_fit),
      .mj_parked         (mj_parked),
      .gc_pad            (gc_pad),
      .gc_events         (gc_events)
  );

  bft_wl u_wl (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg_geom_dies    (reg_geom_dies),
      .reg_geom_planes  (reg_geom_planes),
      .reg_geom_blocks  (reg_geom_blocks),
      .reg_geom_pages   (reg_geom_pages),
      .reg_user_capacity(reg_user_capacity),
      .reg_wl_threshold (reg_wl_threshold),
      .reg_wl_enable    (reg_wl_enable),
      .reg_wl_rate      (reg_wl_rate),
      .cfg_io_enable    (cfg_io_enable),
      .swp_valid        (swp_valid),
      .swp_sb           (swp_sb),
      .swp_state        (swp_state),
      .swp_ecount       (swp_ecount),
      .swp_close        (swp_close),
      .grown_bad        (sbt_events[`BFT_BEV_BAD_MARK]),
      .retire_mark      (retire_mark),
      .sb_retired       (sbt_events[`BFT_BEV_SB_RETIRED]),
      .ret_chk_valid    (ret_chk_valid),
      .ret_chk_die      (ret_chk_die),
      .ret_chk_done     (ret_chk_done),
      .ret_chk_status   (ret_chk_status),
      .ret_commit       (ret_commit),
      .ret_load_valid   (ret_load_valid),
      .ret_load_mask    (ret_load_mask),
      .retired_mask     (cfg_retired_mask),
      .dret_valid       (dret_valid),
      .dret_die         (dret_die),
      .open_clear       (open_clear),
      .drain_busy       (drain_busy),
      .drain_done       (drain_done),
      .wlv_valid        (wlv_valid),
      .wlv_ready        (wlv_ready),
      .wlv_sb           (wlv_sb),
      .wlv_drain        (wlv_drain),
      .wlv_done         (wlv_done),
      .wlv_taken        (wlv_taken),
      .drain_unit       (drain_unit),
      .jdr_valid        (wl_ckpt_req),
      .jdr_die          (wl_ckpt_die),
      .jdr_done         (wl_ckpt_done),
      .wl_spread        (wl_spread),
      .drain_done_flag  (drain_done_flag),
      .drain_die        (drain_die),
      .drain_left       (drain_left),
      .wl_events        (wl_events)
  );

  bft_ddr_arb u_ddr_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .s0_ar_valid  (mapc_ddr_ar_valid),
      .s0_ar_ready  (mapc_ddr_ar_ready),
      .s0_ar_addr   (mapc_ddr_ar_addr),
      .s0_ar_len    (mapc_ddr_ar_len),
      .s0_r_valid   (mapc_ddr_r_valid),
      .s0_r_ready   (mapc_ddr_r_ready),
      .s0_r_data    (mapc_ddr_r_data),
      .s0_r_last    (mapc_ddr_r_last),
      .s0_r_err     (mapc_ddr_r_err),
      .s0_aw_valid  (mapc_ddr_aw_valid),
      .s0_aw_ready  (mapc_ddr_aw_ready),
      .s0_aw_addr   (mapc_ddr_aw_addr),
      .s0_aw_len    (mapc_ddr_aw_len),
      .s0_w_valid   (mapc_ddr_w_valid),
      .s0_w_ready   (mapc_ddr_w_ready),
      .s0_w_data    (mapc_ddr_w_data),
      .s0_w_strb    (mapc_ddr_w_strb),
      .s0_w_last    (mapc_ddr_w_last),
      .s0_b_valid   (mapc_ddr_b_valid),
      .s0_b_ready   (mapc_ddr_b_ready),
      .s0_b_err     (mapc_ddr_b_err),
      .s1_ar_valid  (alloc_ddr_ar_valid),
      .s1_ar_ready  (alloc_ddr_ar_ready),
      .s1_ar_addr   (alloc_ddr_ar_addr),
      .s1_ar_len    (alloc_ddr_ar_len),
      .s1_r_valid   (alloc_ddr_r_valid),
      .s1_r_ready   (alloc_ddr_r_ready),
      .s1_r_data    (alloc_ddr_r_data),
      .s1_r_last    (alloc_ddr_r_last),
      .s1_r_err     (alloc_ddr_r_err),
      .s1_aw_valid  (alloc_ddr_aw_valid),
      .s1_aw_ready  (alloc_ddr_aw_ready),
      .s1_aw_addr   (alloc_ddr_aw_addr),
      .s1_aw_len    (alloc_ddr_aw_len),
      .s1_w_valid   (alloc_ddr_w_valid),
      .s1_w_ready   (alloc_ddr_w_ready),
      .s1_w_data    (alloc_ddr_w_data),
      .s1_w_strb    (alloc_ddr_w_strb),
      .s1_w_last    (alloc_ddr_w_last),
      .s1_b_valid   (alloc_ddr_b_valid),
      .s1_b_ready   (alloc_ddr_b_ready),
      .s1_b_err     (alloc_ddr_b_err),
      .s2_ar_valid  (jrnl_ddr_ar_valid),
      .s2_ar_ready  (jrnl_ddr_ar_ready),
      .s2_ar_addr   (jrnl_ddr_ar_addr),
      .s2_ar_len    (jrnl_ddr_ar_len),
      .s2_r_valid   (jrnl_ddr_r_valid),
      .s2_r_ready   (jrnl_ddr_r_ready),
      .s2_r_data    (jrnl_ddr_r_data),
      .s2_r_last    (jrnl_ddr_r_last),
      .s2_r_err     (jrnl_ddr_r_err),
      .s2_aw_valid  (jrnl_ddr_aw_valid),
      .s2_aw_ready  (jrnl_ddr_aw_ready),
      .s2_aw_addr   (jrnl_ddr_aw_addr),
      .s2_aw_len    (jrnl_ddr_aw_len),
      .s2_w_valid   (jrnl_ddr_w_valid),
      .s2_w_ready   (jrnl_ddr_w_ready),
      .s2_w_data    (jrnl_ddr_w_data),
      .s2_w_strb    (jrnl_ddr_w_strb),
      .s2_w_last    (jrnl_ddr_w_last),
      .s2_b_valid   (jrnl_ddr_b_valid),
      .s2_b_ready   (jrnl_ddr_b_ready),
      .s2_b_err     (jrnl_ddr_b_err),
      .s3_ar_valid  (gc_ddr_ar_valid),
      .s3_ar_ready  (gc_ddr_ar_ready),
      .s3_ar_addr   (gc_ddr_ar_addr),
      .s3_ar_len    (gc_ddr_ar_len),
      .s3_r_valid   (gc_ddr_r_valid),
      .s3_r_ready   (gc_ddr_r_ready),
      .s3_r_data    (gc_ddr_r_data),
      .s3_r_last    (gc_ddr_r_last),
      .s3_r_err     (gc_ddr_r_err),
      .s3_aw_valid  (gc_ddr_aw_valid),
      .s3_aw_ready  (gc_ddr_aw_ready),
      .s3_aw_addr   (gc_ddr_aw_addr),
      .s3_aw_len    (gc_ddr_aw_len),
      .s3_w_valid   (gc_ddr_w_valid),
      .s3_w_ready   (gc_ddr_w_ready),
      .s3_w_data    (gc_ddr_w_data),
      .s3_w_strb    (gc_ddr_w_strb),
      .s3_w_last    (gc_ddr_w_last),
      .s3_b_valid   (gc_ddr_b_valid),
      .s3_b_ready   (gc_ddr_b_ready),
      .s3_b_err     (gc_ddr_b_err),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

endmodule
