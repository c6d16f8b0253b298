// Allocator placement stage 1: the unit picked by the contexts is registered here and written to
// the group table, the unit table and the P2L log in the next cycle, where the last unit of a group
// also writes the group header.
`include "bft_defs.vh"

module bft_alloc_place #(
    parameter HDR_W  = 111,
    parameter UNIT_W = 78
) (
    input  wire                     clk,
    input  wire                     rst_n,
    // the unit placed this cycle
    input  wire                     go,
    input  wire [   `BFT_OSB_W-1:0] sel_osb,
    input  wire [              1:0] sel_kind,
    input  wire [  `BFT_SLOT_W-1:0] sel_slot,
    input  wire [   `BFT_GMI_W-1:0] sel_gmi,
    input  wire [`BFT_HANDLE_W-1:0] sel_ref,
    input  wire [              7:0] sel_id,
    input  wire                     sel_copy,
    input  wire [  `BFT_PCLS_W-1:0] sel_class,
    input  wire                     sel_mark,
    input  wire                     sel_place,
    input  wire                     sel_beat_end,
    input  wire                     sel_sum_first,
    input  wire                     sel_sum_short,
    input  wire                     sb_full,
    input  wire                     new_urgent,
    input  wire [              4:0] new_mjcnt,
    input  wire [             31:0] new_posfirst,
    input  wire                     new_copies,
    input  wire [             31:0] new_orig,
    input  wire [   `BFT_DIE_W-1:0] cur_die,
    input  wire [ `BFT_PLANE_W-1:0] cur_plane,
    input  wire [  `BFT_UNIT_W-1:0] cur_unit,
    input  wire [  `BFT_PAGE_W-1:0] cur_page,
    input  wire [  `BFT_PLANES-1:0] cur_pmask,
    input  wire [    `BFT_SB_W-1:0] cur_sb,
    input  wire [ `BFT_GROUP_W-1:0] cur_grp,
    input  wire [              3:0] cur_trk,
    input  wire                     cur_copy,
    input  wire                     cur_completes,
    input  wire [             31:0] mj_next_pos,
    input  wire                     cp_last,
    input  wire [              3:0] cp_gen,
    // stage 1
    output reg                      p1_valid_reg,
    output reg  [   `BFT_OSB_W-1:0] p1_osb_reg,
    output reg  [ `BFT_GROUP_W-1:0] p1_grp_reg,
    output reg  [   `BFT_DIE_W-1:0] p1_die_reg,
    output reg  [ `BFT_PLANE_W-1:0] p1_plane_reg,
    output reg  [  `BFT_UNIT_W-1:0] p1_unit_reg,
    output reg  [  `BFT_PAGE_W-1:0] p1_page_reg,
    output reg  [    `BFT_SB_W-1:0] p1_sb_reg,
    output reg  [`BFT_HANDLE_W-1:0] p1_ref_reg,
    output reg  [              7:0] p1_id_reg,
    output reg                      p1_beat_end_reg,
    output reg                      p1_sb_full_reg,
    output reg  [              3:0] p1_trk_reg,
    output reg  [  `BFT_PCLS_W-1:0] p1_class_reg,
    output reg  [  `BFT_PLANES-1:0] p1_pmask_reg,
    output reg                      p1_urgent_reg,
    output reg  [              4:0] p1_mjcnt_reg,
    output reg  [             31:0] p1_posfirst_reg,
    output reg  [             31:0] p1_pos_reg,
    output reg                      p1_copy_reg,
    output reg                      p1_last_reg,
    output reg  [              3:0] p1_gen_reg,
    output reg                      p1_area_copy_reg,
    output reg                      p1_place_reg,
    output reg                      p1_sum_first_reg,
    output reg                      p1_sum_short_reg,
    output wire [   `BFT_PUA_W-1:0] p1_pua,
    output wire                     p1_mj,
    output wire                     p1_table,
    output wire                     p1_issue,
    output reg  [             31:0] p1_p2l_entry,
    // group table, unit table and group headers
    input  wire [ `BFT_GROUP_W-1:0] gt_rd_group,
    input  wire [ `BFT_GUNIT_W-1:0] gt_rd_index,
    output wire [`BFT_HANDLE_W-1:0] gt_rd_ref,
    output wire                     gt_rd_kind,
    output wire                     gt_rd_pad,
    input  wire                     unit_rd_en,
    input  wire [             11:0] unit_rd_addr,
    output wire [       UNIT_W-1:0] unit_rd_data,
    input  wire                     hdr_rd_en,
    input  wire [              7:0] hdr_rd_addr,
    output wire [        HDR_W-1:0] hdr_rd_data
);

  localparam KIND_DATA = 2'd0;
  localparam KIND_PAD = 2'd1;
  localparam KIND_MJ = 2'd2;
  localparam KIND_SUM = 2'd3;

  // P2L words for units that hold no host data
  localparam P2L_PAD = 32'hFFFF_FFFF;
  localparam P2L_MJ = 32'hFFFF_FFFE;
  localparam P2L_SUM = 32'hFFFF_FFFD;

  // -------------------------------------------------------------------------
  // Stage 1 registers
  // -------------------------------------------------------------------------
  reg [             1:0] p1_kind_reg;
  reg [ `BFT_SLOT_W-1:0] p1_slot_reg;
  reg [  `BFT_GMI_W-1:0] p1_gmi_reg;
  reg                    p1_completes_reg;
  reg                    p1_copies_reg;
  reg [            31:0] p1_orig_min_reg;
  reg                    p1_mark_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_reg <= 1'b0;
    end else begin
      p1_valid_reg <= go;
    end
  end

  always @(posedge clk) begin
    if (go) begin
      p1_osb_reg       <= sel_osb;
      p1_grp_reg       <= cur_grp;
      p1_die_reg       <= cur_die;
      p1_plane_reg     <= cur_plane;
      p1_unit_reg      <= cur_unit;
      p1_page_reg      <= cur_page;
      p1_sb_reg        <= cur_sb;
      p1_kind_reg      <= sel_kind;
      p1_slot_reg      <= sel_slot;
      p1_gmi_reg       <= sel_gmi;
      p1_ref_reg       <= sel_ref;
      p1_id_reg        <= sel_id;
      p1_beat_end_reg  <= sel_beat_end;
      p1_completes_reg <= cur_completes;
      p1_sb_full_reg   <= sb_full;
      p1_trk_reg       <= cur_trk;
      p1_class_reg     <= sel_class;
      p1_pmask_reg     <= cur_pmask;
      p1_urgent_reg    <= new_urgent;
      p1_mjcnt_reg     <= new_mjcnt;
      p1_posfirst_reg  <= new_posfirst;
      p1_pos_reg       <= mj_next_pos;
      p1_copy_reg      <= sel_copy;
      p1_last_reg      <= cp_last;
      p1_gen_reg       <= cp_gen;
      p1_copies_reg    <= new_copies;
      p1_orig_min_reg  <= new_orig;
      p1_area_copy_reg <= cur_copy;
      p1_mark_reg      <= sel_mark;
      p1_place_reg     <= sel_place;
      p1_sum_first_reg <= sel_sum_first;
      p1_sum_short_reg <= sel_sum_short;
    end
  end

  wire [3:0] p1_index = {p1_plane_reg, p1_unit_reg};
  wire p1_ddr = p1_mj || (p1_kind_reg == KIND_SUM);

  assign p1_pua = {p1_die_reg, p1_plane_reg, p1_sb_reg, p1_page_reg, p1_unit_reg};
  assign p1_mj  = (p1_kind_reg == KIND_MJ);
  // A marking pass only writes P2L words, so it leaves no unit and no group.
  assign p1_table = p1_valid_reg && !p1_mark_reg;
  assign p1_issue = p1_table && p1_completes_reg;

  // P2L word: a placing pass writes nothing, its words went in while marking
  always @(*) begin
    case (p1_kind_reg)
      KIND_DATA: p1_p2l_entry = {1'b0, p1_gmi_reg};
      KIND_MJ:   p1_p2l_entry = P2L_MJ;
      KIND_SUM:  p1_p2l_entry = P2L_SUM;
      default:   p1_p2l_entry = P2L_PAD;
    endcase
  end

  // -------------------------------------------------------------------------
  // Group table, unit table and group headers
  // -------------------------------------------------------------------------
  wire [UNIT_W-1:0] unit_wdata = {
    p1_kind_reg,
    p1_mj ? {3'd0, p1_pos_reg[8:0]} : p1_slot_reg,
    p1_mj ? {23'd0, p1_id_reg} : p1_gmi_reg,
    p1_mj,
    p1_ref_reg
  };
  wire [HDR_W-1:0] hdr_wdata = {
    p1_copies_reg,
    p1_orig_min_reg,
    p1_osb_reg,
    p1_class_reg,
    p1_die_reg,
    p1_pmask_reg,
    p1_sb_reg,
    p1_page_reg,
    p1_trk_reg,
    p1_mjcnt_reg,
    p1_posfirst_reg
  };

  bft_ram_1r1w #(
      .WIDTH(`BFT_HANDLE_W + 2),
      .DEPTH(`BFT_GROUPS * `BFT_GROUP_UNITS)
  ) u_gt_ram (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr({gt_rd_group, gt_rd_index}),
      .rd_data({gt_rd_pad, gt_rd_kind, gt_rd_ref}),
      .wr_en  (p1_table),
      .wr_addr({p1_grp_reg, p1_index}),
      .wr_data({p1_kind_reg == KIND_PAD, p1_ddr, p1_ref_reg})
  );

  bft_ram_1r1w #(
      .WIDTH(UNIT_W),
      .DEPTH(`BFT_GROUPS * `BFT_GROUP_UNITS)
  ) u_unit_ram (
      .clk    (clk),
      .rd_en  (unit_rd_en),
      .rd_addr(unit_rd_addr),
      .rd_data(unit_rd_data),
      .wr_en  (p1_table),
      .wr_addr({p1_grp_reg, p1_index}),
      .wr_data(unit_wdata)
  );

  bft_ram_1r1w #(
      .WIDTH(HDR_W),
      .DEPTH(`BFT_GROUPS)
  ) u_hdr_ram (
      .clk    (clk),
      .rd_en  (hdr_rd_en),
      .rd_addr(hdr_rd_addr),
      .rd_data(hdr_rd_data),
      .wr_en  (p1_issue),
      .wr_addr(p1_grp_reg),
      .wr_data(hdr_wdata)
  );

endmodule
