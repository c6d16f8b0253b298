// Namespace and extent tables of the config unit, in two banks, and the
// translation pipeline that reads them. A request reads the namespace entry of
// its bank from flops and the extents of its first and last LBA from two
// copies of the extent RAM, and its answer leaves two cycles later from
// registers. The control side writes extent entries, builds one namespace
// entry in the inactive bank, and copies the active bank's namespace table
// over the inactive one after a flip. A third copy of each bank's extent RAM
// serves the snapshot port, so snapshot reads never meet a translation.
`include "bft_defs.vh"

module bft_cfg_tables (
    input wire clk,
    input wire rst_n,

    // translation
    input  wire                  xlat_valid,
    input  wire                  xlat_bank,
    input  wire [ `BFT_NS_W-1:0] xlat_ns,
    input  wire [`BFT_LBA_W-1:0] xlat_lba_first,
    input  wire [`BFT_LBA_W-1:0] xlat_lba_last,
    output reg                   xlat_rsp_valid,
    output reg  [           3:0] xlat_rsp_status,
    output reg  [`BFT_GMI_W-1:0] xlat_rsp_gmi_first,
    output reg  [`BFT_GMI_W-1:0] xlat_rsp_gmi_last,

    // namespace query of the control side, combinational
    input  wire                 query_bank,
    input  wire [`BFT_NS_W-1:0] query_ns,
    output wire                 query_active,

    // extent entry write, to the banks in the mask
    input wire                     ext_wr_valid,
    input wire [              1:0] ext_wr_banks,
    input wire [`BFT_EXTENT_W-1:0] ext_wr_index,
    input wire [`BFT_EXTENT_W-1:0] ext_wr_extent,

    // namespace entry build in one bank
    input wire                     build_valid,
    input wire                     build_bank,
    input wire [    `BFT_NS_W-1:0] build_ns,
    input wire                     build_active,
    input wire [   `BFT_LBA_W-1:0] build_size,
    input wire [`BFT_EXTENT_W-1:0] build_base,
    input wire [  `BFT_EXTENT_W:0] build_count,

    // copy of the namespace table from bank sync_from to the other bank
    input wire sync_valid,
    input wire sync_from,

    // snapshot reads of one bank: namespace entry now, extent entry next cycle
    input  wire                     snap_bank,
    input  wire [    `BFT_NS_W-1:0] snap_ns,
    output wire [             63:0] snap_ns_entry,
    input  wire                     snap_rd_en,
    input  wire [`BFT_EXTENT_W-1:0] snap_rd_index,
    output wire [`BFT_EXTENT_W-1:0] snap_rd_extent
);

  localparam NS = `BFT_NAMESPACES;
  localparam ENTRIES = 2 * NS;
  localparam EXT_W = `BFT_EXTENT_W;
  localparam SHIFT = `BFT_EXTENT_SHIFT;

  // namespace table, entry {bank, ns}
  reg [ENTRIES-1:0] ns_active_reg;
  reg [`BFT_LBA_W-1:0] ns_size_reg[0:ENTRIES-1];
  reg [EXT_W-1:0] ns_base_reg[0:ENTRIES-1];
  reg [EXT_W:0] ns_count_reg[0:ENTRIES-1];

  integer i;
  always @(posedge clk) begin
    if (!rst_n) begin
      ns_active_reg <= {ENTRIES{1'b0}};
      for (i = 0; i < ENTRIES; i = i + 1) begin
        ns_size_reg[i]  <= {`BFT_LBA_W{1'b0}};
        ns_base_reg[i]  <= {EXT_W{1'b0}};
        ns_count_reg[i] <= {(EXT_W + 1) {1'b0}};
      end
    end else if (sync_valid) begin
      for (i = 0; i < NS; i = i + 1) begin
        ns_active_reg[{
          !sync_from, i[`BFT_NS_W-1:0]
        }] <= ns_active_reg[{
          sync_from, i[`BFT_NS_W-1:0]
        }];
        ns_size_reg[{!sync_from, i[`BFT_NS_W-1:0]}] <= ns_size_reg[{sync_from, i[`BFT_NS_W-1:0]}];
        ns_base_reg[{!sync_from, i[`BFT_NS_W-1:0]}] <= ns_base_reg[{sync_from, i[`BFT_NS_W-1:0]}];
        ns_count_reg[{!sync_from, i[`BFT_NS_W-1:0]}] <= ns_count_reg[{sync_from, i[`BFT_NS_W-1:0]}];
      end
    end else if (build_valid) begin
      ns_active_reg[{build_bank, build_ns}] <= build_active;
      ns_size_reg[{build_bank, build_ns}]   <= build_size;
      ns_base_reg[{build_bank, build_ns}]   <= build_base;
      ns_count_reg[{build_bank, build_ns}]  <= build_count;
    end
  end

  assign query_active = ns_active_reg[{query_bank, query_ns}];

  // snapshot entry {active, count, base, size}
  wire [`BFT_NS_W:0] snap_sel = {snap_bank, snap_ns};
  assign snap_ns_entry = {
    ns_active_reg[snap_sel],
    7'd0,
    ns_count_reg[snap_sel],
    1'b0,
    ns_base_reg[snap_sel],
    ns_size_reg[snap_sel]
  };

  // stage 0: namespace entry and extent addresses
  wire [`BFT_NS_W:0] sel = {xlat_bank, xlat_ns};
  wire [EXT_W-1:0] sel_base = ns_base_reg[sel];
  wire [EXT_W-1:0] index_first = sel_base + xlat_lba_first[SHIFT+EXT_W-1:SHIFT];
  wire [EXT_W-1:0] index_last = sel_base + xlat_lba_last[SHIFT+EXT_W-1:SHIFT];

  // extent RAMs: one copy per bank for each end of the range
  wire [EXT_W-1:0] ext_first_b0;
  wire [EXT_W-1:0] ext_last_b0;
  wire [EXT_W-1:0] ext_first_b1;
  wire [EXT_W-1:0] ext_last_b1;
  wire wr_b0 = ext_wr_valid && ext_wr_banks[0];
  wire wr_b1 = ext_wr_valid && ext_wr_banks[1];

  bft_ram_1r1w #(
      .WIDTH(EXT_W),
      .DEPTH(`BFT_EXTENTS)
  ) u_ext_first_b0 (
      .clk    (clk),
      .rd_en  (xlat_valid),
      .rd_addr(index_first),
      .rd_data(ext_first_b0),
      .wr_en  (wr_b0),
      .wr_addr(ext_wr_index),
      .wr_data(ext_wr_extent)
  );

  bft_ram_1r1w #(
      .WIDTH(EXT_W),
      .DEPTH(`BFT_EXTENTS)
  ) u_ext_last_b0 (
      .clk    (clk),
      .rd_en  (xlat_valid),
      .rd_addr(index_last),
      .rd_data(ext_last_b0),
      .wr_en  (wr_b0),
      .wr_addr(ext_wr_index),
      .wr_data(ext_wr_extent)
  );

  bft_ram_1r1w #(
      .WIDTH(EXT_W),
      .DEPTH(`BFT_EXTENTS)
  ) u_ext_first_b1 (
      .clk    (clk),
      .rd_en  (xlat_valid),
      .rd_addr(index_first),
      .rd_data(ext_first_b1),
      .wr_en  (wr_b1),
      .wr_addr(ext_wr_index),
      .wr_data(ext_wr_extent)
  );

  bft_ram_1r1w #(
      .WIDTH(EXT_W),
      .DEPTH(`BFT_EXTENTS)
  ) u_ext_last_b1 (
      .clk    (clk),
      .rd_en  (xlat_valid),
      .rd_addr(index_last),
      .rd_data(ext_last_b1),
      .wr_en  (wr_b1),
      .wr_addr(ext_wr_index),
      .wr_data(ext_wr_extent)
  );

  // snapshot copies
  wire [EXT_W-1:0] snap_b0;
  wire [EXT_W-1:0] snap_b1;
  reg              snap_bank_reg;

  bft_ram_1r1w #(
      .WIDTH(EXT_W),
      .DEPTH(`BFT_EXTENTS)
  ) u_ext_snap_b0 (
      .clk    (clk),
      .rd_en  (snap_rd_en),
      .rd_addr(snap_rd_index),
      .rd_data(snap_b0),
      .wr_en  (wr_b0),
      .wr_addr(ext_wr_index),
      .wr_data(ext_wr_extent)
  );

  bft_ram_1r1w #(
      .WIDTH(EXT_W),
      .DEPTH(`BFT_EXTENTS)
  ) u_ext_snap_b1 (
      .clk    (clk),
      .rd_en  (snap_rd_en),
      .rd_addr(snap_rd_index),
      .rd_data(snap_b1),
      .wr_en  (wr_b1),
      .wr_addr(ext_wr_index),
      .wr_data(ext_wr_extent)
  );

  always @(posedge clk) begin
    if (snap_rd_en) snap_bank_reg <= snap_bank;
  end

  assign snap_rd_extent = snap_bank_reg ? snap_b1 : snap_b0;

  // stage 1 registers
  reg                  s1_valid_reg;
  reg                  s1_bank_reg;
  reg                  s1_active_reg;
  reg [`BFT_LBA_W-1:0] s1_size_reg;
  reg [`BFT_LBA_W-1:0] s1_first_reg;
  reg [`BFT_LBA_W-1:0] s1_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= xlat_valid;
    end
  end

  always @(posedge clk) begin
    s1_bank_reg   <= xlat_bank;
    s1_active_reg <= ns_active_reg[sel];
    s1_size_reg   <= ns_size_reg[sel];
    s1_first_reg  <= xlat_lba_first;
    s1_last_reg   <= xlat_lba_last;
  end

  // stage 1: bounds and GMIs
  wire [EXT_W-1:0] ext_first = s1_bank_reg ? ext_first_b1 : ext_first_b0;
  wire [EXT_W-1:0] ext_last = s1_bank_reg ? ext_last_b1 : ext_last_b0;
  wire past_end = (s1_last_reg >= s1_size_reg);
  wire reversed = (s1_last_reg < s1_first_reg);
  reg [3:0] status_next;

  always @(*) begin
    if (!s1_active_reg) status_next = `BFT_ST_NS_INACTIVE;
    else if (past_end || reversed) status_next = `BFT_ST_LBA_RANGE;
    else status_next = `BFT_ST_OK;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      xlat_rsp_valid     <= 1'b0;
      xlat_rsp_status    <= `BFT_ST_OK;
      xlat_rsp_gmi_first <= {`BFT_GMI_W{1'b0}};
      xlat_rsp_gmi_last  <= {`BFT_GMI_W{1'b0}};
    end else begin
      xlat_rsp_valid     <= s1_valid_reg;
      xlat_rsp_status    <= status_next;
      xlat_rsp_gmi_first <= {ext_first, s1_first_reg[SHIFT-1:0]};
      xlat_rsp_gmi_last  <= {ext_last, s1_last_reg[SHIFT-1:0]};
    end
  end

endmodule
