// P2L scan: streams a victim's staged summary, or the map region, over the DDR client port and
// turns every word that may hold a unit of the victim into a GC_LOOKUP. A burst is requested
// only when the beat buffer has room for all of it, so read beats are always accepted and a
// stalled map cache can never hold the shared read channel.
`include "bft_defs.vh"

module bft_gc_scan (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [                6:0] reg_geom_dies,
    input  wire [                2:0] reg_geom_planes,
    input  wire [               11:0] reg_geom_pages,
    input  wire [               27:0] reg_l2p_base,
    input  wire [               11:0] map_extents,
    // start of a scan
    input  wire                       start_valid,
    input  wire                       start_map,
    input  wire                       start_victim,
    input  wire [      `BFT_SB_W-1:0] start_sb,
    input  wire [               27:0] start_stage,
    input  wire                       abort,
    output wire                       busy,
    output wire                       done,
    // lookups
    input  wire                       lk_allow,
    output wire                       lk_valid,
    input  wire                       lk_ready,
    output wire [     `BFT_GMI_W-1:0] lk_gmi,
    output wire [    `BFT_MCTX_W-1:0] lk_ctx,
    // DDR client, reads only
    output wire                       m_ddr_ar_valid,
    input  wire                       m_ddr_ar_ready,
    output wire [`BFT_DDR_ADDR_W-1:0] m_ddr_ar_addr,
    output wire [ `BFT_DDR_LEN_W-1:0] m_ddr_ar_len,
    input  wire                       m_ddr_r_valid,
    output wire                       m_ddr_r_ready,
    input  wire [`BFT_DDR_DATA_W-1:0] m_ddr_r_data,
    /* verilator lint_off UNUSEDSIGNAL */
    // beats are counted, and a beat with an error is scanned like any other: a word that is
    // wrong fails the lookup compare
    input  wire                       m_ddr_r_last,
    input  wire                       m_ddr_r_err
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam BURST = 16;
  localparam BUF_BEATS = 64;
  localparam BEAT_W = 29;

  localparam ST_IDLE = 2'd0;
  localparam ST_RUN = 2'd1;
  localparam ST_DONE = 2'd2;

  reg [1:0] state_reg;
  reg map_reg;
  reg victim_reg;
  reg [`BFT_SB_W-1:0] sb_reg;
  reg [`BFT_DDR_ADDR_W-1:0] base_reg;
  reg [BEAT_W-1:0] total_reg;
  reg [BEAT_W-1:0] issued_reg;
  reg [7:0] reserved_reg;

  // -------------------------------------------------------------------------
  // Burst requests
  // -------------------------------------------------------------------------
  // A burst is counted and its buffer room reserved when it is requested, so the request holds
  // stable until the arbiter takes it.
  reg ar_pending_reg;
  reg [`BFT_DDR_ADDR_W-1:0] ar_addr_reg;
  wire ar_done = (issued_reg == total_reg);
  wire ar_room = (reserved_reg <= BUF_BEATS - BURST);
  wire ar_fire = m_ddr_ar_valid && m_ddr_ar_ready;
  wire                       ar_start = (state_reg == ST_RUN) && !ar_done && !abort && ar_room &&
      (!ar_pending_reg || ar_fire);

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_pending_reg <= 1'b0;
    end else if (ar_start) begin
      ar_pending_reg <= 1'b1;
    end else if (ar_fire) begin
      ar_pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ar_start) ar_addr_reg <= base_reg + {6'd0, issued_reg, 5'd0};
  end

  assign m_ddr_ar_valid = ar_pending_reg;
  assign m_ddr_ar_addr  = ar_addr_reg;
  assign m_ddr_ar_len   = BURST - 1;
  assign m_ddr_r_ready  = rst_n;

  // -------------------------------------------------------------------------
  // Beat buffer
  // -------------------------------------------------------------------------
  wire                       fifo_valid;
  wire                       fifo_pop;
  wire [`BFT_DDR_DATA_W-1:0] fifo_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                       fifo_ready;
  wire [                7:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bft_fifo_ram #(
      .WIDTH(`BFT_DDR_DATA_W),
      .DEPTH(BUF_BEATS)
  ) u_beats (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(m_ddr_r_valid),
      .s_ready(fifo_ready),
      .s_data (m_ddr_r_data),
      .m_valid(fifo_valid),
      .m_ready(fifo_pop),
      .m_data (fifo_data),
      .count  (fifo_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      reserved_reg <= 8'd0;
    end else begin
      reserved_reg <= reserved_reg + (ar_start ? BURST[7:0] : 8'd0) - {7'd0, fifo_pop};
    end
  end

  // -------------------------------------------------------------------------
  // Word stage: the eight words of a beat are filtered at once, and the words
  // kept leave one a cycle, so a beat with nothing to look up costs one cycle
  // -------------------------------------------------------------------------
  reg [`BFT_DDR_DATA_W-1:0] beat_reg;
  reg                       beat_valid_reg;
  reg [         BEAT_W-1:0] beat_no_reg;
  reg [                7:0] sent_reg;

  // summary words: the position comes from the index, the GMI from the word
  function summary_keep;
    /* verilator lint_off UNUSEDSIGNAL */
    input [31:0] entry;
    input [21:0] position;
    /* verilator lint_on UNUSEDSIGNAL */
    input [6:0] dies;
    input [2:0] planes;
    input [11:0] pages;
    input [11:0] extents;
    begin
      summary_keep = !entry[31] && ({1'b0, position[9:4]} < dies) && ({1'b0, position[3:2]} < planes) &&
          (position[21:10] < pages) && ({1'b0, entry[30:20]} < extents);
    end
  endfunction

  // Map words: the position comes from the entry, the GMI from the index. A write-buffer slot is
  // looked up too, because it may still owe the victim a decrement (see the safety net).
  function map_keep;
    /* verilator lint_off UNUSEDSIGNAL */
    input [31:0] entry;
    /* verilator lint_on UNUSEDSIGNAL */
    input [`BFT_SB_W-1:0] sb;
    input [6:0] dies;
    input [2:0] planes;
    input [11:0] pages;
    begin
      map_keep = ((entry[13:2] != `BFT_PAGE_SPECIAL) && (entry[23:14] == sb) &&
          ({1'b0, entry[31:26]} < dies) && ({1'b0, entry[25:24]} < planes) &&
          (entry[13:2] < pages)) || ((entry[13:2] == `BFT_PAGE_SPECIAL) && (entry[31:24] == 8'd0));
    end
  endfunction

  reg [7:0] keep;
  integer lane;
  always @(*) begin
    for (lane = 0; lane < 8; lane = lane + 1) begin
      if (map_reg) begin
        keep[lane] =
            map_keep(beat_reg[lane*32+:32], sb_reg, reg_geom_dies, reg_geom_planes, reg_geom_pages);
      end else begin
        keep[lane] = summary_keep(
          beat_reg[lane*32+:32],
          {
            beat_no_reg[18:0], lane[2:0]
          },
          reg_geom_dies,
          reg_geom_planes,
          reg_geom_pages,
          map_extents
        );
      end
    end
  end

  wire [7:0] pending = (abort || !beat_valid_reg) ? 8'd0 : (keep & ~sent_reg);
  reg [2:0] pick;
  reg [7:0] pick_bit;
  integer pick_lane;
  always @(*) begin
    pick     = 3'd0;
    pick_bit = 8'd0;
    for (pick_lane = 7; pick_lane >= 0; pick_lane = pick_lane - 1) begin
      if (pending[pick_lane]) begin
        pick     = pick_lane[2:0];
        pick_bit = 8'd1 << pick_lane;
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] index = {beat_no_reg, pick};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] word = beat_reg[pick*32+:32];
  wire [`BFT_GMI_W-1:0] word_gmi = map_reg ? index[`BFT_GMI_W-1:0] : word[`BFT_GMI_W-1:0];
  wire [21:0] word_pos = map_reg ? {word[13:2], word[31:26], word[25:24], word[1:0]} : index[21:0];

  reg lk_valid_reg;
  reg [`BFT_GMI_W-1:0] lk_gmi_reg;
  reg [`BFT_MCTX_W-1:0] lk_ctx_reg;

  wire lk_free = !lk_valid_reg || lk_ready;
  wire word_go = (pending != 8'd0) && lk_free && lk_allow;
  wire beat_end = beat_valid_reg && ((pending == 8'd0) || (word_go && (pending == pick_bit)));
  assign fifo_pop = fifo_valid && (!beat_valid_reg || beat_end);

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg <= 1'b0;
      lk_valid_reg   <= 1'b0;
    end else begin
      if (fifo_pop) beat_valid_reg <= 1'b1;
      else if (beat_end) beat_valid_reg <= 1'b0;
      if (word_go) lk_valid_reg <= 1'b1;
      else if (lk_ready) lk_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_IDLE) begin
      beat_no_reg <= {BEAT_W{1'b0}};
    end else if (beat_end) begin
      beat_no_reg <= beat_no_reg + 1'b1;
    end
    if (fifo_pop) begin
      beat_reg <= fifo_data;
      sent_reg <= 8'd0;
    end else if (word_go) begin
      sent_reg <= sent_reg | pick_bit;
    end
    if (word_go) begin
      lk_gmi_reg <= word_gmi;
      lk_ctx_reg <= {1'b0, victim_reg, word_pos};
    end
  end

  assign lk_valid = lk_valid_reg;
  assign lk_gmi   = lk_gmi_reg;
  assign lk_ctx   = lk_ctx_reg;

  // -------------------------------------------------------------------------
  // Scan control
  // -------------------------------------------------------------------------
  wire drained = (ar_done || abort) && !ar_pending_reg && (reserved_reg == 8'd0) && !beat_valid_reg && !lk_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE: if (start_valid) state_reg <= ST_RUN;
        ST_RUN:  if (drained) state_reg <= ST_DONE;
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_IDLE && start_valid) begin
      map_reg    <= start_map;
      victim_reg <= start_victim;
      sb_reg     <= start_sb;
      issued_reg <= {BEAT_W{1'b0}};
      if (start_map) begin
        base_reg  <= {reg_l2p_base, 12'd0};
        total_reg <= {map_extents, 17'd0};
      end else begin
        base_reg  <= {start_stage, 12'd0};
        total_reg <= {10'd0, reg_geom_pages, 7'd0};
      end
    end else if (ar_start) begin
      issued_reg <= issued_reg + BURST;
    end
  end

  assign busy = (state_reg != ST_IDLE);
  assign done = (state_reg == ST_DONE);

endmodule
