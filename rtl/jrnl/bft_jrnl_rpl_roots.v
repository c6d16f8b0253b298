// Root search of REPLAY
//
// Roots are programmed in page order into block 0 of plane 0 on dies 0 to 3,
// so each candidate block holds programmed pages [0, n) and erased pages
// after them. We find n by bisection (a page that reads with status ERASED or
// as all ones is erased, an unreadable one counts as programmed), then read
// down from page n - 1 until a page holds a valid root,
// which is the newest root of that block. The newest of the candidates wins.
// Each page is read by NAND into the root staging unit and its first four DDR
// beats are checked: magic, version and the CRC, over bytes 0 to 95 in a
// version 3 root and over bytes 0 to 63 in a version 2 root, which names no
// bad-map units.
`include "bft_defs.vh"

module bft_jrnl_rpl_roots (
    input wire        clk,
    input wire        rst_n,
    input wire [ 6:0] reg_geom_dies,
    input wire [11:0] reg_geom_pages,
    input wire [27:0] stage_page,

    input  wire         start,
    output reg          done,
    output reg          found,
    output reg  [  1:0] found_die,
    output reg  [ 11:0] found_page,
    output reg  [767:0] found_root,
    output reg  [ 47:0] cand_next,
    output reg          read_error,

    // NAND reads of one unit into the staging unit
    output reg                   op_valid,
    input  wire                  op_ready,
    output wire [`BFT_PUA_W-1:0] op_pua,
    input  wire                  st_valid,
    input  wire [           3:0] st_status,

    // DDR reads of the staged root
    output wire                       ar_valid,
    input  wire                       ar_ready,
    output wire [`BFT_DDR_ADDR_W-1:0] ar_addr,
    output wire [ `BFT_DDR_LEN_W-1:0] ar_len,
    input  wire                       r_valid,
    input  wire [`BFT_DDR_DATA_W-1:0] r_data,
    input  wire                       r_last,
    input  wire                       r_err
);

  localparam [31:0] ROOT_MAGIC = 32'h5254_4642;
  localparam [31:0] ROOT_VERSION = 32'd3;
  localparam [31:0] ROOT_VERSION_OLD = 32'd2;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_CAND = 4'd1;
  localparam [3:0] ST_BISECT = 4'd2;
  localparam [3:0] ST_READ = 4'd3;
  localparam [3:0] ST_STATUS = 4'd4;
  localparam [3:0] ST_AR = 4'd5;
  localparam [3:0] ST_BEAT = 4'd6;
  localparam [3:0] ST_CHECK = 4'd7;
  localparam [3:0] ST_CRC = 4'd8;
  localparam [3:0] ST_JUDGE = 4'd9;
  localparam [3:0] ST_LOWER = 4'd10;
  localparam [3:0] ST_NEXT = 4'd11;
  localparam [3:0] ST_DONE = 4'd12;

  reg     [  3:0] state_reg;
  reg     [  2:0] cand_reg;
  reg             scan_reg;
  reg     [ 12:0] lo_reg;
  reg     [ 12:0] hi_reg;
  reg     [ 11:0] page_reg;
  reg     [  1:0] beat_reg;
  reg     [799:0] root_reg;
  reg     [  4:0] word_reg;
  reg     [ 31:0] crc_reg;

  integer         i;

  assign op_pua   = {4'd0, cand_reg[1:0], 2'd0, 10'd0, page_reg, 2'd0};
  assign ar_valid = (state_reg == ST_AR);
  assign ar_addr  = {stage_page, 12'd0};
  assign ar_len   = `BFT_DDR_LEN_W'd3;

  function [31:0] crc32_word;
    input [31:0] crc;
    input [31:0] data;
    integer k;
    reg [31:0] c;
    begin
      c = crc;
      for (k = 0; k < 32; k = k + 1) c = (c >> 1) ^ (32'hEDB8_8320 & {32{c[0] ^ data[k]}});
      crc32_word = c;
    end
  endfunction

  reg [31:0] root_word;
  always @(*) begin
    root_word = 32'd0;
    for (i = 0; i < 24; i = i + 1) if (word_reg == i[4:0]) root_word = root_reg[32*i+:32];
  end

  // the page read is erased when the beats read are all ones
  wire erased = &root_reg;
  wire [31:0] root_seq = root_reg[95:64];
  wire [31:0] best_seq = found_root[95:64];
  // only the sign of the wrapping distance matters
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] seq_gap = root_seq - best_seq;
  /* verilator lint_on UNUSEDSIGNAL */
  wire version_new = (root_reg[63:32] == ROOT_VERSION);
  wire        header_ok = (root_reg[31:0] == ROOT_MAGIC) &&
                          (version_new || (root_reg[63:32] == ROOT_VERSION_OLD));
  wire crc_ok = (~crc_reg == (version_new ? root_reg[799:768] : root_reg[543:512]));
  wire [4:0] crc_last = version_new ? 5'd23 : 5'd15;
  wire newer = !found || (!seq_gap[31] && (seq_gap != 32'd0));
  // bisection point; bit 0 of the sum drops out
  /* verilator lint_off UNUSEDSIGNAL */
  wire [12:0] mid_sum = lo_reg + hi_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire status_ok = (st_status == `BFT_NSTS_OK);
  wire status_erased = (st_status == `BFT_NSTS_ERASED);
  wire cand_present = (cand_reg != 3'd4) && ({4'd0, cand_reg} < reg_geom_dies);

  // r_last is implied by the four-beat burst
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_last = r_last;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg  <= ST_IDLE;
      cand_reg   <= 3'd0;
      scan_reg   <= 1'b0;
      lo_reg     <= 13'd0;
      hi_reg     <= 13'd0;
      page_reg   <= 12'd0;
      beat_reg   <= 2'd0;
      root_reg   <= 800'd0;
      word_reg   <= 5'd0;
      crc_reg    <= 32'hFFFF_FFFF;
      op_valid   <= 1'b0;
      done       <= 1'b0;
      found      <= 1'b0;
      found_die  <= 2'd0;
      found_page <= 12'd0;
      found_root <= 768'd0;
      cand_next  <= 48'd0;
      read_error <= 1'b0;
    end else begin
      done <= 1'b0;
      if (op_valid && op_ready) op_valid <= 1'b0;
      if (r_valid && r_err) read_error <= 1'b1;

      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            state_reg  <= ST_CAND;
            cand_reg   <= 3'd0;
            found      <= 1'b0;
            cand_next  <= 48'd0;
            read_error <= 1'b0;
          end
        end
        ST_CAND: begin
          if (!cand_present) begin
            state_reg <= ST_DONE;
          end else begin
            lo_reg    <= 13'd0;
            hi_reg    <= {1'b0, reg_geom_pages};
            scan_reg  <= 1'b0;
            state_reg <= ST_BISECT;
          end
        end
        // programmed pages are [0, lo), erased pages [hi, pages)
        ST_BISECT: begin
          if (lo_reg == hi_reg) begin
            cand_next[12*cand_reg[1:0]+:12] <= lo_reg[11:0];
            if (lo_reg == 13'd0) begin
              state_reg <= ST_NEXT;
            end else begin
              scan_reg  <= 1'b1;
              page_reg  <= lo_reg[11:0] - 12'd1;
              op_valid  <= 1'b1;
              state_reg <= ST_READ;
            end
          end else begin
            page_reg  <= mid_sum[12:1];
            op_valid  <= 1'b1;
            state_reg <= ST_READ;
          end
        end
        ST_READ: begin
          if (op_ready) state_reg <= ST_STATUS;
        end
        ST_STATUS: begin
          if (st_valid) begin
            if (status_ok) state_reg <= ST_AR;
            else if (scan_reg) state_reg <= ST_LOWER;
            else if (status_erased) begin
              hi_reg    <= {1'b0, page_reg};
              state_reg <= ST_BISECT;
            end else begin
              lo_reg    <= {1'b0, page_reg} + 13'd1;
              state_reg <= ST_BISECT;
            end
          end
        end
        ST_AR: begin
          if (ar_ready) begin
            beat_reg  <= 2'd0;
            state_reg <= ST_BEAT;
          end
        end
        ST_BEAT: begin
          if (r_valid) begin
            if (beat_reg == 2'd3) root_reg[799:768] <= r_data[31:0];
            else if (beat_reg == 2'd2) root_reg[767:512] <= r_data;
            else if (beat_reg == 2'd1) root_reg[511:256] <= r_data;
            else root_reg[255:0] <= r_data;
            beat_reg <= beat_reg + 2'd1;
            if (beat_reg == 2'd3) state_reg <= ST_CHECK;
          end
        end
        ST_CHECK: begin
          if (!scan_reg) begin
            if (erased) hi_reg <= {1'b0, page_reg};
            else lo_reg <= {1'b0, page_reg} + 13'd1;
            state_reg <= ST_BISECT;
          end else if (erased || !header_ok) begin
            state_reg <= ST_LOWER;
          end else begin
            word_reg  <= 5'd0;
            crc_reg   <= 32'hFFFF_FFFF;
            state_reg <= ST_CRC;
          end
        end
        ST_CRC: begin
          crc_reg  <= crc32_word(crc_reg, root_word);
          word_reg <= word_reg + 5'd1;
          if (word_reg == crc_last) state_reg <= ST_JUDGE;
        end
        // the last valid root of a block is its newest
        ST_JUDGE: begin
          if (!crc_ok) begin
            state_reg <= ST_LOWER;
          end else begin
            if (newer) begin
              found      <= 1'b1;
              found_die  <= cand_reg[1:0];
              found_page <= page_reg;
              // an old root names no bad-map unit
              found_root <= {version_new ? root_reg[767:512] : {256{1'b1}}, root_reg[511:0]};
            end
            state_reg <= ST_NEXT;
          end
        end
        ST_LOWER: begin
          if (page_reg == 12'd0) begin
            state_reg <= ST_NEXT;
          end else begin
            page_reg  <= page_reg - 12'd1;
            op_valid  <= 1'b1;
            state_reg <= ST_READ;
          end
        end
        ST_NEXT: begin
          cand_reg  <= cand_reg + 3'd1;
          state_reg <= ST_CAND;
        end
        ST_DONE: begin
          done      <= 1'b1;
          state_reg <= ST_IDLE;
        end
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

endmodule
