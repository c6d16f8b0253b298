// Extent table walks of the config unit: list moves, compaction, the copy
// back after a compaction, extent takes and the release of freed extents.
// The walk registers follow the operation state of bft_cfg_ctl, and the
// extent table read port is shared here between the walks, the unmap
// sequencer and the snapshot port, in that order.
`include "bft_defs.vh"
`include "bft_cfg_states.vh"

module bft_cfg_walk (
    input wire clk,
    input wire rst_n,

    // operation state and the values the walks run over
    input wire [    `BFT_CFG_ST_W-1:0] state,
    input wire [                  2:0] kind,
    input wire [        `BFT_NS_W-1:0] ns,
    input wire                         is_release,
    input wire                         sync_pending,
    input wire                         flip,
    input wire                         rel_go,
    input wire [`BFT_EXTENT_W-1:0]     q_base,
    input wire [  `BFT_EXTENT_W:0]     q_count,
    input wire [  `BFT_EXTENT_W:0]     used,
    input wire [  `BFT_EXTENT_W:0]     live,
    input wire [  `BFT_EXTENT_W:0]     wr_index,
    input wire [`BFT_EXTENT_W+1:0]     need,
    input wire                         clean_take_ready,

    // namespace entry of the list being packed
    output wire [      `BFT_NS_W:0] pack_ns,
    input  wire [  `BFT_EXTENT_W:0] pack_query_count,
    input  wire [`BFT_EXTENT_W-1:0] pack_query_base,
    output wire                     pack_build,
    output wire [  `BFT_EXTENT_W:0] pack_out,
    output wire [  `BFT_EXTENT_W:0] pack_count,

    // walk positions for the state machine
    output wire                     list_last,
    output wire                     pack_last,
    output wire                     used_last,
    output wire                     last_extent,
    output wire [`BFT_EXTENT_W-1:0] old_last,
    output wire                     walk_data,

    // extent table read port
    input  wire                     seq_rd_valid,
    input  wire [`BFT_EXTENT_W-1:0] seq_rd_index,
    output wire                     seq_rd_grant,
    input  wire                     snap_rd_en,
    input  wire [`BFT_EXTENT_W-1:0] snap_rd_index,
    output wire                     snap_ext_free,
    output wire                     rd_en,
    output wire [`BFT_EXTENT_W-1:0] rd_index,
    input  wire [`BFT_EXTENT_W-1:0] rd_extent,

    // extent table writes: taken extents, moved entries and snapshot loads
    input  wire [`BFT_EXTENT_W-1:0] take_extent,
    input  wire                     cld_is_ext,
    input  wire [`BFT_EXTENT_W-1:0] cld_index,
    input  wire [`BFT_EXTENT_W-1:0] cld_extent,
    output wire                     ext_wr_valid,
    output wire [`BFT_EXTENT_W-1:0] ext_wr_index,
    output wire [`BFT_EXTENT_W-1:0] ext_wr_extent
);

  localparam EXT_W = `BFT_EXTENT_W;

  reg [EXT_W:0] walk_reg;
  reg walk_data_reg;
  reg [EXT_W:0] walk_dest_reg;
  reg [EXT_W-1:0] old_last_reg;
  reg [EXT_W:0] taken_reg;
  reg [`BFT_NS_W:0] pack_ns_reg;
  reg [EXT_W:0] pack_out_reg;
  reg [EXT_W-1:0] pack_base_reg;
  reg [EXT_W:0] pack_count_reg;

  assign pack_build = (state == `BFT_CFG_ST_PACK_NS) && !pack_ns_reg[`BFT_NS_W] &&
      (pack_query_count != {(EXT_W + 1) {1'b0}}) &&
      !((kind == `BFT_CFG_K_GROW) && (pack_ns_reg[`BFT_NS_W-1:0] == ns));

  // walk registers
  always @(posedge clk) begin
    if (!rst_n) begin
      taken_reg     <= {(EXT_W + 1) {1'b0}};
      walk_data_reg <= 1'b0;
    end else begin
      walk_data_reg <= 1'b0;

      case (state)
        `BFT_CFG_ST_SYNC: begin
          if (!sync_pending) begin
            taken_reg    <= {(EXT_W + 1) {1'b0}};
            pack_ns_reg  <= {(`BFT_NS_W + 1) {1'b0}};
            pack_out_reg <= {(EXT_W + 1) {1'b0}};
            walk_reg     <= {(EXT_W + 1) {1'b0}};
          end
        end

        // copy the list to the top of the table, one entry a cycle
        `BFT_CFG_ST_MOVE: begin
          walk_data_reg <= 1'b1;
          walk_dest_reg <= used + walk_reg;
          walk_reg      <= walk_reg + 1'b1;
        end

        // compaction: every other list packed in namespace order into the
        // inactive bank, then the list of the operation's namespace
        `BFT_CFG_ST_PACK_NS: begin
          walk_reg <= {(EXT_W + 1) {1'b0}};
          if (pack_ns_reg[`BFT_NS_W]) begin
            if (kind == `BFT_CFG_K_GROW) begin
              pack_base_reg  <= q_base;
              pack_count_reg <= q_count;
            end
          end else if (!pack_build) begin
            pack_ns_reg <= pack_ns_reg + 1'b1;
          end else begin
            pack_base_reg  <= pack_query_base;
            pack_count_reg <= pack_query_count;
          end
        end

        `BFT_CFG_ST_PACK_COPY: begin
          walk_data_reg <= 1'b1;
          walk_dest_reg <= pack_out_reg + walk_reg;
          walk_reg      <= walk_reg + 1'b1;
        end

        `BFT_CFG_ST_PACK_END: begin
          pack_out_reg <= pack_out_reg + pack_count_reg;
          if (!pack_ns_reg[`BFT_NS_W]) pack_ns_reg <= pack_ns_reg + 1'b1;
        end

        `BFT_CFG_ST_OLD_DATA: old_last_reg <= rd_extent;

        `BFT_CFG_ST_DRAIN: begin
          if (clean_take_ready) taken_reg <= taken_reg + 1'b1;
        end

        `BFT_CFG_ST_COMMIT: begin
          if (flip) walk_reg <= {(EXT_W + 1) {1'b0}};
        end

        // after a compaction the bank that is now inactive takes the packed
        // table, so both banks hold the same extent entries again
        `BFT_CFG_ST_COPYBACK: begin
          if (!sync_pending) begin
            walk_data_reg <= 1'b1;
            walk_dest_reg <= walk_reg;
            walk_reg      <= walk_reg + 1'b1;
          end
        end

        `BFT_CFG_ST_REL_DURABLE: begin
          if (rel_go) walk_reg <= live;
        end

        `BFT_CFG_ST_REL_FREE: begin
          walk_data_reg <= 1'b1;
          walk_reg      <= walk_reg + 1'b1;
        end

        default: ;
      endcase
    end
  end

  assign list_last = (walk_reg + 1'b1 == q_count);
  assign pack_last = (walk_reg + 1'b1 == pack_count_reg);
  assign used_last = (walk_reg + 1'b1 == used);
  assign last_extent = (taken_reg + 1'b1 == need[EXT_W:0]);

  // extent table reads of the walks, the unmap sequencer and the snapshot
  // port share the snapshot copy, in that order
  wire copy_back_rd = (state == `BFT_CFG_ST_COPYBACK) && !sync_pending;
  wire ctl_rd = (state == `BFT_CFG_ST_MOVE) || (state == `BFT_CFG_ST_OLD_READ) ||
      (state == `BFT_CFG_ST_REL_FREE) || (state == `BFT_CFG_ST_PACK_COPY) || copy_back_rd;
  reg [EXT_W-1:0] ctl_rd_index;
  always @(*) begin
    case (state)
      `BFT_CFG_ST_OLD_READ: ctl_rd_index = q_base + q_count[EXT_W-1:0] - 1'b1;
      `BFT_CFG_ST_PACK_COPY: ctl_rd_index = pack_base_reg + walk_reg[EXT_W-1:0];
      `BFT_CFG_ST_COPYBACK: ctl_rd_index = walk_reg[EXT_W-1:0];
      default: ctl_rd_index = q_base + walk_reg[EXT_W-1:0];
    endcase
  end

  assign seq_rd_grant = seq_rd_valid && !ctl_rd;
  assign snap_ext_free = !ctl_rd && !seq_rd_valid;
  assign rd_en = ctl_rd || seq_rd_grant || snap_rd_en;
  assign rd_index = ctl_rd ? ctl_rd_index : (seq_rd_grant ? seq_rd_index : snap_rd_index);

  // extent entry writes
  wire drain_write = (state == `BFT_CFG_ST_DRAIN) && clean_take_ready;
  wire move_write = walk_data_reg && !is_release;
  wire load_write = (state == `BFT_CFG_ST_CLD) && cld_is_ext;
  wire [EXT_W:0] drain_index = wr_index + taken_reg;
  assign ext_wr_valid = drain_write || move_write || load_write;
  assign ext_wr_index = drain_write ? drain_index[EXT_W-1:0] :
      (move_write ? walk_dest_reg[EXT_W-1:0] : cld_index);
  assign ext_wr_extent = drain_write ? take_extent : (move_write ? rd_extent : cld_extent);

  assign pack_ns = pack_ns_reg;
  assign pack_out = pack_out_reg;
  assign pack_count = pack_count_reg;
  assign old_last = old_last_reg;
  assign walk_data = walk_data_reg;

  // the top bits of the write positions never reach the table
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_walk = &{walk_dest_reg[EXT_W], drain_index[EXT_W], need[EXT_W+1]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
