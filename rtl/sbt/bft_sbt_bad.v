// Bad maps: 1,024 rows of 256 bits (bit die * 4 + plane) in a one-port RAM.
// bft_alloc's read port has the RAM whenever it asks. Single-bit updates (factory marks from
// APB, grown marks) go through one read-modify-write engine that takes one update every two
// cycles, and a read of a row with an update in the engine returns the row with that update
// applied, so an accepted mark is visible at once. REPLAY loads whole rows through the same
// engine, ORed into what is there, so factory marks loaded before it stay. Rows never written
// since reset read as all good. A background pass counts the bad blocks of the pool
// superblocks on the dies and planes in service, using the port only when nobody else wants
// it, and runs again while anything it depends on has changed since its start.
`include "bft_defs.vh"

module bft_sbt_bad (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     live,
    input  wire                     rd_valid,
    input  wire [    `BFT_SB_W-1:0] rd_sb,
    output wire [`BFT_BADMAP_W-1:0] rd_map,
    input  wire                     ird_valid,
    output wire                     ird_ready,
    input  wire [    `BFT_SB_W-1:0] ird_sb,
    input  wire                     wr_valid,
    input  wire [    `BFT_SB_W-1:0] wr_sb,
    input  wire [              7:0] wr_index,
    input  wire                     wr_bad,
    input  wire                     mark_valid,
    output wire                     mark_ready,
    input  wire [    `BFT_SB_W-1:0] mark_sb,
    input  wire [              7:0] mark_index,
    input  wire                     ld_valid,
    output wire                     ld_ready,
    input  wire [    `BFT_SB_W-1:0] ld_sb,
    input  wire [`BFT_BADMAP_W-1:0] ld_map,
    output wire                     wr_overflow,
    input  wire [              6:0] geom_dies,
    input  wire [              2:0] geom_planes,
    input  wire [             10:0] geom_blocks,
    input  wire [   `BFT_DIES-1:0] retired_mask,
    input  wire [     `BFT_SBS-1:0] retired_sbs,
    input  wire                     pool_change,
    output wire [             17:0] pool_bad_blocks
);

  localparam SBS = `BFT_SBS;
  localparam MW = `BFT_BADMAP_W;
  localparam UW = `BFT_SB_W + 9;

  reg  [SBS-1:0] live_reg;

  // factory marks wait in a short queue
  wire           factory_valid;
  wire           factory_ready;
  wire [ UW-1:0] factory_data;
  wire           factory_in_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    3:0] factory_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bft_fifo #(
      .WIDTH(UW),
      .DEPTH(8)
  ) u_factory (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(wr_valid && live),
      .s_ready(factory_in_ready),
      .s_data ({wr_sb, wr_index, wr_bad}),
      .m_valid(factory_valid),
      .m_ready(factory_ready),
      .m_data (factory_data),
      .count  (factory_count)
  );

  assign wr_overflow = wr_valid && live && !factory_in_ready;

  // -------------------------------------------------------------------------
  // Update engine: the row is read in the cycle the update is taken, lands the cycle
  // after and is written then, or later if bft_alloc holds the port
  // -------------------------------------------------------------------------
  reg                  upd_valid_reg;
  reg                  upd_land_reg;
  reg  [`BFT_SB_W-1:0] upd_sb_reg;
  reg  [          7:0] upd_index_reg;
  reg                  upd_bad_reg;
  reg                  upd_or_reg;
  reg  [       MW-1:0] upd_map_reg;
  reg  [       MW-1:0] upd_row_reg;

  wire                 engine_free = !upd_valid_reg && !rd_valid;
  assign factory_ready = engine_free;
  assign mark_ready    = engine_free && !factory_valid && live;
  assign ld_ready      = engine_free && !factory_valid && !mark_valid && live;
  wire load_factory = factory_valid && factory_ready;
  wire load_mark = mark_valid && mark_ready;
  wire load_row = ld_valid && ld_ready;
  wire load = load_factory || load_mark || load_row;
  wire [`BFT_SB_W-1:0] load_sb = load_factory ? factory_data[UW-1:9] : load_mark ? mark_sb : ld_sb;

  // one port: alloc's read first, then the engine, then internal reads
  wire upd_write = upd_valid_reg && !rd_valid;
  assign ird_ready = engine_free && !factory_valid && !mark_valid && !ld_valid;
  wire                 ird_go = ird_valid && ird_ready;
  wire                 count_go;
  wire [`BFT_SB_W-1:0] count_sb;

  wire                 ram_en = rd_valid || load || upd_write || ird_go || count_go;
  reg  [`BFT_SB_W-1:0] ram_addr;
  always @(*) begin
    if (rd_valid) ram_addr = rd_sb;
    else if (upd_valid_reg) ram_addr = upd_sb_reg;
    else if (load) ram_addr = load_sb;
    else if (ird_valid) ram_addr = ird_sb;
    else ram_addr = count_sb;
  end

  wire [MW-1:0] ram_rdata;
  reg  [MW-1:0] ram_wdata;

  bft_ram_1p #(
      .WIDTH(MW),
      .DEPTH(SBS)
  ) u_maps (
      .clk  (clk),
      .en   (ram_en),
      .we   (upd_write),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // -------------------------------------------------------------------------
  // Read result with a pending update applied
  // -------------------------------------------------------------------------
  // The read address is kept and its live bit looked up in the next cycle, which keeps the
  // 1,024-way live mux off the address path. No row is written in the cycle of a read, so the
  // bit is the same then.
  reg  [`BFT_SB_W-1:0] out_addr_reg;
  reg                  out_fwd_reg;
  reg                  out_or_reg;
  reg  [          7:0] out_index_reg;
  reg                  out_bad_reg;
  wire                 read_now = ram_en && !upd_write;

  always @(posedge clk) begin
    if (read_now) begin
      out_addr_reg  <= ram_addr;
      out_fwd_reg   <= upd_valid_reg && (upd_sb_reg == ram_addr);
      out_or_reg    <= upd_or_reg;
      out_index_reg <= upd_index_reg;
      out_bad_reg   <= upd_bad_reg;
    end
  end

  reg [MW-1:0] read_row;
  always @(*) begin
    read_row = live_reg[out_addr_reg] ? ram_rdata : {MW{1'b0}};
    // a pending row load holds its map until it is written, so it can be ORed in here
    if (out_fwd_reg && out_or_reg) read_row = read_row | upd_map_reg;
    else if (out_fwd_reg) read_row[out_index_reg] = out_bad_reg;
  end

  assign rd_map = read_row;

  // the engine's own row, with its update applied
  reg [MW-1:0] land_row;
  always @(*) begin
    land_row = read_row;
    if (upd_or_reg) land_row = read_row | upd_map_reg;
    else land_row[upd_index_reg] = upd_bad_reg;
    ram_wdata = upd_land_reg ? land_row : upd_row_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      upd_valid_reg <= 1'b0;
      upd_land_reg  <= 1'b0;
      live_reg      <= {SBS{1'b0}};
    end else begin
      if (load) begin
        upd_valid_reg <= 1'b1;
        upd_land_reg  <= 1'b1;
      end else if (upd_write) begin
        upd_valid_reg <= 1'b0;
        upd_land_reg  <= 1'b0;
      end else begin
        upd_land_reg <= 1'b0;
      end
      if (upd_write) live_reg[upd_sb_reg] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (load_factory) begin
      upd_sb_reg    <= factory_data[UW-1:9];
      upd_index_reg <= factory_data[8:1];
      upd_bad_reg   <= factory_data[0];
      upd_or_reg    <= 1'b0;
    end else if (load_mark) begin
      upd_sb_reg    <= mark_sb;
      upd_index_reg <= mark_index;
      upd_bad_reg   <= 1'b1;
      upd_or_reg    <= 1'b0;
    end else if (load_row) begin
      upd_sb_reg  <= ld_sb;
      upd_or_reg  <= 1'b1;
      upd_map_reg <= ld_map;
    end
    if (upd_land_reg) upd_row_reg <= land_row;
  end

  // -------------------------------------------------------------------------
  // Pool bad-block count
  // -------------------------------------------------------------------------
  reg  [      MW-1:0] service_next;
  integer d;
  integer q;
  always @(*) begin
    for (d = 0; d < `BFT_DIES; d = d + 1) begin
      for (q = 0; q < 4; q = q + 1)
        service_next[d*4+q] = (d < geom_dies) && !retired_mask[d] && (q < geom_planes);
    end
  end

  reg  [      MW-1:0] service_reg;
  reg  [        10:0] blocks_reg;
  reg                 dirty_reg;
  reg                 run_reg;
  reg  [        10:0] scan_sb_reg;
  reg                 cap_reg;
  reg                 parts_valid_reg;
  reg                 row_valid_reg;
  reg  [         4:0] part_reg      [0:15];
  reg  [         8:0] row_bad_reg;
  reg  [        17:0] total_reg;
  reg  [        17:0] pool_bad_reg;

  wire                scan_end = scan_sb_reg >= blocks_reg;
  wire                scan_skip = retired_sbs[scan_sb_reg[`BFT_SB_W-1:0]];
  wire                scan_want = run_reg && !scan_end && !scan_skip;
  wire                drained = !cap_reg && !parts_valid_reg && !row_valid_reg;
  wire                changed = upd_write || pool_change || (service_next != service_reg) ||
                                (geom_blocks != blocks_reg);

  // the count reads go last on the port
  assign count_go = scan_want && engine_free && !factory_valid && !mark_valid && !ld_valid &&
                    !ird_valid;
  assign count_sb = scan_sb_reg[`BFT_SB_W-1:0];

  reg  [         4:0] part_next     [0:15];
  reg  [         8:0] row_next;
  integer p;
  integer b;
  always @(*) begin
    for (p = 0; p < 16; p = p + 1) begin
      part_next[p] = 5'd0;
      for (b = 0; b < 16; b = b + 1)
        part_next[p] = part_next[p] + {4'd0, read_row[p*16+b] && service_reg[p*16+b]};
    end
    row_next = 9'd0;
    for (p = 0; p < 16; p = p + 1) row_next = row_next + {4'd0, part_reg[p]};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      service_reg     <= {MW{1'b0}};
      blocks_reg      <= 11'd0;
      dirty_reg       <= 1'b1;
      run_reg         <= 1'b0;
      scan_sb_reg     <= 11'd1;
      cap_reg         <= 1'b0;
      parts_valid_reg <= 1'b0;
      row_valid_reg   <= 1'b0;
      total_reg       <= 18'd0;
      pool_bad_reg    <= 18'd0;
    end else begin
      service_reg     <= service_next;
      blocks_reg      <= geom_blocks;
      cap_reg         <= count_go;
      parts_valid_reg <= cap_reg;
      row_valid_reg   <= parts_valid_reg;
      if (row_valid_reg) total_reg <= total_reg + {9'd0, row_bad_reg};

      // A pass that saw a change is thrown away and the next one starts at once, so the
      // published count always comes from one consistent state.
      if (!run_reg && dirty_reg) begin
        run_reg     <= 1'b1;
        dirty_reg   <= changed;
        scan_sb_reg <= 11'd1;
        total_reg   <= 18'd0;
      end else begin
        if (changed) dirty_reg <= 1'b1;
        if (run_reg && !scan_end && (scan_skip || count_go)) scan_sb_reg <= scan_sb_reg + 11'd1;
        if (run_reg && scan_end && drained) begin
          run_reg <= 1'b0;
          if (!dirty_reg && !changed) pool_bad_reg <= total_reg;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (cap_reg) begin
      for (p = 0; p < 16; p = p + 1) part_reg[p] <= part_next[p];
    end
    if (parts_valid_reg) row_bad_reg <= row_next;
  end

  assign pool_bad_blocks = pool_bad_reg;

endmodule
