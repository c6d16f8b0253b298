// Namespace and extent tables of the config unit, in two banks, and the
// translation pipeline that reads them. A request reads the namespace entry of
// its bank from flops and registers the extent indexes of its first and last
// LBA, which read two copies of the extent RAM in the next cycle, so its answer
// leaves two cycles after the request with the extents straight from the RAM
// outputs. The control side writes extent entries, builds one namespace
// entry in one or both banks, and copies the active bank's namespace table
// over the inactive one after a flip. Extent entries are always written to
// both banks, so the banks differ only in their namespace tables. A third copy
// of each bank's extent RAM serves the control side and the snapshot port, so
// those reads never meet a translation.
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
    output wire [`BFT_GMI_W-1:0] xlat_rsp_gmi_first,
    output wire [`BFT_GMI_W-1:0] xlat_rsp_gmi_last,

    // namespace query of the control side, combinational
    input  wire                     query_bank,
    input  wire [    `BFT_NS_W-1:0] query_ns,
    output wire                     query_active,
    output wire                     query_unmap,
    output wire [   `BFT_LBA_W-1:0] query_size,
    output wire [`BFT_EXTENT_W-1:0] query_base,
    output wire [  `BFT_EXTENT_W:0] query_count,
    output wire [   `BFT_LBA_W-1:0] query_end,

    // namespace query of the unmap sequencer, combinational
    input  wire [      `BFT_NS_W-1:0] seq_ns,
    output wire [     `BFT_LBA_W-1:0] seq_size,
    output wire [  `BFT_EXTENT_W-1:0] seq_base,
    output wire [     `BFT_LBA_W-1:0] seq_end,
    output wire [`BFT_NAMESPACES-1:0] unmap_pending,
    output wire [`BFT_NAMESPACES-1:0] active_all,

    // namespace query of a compaction walk, combinational
    input  wire [    `BFT_NS_W-1:0] pack_ns,
    output wire                     pack_active,
    output wire [   `BFT_LBA_W-1:0] pack_size,
    output wire [`BFT_EXTENT_W-1:0] pack_base,
    output wire [  `BFT_EXTENT_W:0] pack_count,

    // is extent table entry ref_index inside the list of any namespace
    input  wire [`BFT_EXTENT_W-1:0] ref_index,
    output wire                     ref_hit,

    // every namespace entry of both banks cleared (format)
    input wire clear_all,

    // extent entry write, to the banks in the mask
    input wire                     ext_wr_valid,
    input wire [              1:0] ext_wr_banks,
    input wire [`BFT_EXTENT_W-1:0] ext_wr_index,
    input wire [`BFT_EXTENT_W-1:0] ext_wr_extent,

    // namespace entry build in the banks of the mask; the unmapping end is
    // written only with build_end_en
    input wire                     build_valid,
    input wire [              1:0] build_banks,
    input wire [    `BFT_NS_W-1:0] build_ns,
    input wire                     build_active,
    input wire [   `BFT_LBA_W-1:0] build_size,
    input wire [`BFT_EXTENT_W-1:0] build_base,
    input wire [  `BFT_EXTENT_W:0] build_count,
    input wire                     build_end_en,
    input wire [   `BFT_LBA_W-1:0] build_end,

    // copy of the namespace table from bank sync_from to the other bank
    input wire sync_valid,
    input wire sync_from,

    // snapshot reads of one bank: namespace entry now, extent entry next cycle
    input  wire                     snap_bank,
    input  wire [    `BFT_NS_W-1:0] snap_ns,
    output wire [             63:0] snap_ns_entry,
    output wire [   `BFT_LBA_W-1:0] snap_ns_end,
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

  // unmapping range [size, end) of a shrunk or deleted namespace, flagged
  reg [ENTRIES-1:0] ns_unmap_reg;
  reg [`BFT_LBA_W-1:0] ns_end_reg[0:ENTRIES-1];

  integer i;
  integer bank_index;
  always @(posedge clk) begin
    if (!rst_n) begin
      ns_active_reg <= {ENTRIES{1'b0}};
      ns_unmap_reg  <= {ENTRIES{1'b0}};
      for (i = 0; i < ENTRIES; i = i + 1) begin
        ns_size_reg[i]  <= {`BFT_LBA_W{1'b0}};
        ns_base_reg[i]  <= {EXT_W{1'b0}};
        ns_count_reg[i] <= {(EXT_W + 1) {1'b0}};
        ns_end_reg[i]   <= {`BFT_LBA_W{1'b0}};
      end
    end else if (clear_all) begin
      ns_active_reg <= {ENTRIES{1'b0}};
      ns_unmap_reg  <= {ENTRIES{1'b0}};
      for (i = 0; i < ENTRIES; i = i + 1) begin
        ns_size_reg[i]  <= {`BFT_LBA_W{1'b0}};
        ns_base_reg[i]  <= {EXT_W{1'b0}};
        ns_count_reg[i] <= {(EXT_W + 1) {1'b0}};
        ns_end_reg[i]   <= {`BFT_LBA_W{1'b0}};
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
        ns_unmap_reg[{!sync_from, i[`BFT_NS_W-1:0]}] <= ns_unmap_reg[{sync_from, i[`BFT_NS_W-1:0]}];
        ns_end_reg[{!sync_from, i[`BFT_NS_W-1:0]}] <= ns_end_reg[{sync_from, i[`BFT_NS_W-1:0]}];
      end
    end else if (build_valid) begin
      for (bank_index = 0; bank_index < 2; bank_index = bank_index + 1) begin
        if (build_banks[bank_index]) begin
          ns_active_reg[{bank_index[0], build_ns}] <= build_active;
          ns_size_reg[{bank_index[0], build_ns}]   <= build_size;
          ns_base_reg[{bank_index[0], build_ns}]   <= build_base;
          ns_count_reg[{bank_index[0], build_ns}]  <= build_count;
          if (build_end_en) begin
            ns_unmap_reg[{bank_index[0], build_ns}] <= (build_end != {`BFT_LBA_W{1'b0}});
            ns_end_reg[{bank_index[0], build_ns}]   <= build_end;
          end
        end
      end
    end
  end

  wire [`BFT_NS_W:0] query_sel = {query_bank, query_ns};
  assign query_active = ns_active_reg[query_sel];
  assign query_unmap  = ns_unmap_reg[query_sel];
  assign query_size   = ns_size_reg[query_sel];
  assign query_base   = ns_base_reg[query_sel];
  assign query_count  = ns_count_reg[query_sel];
  assign query_end    = ns_end_reg[query_sel];

  // the sequencer reads the bank of the control query, which is the active one
  wire [`BFT_NS_W:0] seq_sel = {query_bank, seq_ns};
  assign seq_size = ns_size_reg[seq_sel];
  assign seq_base = ns_base_reg[seq_sel];
  assign seq_end  = ns_end_reg[seq_sel];
  wire [`BFT_NS_W:0] pack_sel = {query_bank, pack_ns};
  assign pack_active = ns_active_reg[pack_sel];
  assign pack_size = ns_size_reg[pack_sel];
  assign pack_base = ns_base_reg[pack_sel];
  assign pack_count = ns_count_reg[pack_sel];

  assign unmap_pending = query_bank ? ns_unmap_reg[ENTRIES-1:NS] : ns_unmap_reg[NS-1:0];
  assign active_all = query_bank ? ns_active_reg[ENTRIES-1:NS] : ns_active_reg[NS-1:0];

  // Entry ownership, for the free map rebuilt by snapshot loads. Loads run
  // only with the banks in step (no sync pending, no build open), so bank 0
  // stands for both and the bank select stays off these 32 comparators.
  reg [NS-1:0] ref_in;
  reg [EXT_W:0] ref_offset;
  integer r;
  always @(*) begin
    for (r = 0; r < NS; r = r + 1) begin
      ref_offset = {1'b0, ref_index} - {1'b0, ns_base_reg[{1'b0, r[`BFT_NS_W-1:0]}]};
      ref_in[r]  = (ref_offset < ns_count_reg[{1'b0, r[`BFT_NS_W-1:0]}]);
    end
  end
  assign ref_hit = |ref_in;

  // snapshot entry {active, count, base, size}
  wire [`BFT_NS_W:0] snap_sel = {snap_bank, snap_ns};
  assign snap_ns_end = ns_end_reg[snap_sel];
  assign snap_ns_entry = {
    ns_active_reg[snap_sel],
    ns_unmap_reg[snap_sel],
    6'd0,
    ns_count_reg[snap_sel],
    1'b0,
    ns_base_reg[snap_sel],
    ns_size_reg[snap_sel]
  };

  // Stage 0: namespace entry and extent indexes. Each bank gets its indexes
  // from its own base, so the bank select waits for the RAM outputs. The
  // indexes go into registers, so the late request inputs, the namespace
  // select and the add never share a cycle with the macro address pins.
  wire [   `BFT_NS_W:0] sel = {xlat_bank, xlat_ns};
  wire [     EXT_W-1:0] base_b0 = ns_base_reg[{1'b0, xlat_ns}];
  wire [     EXT_W-1:0] base_b1 = ns_base_reg[{1'b1, xlat_ns}];
  wire [     EXT_W-1:0] lba_first_hi = xlat_lba_first[SHIFT+EXT_W-1:SHIFT];
  wire [     EXT_W-1:0] lba_last_hi = xlat_lba_last[SHIFT+EXT_W-1:SHIFT];

  // stage 1 registers: the request and its namespace entry
  reg                   s1_valid_reg;
  reg                   s1_bank_reg;
  reg                   s1_active_reg;
  reg  [`BFT_LBA_W-1:0] s1_size_reg;
  reg  [`BFT_LBA_W-1:0] s1_first_reg;
  reg  [`BFT_LBA_W-1:0] s1_last_reg;

  reg  [     EXT_W-1:0] index_first_b0_reg;
  reg  [     EXT_W-1:0] index_last_b0_reg;
  reg  [     EXT_W-1:0] index_first_b1_reg;
  reg  [     EXT_W-1:0] index_last_b1_reg;

  always @(posedge clk) begin
    index_first_b0_reg <= base_b0 + lba_first_hi;
    index_last_b0_reg  <= base_b0 + lba_last_hi;
    index_first_b1_reg <= base_b1 + lba_first_hi;
    index_last_b1_reg  <= base_b1 + lba_last_hi;
  end

  // extent RAMs: one copy per bank for each end of the range
  wire [EXT_W-1:0] ext_first_b0;
  wire [EXT_W-1:0] ext_last_b0;
  wire [EXT_W-1:0] ext_first_b1;
  wire [EXT_W-1:0] ext_last_b1;

  // Extent writes reach the RAMs a cycle late, from one register per bank,
  // because a write fans out to 48 macros. No reader needs an entry in the
  // cycle after its write: translations read only lists that a commit has
  // published, and the walks never read an entry they have just written.
  reg wr_b0;
  reg wr_b1;
  reg [EXT_W-1:0] wr_index_b0_reg;
  reg [EXT_W-1:0] wr_index_b1_reg;
  reg [EXT_W-1:0] wr_extent_b0_reg;
  reg [EXT_W-1:0] wr_extent_b1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_b0 <= 1'b0;
      wr_b1 <= 1'b0;
    end else begin
      wr_b0 <= ext_wr_valid && ext_wr_banks[0];
      wr_b1 <= ext_wr_valid && ext_wr_banks[1];
    end
  end

  always @(posedge clk) begin
    if (ext_wr_valid && ext_wr_banks[0]) begin
      wr_index_b0_reg  <= ext_wr_index;
      wr_extent_b0_reg <= ext_wr_extent;
    end
    if (ext_wr_valid && ext_wr_banks[1]) begin
      wr_index_b1_reg  <= ext_wr_index;
      wr_extent_b1_reg <= ext_wr_extent;
    end
  end

  bft_ram_1r1w #(
      .WIDTH(EXT_W),
      .DEPTH(`BFT_EXTENTS)
  ) u_ext_first_b0 (
      .clk    (clk),
      .rd_en  (s1_valid_reg),
      .rd_addr(index_first_b0_reg),
      .rd_data(ext_first_b0),
      .wr_en  (wr_b0),
      .wr_addr(wr_index_b0_reg),
      .wr_data(wr_extent_b0_reg)
  );

  bft_ram_1r1w #(
      .WIDTH(EXT_W),
      .DEPTH(`BFT_EXTENTS)
  ) u_ext_last_b0 (
      .clk    (clk),
      .rd_en  (s1_valid_reg),
      .rd_addr(index_last_b0_reg),
      .rd_data(ext_last_b0),
      .wr_en  (wr_b0),
      .wr_addr(wr_index_b0_reg),
      .wr_data(wr_extent_b0_reg)
  );

  bft_ram_1r1w #(
      .WIDTH(EXT_W),
      .DEPTH(`BFT_EXTENTS)
  ) u_ext_first_b1 (
      .clk    (clk),
      .rd_en  (s1_valid_reg),
      .rd_addr(index_first_b1_reg),
      .rd_data(ext_first_b1),
      .wr_en  (wr_b1),
      .wr_addr(wr_index_b1_reg),
      .wr_data(wr_extent_b1_reg)
  );

  bft_ram_1r1w #(
      .WIDTH(EXT_W),
      .DEPTH(`BFT_EXTENTS)
  ) u_ext_last_b1 (
      .clk    (clk),
      .rd_en  (s1_valid_reg),
      .rd_addr(index_last_b1_reg),
      .rd_data(ext_last_b1),
      .wr_en  (wr_b1),
      .wr_addr(wr_index_b1_reg),
      .wr_data(wr_extent_b1_reg)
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
      .wr_addr(wr_index_b0_reg),
      .wr_data(wr_extent_b0_reg)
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
      .wr_addr(wr_index_b1_reg),
      .wr_data(wr_extent_b1_reg)
  );

  always @(posedge clk) begin
    if (snap_rd_en) snap_bank_reg <= snap_bank;
  end

  assign snap_rd_extent = snap_bank_reg ? snap_b1 : snap_b0;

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

  // stage 1: bounds
  wire past_end = (s1_last_reg >= s1_size_reg);
  wire reversed = (s1_last_reg < s1_first_reg);
  reg [3:0] status_next;

  always @(*) begin
    if (!s1_active_reg) status_next = `BFT_ST_NS_INACTIVE;
    else if (past_end || reversed) status_next = `BFT_ST_LBA_RANGE;
    else status_next = `BFT_ST_OK;
  end

  reg s2_bank_reg;
  reg [SHIFT-1:0] s2_first_reg;
  reg [SHIFT-1:0] s2_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      xlat_rsp_valid  <= 1'b0;
      xlat_rsp_status <= `BFT_ST_OK;
    end else begin
      xlat_rsp_valid  <= s1_valid_reg;
      xlat_rsp_status <= status_next;
    end
  end

  always @(posedge clk) begin
    s2_bank_reg  <= s1_bank_reg;
    s2_first_reg <= s1_first_reg[SHIFT-1:0];
    s2_last_reg  <= s1_last_reg[SHIFT-1:0];
  end

  // stage 2: the extents leave from the RAM outputs through the bank select
  wire [EXT_W-1:0] ext_first = s2_bank_reg ? ext_first_b1 : ext_first_b0;
  wire [EXT_W-1:0] ext_last = s2_bank_reg ? ext_last_b1 : ext_last_b0;

  assign xlat_rsp_gmi_first = {ext_first, s2_first_reg};
  assign xlat_rsp_gmi_last  = {ext_last, s2_last_reg};

endmodule
