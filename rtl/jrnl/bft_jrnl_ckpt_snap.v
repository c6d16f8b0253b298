// Superblock-table and config snapshots of a checkpoint round
//
// We read the 1,024 superblock entries from bft_sbt, then their summary
// addresses in a second pass and their bad maps in a third, one row a beat,
// up to the last bad-map unit that the geometry uses (rows past the geometry
// are zero), and then the namespace and extent tables from
// bft_cfg, one request at a time, pack the answers into 256-bit beats and
// write them to the snapshot staging pages. Each
// request holds valid until its done pulse, and valid drops for at least one
// cycle before the next request. Config unit 0 holds the namespace entries,
// their unmapping ends and the GC tuning, unit 1 the extent table, and an
// extent table word also carries the clean mark of the extent with the same
// number, in steps of 64 pages. Unit 0 also holds the retired-die mask and the
// stream map after the GC tuning.
`include "bft_defs.vh"

module bft_jrnl_ckpt_snap (
    input wire        clk,
    input wire        rst_n,
    input wire        start,
    input wire [27:0] snap_base,
    input wire [10:0] geom_blocks,

    output reg                  ssnap_valid,
    output reg  [`BFT_SB_W-1:0] ssnap_sb,
    input  wire                 ssnap_done,
    input  wire [         63:0] ssnap_data,
    input  wire [         31:0] ssnap_sum,
    output reg                      bsnap_valid,
    output reg  [    `BFT_SB_W-1:0] bsnap_sb,
    input  wire                     bsnap_done,
    input  wire [`BFT_BADMAP_W-1:0] bsnap_map,
    output reg                  csnap_valid,
    output reg  [         11:0] csnap_addr,
    input  wire                 csnap_done,
    input  wire [         63:0] csnap_data,

    output wire                       w_valid,
    input  wire                       w_ready,
    output wire [               34:0] w_addr,
    output wire [`BFT_DDR_DATA_W-1:0] w_data,
    output wire [`BFT_DDR_STRB_W-1:0] w_strb,

    output wire read_done,
    output wire write_done
);

  localparam [3:0] PH_IDLE = 4'd0;
  localparam [3:0] PH_SBT = 4'd1;
  localparam [3:0] PH_NS = 4'd2;
  localparam [3:0] PH_ZERO = 4'd3;
  localparam [3:0] PH_EXT = 4'd4;
  localparam [3:0] PH_DONE = 4'd5;
  localparam [3:0] PH_UNMAP = 4'd6;
  localparam [3:0] PH_GC = 4'd7;
  localparam [3:0] PH_SUM = 4'd8;
  localparam [3:0] PH_BAD = 4'd9;

  // summary addresses and bad maps go to the pages after the root staging
  localparam [3:0] UNIT_SUM = 4'd4;
  localparam [3:0] UNIT_BAD = 4'd5;

  // GC tuning, retired dies and stream map, one beat
  localparam [11:0] SMAP_ADDR = `BFT_CSNAP_RETIRED + 12'd1;

  localparam [1:0] S_ASK = 2'd0;
  localparam [1:0] S_WAIT = 2'd1;
  localparam [1:0] S_GAP = 2'd2;
  localparam [1:0] S_WRITE = 2'd3;

  reg [3:0] phase_reg;
  reg [1:0] step_reg;
  reg [10:0] index_reg;
  reg [`BFT_DDR_DATA_W-1:0] beat_reg;
  reg [3:0] unit_reg;
  reg [6:0] beat_index_reg;
  reg reads_over_reg;

  // last bad-map unit in use, and whether the row at index_reg lies in the geometry
  /* verilator lint_off UNUSEDSIGNAL */
  wire [10:0] blocks_last = geom_blocks - 11'd1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2:0] bad_last_unit = blocks_last[9:7];
  wire row_in_geometry = index_reg < geom_blocks;

  wire done_in = ssnap_done || csnap_done || bsnap_done;
  wire [63:0] data_in = ssnap_done ? ssnap_data : csnap_data;

  // last entry of a beat and of a phase
  wire beat_full = (phase_reg == PH_BAD) ? 1'b1 :
                   (phase_reg == PH_EXT) ? (index_reg[3:0] == 4'hF) :
                   (phase_reg == PH_SUM) ? (index_reg[2:0] == 3'd7) :
                   (index_reg[1:0] == 2'd3) || ((phase_reg == PH_GC) && index_reg[1]);
  reg phase_end;
  always @(*) begin
    case (phase_reg)
      PH_SBT: phase_end = (index_reg == 11'd1023);
      PH_SUM: phase_end = (index_reg == 11'd1023);
      PH_BAD: phase_end = (index_reg == {1'b0, bad_last_unit, 7'h7F});
      PH_NS: phase_end = (index_reg == 11'd31);
      PH_UNMAP: phase_end = (index_reg == 11'd31);
      PH_GC: phase_end = (index_reg == 11'd2);
      PH_ZERO: phase_end = (beat_index_reg == 7'd127);
      default: phase_end = (index_reg == 11'd2047);
    endcase
  end

  assign w_valid = (step_reg == S_WRITE) && (phase_reg != PH_IDLE) && (phase_reg != PH_DONE);
  // two SBT pages, the two config pages, then from page 8 the summary addresses and the bad maps
  wire [3:0] unit_sel = (phase_reg == PH_ZERO) ? 4'd2 : unit_reg;
  wire [4:0] unit_wide = {1'b0, unit_sel};
  wire [27:0] unit_page = {23'd0, (unit_sel >= UNIT_SUM) ? unit_wide + 5'd4 : unit_wide};
  assign w_addr     = {snap_base + unit_page, beat_index_reg};
  assign w_data     = beat_reg;
  assign w_strb     = {`BFT_DDR_STRB_W{1'b1}};
  assign read_done  = reads_over_reg;
  assign write_done = (phase_reg == PH_DONE);

  wire w_fire = w_valid && w_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg      <= PH_IDLE;
      step_reg       <= S_ASK;
      index_reg      <= 11'd0;
      unit_reg       <= 4'd0;
      beat_index_reg <= 7'd0;
      reads_over_reg <= 1'b0;
      ssnap_valid    <= 1'b0;
      csnap_valid    <= 1'b0;
      bsnap_valid    <= 1'b0;
      ssnap_sb       <= {`BFT_SB_W{1'b0}};
      bsnap_sb       <= {`BFT_SB_W{1'b0}};
      csnap_addr     <= 12'd0;
    end else if (start) begin
      phase_reg      <= PH_SBT;
      step_reg       <= S_ASK;
      index_reg      <= 11'd0;
      reads_over_reg <= 1'b0;
    end else begin
      case (step_reg)
        S_ASK: begin
          if ((phase_reg == PH_SBT) || (phase_reg == PH_SUM)) begin
            ssnap_valid <= 1'b1;
            ssnap_sb    <= index_reg[`BFT_SB_W-1:0];
            step_reg    <= S_WAIT;
          end else if ((phase_reg == PH_BAD) && row_in_geometry) begin
            bsnap_valid <= 1'b1;
            bsnap_sb    <= index_reg[`BFT_SB_W-1:0];
            step_reg    <= S_WAIT;
          end else if (phase_reg == PH_BAD) begin
            // a zero row past the geometry
            step_reg       <= S_WRITE;
            beat_index_reg <= index_reg[6:0];
            unit_reg       <= UNIT_BAD + {1'b0, index_reg[9:7]};
          end else if (phase_reg == PH_NS) begin
            csnap_valid <= 1'b1;
            csnap_addr  <= {7'd0, index_reg[4:0]};
            step_reg    <= S_WAIT;
          end else if (phase_reg == PH_UNMAP) begin
            csnap_valid <= 1'b1;
            csnap_addr  <= 12'd2080 + {7'd0, index_reg[4:0]};
            step_reg    <= S_WAIT;
          end else if (phase_reg == PH_GC) begin
            csnap_valid <= 1'b1;
            csnap_addr  <= index_reg[1] ? SMAP_ADDR : index_reg[0] ? `BFT_CSNAP_RETIRED : `BFT_CSNAP_GC;
            step_reg    <= S_WAIT;
          end else if (phase_reg == PH_EXT) begin
            csnap_valid <= 1'b1;
            csnap_addr  <= {1'b0, index_reg} + 12'd32;
            step_reg    <= S_WAIT;
          end else if (phase_reg == PH_ZERO) begin
            step_reg <= S_WRITE;
          end
        end
        S_WAIT: begin
          if (done_in) begin
            ssnap_valid <= 1'b0;
            csnap_valid <= 1'b0;
            bsnap_valid <= 1'b0;
            if (beat_full) begin
              step_reg <= S_WRITE;
              beat_index_reg <= (phase_reg == PH_BAD) ? index_reg[6:0] :
                                (phase_reg == PH_EXT) ? index_reg[10:4] :
                                (phase_reg == PH_SUM) ? index_reg[9:3] :
                                (phase_reg == PH_NS) ? {4'd0, index_reg[4:2]} :
                                (phase_reg == PH_UNMAP) ? {4'd1, index_reg[4:2]} :
                                (phase_reg == PH_GC) ? 7'd16 : index_reg[8:2];
              unit_reg       <= (phase_reg == PH_BAD) ? UNIT_BAD + {1'b0, index_reg[9:7]} :
                                (phase_reg == PH_EXT) ? 4'd3 :
                                (phase_reg == PH_SUM) ? UNIT_SUM :
                                ((phase_reg == PH_NS) || (phase_reg == PH_UNMAP) ||
                                 (phase_reg == PH_GC)) ? 4'd2 : {3'd0, index_reg[9]};
            end else begin
              step_reg  <= S_GAP;
              index_reg <= index_reg + 11'd1;
            end
            if ((phase_reg == PH_EXT) && phase_end) reads_over_reg <= 1'b1;
          end
        end
        S_GAP:   step_reg <= S_ASK;
        S_WRITE: begin
          if (w_fire) begin
            step_reg <= S_ASK;
            if (phase_end) begin
              index_reg <= 11'd0;
              case (phase_reg)
                PH_SBT:   phase_reg <= PH_SUM;
                PH_SUM:   phase_reg <= PH_BAD;
                PH_BAD:   phase_reg <= PH_NS;
                PH_NS:    phase_reg <= PH_UNMAP;
                PH_UNMAP: phase_reg <= PH_GC;
                PH_GC: begin
                  phase_reg      <= PH_ZERO;
                  beat_index_reg <= 7'd17;
                end
                PH_ZERO:  phase_reg <= PH_EXT;
                default:  phase_reg <= PH_DONE;
              endcase
            end else if (phase_reg == PH_ZERO) begin
              beat_index_reg <= beat_index_reg + 7'd1;
            end else begin
              index_reg <= index_reg + 11'd1;
            end
          end
        end
        default: step_reg <= S_ASK;
      endcase
    end
  end

  // beat lanes, cleared after each write
  always @(posedge clk) begin
    if (!rst_n || start || w_fire) begin
      beat_reg <= {`BFT_DDR_DATA_W{1'b0}};
    end else if ((step_reg == S_WAIT) && done_in) begin
      if (phase_reg == PH_EXT)
        beat_reg[{index_reg[3:0], 4'd0}+:16] <= {data_in[42:38], data_in[10:0]};
      else if (phase_reg == PH_SUM) beat_reg[{index_reg[2:0], 5'd0}+:32] <= ssnap_sum;
      else if (phase_reg == PH_BAD) beat_reg <= bsnap_map;
      else beat_reg[{index_reg[1:0], 6'd0}+:64] <= data_in;
    end
  end

endmodule
