// Checkpoint load of REPLAY
//
// We bring the checkpoint named by the root back into DDR: both index units
// into their live pages, then per covered extent its directory unit, and the
// map pages that the directory names straight into the map region. Runs of
// pages that were never checkpointed, and whole extents without a directory
// unit, are filled with UNMAPPED, so every page of the covered extents is
// written, except that an extent with neither a directory unit nor a namespace
// keeps no map pages. Map page reads are issued back to back and only counted, and an
// unreadable index, directory or map page fails the load.
`include "bft_defs.vh"

module bft_jrnl_rpl_load (
    input wire        clk,
    input wire        rst_n,
    input wire [27:0] reg_ckpt_base,
    input wire [27:0] reg_l2p_base,

    input  wire        start,
    input  wire [11:0] extents,
    input  wire [31:0] index_pua0,
    input  wire [31:0] index_pua1,
    output reg         done,
    output reg         failed,

    // NAND reads of one unit into a DDR page
    output reg                      op_valid,
    input  wire                     op_ready,
    output reg  [   `BFT_PUA_W-1:0] op_pua,
    output reg  [`BFT_HANDLE_W-1:0] op_ref,
    output reg                      op_dir,
    output wire [             10:0] op_extent,
    input  wire                     st_valid,
    input  wire [              3:0] st_status,

    // DDR reads of index and directory beats
    output wire                       ar_valid,
    input  wire                       ar_ready,
    output wire [`BFT_DDR_ADDR_W-1:0] ar_addr,
    output wire [ `BFT_DDR_LEN_W-1:0] ar_len,
    input  wire                       r_valid,
    input  wire [`BFT_DDR_DATA_W-1:0] r_data,

    // UNMAPPED fills
    output wire        fill_valid,
    input  wire        fill_ready,
    output reg  [27:0] fill_page,
    output reg  [11:0] fill_count,
    input  wire        fill_done,

    // a namespace uses the extent being loaded
    input wire probe_used,

    // groups with a checkpointed page, marked dirty for the closing round
    output wire        mark_valid,
    output wire [16:0] mark_group,
    input  wire        mark_room
);

  localparam [31:0] UNMAPPED = 32'hFFFF_FFFF;
  localparam [27:0] INDEX_OFF = 28'd126;
  localparam [27:0] DIR_OFF = 28'd128;
  localparam [8:0] MAX_OUT = 9'd256;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_INDEX = 4'd1;
  localparam [3:0] ST_INDEX_WAIT = 4'd2;
  localparam [3:0] ST_EXTENT = 4'd3;
  localparam [3:0] ST_IWORD = 4'd4;
  localparam [3:0] ST_IWORD_DATA = 4'd5;
  localparam [3:0] ST_DIR_READ = 4'd6;
  localparam [3:0] ST_DIR_WAIT = 4'd7;
  localparam [3:0] ST_DBEAT = 4'd8;
  localparam [3:0] ST_DBEAT_DATA = 4'd9;
  localparam [3:0] ST_WORD = 4'd10;
  localparam [3:0] ST_FILL_WAIT = 4'd11;
  localparam [3:0] ST_DRAIN = 4'd12;

  // what follows a fill
  localparam [1:0] AFTER_INDEX = 2'd0;
  localparam [1:0] AFTER_DIR = 2'd1;
  localparam [1:0] AFTER_EXTENT = 2'd2;
  localparam [1:0] AFTER_WORD = 2'd3;

  reg  [  3:0] state_reg;
  reg          index_reg;
  reg  [ 11:0] extent_reg;
  reg  [  9:0] word_reg;
  reg  [255:0] beat_reg;
  reg  [ 10:0] run_start_reg;
  reg  [ 10:0] run_len_reg;
  reg  [  8:0] out_reg;
  reg  [  1:0] after_reg;
  reg          fill_req_reg;
  reg          mark_pend_reg;
  reg  [ 16:0] mark_group_reg;
  reg          last_valid_reg;

  wire         op_fire = op_valid && op_ready;
  assign op_extent = extent_reg[10:0];
  wire       st_ok = (st_status == `BFT_NSTS_OK);
  wire [8:0] out_next = out_reg + {8'd0, op_fire} - {8'd0, st_valid};

  assign fill_valid = fill_req_reg;
  assign ar_valid   = (state_reg == ST_IWORD) || (state_reg == ST_DBEAT);
  assign ar_len     = `BFT_DDR_LEN_W'd0;

  // The addresses take the CKPT_BASE sums from registers, so no add of that port
  // sits on the DDR address. The directory page follows extent_reg a cycle late,
  // which is early enough because ST_EXTENT always lies between a change of
  // extent_reg and the first use of the page.
  reg [27:0] index_base_reg;
  reg [27:0] index_next_reg;
  reg [27:0] dir_base_reg;
  reg [27:0] dir_page_reg;

  always @(posedge clk) begin
    index_base_reg <= reg_ckpt_base + INDEX_OFF;
    index_next_reg <= reg_ckpt_base + INDEX_OFF + 28'd1;
    dir_base_reg   <= reg_ckpt_base + DIR_OFF;
    dir_page_reg   <= dir_base_reg + {16'd0, extent_reg};
  end

  wire [27:0] iword_page = extent_reg[10] ? index_next_reg : index_base_reg;
  wire [27:0] index_page = index_reg ? index_next_reg : index_base_reg;

  // index word k sits in index unit k[11:10], beat k[9:3]; directory word j
  // of extent k in page 128 + k, beat j[9:3]
  assign ar_addr = (state_reg == ST_IWORD) ? {iword_page, extent_reg[9:3], 5'd0} :
                                             {dir_page_reg, word_reg[9:3], 5'd0};

  reg [31:0] beat_word;
  integer i;
  always @(*) begin
    beat_word = 32'd0;
    for (i = 0; i < 8; i = i + 1) begin
      if ((state_reg == ST_WORD ? word_reg[2:0] : extent_reg[2:0]) == i[2:0])
        beat_word = beat_reg[32*i+:32];
    end
  end

  wire [27:0] map_page_base = reg_l2p_base + {6'd0, extent_reg[10:0], 10'd0};
  wire word_mapped = (beat_word != UNMAPPED);
  wire last_word = (word_reg == 10'd1023);
  wire room = (out_reg < MAX_OUT);

  // The closing round of REPLAY must rewrite every page that the old
  // checkpoint names, so that no older map/journal superblock stays
  // referenced. One mark per group is enough, and the page reads of a group
  // come in page order.
  wire [16:0] word_group = {extent_reg[10:0], word_reg[9:4]};
  wire new_group = !last_valid_reg || (mark_group_reg != word_group);
  wire        page_issue = (state_reg == ST_WORD) && !(word_mapped && run_len_reg != 11'd0) &&
                           word_mapped && !op_valid && room && !mark_pend_reg;
  assign mark_valid = mark_pend_reg && mark_room;
  assign mark_group = mark_group_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= ST_IDLE;
      index_reg      <= 1'b0;
      extent_reg     <= 12'd0;
      word_reg       <= 10'd0;
      beat_reg       <= 256'd0;
      run_start_reg  <= 11'd0;
      run_len_reg    <= 11'd0;
      out_reg        <= 9'd0;
      after_reg      <= AFTER_INDEX;
      fill_req_reg   <= 1'b0;
      mark_pend_reg  <= 1'b0;
      mark_group_reg <= 17'd0;
      last_valid_reg <= 1'b0;
      op_valid       <= 1'b0;
      op_pua         <= {`BFT_PUA_W{1'b0}};
      op_ref         <= {`BFT_HANDLE_W{1'b0}};
      op_dir         <= 1'b0;
      fill_page      <= 28'd0;
      fill_count     <= 12'd0;
      done           <= 1'b0;
      failed         <= 1'b0;
    end else begin
      done    <= 1'b0;
      out_reg <= out_next;
      if (op_fire) op_valid <= 1'b0;
      if (fill_req_reg && fill_ready) fill_req_reg <= 1'b0;
      if (st_valid && !st_ok) failed <= 1'b1;
      if (mark_valid) mark_pend_reg <= 1'b0;
      if (page_issue && new_group) begin
        mark_pend_reg  <= 1'b1;
        mark_group_reg <= word_group;
        last_valid_reg <= 1'b1;
      end

      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            state_reg <= ST_INDEX;
            index_reg <= 1'b0;
            failed    <= 1'b0;
            last_valid_reg <= 1'b0;
          end
        end

        // index units 0 and 1 into their live pages, or UNMAPPED
        ST_INDEX: begin
          if (!op_valid) begin
            if ((index_reg ? index_pua1 : index_pua0) == UNMAPPED) begin
              fill_page    <= index_page;
              fill_count   <= 12'd1;
              fill_req_reg <= 1'b1;
              after_reg    <= AFTER_INDEX;
              state_reg    <= ST_FILL_WAIT;
            end else begin
              op_valid  <= 1'b1;
              op_dir    <= 1'b0;
              op_pua    <= index_reg ? index_pua1 : index_pua0;
              op_ref    <= {4'd0, index_page};
              state_reg <= ST_INDEX_WAIT;
            end
          end
        end
        ST_INDEX_WAIT: begin
          if (!op_valid) begin
            if (index_reg) begin
              state_reg <= ST_DRAIN;
              after_reg <= AFTER_INDEX;
            end else begin
              index_reg <= 1'b1;
              state_reg <= ST_INDEX;
            end
          end
        end

        ST_EXTENT: begin
          if (extent_reg == extents) begin
            state_reg <= ST_DRAIN;
            after_reg <= AFTER_EXTENT;
          end else begin
            state_reg <= ST_IWORD;
          end
        end
        ST_IWORD: begin
          if (ar_ready) state_reg <= ST_IWORD_DATA;
        end
        ST_IWORD_DATA: begin
          if (r_valid) begin
            beat_reg  <= r_data;
            state_reg <= ST_DIR_READ;
          end
        end
        ST_DIR_READ: begin
          if (beat_word == UNMAPPED) begin
            // no directory unit: the directory page and the whole extent
            fill_page    <= dir_page_reg;
            fill_count   <= 12'd1;
            fill_req_reg <= 1'b1;
            after_reg    <= AFTER_DIR;
            state_reg    <= ST_FILL_WAIT;
          end else if (!op_valid && room) begin
            op_valid  <= 1'b1;
            op_dir    <= 1'b1;
            op_pua    <= beat_word;
            op_ref    <= {4'd0, dir_page_reg};
            state_reg <= ST_DIR_WAIT;
          end
        end
        // the directory page must be in DDR before its beats are read
        ST_DIR_WAIT: begin
          if (!op_valid && (out_reg == 9'd0)) begin
            word_reg      <= 10'd0;
            run_len_reg   <= 11'd0;
            run_start_reg <= 11'd0;
            state_reg     <= ST_DBEAT;
          end
        end
        ST_DBEAT: begin
          if (ar_ready) state_reg <= ST_DBEAT_DATA;
        end
        ST_DBEAT_DATA: begin
          if (r_valid) begin
            beat_reg  <= r_data;
            state_reg <= ST_WORD;
          end
        end
        // one directory word a cycle: a read, or one more page of the run
        ST_WORD: begin
          if (word_mapped && run_len_reg != 11'd0) begin
            // the run ends here: fill it, then read this word
            fill_page    <= map_page_base + {17'd0, run_start_reg};
            fill_count   <= {1'b0, run_len_reg};
            fill_req_reg <= 1'b1;
            after_reg    <= AFTER_WORD;
            run_len_reg  <= 11'd0;
            state_reg    <= ST_FILL_WAIT;
          end else if (!word_mapped && last_word) begin
            fill_page    <= map_page_base + {17'd0, (run_len_reg == 11'd0) ? {1'b0, word_reg} : run_start_reg};
            fill_count <= {1'b0, run_len_reg} + 12'd1;
            fill_req_reg <= 1'b1;
            after_reg <= AFTER_EXTENT;
            run_len_reg <= 11'd0;
            state_reg <= ST_FILL_WAIT;
          end else if (!word_mapped || (!op_valid && room && !mark_pend_reg)) begin
            if (word_mapped) begin
              op_valid <= 1'b1;
              op_dir   <= 1'b0;
              op_pua   <= beat_word;
              op_ref   <= {4'd0, map_page_base + {18'd0, word_reg}};
            end else begin
              if (run_len_reg == 11'd0) run_start_reg <= {1'b0, word_reg};
              run_len_reg <= run_len_reg + 11'd1;
            end
            word_reg <= word_reg + 10'd1;
            if (last_word) begin
              extent_reg <= extent_reg + 12'd1;
              state_reg  <= ST_EXTENT;
            end else if (word_reg[2:0] == 3'd7) begin
              state_reg <= ST_DBEAT;
            end
          end
        end

        ST_FILL_WAIT: begin
          if (fill_done) begin
            case (after_reg)
              AFTER_INDEX: begin
                if (index_reg) begin
                  state_reg <= ST_DRAIN;
                end else begin
                  index_reg <= 1'b1;
                  state_reg <= ST_INDEX;
                end
              end
              // an unused extent without a directory unit keeps no map pages
              AFTER_DIR: begin
                if (probe_used) begin
                  fill_page    <= map_page_base;
                  fill_count   <= 12'd1024;
                  fill_req_reg <= 1'b1;
                  after_reg    <= AFTER_EXTENT;
                end else begin
                  extent_reg <= extent_reg + 12'd1;
                  state_reg  <= ST_EXTENT;
                end
              end
              AFTER_EXTENT: begin
                extent_reg <= extent_reg + 12'd1;
                state_reg  <= ST_EXTENT;
              end
              default: state_reg <= ST_WORD;
            endcase
          end
        end

        // every read has its status
        ST_DRAIN: begin
          if (!op_valid && out_reg == 9'd0) begin
            if (after_reg == AFTER_INDEX) begin
              extent_reg <= 12'd0;
              state_reg  <= ST_EXTENT;
            end else begin
              done      <= 1'b1;
              state_reg <= ST_IDLE;
            end
          end
        end
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

endmodule
