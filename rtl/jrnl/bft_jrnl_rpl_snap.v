// Snapshots of REPLAY: SBT and config snapshot load, superblock records,
// superblock sweep
//
// We read the four snapshot units of the root into their staging pages. The
// config snapshot goes to bft_cfg on cld entry by entry, and the SBT snapshot
// into a shadow table (state, unclean, erase count), which the superblock
// records of the journal walk then update, and the summary addresses of the
// third SBT unit into a table that the close and SUMMARY_SET records of the
// walk update. After the config load, the bad maps of the SBT snapshot go
// row by row to bft_sbt on bld. The count rebuild then sums its
// runs per superblock into a count table, and the sweep loads every
// superblock into bft_sbt on sld followed by its count on rcnt: open and
// erasing superblocks close without a summary, and a free superblock
// closes when the rebuilt map points into it (its open record was lost) and
// is marked unclean otherwise. Before the count rebuild, a choice pass reads
// every entry of both tables out on pick, so that the P2L rebuild can choose
// its superblocks.
`include "bft_defs.vh"
`include "bft_sbt_defs.vh"

module bft_jrnl_rpl_snap (
    input wire        clk,
    input wire        rst_n,
    input wire [27:0] reg_ckpt_base,
    input wire [10:0] reg_geom_blocks,

    input  wire        load_start,
    input  wire [31:0] sbt_pua0,
    input  wire [31:0] sbt_pua1,
    input  wire [31:0] sbt_pua2,
    input  wire [31:0] cfg_pua0,
    input  wire [31:0] cfg_pua1,
    input  wire [255:0] bad_puas,
    output reg         load_done,
    output reg         failed,
    input  wire        cld_start,
    output reg         cld_over,
    output wire        used_valid,
    output wire [10:0] used_extent,
    input  wire        mark_full,
    input  wire        sweep_start,
    output reg         sweep_done,

    // choice pass: one superblock a cycle
    input  wire                     choose_start,
    output reg                      pick_valid,
    output reg  [    `BFT_SB_W-1:0] pick_sb,
    output reg                      pick_last,
    output wire [   `BFT_SBS_W-1:0] pick_state,
    output wire                     pick_mj,
    output wire [`BFT_ECOUNT_W-1:0] pick_ecount,
    output wire                     pick_summed,

    // count runs of the rebuild
    input  wire                     cnt_valid,
    output wire                     cnt_ready,
    input  wire [    `BFT_SB_W-1:0] cnt_sb,
    input  wire [`BFT_VCOUNT_W-1:0] cnt_add,

    // NAND reads of the snapshot units
    output reg                      op_valid,
    input  wire                     op_ready,
    output reg  [   `BFT_PUA_W-1:0] op_pua,
    output reg  [`BFT_HANDLE_W-1:0] op_ref,
    input  wire                     st_valid,
    input  wire [              3:0] st_status,

    // DDR reads of the staged snapshots
    output wire                       ar_valid,
    input  wire                       ar_ready,
    output wire [`BFT_DDR_ADDR_W-1:0] ar_addr,
    output wire [ `BFT_DDR_LEN_W-1:0] ar_len,
    input  wire                       r_valid,
    input  wire [`BFT_DDR_DATA_W-1:0] r_data,

    // superblock records of the walk
    input  wire                  sbrec_valid,
    output wire                  sbrec_ready,
    // type, superblock and erase count are the fields used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`BFT_REC_W-1:0] sbrec_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // config snapshot to bft_cfg
    output wire        cld_valid,
    input  wire        cld_ready,
    output wire [11:0] cld_addr,
    output wire [63:0] cld_data,
    output wire [ 7:0] cld_epoch,
    input  wire        cld_done,

    // superblock loads to bft_sbt
    output wire                     sld_valid,
    input  wire                     sld_ready,
    output wire [    `BFT_SB_W-1:0] sld_sb,
    output wire [   `BFT_SBS_W-1:0] sld_state,
    output wire [`BFT_ECOUNT_W-1:0] sld_ecount,
    output wire                     sld_unclean,
    output wire                     sld_sum_ok,
    output wire [   `BFT_PUA_W-1:0] sld_sum_pua,

    // bad-map rows to bft_sbt
    output wire                     bld_valid,
    input  wire                     bld_ready,
    output wire [    `BFT_SB_W-1:0] bld_sb,
    output wire [`BFT_BADMAP_W-1:0] bld_map,

    // rebuilt valid counts to bft_sbt
    output wire                     rcnt_valid,
    input  wire                     rcnt_ready,
    output wire [    `BFT_SB_W-1:0] rcnt_sb,
    output wire [`BFT_VCOUNT_W-1:0] rcnt_add
);

  localparam [31:0] UNMAPPED = 32'hFFFF_FFFF;
  localparam [27:0] SNAP_OFF = 28'd64;
  localparam [11:0] EXT_BASE = 12'd32;
  localparam [11:0] UNMAP_BASE = 12'd2080;
  localparam [11:0] GC_ADDR = `BFT_CSNAP_GC;
  localparam [11:0] SMAP_ADDR = `BFT_CSNAP_RETIRED + 12'd1;

  localparam [4:0] ST_IDLE = 5'd0;
  localparam [4:0] ST_READ = 5'd1;
  localparam [4:0] ST_READ_WAIT = 5'd2;
  localparam [4:0] ST_SBT_AR = 5'd3;
  localparam [4:0] ST_SBT_R = 5'd4;
  localparam [4:0] ST_SBT_WRITE = 5'd5;
  localparam [4:0] ST_CFG_AR = 5'd6;
  localparam [4:0] ST_CFG_R = 5'd7;
  localparam [4:0] ST_CLD = 5'd8;
  localparam [4:0] ST_CLD_WAIT = 5'd9;
  localparam [4:0] ST_WALK = 5'd10;
  localparam [4:0] ST_SWEEP_READ = 5'd11;
  localparam [4:0] ST_SWEEP_LOAD = 5'd12;
  localparam [4:0] ST_USE_AR = 5'd13;
  localparam [4:0] ST_USE_R = 5'd14;
  localparam [4:0] ST_USE = 5'd15;
  localparam [4:0] ST_SWEEP_COUNT = 5'd16;
  localparam [4:0] ST_SUM_AR = 5'd17;
  localparam [4:0] ST_SUM_R = 5'd18;
  localparam [4:0] ST_SUM_WRITE = 5'd19;
  localparam [4:0] ST_CHOOSE = 5'd20;
  localparam [4:0] ST_BAD_AR = 5'd21;
  localparam [4:0] ST_BAD_R = 5'd22;
  localparam [4:0] ST_BAD_LOAD = 5'd23;

  reg [4:0] state_reg;
  reg [3:0] unit_reg;
  reg [3:0] out_reg;
  reg [7:0] beat_reg;
  reg [9:0] sb_reg;
  reg [3:0] word_reg;
  reg [11:0] addr_reg;
  reg [255:0] data_reg;
  reg sbt_present_reg;
  reg cfg_present_reg;
  reg sum_present_reg;
  reg bad_present_reg;

  wire op_fire = op_valid && op_ready;
  wire [3:0] out_next = out_reg + {3'd0, op_fire} - {3'd0, st_valid};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] bad_unit = unit_reg - 4'd5;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] unit_pua = (unit_reg == 4'd0) ? sbt_pua0 : (unit_reg == 4'd1) ? sbt_pua1 :
                         (unit_reg == 4'd2) ? cfg_pua0 : (unit_reg == 4'd3) ? cfg_pua1 :
                         (unit_reg == 4'd4) ? sbt_pua2 : bad_puas[{bad_unit[2:0], 5'd0}+:32];
  // the summary and bad-map units are staged past the root pages
  wire [27:0] unit_page = {23'd0, (unit_reg >= 4'd4) ? {1'b0, unit_reg} + 5'd4 : {1'b0, unit_reg}};


  // -------------------------------------------------------------------------
  // Shadow table: {map/journal, unclean, state, erase count} per superblock
  // -------------------------------------------------------------------------
  localparam SHADOW_W = 22;
  reg                 ram_en;
  reg                 ram_we;
  reg  [         9:0] ram_addr;
  reg  [SHADOW_W-1:0] ram_wdata;
  wire [SHADOW_W-1:0] ram_rdata;

  bft_ram_1p #(
      .WIDTH(SHADOW_W),
      .DEPTH(1024)
  ) u_shadow (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // walk records: read the entry, then write it back changed
  reg                 rec_phase_reg;
  wire [         4:0] rec_type = sbrec_data[62:58];
  wire [         9:0] rec_sb = sbrec_data[9:0];
  reg  [SHADOW_W-1:0] rec_entry;
  always @(*) begin
    rec_entry = ram_rdata;
    case (rec_type)
      `BFT_RT_SB_OPEN:
      rec_entry = {sbrec_data[12:10] == `BFT_OSB_MJ, 1'b0, `BFT_SBS_OPEN, ram_rdata[15:0]};
      `BFT_RT_SB_CLOSE: rec_entry = {ram_rdata[21], 1'b0, `BFT_SBS_CLOSED, ram_rdata[15:0]};
      `BFT_RT_SB_ERASE: rec_entry = {2'b00, `BFT_SBS_FREE, sbrec_data[25:10]};
      default:          rec_entry = ram_rdata;
    endcase
  end
  assign sbrec_ready = (state_reg == ST_WALK) && rec_phase_reg;

  // -------------------------------------------------------------------------
  // Summary addresses: PUA of summary unit 0 per superblock
  // -------------------------------------------------------------------------
  reg         sum_en;
  reg         sum_we;
  reg  [ 9:0] sum_addr;
  reg  [31:0] sum_wdata;
  wire [31:0] sum_rdata;

  bft_ram_1p #(
      .WIDTH(32),
      .DEPTH(1024)
  ) u_sums (
      .clk  (clk),
      .en   (sum_en),
      .we   (sum_we),
      .addr (sum_addr),
      .wdata(sum_wdata),
      .rdata(sum_rdata)
  );

  // A SUMMARY_SET counts only in the life of the superblock that it names:
  // the shadow entry, read in the first phase, must be CLOSED or VICTIM with
  // the record's erase count.
  wire sumset_live = ((ram_rdata[19:16] == `BFT_SBS_CLOSED) || (ram_rdata[19:16] == `BFT_SBS_VICTIM)) &&
                     (ram_rdata[15:0] == sbrec_data[57:42]);
  wire rec_sets_sum = (rec_type == `BFT_RT_SB_CLOSE) || ((rec_type == `BFT_RT_SUMMARY_SET) && sumset_live);
  wire rec_clears_sum = (rec_type == `BFT_RT_SB_OPEN) || (rec_type == `BFT_RT_SB_ERASE);

  // the entry of beat word word_reg of an SBT snapshot beat; valid and bad
  // counts are rebuilt, not loaded
  /* verilator lint_off UNUSEDSIGNAL */
  reg [63:0] sbt_word;
  /* verilator lint_on UNUSEDSIGNAL */
  integer i;
  always @(*) begin
    sbt_word = 64'd0;
    for (i = 0; i < 4; i = i + 1) if (word_reg[1:0] == i[1:0]) sbt_word = data_reg[64*i+:64];
  end

  // the config entry at addr_reg out of the beat held
  reg [63:0] cfg_word;
  always @(*) begin
    cfg_word = 64'd0;
    if (addr_reg >= EXT_BASE && addr_reg < UNMAP_BASE) begin
      for (i = 0; i < 16; i = i + 1) if (word_reg == i[3:0]) cfg_word = {48'd0, data_reg[16*i+:16]};
    end else begin
      for (i = 0; i < 4; i = i + 1) if (word_reg[1:0] == i[1:0]) cfg_word = data_reg[64*i+:64];
    end
  end

  // The load wrote every page of an extent that has a directory unit or that
  // a namespace uses, so its clean mark is the whole extent. The map region
  // of any other extent is unknown after the cut, so its mark is 0.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [11:0] ext_offset = addr_reg - EXT_BASE;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [10:0] ext_index = ext_offset[10:0];
  wire [10:0] ext_mark = mark_full ? 11'd1024 : 11'd0;
  wire        is_ext = (addr_reg >= EXT_BASE) && (addr_reg < UNMAP_BASE);

  assign cld_valid = (state_reg == ST_CLD);
  assign cld_addr  = addr_reg;
  assign cld_data  = is_ext ? {21'd0, ext_mark, 21'd0, cfg_word[10:0]} : cfg_word;
  assign cld_epoch = 8'd0;

  // config entries in beat order: namespaces, unmapping ends, GC tuning,
  // retired dies and stream map in unit 0, then the extent table in unit 1
  wire [11:0] cfg_next_addr = (addr_reg == 12'd31) ? UNMAP_BASE :
                              (addr_reg == UNMAP_BASE + 12'd31) ? GC_ADDR :
                              (addr_reg == SMAP_ADDR) ? EXT_BASE : addr_reg + 12'd1;
  wire cfg_last = (addr_reg == UNMAP_BASE - 12'd1);
  // byte offset in the config snapshot: unit 0 byte 8n, 256 + 8n, 512, 520,
  // 528; unit 1 byte 2i
  /* verilator lint_off UNUSEDSIGNAL */
  wire [12:0] cfg_byte = (addr_reg < EXT_BASE) ? {5'd0, addr_reg[4:0], 3'd0} :
                         (addr_reg >= GC_ADDR) ? {8'd16, addr_reg[1:0], 3'd0} :
                         (addr_reg >= UNMAP_BASE) ? (13'd256 + {5'd0, addr_reg[4:0], 3'd0}) :
                                                    (13'd4096 + {1'b0, ext_index, 1'b0});
  /* verilator lint_on UNUSEDSIGNAL */
  wire        cfg_beat_end = (is_ext && word_reg == 4'd15) || (!is_ext && word_reg[1:0] == 2'd3) ||
                             (addr_reg == 12'd31) || (addr_reg == UNMAP_BASE + 12'd31) ||
                             (addr_reg == SMAP_ADDR);

  assign ar_valid = (state_reg == ST_SBT_AR) || (state_reg == ST_CFG_AR) ||
                    (state_reg == ST_USE_AR) || (state_reg == ST_SUM_AR) ||
                    (state_reg == ST_BAD_AR);
  // The snapshot pages come from registers, so no add of CKPT_BASE sits on the DDR address.
  reg  [27:0] snap_page0_reg;
  reg  [27:0] snap_page1_reg;
  reg  [27:0] snap_page2_reg;
  reg  [27:0] snap_page3_reg;
  reg  [27:0] snap_page4_reg;
  reg  [27:0] bad_page_reg;

  always @(posedge clk) begin
    snap_page0_reg <= reg_ckpt_base + SNAP_OFF;
    snap_page1_reg <= reg_ckpt_base + SNAP_OFF + 28'd1;
    snap_page2_reg <= reg_ckpt_base + SNAP_OFF + 28'd2;
    snap_page3_reg <= reg_ckpt_base + SNAP_OFF + 28'd3;
    snap_page4_reg <= reg_ckpt_base + SNAP_OFF + 28'd8;
  end

  // use pass: beats 0 to 7 of config unit 0, then beats 0 to 127 of unit 1
  wire [27:0] use_page = (beat_reg < 8'd8) ? snap_page2_reg : snap_page3_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ 7:0] table_beat = beat_reg - 8'd8;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ 6:0] use_beat = (beat_reg < 8'd8) ? beat_reg[6:0] : table_beat[6:0];
  assign ar_len = `BFT_DDR_LEN_W'd0;
  assign ar_addr  = (state_reg == ST_USE_AR) ? {use_page, use_beat, 5'd0} :
                    (state_reg == ST_SUM_AR) ? {snap_page4_reg, beat_reg[6:0], 5'd0} :
                    (state_reg == ST_BAD_AR) ? {bad_page_reg, sb_reg[6:0], 5'd0} :
                    (state_reg == ST_SBT_AR) ?
                    {beat_reg[7] ? snap_page1_reg : snap_page0_reg, beat_reg[6:0], 5'd0} :
                    {cfg_byte[12] ? snap_page3_reg : snap_page2_reg, cfg_byte[11:5], 5'd0};

  // Extents in use: the extent table entries that lie in an active
  // namespace's range name them. Namespace n's range is [base, base + count)
  // of the extent table, as its entry in unit 0 gives it.
  reg [31:0] ns_active_reg;
  reg [10:0] ns_base_reg   [0:31];
  reg [11:0] ns_end_reg    [0:31];
  reg [10:0] entry_reg;
  reg        entry_in_use;
  always @(*) begin
    entry_in_use = 1'b0;
    for (i = 0; i < 32; i = i + 1)
    if (ns_active_reg[i] && (entry_reg >= ns_base_reg[i]) && ({1'b0, entry_reg} < ns_end_reg[i]))
      entry_in_use = 1'b1;
  end
  // bits 15:11 carry the clean mark
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] entry_word = data_reg[16*entry_reg[3:0]+:16];
  /* verilator lint_on UNUSEDSIGNAL */
  assign used_valid  = (state_reg == ST_USE) && entry_in_use;
  assign used_extent = entry_word[10:0];

  // -------------------------------------------------------------------------
  // Count table: rebuilt valid count per superblock
  // -------------------------------------------------------------------------
  reg clear_reg;
  reg [9:0] clear_sb_reg;
  reg acc_reg;
  reg [9:0] acc_sb_reg;
  reg [`BFT_VCOUNT_W-1:0] acc_add_reg;
  reg [`BFT_VCOUNT_W-1:0] count_reg;
  wire [`BFT_VCOUNT_W-1:0] count_rdata;

  // A run is summed in the cycle after it is taken, and no run is taken in
  // that cycle, so a read never meets the write of the same entry.
  wire [`BFT_VCOUNT_W:0] acc_sum = {1'b0, count_rdata} + {1'b0, acc_add_reg};
  wire [`BFT_VCOUNT_W-1:0] acc_value = acc_sum[`BFT_VCOUNT_W] ? {`BFT_VCOUNT_W{1'b1}} :
                                                                acc_sum[`BFT_VCOUNT_W-1:0];
  assign cnt_ready = !clear_reg && !acc_reg;
  wire cnt_take = cnt_valid && cnt_ready;

  bft_ram_1r1w #(
      .WIDTH(`BFT_VCOUNT_W),
      .DEPTH(1024)
  ) u_counts (
      .clk    (clk),
      .rd_en  (cnt_take || (state_reg == ST_SWEEP_READ)),
      .rd_addr(cnt_take ? cnt_sb : sb_reg),
      .rd_data(count_rdata),
      .wr_en  (clear_reg || acc_reg),
      .wr_addr(clear_reg ? clear_sb_reg : acc_sb_reg),
      .wr_data(clear_reg ? {`BFT_VCOUNT_W{1'b0}} : acc_value)
  );

  // cleared while the snapshots load, well before the rebuild
  always @(posedge clk) begin
    if (!rst_n) begin
      clear_reg    <= 1'b0;
      clear_sb_reg <= 10'd0;
      acc_reg      <= 1'b0;
    end else begin
      acc_reg <= cnt_take;
      if ((state_reg == ST_IDLE) && load_start) begin
        clear_reg    <= 1'b1;
        clear_sb_reg <= 10'd0;
      end else if (clear_reg) begin
        clear_sb_reg <= clear_sb_reg + 10'd1;
        if (clear_sb_reg == 10'd1023) clear_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (cnt_take) begin
      acc_sb_reg  <= cnt_sb;
      acc_add_reg <= cnt_add;
    end
  end

  // -------------------------------------------------------------------------
  // Sweep
  // -------------------------------------------------------------------------
  // Open and erasing superblocks close with no summary, and a victim keeps
  // the summary it closed with. A free one
  // that the rebuilt map points into closes too, because its open record was
  // lost and GC must see its count, and any other free one becomes unclean.
  // Without an SBT snapshot the table keeps its format and only referenced
  // superblocks are loaded.
  wire [3:0] shadow_state = ram_rdata[19:16];
  wire       referenced = (count_rdata != {`BFT_VCOUNT_W{1'b0}});
  wire       shadow_free = (shadow_state == `BFT_SBS_FREE);
  wire       sweep_loads = sbt_present_reg || referenced;
  wire       sweep_step = (state_reg == ST_SWEEP_LOAD) && (!sweep_loads || sld_ready);
  assign sld_valid = (state_reg == ST_SWEEP_LOAD) && sweep_loads;
  assign sld_sb = sb_reg;
  assign sld_state   = ((shadow_state == `BFT_SBS_OPEN) || (shadow_state == `BFT_SBS_VICTIM) ||
                        (shadow_state == `BFT_SBS_ERASING) || (shadow_free && referenced)) ?
                       `BFT_SBS_CLOSED : shadow_state;
  assign sld_ecount = ram_rdata[15:0];
  assign sld_unclean = ram_rdata[20] || (shadow_free && !referenced);
  wire       shadow_summed = (shadow_state == `BFT_SBS_CLOSED) || (shadow_state == `BFT_SBS_VICTIM);
  assign sld_sum_ok  = shadow_summed && (sum_rdata != UNMAPPED);
  assign sld_sum_pua = sum_rdata;

  assign pick_state  = shadow_state;
  assign pick_mj     = ram_rdata[21];
  assign pick_ecount = ram_rdata[15:0];
  assign pick_summed = (sum_rdata != UNMAPPED);

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
      pick_last  <= 1'b0;
      pick_sb    <= 10'd0;
    end else begin
      pick_valid <= (state_reg == ST_CHOOSE);
      pick_last  <= (state_reg == ST_CHOOSE) && (sb_reg == 10'd1023);
      pick_sb    <= sb_reg;
    end
  end

  // bad-map rows, one a beat; an empty row adds nothing
  assign bld_valid = (state_reg == ST_BAD_LOAD) && (data_reg != 256'd0);
  assign bld_sb    = sb_reg;
  assign bld_map   = data_reg;
  wire bad_last = ({1'b0, sb_reg} + 11'd1 >= reg_geom_blocks);

  assign rcnt_valid = (state_reg == ST_SWEEP_COUNT);
  assign rcnt_sb = sb_reg;
  assign rcnt_add = count_reg;

  always @(*) begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = sb_reg;
    ram_wdata = {1'b0, sbt_word[24], sbt_word[23:20], sbt_word[47:32]};
    case (state_reg)
      ST_SBT_WRITE: begin
        ram_en = 1'b1;
        ram_we = 1'b1;
        ram_wdata = sbt_present_reg ? {1'b0, sbt_word[24], sbt_word[23:20], sbt_word[47:32]} :
                                      {2'b01, `BFT_SBS_FREE, 16'd0};
      end
      ST_WALK: begin
        ram_en    = sbrec_valid;
        ram_we    = rec_phase_reg;
        ram_addr  = rec_sb;
        ram_wdata = rec_entry;
      end
      ST_SWEEP_READ, ST_CHOOSE: ram_en = 1'b1;
      default: ;
    endcase
  end

  // The SBT pass clears every address, the third unit then fills them, and a
  // walk record writes its superblock's address in its second phase.
  always @(*) begin
    sum_en    = 1'b0;
    sum_we    = 1'b0;
    sum_addr  = sb_reg;
    sum_wdata = UNMAPPED;
    case (state_reg)
      ST_SBT_WRITE: begin
        sum_en = 1'b1;
        sum_we = 1'b1;
      end
      ST_SUM_WRITE: begin
        sum_en    = 1'b1;
        sum_we    = 1'b1;
        sum_addr  = {beat_reg[6:0], word_reg[2:0]};
        sum_wdata = data_reg[32*word_reg[2:0]+:32];
      end
      ST_WALK: begin
        sum_en    = sbrec_valid && rec_phase_reg && (rec_sets_sum || rec_clears_sum);
        sum_we    = 1'b1;
        sum_addr  = rec_sb;
        sum_wdata = rec_sets_sum ? sbrec_data[41:10] : UNMAPPED;
      end
      ST_SWEEP_READ, ST_CHOOSE: sum_en = 1'b1;
      default: ;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= ST_IDLE;
      unit_reg        <= 4'd0;
      out_reg         <= 4'd0;
      beat_reg        <= 8'd0;
      sb_reg          <= 10'd0;
      word_reg        <= 4'd0;
      addr_reg        <= 12'd0;
      data_reg        <= 256'd0;
      sbt_present_reg <= 1'b0;
      cfg_present_reg <= 1'b0;
      sum_present_reg <= 1'b0;
      bad_present_reg <= 1'b0;
      bad_page_reg    <= 28'd0;
      rec_phase_reg   <= 1'b0;
      op_valid        <= 1'b0;
      op_pua          <= {`BFT_PUA_W{1'b0}};
      op_ref          <= {`BFT_HANDLE_W{1'b0}};
      load_done       <= 1'b0;
      cld_over        <= 1'b0;
      sweep_done      <= 1'b0;
      count_reg       <= {`BFT_VCOUNT_W{1'b0}};
      failed          <= 1'b0;
      ns_active_reg   <= 32'd0;
      entry_reg       <= 11'd0;
    end else begin
      load_done  <= 1'b0;
      cld_over   <= 1'b0;
      sweep_done <= 1'b0;
      out_reg    <= out_next;
      if (op_fire) op_valid <= 1'b0;
      if (st_valid && st_status != `BFT_NSTS_OK) failed <= 1'b1;

      case (state_reg)
        ST_IDLE: begin
          if (load_start) begin
            state_reg       <= ST_READ;
            unit_reg        <= 4'd0;
            failed          <= 1'b0;
            // the units past the geometry are UNMAPPED, and the pass reads no row of them
            bad_present_reg <= (sbt_pua0 != UNMAPPED) && (sbt_pua1 != UNMAPPED) &&
                               (bad_puas[31:0] != UNMAPPED);
            sbt_present_reg <= (sbt_pua0 != UNMAPPED) && (sbt_pua1 != UNMAPPED);
            sum_present_reg <= (sbt_pua0 != UNMAPPED) && (sbt_pua1 != UNMAPPED) &&
                               (sbt_pua2 != UNMAPPED);
            cfg_present_reg <= (cfg_pua0 != UNMAPPED) && (cfg_pua1 != UNMAPPED);
          end else if (cld_start) begin
            addr_reg     <= 12'd0;
            word_reg     <= 4'd0;
            sb_reg       <= 10'd0;
            bad_page_reg <= reg_ckpt_base + SNAP_OFF + 28'd9;
            state_reg    <= cfg_present_reg ? ST_CFG_AR : bad_present_reg ? ST_BAD_AR : ST_WALK;
            cld_over     <= !cfg_present_reg && !bad_present_reg;
          end else if (sweep_start) begin
            sweep_done <= 1'b1;
          end
        end

        // the five units, those that the root names
        ST_READ: begin
          if (!op_valid) begin
            if (unit_pua != UNMAPPED) begin
              op_valid <= 1'b1;
              op_pua   <= unit_pua;
              op_ref   <= {4'd0, reg_ckpt_base + SNAP_OFF + unit_page};
            end
            if (unit_reg == 4'd12) state_reg <= ST_READ_WAIT;
            else unit_reg <= unit_reg + 4'd1;
          end
        end
        ST_READ_WAIT: begin
          if (!op_valid && out_reg == 4'd0) begin
            beat_reg  <= 8'd0;
            sb_reg    <= 10'd0;
            state_reg <= sbt_present_reg ? ST_SBT_AR : ST_SBT_WRITE;
          end
        end

        // SBT snapshot: four entries a beat into the shadow table
        ST_SBT_AR: begin
          if (ar_ready) state_reg <= ST_SBT_R;
        end
        ST_SBT_R: begin
          if (r_valid) begin
            data_reg  <= r_data;
            word_reg  <= 4'd0;
            state_reg <= ST_SBT_WRITE;
          end
        end
        ST_SBT_WRITE: begin
          sb_reg   <= sb_reg + 10'd1;
          word_reg <= word_reg + 4'd1;
          if (sb_reg == 10'd1023) begin
            // the summary addresses, then namespace beats 0 to 7 of unit 0 and the
            // 128 extent table beats
            beat_reg      <= 8'd0;
            ns_active_reg <= 32'd0;
            state_reg     <= sum_present_reg ? ST_SUM_AR : cfg_present_reg ? ST_USE_AR : ST_IDLE;
            load_done     <= !sum_present_reg && !cfg_present_reg;
          end else if (sbt_present_reg && word_reg[1:0] == 2'd3) begin
            beat_reg  <= beat_reg + 8'd1;
            state_reg <= ST_SBT_AR;
          end
        end

        // eight summary addresses a beat
        ST_SUM_AR: begin
          if (ar_ready) state_reg <= ST_SUM_R;
        end
        ST_SUM_R: begin
          if (r_valid) begin
            data_reg  <= r_data;
            word_reg  <= 4'd0;
            state_reg <= ST_SUM_WRITE;
          end
        end
        ST_SUM_WRITE: begin
          word_reg <= word_reg + 4'd1;
          if (word_reg[2:0] == 3'd7) begin
            if (beat_reg == 8'd127) begin
              beat_reg  <= 8'd0;
              state_reg <= cfg_present_reg ? ST_USE_AR : ST_IDLE;
              load_done <= !cfg_present_reg;
            end else begin
              beat_reg  <= beat_reg + 8'd1;
              state_reg <= ST_SUM_AR;
            end
          end
        end

        // One bad-map row a beat, up to the last superblock of the geometry. The
        // rows go in only after the config load, so the USER_OVER decision that
        // its GC_TUNE levels bring is taken before the grown bad blocks return.
        ST_BAD_AR: begin
          if (ar_ready) state_reg <= ST_BAD_R;
        end
        ST_BAD_R: begin
          if (r_valid) begin
            data_reg  <= r_data;
            state_reg <= ST_BAD_LOAD;
          end
        end
        ST_BAD_LOAD: begin
          if (!bld_valid || bld_ready) begin
            sb_reg <= sb_reg + 10'd1;
            if (sb_reg[6:0] == 7'd127) bad_page_reg <= bad_page_reg + 28'd1;
            if (bad_last) begin
              cld_over  <= 1'b1;
              state_reg <= ST_WALK;
            end else begin
              state_reg <= ST_BAD_AR;
            end
          end
        end

        ST_USE_AR: begin
          if (ar_ready) state_reg <= ST_USE_R;
        end
        ST_USE_R: begin
          if (r_valid) begin
            data_reg <= r_data;
            if (beat_reg < 8'd8) begin
              for (i = 0; i < 4; i = i + 1) begin
                ns_active_reg[{beat_reg[2:0], i[1:0]}] <= r_data[64*i+63];
                ns_base_reg[{beat_reg[2:0], i[1:0]}] <= r_data[64*i+32+:11];
                ns_end_reg[{
                  beat_reg[2:0], i[1:0]
                }] <= {1'b0, r_data[64*i+32+:11]} + r_data[64*i+44+:12];
              end
              beat_reg  <= beat_reg + 8'd1;
              state_reg <= ST_USE_AR;
            end else begin
              entry_reg <= {table_beat[6:0], 4'd0};
              state_reg <= ST_USE;
            end
          end
        end
        // one extent table entry a cycle
        ST_USE: begin
          entry_reg <= entry_reg + 11'd1;
          if (entry_reg[3:0] == 4'hF) begin
            if (entry_reg == 11'd2047) begin
              load_done <= 1'b1;
              state_reg <= ST_IDLE;
            end else begin
              beat_reg  <= beat_reg + 8'd1;
              state_reg <= ST_USE_AR;
            end
          end
        end

        // config snapshot: one cld per entry, namespaces before extents
        ST_CFG_AR: begin
          if (ar_ready) state_reg <= ST_CFG_R;
        end
        ST_CFG_R: begin
          if (r_valid) begin
            data_reg  <= r_data;
            word_reg  <= is_ext ? cfg_byte[4:1] : {2'd0, cfg_byte[4:3]};
            state_reg <= ST_CLD;
          end
        end
        ST_CLD: begin
          if (cld_ready) state_reg <= ST_CLD_WAIT;
        end
        ST_CLD_WAIT: begin
          if (cld_done) begin
            addr_reg <= cfg_next_addr;
            word_reg <= word_reg + 4'd1;
            if (cfg_last) begin
              cld_over  <= !bad_present_reg;
              state_reg <= bad_present_reg ? ST_BAD_AR : ST_WALK;
            end else if (cfg_beat_end) begin
              state_reg <= ST_CFG_AR;
            end else begin
              state_reg <= ST_CLD;
            end
          end
        end

        // superblock records until the sweep
        ST_WALK: begin
          if (sbrec_valid) rec_phase_reg <= !rec_phase_reg;
          if (sweep_start) begin
            sb_reg    <= 10'd0;
            state_reg <= ST_SWEEP_READ;
          end else if (choose_start) begin
            sb_reg    <= 10'd0;
            state_reg <= ST_CHOOSE;
          end
        end

        // both tables read out, then back to the walk state for the sweep
        ST_CHOOSE: begin
          sb_reg <= sb_reg + 10'd1;
          if (sb_reg == 10'd1023) state_reg <= ST_WALK;
        end

        // each superblock: its load, then its count when it has one
        ST_SWEEP_READ: state_reg <= ST_SWEEP_LOAD;
        ST_SWEEP_LOAD: begin
          if (sweep_step) begin
            count_reg <= count_rdata;
            if (referenced) begin
              state_reg <= ST_SWEEP_COUNT;
            end else if (sb_reg == 10'd1023) begin
              sweep_done <= 1'b1;
              state_reg  <= ST_IDLE;
            end else begin
              sb_reg    <= sb_reg + 10'd1;
              state_reg <= ST_SWEEP_READ;
            end
          end
        end
        ST_SWEEP_COUNT: begin
          if (rcnt_ready) begin
            if (sb_reg == 10'd1023) begin
              sweep_done <= 1'b1;
              state_reg  <= ST_IDLE;
            end else begin
              sb_reg    <= sb_reg + 10'd1;
              state_reg <= ST_SWEEP_READ;
            end
          end
        end
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

endmodule
