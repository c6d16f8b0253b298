// APB register block of Bressay-FTL: configuration registers, 64-bit event
// counters, interrupts, the debug window and the config completion FIFO.
// Reads are selected in the APB setup phase and answered from a register in
// the access phase, with no wait state. An access whose setup phase fell in
// reset is answered one cycle late, after reset. Event pulses of the units are
// registered once before they are counted or latched as interrupts, to keep
// the wide counter adds off the unit paths.
`include "bft_defs.vh"

module bft_csr (
    input wire clk,
    input wire rst_n,

    // APB slave
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,
    output wire        irq,

    // configuration registers
    output wire [              6:0] reg_geom_dies,
    output wire [              2:0] reg_geom_planes,
    output wire [             10:0] reg_geom_blocks,
    output wire [             11:0] reg_geom_pages,
    output wire [             27:0] reg_l2p_base,
    output wire [             27:0] reg_p2l_base,
    output wire [             27:0] reg_jrnl_base,
    output wire [             27:0] reg_ckpt_base,
    output wire [`BFT_HANDLE_W-1:0] reg_gc_buf_base,
    output wire [             15:0] reg_gc_buf_count,
    output wire [`BFT_HANDLE_W-1:0] reg_pad_handle,
    output wire [             23:0] reg_group_timeout,
    output wire [             15:0] reg_suspend_wait,
    output wire [             15:0] reg_suspend_limit,
    output wire [             15:0] reg_starve_limit,
    output wire [              3:0] reg_urgent_suspends,
    output wire [              7:0] reg_host_share,
    output wire [              7:0] reg_map_share,
    output wire [             23:0] reg_ckpt_length,
    output wire [             30:0] reg_user_capacity,
    output wire [             15:0] reg_wl_threshold,
    output wire                     reg_wl_enable,
    output wire [             23:0] reg_wl_rate,
    output wire [              3:0] reg_mj_reclaim,

    // config completions
    input  wire                   cfgc_valid,
    output wire                   cfgc_ready,
    input  wire [`BFT_CFGC_W-1:0] cfgc_data,

    // factory bad-block load
    output wire                 bad_wr_valid,
    output wire [`BFT_SB_W-1:0] bad_wr_sb,
    output wire [          7:0] bad_wr_index,
    output wire                 bad_wr_bad,

    // debug window
    output wire                   dbg_sbt_valid,
    output wire [  `BFT_SB_W-1:0] dbg_sbt_sb,
    input  wire                   dbg_sbt_done,
    input  wire [           63:0] dbg_sbt_data,
    output wire                   csr_map_valid,
    input  wire                   csr_map_ready,
    output wire [ `BFT_MOP_W-1:0] csr_map_op,
    output wire [ `BFT_GMI_W-1:0] csr_map_gmi,
    output wire [ `BFT_PUA_W-1:0] csr_map_value,
    output wire [ `BFT_PUA_W-1:0] csr_map_expect,
    output wire [`BFT_MCTX_W-1:0] csr_map_ctx,
    input  wire                   mres_valid,
    input  wire [ `BFT_MCL_W-1:0] mres_client,
    input  wire [ `BFT_MOP_W-1:0] mres_op,
    output wire                   csr_mres_ready,

    // status
    input wire [   `BFT_SLOT_W:0] wbuf_live_count,
    input wire [     `BFT_SB_W:0] sbt_free_count,
    input wire [`BFT_EPOCH_W-1:0] cfg_epoch,
    input wire                    cfg_io_enable,
    input wire [            31:0] jrnl_append_count,
    input wire [            31:0] jrnl_durable_count,
    input wire [            31:0] mj_durable_pos,
    input wire                    mapc_fatal,

    // event pulses
    input wire [  `BFT_CMD_EVT_W-1:0] cmd_events,
    input wire [ `BFT_MAPC_EVT_W-1:0] mapc_events,
    input wire [ `BFT_WBUF_EVT_W-1:0] wbuf_events,
    input wire [`BFT_ALLOC_EVT_W-1:0] alloc_events,
    input wire [  `BFT_SBT_EVT_W-1:0] sbt_events,
    input wire [`BFT_SCHED_EVT_W-1:0] sched_events,
    input wire [ `BFT_JRNL_EVT_W-1:0] jrnl_events,
    input wire [ `BFT_TRIM_EVT_W-1:0] trim_events,
    input wire [   `BFT_GC_EVT_W-1:0] gc_events,
    input wire [  `BFT_CFG_EVT_W-1:0] cfg_events,

    // wear leveling and die drain
    input wire [             15:0] wl_spread,
    input wire                     drain_busy,
    input wire                     drain_done_flag,
    input wire [   `BFT_DIE_W-1:0] drain_die,
    input wire [             15:0] drain_left,
    input wire [    `BFT_DIES-1:0] retired_mask,
    input wire [`BFT_WL_EVT_W-1:0] wl_events,
    // a summary written again on the map/journal stream
    input wire                     summary_write,

    // capacity rule
    input wire [31:0] cap_limit,
    input wire [31:0] cap_floor,
    input wire [31:0] cap_active,
    input wire [ 3:0] cap_status,
    input wire        cfg_host_enable
);

  // register offsets
  localparam [11:0] A_ID = 12'h000;
  localparam [11:0] A_VERSION = 12'h004;
  localparam [11:0] A_CONTROL = 12'h008;
  localparam [11:0] A_GEOM_DIES = 12'h010;
  localparam [11:0] A_GEOM_PLANES = 12'h014;
  localparam [11:0] A_GEOM_BLOCKS = 12'h018;
  localparam [11:0] A_GEOM_PAGES = 12'h01C;
  localparam [11:0] A_L2P_BASE = 12'h020;
  localparam [11:0] A_P2L_BASE = 12'h024;
  localparam [11:0] A_JRNL_BASE = 12'h028;
  localparam [11:0] A_CKPT_BASE = 12'h02C;
  localparam [11:0] A_GC_BUF_BASE = 12'h030;
  localparam [11:0] A_GC_BUF_COUNT = 12'h034;
  localparam [11:0] A_PAD_HANDLE = 12'h038;
  localparam [11:0] A_GROUP_TIMEOUT = 12'h040;
  localparam [11:0] A_SUSPEND_WAIT = 12'h044;
  localparam [11:0] A_SUSPEND_LIMIT = 12'h048;
  localparam [11:0] A_STARVE_LIMIT = 12'h04C;
  localparam [11:0] A_URGENT_SUSPENDS = 12'h050;
  localparam [11:0] A_HOST_SHARE = 12'h054;
  localparam [11:0] A_MAP_SHARE = 12'h058;
  localparam [11:0] A_CKPT_LENGTH = 12'h05C;
  localparam [11:0] A_USER_CAPACITY = 12'h060;
  localparam [11:0] A_BAD_LOAD = 12'h064;
  localparam [11:0] A_WL_CTRL = 12'h068;
  localparam [11:0] A_WL_RATE = 12'h06C;
  localparam [11:0] A_MJ_RECLAIM = 12'h070;
  localparam [11:0] A_IRQ_STATUS = 12'h080;
  localparam [11:0] A_IRQ_MASK = 12'h084;
  localparam [11:0] A_IRQ_RAW = 12'h088;
  localparam [11:0] A_CFG_EPOCH = 12'h200;
  localparam [11:0] A_IO_ENABLE = 12'h204;
  localparam [11:0] A_FREE_SBS = 12'h208;
  localparam [11:0] A_LIVE_SLOTS = 12'h20C;
  localparam [11:0] A_JRNL_APPEND = 12'h210;
  localparam [11:0] A_JRNL_DURABLE = 12'h214;
  localparam [11:0] A_MJ_DURABLE_POS = 12'h218;
  localparam [11:0] A_DRAIN_STATUS = 12'h21C;
  localparam [11:0] A_RETIRED_LO = 12'h220;
  localparam [11:0] A_RETIRED_HI = 12'h224;
  localparam [11:0] A_WL_SPREAD = 12'h228;
  localparam [11:0] A_CAP_LIMIT = 12'h22C;
  localparam [11:0] A_CAP_FLOOR = 12'h230;
  localparam [11:0] A_ACTIVE_UNITS = 12'h234;
  localparam [11:0] A_CAP_STATUS = 12'h238;
  localparam [11:0] A_DBG_SBT_CTRL = 12'h300;
  localparam [11:0] A_DBG_SBT_LO = 12'h304;
  localparam [11:0] A_DBG_SBT_HI = 12'h308;
  localparam [11:0] A_DBG_CLEAN = 12'h310;
  localparam [11:0] A_CFGC_STATUS = 12'h400;
  localparam [11:0] A_CFGC_DATA_LO = 12'h404;
  localparam [11:0] A_CFGC_DATA_HI = 12'h408;

  // counters sit at 0x100 + 8 * index
  localparam [3:0] A_CNT_PAGE = 4'h1;
  localparam COUNTERS = 32;
  // wear-leveling and summary counters sit at 0x500 + 8 * index
  localparam [3:0] A_WL_CNT_PAGE = 4'h5;
  localparam WL_COUNTERS = 6;
  localparam IRQS = 14;

  localparam [31:0] ID_VALUE = 32'h4246_544C;
  localparam [31:0] VERSION_VALUE = 32'h0001_0000;

  // reset values
  localparam [6:0] R_GEOM_DIES = 7'd64;
  localparam [2:0] R_GEOM_PLANES = 3'd4;
  localparam [10:0] R_GEOM_BLOCKS = 11'd1024;
  localparam [11:0] R_GEOM_PAGES = 12'd2304;
  localparam [27:0] R_L2P_BASE = 28'h000_0000;
  localparam [27:0] R_P2L_BASE = 28'h020_0000;
  localparam [27:0] R_JRNL_BASE = 28'h060_0000;
  localparam [27:0] R_CKPT_BASE = 28'h070_0000;
  localparam [31:0] R_GC_BUF_BASE = 32'hC000_0000;
  localparam [15:0] R_GC_BUF_COUNT = 16'd64;
  localparam [15:0] GC_BUF_MIN = 16'd32;
  localparam [31:0] R_PAD_HANDLE = 32'hBFFF_0000;
  localparam [23:0] R_GROUP_TIMEOUT = 24'd16384;
  localparam [15:0] R_SUSPEND_WAIT = 16'd1024;
  localparam [15:0] R_SUSPEND_LIMIT = 16'd4096;
  localparam [15:0] R_STARVE_LIMIT = 16'd16384;
  localparam [3:0] R_URGENT_SUSPENDS = 4'd2;
  localparam [7:0] R_HOST_SHARE = 8'd3;
  localparam [7:0] R_MAP_SHARE = 8'd4;
  localparam [23:0] R_CKPT_LENGTH = 24'd65536;
  localparam [30:0] R_USER_CAPACITY = 31'h7800_0000;
  localparam [15:0] R_WL_THRESHOLD = 16'd64;
  localparam [23:0] R_WL_RATE = 24'd262144;
  localparam [3:0] R_MJ_RECLAIM = 4'd1;

  // APB phases
  // The response is latched in the setup phase, or in the first access cycle when the setup
  // phase fell in reset. pready follows the latch, so an access completes exactly once.
  reg resp_reg;
  wire setup = s_apb_psel && !s_apb_penable;
  wire access = s_apb_psel && s_apb_penable;
  wire latch = setup || (access && !resp_reg);
  wire latch_read = latch && !s_apb_pwrite;
  wire apb_write = access && resp_reg && s_apb_pwrite;
  wire apb_read = access && resp_reg && !s_apb_pwrite;
  wire [31:0] wdata = s_apb_pwdata;

  // configuration registers
  reg [6:0] geom_dies_reg;
  reg [2:0] geom_planes_reg;
  reg [10:0] geom_blocks_reg;
  reg [11:0] geom_pages_reg;
  reg [27:0] l2p_base_reg;
  reg [27:0] p2l_base_reg;
  reg [27:0] jrnl_base_reg;
  reg [27:0] ckpt_base_reg;
  reg [31:0] gc_buf_base_reg;
  reg [15:0] gc_buf_count_reg;
  reg [31:0] pad_handle_reg;
  reg [23:0] group_timeout_reg;
  reg [15:0] suspend_wait_reg;
  reg [15:0] suspend_limit_reg;
  reg [15:0] starve_limit_reg;
  reg [3:0] urgent_suspends_reg;
  reg [7:0] host_share_reg;
  reg [7:0] map_share_reg;
  reg [23:0] ckpt_length_reg;
  reg [30:0] user_capacity_reg;
  reg [31:0] bad_load_reg;
  reg bad_wr_valid_reg;
  reg [15:0] wl_threshold_reg;
  reg wl_enable_reg;
  reg [23:0] wl_rate_reg;
  reg [3:0] mj_reclaim_reg;

  // geometry ranges
  wire dies_ok = (wdata >= 32'd1) && (wdata <= 32'd64);
  wire planes_ok = (wdata >= 32'd1) && (wdata <= 32'd4);
  wire blocks_ok = (wdata >= 32'd1) && (wdata <= 32'd1024);
  wire pages_ok = (wdata >= 32'd1) && (wdata <= 32'd4094);

  // Each GC stream must be able to fill a four-plane program group from held buffers
  wire gc_count_ok = (wdata[15:0] >= GC_BUF_MIN);

  wire wr_dies = apb_write && (s_apb_paddr == A_GEOM_DIES);
  wire wr_planes = apb_write && (s_apb_paddr == A_GEOM_PLANES);
  wire wr_blocks = apb_write && (s_apb_paddr == A_GEOM_BLOCKS);
  wire wr_pages = apb_write && (s_apb_paddr == A_GEOM_PAGES);
  wire geom_refuse = ((s_apb_paddr == A_GEOM_DIES) && !dies_ok) ||
                     ((s_apb_paddr == A_GEOM_PLANES) && !planes_ok) ||
                     ((s_apb_paddr == A_GEOM_BLOCKS) && !blocks_ok) ||
                     ((s_apb_paddr == A_GEOM_PAGES) && !pages_ok) ||
                     ((s_apb_paddr == A_GC_BUF_COUNT) && !gc_count_ok);

  always @(posedge clk) begin
    if (!rst_n) begin
      geom_dies_reg       <= R_GEOM_DIES;
      geom_planes_reg     <= R_GEOM_PLANES;
      geom_blocks_reg     <= R_GEOM_BLOCKS;
      geom_pages_reg      <= R_GEOM_PAGES;
      l2p_base_reg        <= R_L2P_BASE;
      p2l_base_reg        <= R_P2L_BASE;
      jrnl_base_reg       <= R_JRNL_BASE;
      ckpt_base_reg       <= R_CKPT_BASE;
      gc_buf_base_reg     <= R_GC_BUF_BASE;
      gc_buf_count_reg    <= R_GC_BUF_COUNT;
      pad_handle_reg      <= R_PAD_HANDLE;
      group_timeout_reg   <= R_GROUP_TIMEOUT;
      suspend_wait_reg    <= R_SUSPEND_WAIT;
      suspend_limit_reg   <= R_SUSPEND_LIMIT;
      starve_limit_reg    <= R_STARVE_LIMIT;
      urgent_suspends_reg <= R_URGENT_SUSPENDS;
      host_share_reg      <= R_HOST_SHARE;
      map_share_reg       <= R_MAP_SHARE;
      ckpt_length_reg     <= R_CKPT_LENGTH;
      user_capacity_reg   <= R_USER_CAPACITY;
      bad_load_reg        <= 32'd0;
      bad_wr_valid_reg    <= 1'b0;
      wl_threshold_reg    <= R_WL_THRESHOLD;
      wl_enable_reg       <= 1'b1;
      wl_rate_reg         <= R_WL_RATE;
      mj_reclaim_reg      <= R_MJ_RECLAIM;
    end else begin
      bad_wr_valid_reg <= 1'b0;
      if (wr_dies && dies_ok) geom_dies_reg <= wdata[6:0];
      if (wr_planes && planes_ok) geom_planes_reg <= wdata[2:0];
      if (wr_blocks && blocks_ok) geom_blocks_reg <= wdata[10:0];
      if (wr_pages && pages_ok) geom_pages_reg <= wdata[11:0];
      if (apb_write) begin
        case (s_apb_paddr)
          A_L2P_BASE:        l2p_base_reg <= wdata[27:0];
          A_P2L_BASE:        p2l_base_reg <= wdata[27:0];
          A_JRNL_BASE:       jrnl_base_reg <= wdata[27:0];
          A_CKPT_BASE:       ckpt_base_reg <= wdata[27:0];
          A_GC_BUF_BASE:     gc_buf_base_reg <= wdata;
          A_GC_BUF_COUNT:    if (gc_count_ok) gc_buf_count_reg <= wdata[15:0];
          A_PAD_HANDLE:      pad_handle_reg <= wdata;
          A_GROUP_TIMEOUT:   group_timeout_reg <= wdata[23:0];
          A_SUSPEND_WAIT:    suspend_wait_reg <= wdata[15:0];
          A_SUSPEND_LIMIT:   suspend_limit_reg <= wdata[15:0];
          A_STARVE_LIMIT:    starve_limit_reg <= wdata[15:0];
          A_URGENT_SUSPENDS: urgent_suspends_reg <= wdata[3:0];
          A_HOST_SHARE:      host_share_reg <= wdata[7:0];
          A_MAP_SHARE:       map_share_reg <= wdata[7:0];
          A_CKPT_LENGTH:     ckpt_length_reg <= wdata[23:0];
          A_USER_CAPACITY:   user_capacity_reg <= wdata[30:0];
          A_BAD_LOAD: begin
            bad_load_reg     <= wdata & 32'h80FF_03FF;
            bad_wr_valid_reg <= 1'b1;
          end
          A_WL_CTRL: begin
            wl_threshold_reg <= wdata[15:0];
            wl_enable_reg    <= wdata[16];
          end
          A_WL_RATE:         wl_rate_reg <= wdata[23:0];
          A_MJ_RECLAIM:      mj_reclaim_reg <= wdata[3:0];
          default:           ;
        endcase
      end
    end
  end

  assign reg_geom_dies       = geom_dies_reg;
  assign reg_geom_planes     = geom_planes_reg;
  assign reg_geom_blocks     = geom_blocks_reg;
  assign reg_geom_pages      = geom_pages_reg;
  assign reg_l2p_base        = l2p_base_reg;
  assign reg_p2l_base        = p2l_base_reg;
  assign reg_jrnl_base       = jrnl_base_reg;
  assign reg_ckpt_base       = ckpt_base_reg;
  assign reg_gc_buf_base     = gc_buf_base_reg;
  assign reg_gc_buf_count    = gc_buf_count_reg;
  assign reg_pad_handle      = pad_handle_reg;
  assign reg_group_timeout   = group_timeout_reg;
  assign reg_suspend_wait    = suspend_wait_reg;
  assign reg_suspend_limit   = suspend_limit_reg;
  assign reg_starve_limit    = starve_limit_reg;
  assign reg_urgent_suspends = urgent_suspends_reg;
  assign reg_host_share      = host_share_reg;
  assign reg_map_share       = map_share_reg;
  assign reg_ckpt_length     = ckpt_length_reg;
  assign reg_user_capacity   = user_capacity_reg;
  assign reg_wl_threshold    = wl_threshold_reg;
  assign reg_wl_enable       = wl_enable_reg;
  assign reg_wl_rate         = wl_rate_reg;
  assign reg_mj_reclaim      = mj_reclaim_reg;

  assign bad_wr_valid        = bad_wr_valid_reg;
  assign bad_wr_sb           = bad_load_reg[9:0];
  assign bad_wr_index        = bad_load_reg[23:16];
  assign bad_wr_bad          = bad_load_reg[31];

  // event pulses, registered once
  reg [COUNTERS-1:0] event_reg;
  reg [IRQS-1:0] pulse_irq_reg;
  wire [COUNTERS-1:0] event_next = {
    cfg_events[`BFT_FEV_UNMAP_DONE],
    cfg_events[`BFT_FEV_COMMIT],
    gc_events[`BFT_GEV_ERASE],
    gc_events[`BFT_GEV_PACE_STALL],
    gc_events[`BFT_GEV_LOST],
    gc_events[`BFT_GEV_CAS_FAIL],
    gc_events[`BFT_GEV_RELOCATED],
    gc_events[`BFT_GEV_VICTIM],
    jrnl_events[`BFT_JEV_RECORD],
    trim_events[`BFT_TEV_SEGMENT],
    sched_events[`BFT_SEV_SUSPEND],
    mapc_events[`BFT_MEV_WRITEBACK],
    trim_events[`BFT_TEV_DONE],
    jrnl_events[`BFT_JEV_UNIT],
    alloc_events[`BFT_AEV_PAD_UNIT],
    wbuf_events[`BFT_WEV_FLIP_DEAD],
    wbuf_events[`BFT_WEV_FLIP_OK],
    sbt_events[`BFT_BEV_ERASE_FAIL],
    alloc_events[`BFT_AEV_PROGRAM_FAIL],
    cmd_events[`BFT_CEV_DUP_TAG],
    cmd_events[`BFT_CEV_ERROR],
    mapc_events[`BFT_MEV_MISS],
    mapc_events[`BFT_MEV_HIT],
    sched_events[`BFT_SEV_ERASE],
    sched_events[`BFT_SEV_PROGRAM],
    sched_events[`BFT_SEV_READ],
    cmd_events[`BFT_CEV_UNIT_WRITTEN],
    cmd_events[`BFT_CEV_UNIT_READ],
    cmd_events[`BFT_CEV_FLUSH],
    cmd_events[`BFT_CEV_TRIM],
    cmd_events[`BFT_CEV_WRITE],
    cmd_events[`BFT_CEV_READ]
  };

  // bits 2 to 10 of the interrupt sources are pulses
  wire [IRQS-1:0] pulse_irq_next = {
    3'b000,
    wl_events[`BFT_LEV_DRAIN_DONE],
    cfg_events[`BFT_FEV_UNMAP_DONE],
    cfg_events[`BFT_FEV_COMMIT],
    jrnl_events[`BFT_JEV_REPLAY_DONE],
    jrnl_events[`BFT_JEV_CKPT_DONE],
    cmd_events[`BFT_CEV_ERROR],
    sbt_events[`BFT_BEV_ERASE_FAIL],
    alloc_events[`BFT_AEV_PROGRAM_FAIL],
    cmd_events[`BFT_CEV_DUP_TAG],
    2'b00
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      event_reg     <= {COUNTERS{1'b0}};
      pulse_irq_reg <= {IRQS{1'b0}};
    end else begin
      event_reg     <= event_next;
      pulse_irq_reg <= pulse_irq_next;
    end
  end

  // events without a counter or an interrupt
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_events = &{mapc_events[`BFT_MEV_AXI_ERROR], alloc_events[`BFT_AEV_SB_OPEN],
                         jrnl_events[`BFT_JEV_SUMMARY], jrnl_events[`BFT_JEV_SUMMARY_RETRY],
                         alloc_events[`BFT_AEV_SB_CLOSE], sbt_events[`BFT_BEV_SB_FREED],
                         sbt_events[`BFT_BEV_ERASE_DONE], sbt_events[`BFT_BEV_BAD_MARK],
                         sbt_events[`BFT_BEV_SB_RETIRED]};
  /* verilator lint_on UNUSEDSIGNAL */

  // event counters
  wire counter_clear = apb_write && (s_apb_paddr == A_CONTROL) && wdata[1];
  wire cnt_page = (s_apb_paddr[11:8] == A_CNT_PAGE);
  wire [4:0] cnt_index = s_apb_paddr[7:3];
  wire cnt_hit = cnt_page && ({1'b0, cnt_index} < COUNTERS[5:0]) && (s_apb_paddr[1:0] == 2'b00);
  wire cnt_lo_read = latch_read && cnt_hit && !s_apb_paddr[2];

  reg [63:0] counter_reg[0:COUNTERS-1];
  reg [31:0] hi_shadow_reg;

  integer c;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (c = 0; c < COUNTERS; c = c + 1) counter_reg[c] <= 64'd0;
    end else if (counter_clear) begin
      for (c = 0; c < COUNTERS; c = c + 1) counter_reg[c] <= 64'd0;
    end else begin
      for (c = 0; c < COUNTERS; c = c + 1) begin
        if (event_reg[c]) counter_reg[c] <= counter_reg[c] + 64'd1;
      end
    end
  end

  // wear-leveling counters
  wire wl_cnt_hit = (s_apb_paddr[11:8] == A_WL_CNT_PAGE) &&
                    ({1'b0, s_apb_paddr[7:3]} < WL_COUNTERS[5:0]) && (s_apb_paddr[1:0] == 2'b00);
  wire wl_cnt_lo_read = latch_read && wl_cnt_hit && !s_apb_paddr[2];
  wire [WL_COUNTERS-1:0] wl_event_next = {
    summary_write,
    gc_events[`BFT_GEV_SUM_SCAN],
    wl_events[`BFT_LEV_SB_RETIRED],
    wl_events[`BFT_LEV_DRAIN_UNIT],
    wl_events[`BFT_LEV_GROWN_BAD],
    wl_events[`BFT_LEV_WL_MOVE]
  };
  reg [WL_COUNTERS-1:0] wl_event_reg;
  reg [63:0] wl_counter_reg[0:WL_COUNTERS-1];

  integer w;
  always @(posedge clk) begin
    if (!rst_n) begin
      wl_event_reg <= {WL_COUNTERS{1'b0}};
      for (w = 0; w < WL_COUNTERS; w = w + 1) wl_counter_reg[w] <= 64'd0;
    end else begin
      wl_event_reg <= wl_event_next;
      for (w = 0; w < WL_COUNTERS; w = w + 1) begin
        if (counter_clear) wl_counter_reg[w] <= 64'd0;
        else if (wl_event_reg[w]) wl_counter_reg[w] <= wl_counter_reg[w] + 64'd1;
      end
    end
  end

  wire [63:0] cnt_selected = wl_cnt_hit ? wl_counter_reg[s_apb_paddr[5:3]] : counter_reg[cnt_index];

  always @(posedge clk) begin
    if (!rst_n) hi_shadow_reg <= 32'd0;
    else if (cnt_lo_read || wl_cnt_lo_read) hi_shadow_reg <= cnt_selected[63:32];
  end

  // fatal status
  reg fatal_reg;
  always @(posedge clk) begin
    if (!rst_n) fatal_reg <= 1'b0;
    else if (mapc_fatal) fatal_reg <= 1'b1;
  end

  // config completion FIFO
  localparam CFGC_DEPTH = 16;
  wire                   cfifo_valid;
  wire [`BFT_CFGC_W-1:0] cfifo_data;
  wire [            4:0] cfifo_count;
  wire                   cfifo_ready;
  reg                    cfifo_seen_reg;
  wire                   cfifo_pop = apb_read && (s_apb_paddr == A_CFGC_DATA_HI) && cfifo_seen_reg;
  reg                    alive_reg;

  always @(posedge clk) begin
    if (!rst_n) alive_reg <= 1'b0;
    else alive_reg <= 1'b1;
  end

  bft_fifo #(
      .WIDTH(`BFT_CFGC_W),
      .DEPTH(CFGC_DEPTH)
  ) u_cfgc_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(cfgc_valid && alive_reg),
      .s_ready(cfifo_ready),
      .s_data (cfgc_data),
      .m_valid(cfifo_valid),
      .m_ready(cfifo_pop),
      .m_data (cfifo_data),
      .count  (cfifo_count)
  );

  assign cfgc_ready = cfifo_ready && alive_reg && rst_n;

  // interrupts
  reg [IRQS-1:0] irq_status_reg;
  reg [IRQS-1:0] irq_mask_reg;
  // capacity sources are levels, like CFGC and FATAL
  wire [IRQS-1:0] irq_raw = pulse_irq_reg |
      {cap_status[2:0], {(IRQS - 5) {1'b0}}, fatal_reg, cfifo_valid};
  wire [IRQS-1:0] irq_clear =
      (apb_write && (s_apb_paddr == A_IRQ_STATUS)) ? wdata[IRQS-1:0] : {IRQS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {IRQS{1'b0}};
      irq_mask_reg   <= {IRQS{1'b0}};
    end else begin
      irq_status_reg <= (irq_status_reg & ~irq_clear) | irq_raw;
      if (apb_write && (s_apb_paddr == A_IRQ_MASK)) irq_mask_reg <= wdata[IRQS-1:0];
    end
  end

  assign irq = |(irq_status_reg & irq_mask_reg);

  // superblock table read window
  reg                  sbt_busy_reg;
  reg                  sbt_done_reg;
  reg                  sbt_req_reg;
  reg  [`BFT_SB_W-1:0] sbt_sb_reg;
  reg  [         63:0] sbt_data_reg;
  wire                 sbt_start = apb_write && (s_apb_paddr == A_DBG_SBT_CTRL) && !sbt_busy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sbt_busy_reg <= 1'b0;
      sbt_done_reg <= 1'b0;
      sbt_req_reg  <= 1'b0;
      sbt_sb_reg   <= {`BFT_SB_W{1'b0}};
      sbt_data_reg <= 64'd0;
    end else begin
      sbt_req_reg <= sbt_start;
      if (sbt_start) begin
        sbt_busy_reg <= 1'b1;
        sbt_done_reg <= 1'b0;
        sbt_sb_reg   <= wdata[`BFT_SB_W-1:0];
      end else if (sbt_busy_reg && !sbt_req_reg && dbg_sbt_done) begin
        sbt_busy_reg <= 1'b0;
        sbt_done_reg <= 1'b1;
        sbt_data_reg <= dbg_sbt_data;
      end
    end
  end

  assign dbg_sbt_valid = sbt_req_reg;
  assign dbg_sbt_sb    = sbt_sb_reg;

  // map clean-all
  // A CSR result still on the stream belongs to the previous CLEAN_ALL, so the
  // request waits until it has gone and the next CSR result is its own.
  reg  clean_busy_reg;
  reg  clean_done_reg;
  reg  clean_req_reg;
  reg  clean_sent_reg;
  wire csr_result = mres_valid && (mres_client == `BFT_MCL_CSR) && (mres_op == `BFT_MOP_CLEAN_ALL);
  wire clean_start = apb_write && (s_apb_paddr == A_DBG_CLEAN) && wdata[0] && !clean_busy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      clean_busy_reg <= 1'b0;
      clean_done_reg <= 1'b0;
      clean_req_reg  <= 1'b0;
      clean_sent_reg <= 1'b0;
    end else begin
      if (clean_start) begin
        clean_busy_reg <= 1'b1;
        clean_done_reg <= 1'b0;
      end
      if (clean_busy_reg && !clean_req_reg && !clean_sent_reg && !csr_result) begin
        clean_req_reg <= 1'b1;
      end
      if (clean_req_reg && csr_map_ready) begin
        clean_req_reg  <= 1'b0;
        clean_sent_reg <= 1'b1;
      end
      if (clean_sent_reg && csr_result) begin
        clean_sent_reg <= 1'b0;
        clean_busy_reg <= 1'b0;
        clean_done_reg <= 1'b1;
      end
    end
  end

  assign csr_map_valid  = clean_req_reg;
  assign csr_map_op     = `BFT_MOP_CLEAN_ALL;
  assign csr_map_gmi    = {`BFT_GMI_W{1'b0}};
  assign csr_map_value  = {`BFT_PUA_W{1'b0}};
  assign csr_map_expect = {`BFT_PUA_W{1'b0}};
  assign csr_map_ctx    = {`BFT_MCTX_W{1'b0}};
  assign csr_mres_ready = 1'b1;

  // read data and decode
  reg mapped;
  reg [31:0] read_data;

  always @(*) begin
    mapped    = 1'b1;
    read_data = 32'd0;
    case (s_apb_paddr)
      A_ID: read_data = ID_VALUE;
      A_VERSION: read_data = VERSION_VALUE;
      A_CONTROL: read_data = {31'd0, fatal_reg};
      A_GEOM_DIES: read_data = {25'd0, geom_dies_reg};
      A_GEOM_PLANES: read_data = {29'd0, geom_planes_reg};
      A_GEOM_BLOCKS: read_data = {21'd0, geom_blocks_reg};
      A_GEOM_PAGES: read_data = {20'd0, geom_pages_reg};
      A_L2P_BASE: read_data = {4'd0, l2p_base_reg};
      A_P2L_BASE: read_data = {4'd0, p2l_base_reg};
      A_JRNL_BASE: read_data = {4'd0, jrnl_base_reg};
      A_CKPT_BASE: read_data = {4'd0, ckpt_base_reg};
      A_GC_BUF_BASE: read_data = gc_buf_base_reg;
      A_GC_BUF_COUNT: read_data = {16'd0, gc_buf_count_reg};
      A_PAD_HANDLE: read_data = pad_handle_reg;
      A_GROUP_TIMEOUT: read_data = {8'd0, group_timeout_reg};
      A_SUSPEND_WAIT: read_data = {16'd0, suspend_wait_reg};
      A_SUSPEND_LIMIT: read_data = {16'd0, suspend_limit_reg};
      A_STARVE_LIMIT: read_data = {16'd0, starve_limit_reg};
      A_URGENT_SUSPENDS: read_data = {28'd0, urgent_suspends_reg};
      A_HOST_SHARE: read_data = {24'd0, host_share_reg};
      A_MAP_SHARE: read_data = {24'd0, map_share_reg};
      A_CKPT_LENGTH: read_data = {8'd0, ckpt_length_reg};
      A_USER_CAPACITY: read_data = {1'b0, user_capacity_reg};
      A_BAD_LOAD: read_data = bad_load_reg;
      A_IRQ_STATUS: read_data = {{(32 - IRQS) {1'b0}}, irq_status_reg};
      A_IRQ_MASK: read_data = {{(32 - IRQS) {1'b0}}, irq_mask_reg};
      A_IRQ_RAW: read_data = {{(32 - IRQS) {1'b0}}, irq_raw};
      A_CFG_EPOCH: read_data = {{(32 - `BFT_EPOCH_W) {1'b0}}, cfg_epoch};
      A_IO_ENABLE: read_data = {30'd0, cfg_host_enable, cfg_io_enable};
      A_FREE_SBS: read_data = {{(31 - `BFT_SB_W) {1'b0}}, sbt_free_count};
      A_LIVE_SLOTS: read_data = {{(31 - `BFT_SLOT_W) {1'b0}}, wbuf_live_count};
      A_JRNL_APPEND: read_data = jrnl_append_count;
      A_JRNL_DURABLE: read_data = jrnl_durable_count;
      A_MJ_DURABLE_POS: read_data = mj_durable_pos;
      A_WL_CTRL: read_data = {15'd0, wl_enable_reg, wl_threshold_reg};
      A_WL_RATE: read_data = {8'd0, wl_rate_reg};
      A_MJ_RECLAIM: read_data = {28'd0, mj_reclaim_reg};
      A_DRAIN_STATUS: read_data = {drain_left, 2'd0, drain_die, 6'd0, drain_done_flag, drain_busy};
      A_RETIRED_LO: read_data = retired_mask[31:0];
      A_RETIRED_HI: read_data = retired_mask[63:32];
      A_WL_SPREAD: read_data = {16'd0, wl_spread};
      A_CAP_LIMIT: read_data = cap_limit;
      A_CAP_FLOOR: read_data = cap_floor;
      A_ACTIVE_UNITS: read_data = cap_status[3] ? cap_active : 32'd0;
      A_CAP_STATUS: read_data = {28'd0, cap_status};
      A_DBG_SBT_CTRL:
      read_data = {sbt_done_reg, sbt_busy_reg, {(30 - `BFT_SB_W) {1'b0}}, sbt_sb_reg};
      A_DBG_SBT_LO: read_data = sbt_data_reg[31:0];
      A_DBG_SBT_HI: read_data = sbt_data_reg[63:32];
      A_DBG_CLEAN: read_data = {clean_done_reg, clean_busy_reg, 30'd0};
      A_CFGC_STATUS: read_data = {27'd0, cfifo_count};
      A_CFGC_DATA_LO: read_data = cfifo_valid ? cfifo_data[31:0] : 32'd0;
      A_CFGC_DATA_HI: read_data = cfifo_valid ? cfifo_data[63:32] : 32'd0;
      default: begin
        if (cnt_hit || wl_cnt_hit) begin
          read_data = s_apb_paddr[2] ? hi_shadow_reg : cnt_selected[31:0];
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  // The response is selected when it is latched and registered, so the access phase
  // answers from flops and no path runs from the address to the outputs. A counter LO
  // read latches its HI word in the same edge, and a pop takes only the entry read.
  reg [31:0] rdata_reg;
  reg        error_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rdata_reg      <= 32'd0;
      error_reg      <= 1'b0;
      cfifo_seen_reg <= 1'b0;
      resp_reg       <= 1'b0;
    end else begin
      resp_reg <= latch;
      if (latch) begin
        rdata_reg      <= read_data;
        error_reg      <= !mapped || (s_apb_pwrite && geom_refuse);
        cfifo_seen_reg <= cfifo_valid;
      end
    end
  end

  assign s_apb_prdata  = rdata_reg;
  assign s_apb_pready  = resp_reg && rst_n;
  assign s_apb_pslverr = access && resp_reg && error_reg;

endmodule
