// Flush generations. Each FLUSH closes the current generation and opens the
// next; generations are retired in order. The oldest pending FLUSH waits until
// its generation has no command left and no live slot, and every TRIM of it has
// finished, then samples the journal append count, forces the journal out and
// completes when the durable count reaches the sample.
`include "bft_defs.vh"
`include "bft_cmd_in_defs.vh"

module bft_cmd_flush (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  alloc_valid,
    input  wire [`BFT_TAG_W-1:0] alloc_tag,
    input  wire                  winc_valid,
    input  wire                  tinc_valid,
    input  wire                  wdec_valid,
    input  wire [`BFT_GEN_W-1:0] wdec_gen,
    input  wire                  tdec_valid,
    input  wire [`BFT_GEN_W-1:0] tdec_gen,
    input  wire [ `BFT_GENS-1:0] wbuf_gen_busy,
    input  wire [          31:0] jrnl_append_count,
    input  wire [          31:0] jrnl_durable_count,
    input  wire                  done_ready,
    output wire [`BFT_GEN_W-1:0] cur_gen,
    output wire                  gen_free,
    output wire [ `BFT_GENS-1:0] gen_pend,
    output wire                  flush_pad,
    output wire                  jforce_host,
    output wire                  done_valid,
    output wire [`BFT_TAG_W-1:0] done_tag,
    output wire                  fdone_valid,
    output wire [`BFT_GEN_W-1:0] fdone_gen
);

  localparam CNT_W = `BFT_TAG_W + 1;

  localparam [1:0] ST_WAIT = 2'd0;
  localparam [1:0] ST_SAMPLE = 2'd1;
  localparam [1:0] ST_DURABLE = 2'd2;
  localparam [1:0] ST_DONE = 2'd3;

  reg  [    `BFT_GEN_W-1:0] cur_gen_reg;
  reg  [    `BFT_GEN_W-1:0] head_reg;
  reg  [     `BFT_GENS-1:0] pend_reg;
  reg  [    `BFT_TAG_W-1:0] tag_reg                                                [0:`BFT_GENS-1];
  reg  [         CNT_W-1:0] wcount_reg                                             [0:`BFT_GENS-1];
  reg  [         CNT_W-1:0] tcount_reg                                             [0:`BFT_GENS-1];
  reg  [               1:0] state_reg;
  reg  [              31:0] sample_reg;
  reg                       pad_armed_reg;
  reg  [`BFT_CIN_PAD_W-1:0] pad_timer_reg;
  reg                       flush_pad_reg;
  reg                       jforce_reg;

  wire [    `BFT_GEN_W-1:0] next_gen = cur_gen_reg + 1'b1;
  wire                      head_pending = pend_reg[head_reg];
  wire                      writes_clear = (wcount_reg[head_reg] == {CNT_W{1'b0}});
  wire                      trims_clear = (tcount_reg[head_reg] == {CNT_W{1'b0}});
  wire                      slots_clear = !wbuf_gen_busy[head_reg];
  // only the sign of the wrapping difference matters
  /* verilator lint_off UNUSEDSIGNAL */
  wire [              31:0] durable_ahead = jrnl_durable_count - sample_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                      done_fire = (state_reg == ST_DONE) && done_ready;

  assign cur_gen = cur_gen_reg;
  assign gen_free = !pend_reg[next_gen];
  assign gen_pend = pend_reg;
  assign flush_pad = flush_pad_reg;
  assign jforce_host = jforce_reg;
  assign done_valid = (state_reg == ST_DONE);
  assign done_tag = tag_reg[head_reg];
  assign fdone_valid = done_fire;
  assign fdone_gen = head_reg;

  // generation table
  integer g;
  always @(posedge clk) begin
    if (!rst_n) begin
      cur_gen_reg <= {`BFT_GEN_W{1'b0}};
      head_reg    <= {`BFT_GEN_W{1'b0}};
      pend_reg    <= {`BFT_GENS{1'b0}};
      for (g = 0; g < `BFT_GENS; g = g + 1) begin
        wcount_reg[g] <= {CNT_W{1'b0}};
        tcount_reg[g] <= {CNT_W{1'b0}};
      end
    end else begin
      if (alloc_valid) cur_gen_reg <= next_gen;
      if (done_fire) head_reg <= head_reg + 1'b1;
      for (g = 0; g < `BFT_GENS; g = g + 1) begin
        if (alloc_valid && (cur_gen_reg == g[`BFT_GEN_W-1:0])) pend_reg[g] <= 1'b1;
        else if (done_fire && (head_reg == g[`BFT_GEN_W-1:0])) pend_reg[g] <= 1'b0;

        case ({
          winc_valid && (cur_gen_reg == g[`BFT_GEN_W-1:0]),
          wdec_valid && (wdec_gen == g[`BFT_GEN_W-1:0])
        })
          2'b10:   wcount_reg[g] <= wcount_reg[g] + 1'b1;
          2'b01:   wcount_reg[g] <= wcount_reg[g] - 1'b1;
          default: wcount_reg[g] <= wcount_reg[g];
        endcase

        case ({
          tinc_valid && (cur_gen_reg == g[`BFT_GEN_W-1:0]),
          tdec_valid && (tdec_gen == g[`BFT_GEN_W-1:0])
        })
          2'b10:   tcount_reg[g] <= tcount_reg[g] + 1'b1;
          2'b01:   tcount_reg[g] <= tcount_reg[g] - 1'b1;
          default: tcount_reg[g] <= tcount_reg[g];
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (alloc_valid) tag_reg[cur_gen_reg] <= alloc_tag;
  end

  // completion of the oldest pending FLUSH
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg  <= ST_WAIT;
      jforce_reg <= 1'b0;
      sample_reg <= 32'd0;
    end else begin
      jforce_reg <= 1'b0;
      case (state_reg)
        ST_WAIT: begin
          // wbuf and jrnl register the effects of one result in the same
          // cycle, so we sample one cycle after the generation looks empty
          if (head_pending && writes_clear && trims_clear && slots_clear) state_reg <= ST_SAMPLE;
        end
        ST_SAMPLE: begin
          sample_reg <= jrnl_append_count;
          jforce_reg <= 1'b1;
          state_reg  <= ST_DURABLE;
        end
        ST_DURABLE: begin
          if (!durable_ahead[31]) state_reg <= ST_DONE;
        end
        default: begin
          if (done_ready) state_reg <= ST_WAIT;
        end
      endcase
    end
  end

  // pad requests: once the generation's writes are acknowledged, then periodically
  always @(posedge clk) begin
    if (!rst_n) begin
      pad_armed_reg <= 1'b0;
      pad_timer_reg <= {`BFT_CIN_PAD_W{1'b0}};
      flush_pad_reg <= 1'b0;
    end else begin
      flush_pad_reg <= 1'b0;
      if (done_fire || !head_pending) begin
        pad_armed_reg <= 1'b0;
        pad_timer_reg <= {`BFT_CIN_PAD_W{1'b0}};
      end else if (!pad_armed_reg) begin
        if (writes_clear) begin
          pad_armed_reg <= 1'b1;
          flush_pad_reg <= 1'b1;
          pad_timer_reg <= {`BFT_CIN_PAD_W{1'b0}};
        end
      end else if (state_reg != ST_DONE) begin
        pad_timer_reg <= pad_timer_reg + 1'b1;
        if (pad_timer_reg == {`BFT_CIN_PAD_W{1'b1}}) flush_pad_reg <= 1'b1;
      end
    end
  end

endmodule
