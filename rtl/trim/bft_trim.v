// Background unmap engine. Each queued range is cut into segment UNMAP
// operations, which are issued back to back while the row buffer has room
// reserved for every row result they will return, so the map-cache result
// stream never waits on this unit. Host TRIM ranges and namespace unmaps have
// a segment generator each and take turns. Row results are packed into the
// buffer and drained one entry a cycle into count decrements (NAND values) and
// previous-value drops (BUFRES values). A range is reported done once the last
// row of its last outstanding operation has drained and its decrements and
// drops have been handed over.
`include "bft_defs.vh"

module bft_trim (
    input wire clk,
    input wire rst_n,

    // ranges from the front end
    input  wire                      trq_valid,
    output wire                      trq_ready,
    input  wire [`BFT_TRIM_ID_W-1:0] trq_id,
    input  wire [    `BFT_GMI_W-1:0] trq_gmi,
    input  wire [              16:0] trq_count,
    output wire                      trdone_valid,
    output wire [`BFT_TRIM_ID_W-1:0] trdone_id,

    // namespace unmaps from bft_cfg, one range at a time
    input  wire                  nsq_valid,
    output wire                  nsq_ready,
    input  wire [`BFT_GMI_W-1:0] nsq_gmi,
    input  wire [          20:0] nsq_count,
    input  wire                  nsq_fence,
    output wire                  nsdone_valid,

    // host command acceptances and completions, for the namespace fence
    input wire                  host_cmd_valid,
    input wire                  host_cmd_ready,
    input wire [`BFT_TAG_W-1:0] host_cmd_tag,
    input wire                  host_cpl_valid,
    input wire                  host_cpl_ready,
    input wire [`BFT_CPL_W-1:0] host_cpl_data,

    // segment unmaps
    output wire                   trim_map_valid,
    input  wire                   trim_map_ready,
    output wire [ `BFT_MOP_W-1:0] trim_map_op,
    output wire [ `BFT_GMI_W-1:0] trim_map_gmi,
    output wire [ `BFT_PUA_W-1:0] trim_map_value,
    output wire [ `BFT_PUA_W-1:0] trim_map_expect,
    output wire [`BFT_MCTX_W-1:0] trim_map_ctx,

    // map-cache results
    input  wire                        mres_valid,
    input  wire [      `BFT_MCL_W-1:0] mres_client,
    input  wire [      `BFT_MOP_W-1:0] mres_op,
    input  wire [      `BFT_GMI_W-1:0] mres_gmi,
    input  wire [     `BFT_MCTX_W-1:0] mres_ctx,
    input  wire [      `BFT_ROW_W-1:0] mres_row,
    input  wire [`BFT_ROW_ENTRIES-1:0] mres_row_mask,
    input  wire                        mres_last,
    output wire                        trim_mres_ready,

    // valid-count decrements and previous-value drops
    output wire                   tcnt_valid,
    input  wire                   tcnt_ready,
    output wire [  `BFT_SB_W-1:0] tcnt_sb,
    output wire                   tdrop_valid,
    input  wire                   tdrop_ready,
    output wire [`BFT_SLOT_W-1:0] tdrop_slot,

    output wire [`BFT_TRIM_EVT_W-1:0] trim_events
);

  localparam HOST_ID_W = `BFT_TRIM_ID_W;
  localparam HOST_IDS = `BFT_TRIMS;

  // ids of host ranges, then one more for the namespace range
  localparam ID_W = HOST_ID_W + 1;
  localparam IDS = HOST_IDS + 1;
  localparam [ID_W-1:0] NS_ID = HOST_IDS[ID_W-1:0];
  localparam ROWS = `BFT_ROW_ENTRIES;
  localparam RANGE_W = HOST_ID_W + `BFT_GMI_W + 17;
  localparam ROW_DEPTH = 16;
  localparam ROW_CNT_W = 5;
  localparam OUT_W = 5;

  // packed row: final flag, id, pending mask, BUFRES mask, value bits 23:14 and 1:0
  localparam ROW_HI = `BFT_SB_W;
  localparam ENTRY_W = 1 + ID_W + 2 * ROWS + ROWS * (ROW_HI + 2);

  reg alive_reg;
  always @(posedge clk) begin
    if (!rst_n) alive_reg <= 1'b0;
    else alive_reg <= 1'b1;
  end

  // range queue
  wire               range_ready;
  wire               range_valid;
  wire [RANGE_W-1:0] range_data;
  wire               range_pop;
  wire [        3:0] range_count;

  bft_fifo #(
      .WIDTH(RANGE_W),
      .DEPTH(HOST_IDS)
  ) u_ranges (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(trq_valid && alive_reg),
      .s_ready(range_ready),
      .s_data ({trq_id, trq_gmi, trq_count}),
      .m_valid(range_valid),
      .m_ready(range_pop),
      .m_data (range_data),
      .count  (range_count)
  );

  assign trq_ready = range_ready && alive_reg && rst_n;

  // segment generators
  reg                   seg_active_reg;
  reg  [ HOST_ID_W-1:0] seg_id_reg;
  reg  [`BFT_GMI_W-1:0] seg_gmi_reg;
  reg  [          16:0] seg_left_reg;
  reg                   ns_active_reg;
  reg                   ns_wait_reg;
  reg  [`BFT_GMI_W-1:0] ns_gmi_reg;
  reg  [          20:0] ns_left_reg;
  reg                   turn_ns_reg;

  wire                  fence_clear;
  wire                  ns_take = nsq_valid && nsq_ready;
  wire                  host_can = seg_active_reg;
  wire                  ns_can = ns_active_reg && !ns_wait_reg;
  wire                  use_ns = ns_can && (!host_can || turn_ns_reg);
  wire [`BFT_GMI_W-1:0] cur_gmi = use_ns ? ns_gmi_reg : seg_gmi_reg;
  wire [          20:0] cur_left = use_ns ? ns_left_reg : {4'd0, seg_left_reg};
  wire [      ID_W-1:0] cur_id = use_ns ? NS_ID : {1'b0, seg_id_reg};

  wire [           5:0] seg_first = cur_gmi[5:0];
  wire [           6:0] seg_room = 7'd64 - {1'b0, seg_first};
  wire                  seg_final = (cur_left <= {14'd0, seg_room});
  wire [           5:0] seg_left_m1 = cur_left[5:0] - 6'd1;
  wire [           5:0] seg_last = seg_final ? (seg_first + seg_left_m1) : 6'd63;
  wire [           3:0] seg_rows = {1'b0, seg_last[5:3]} - {1'b0, seg_first[5:3]} + 4'd1;

  // row buffer credit: rows held plus rows reserved by operations in flight
  wire [ ROW_CNT_W-1:0] buf_count;
  reg  [ ROW_CNT_W-1:0] reserved_reg;
  wire [   ROW_CNT_W:0] credit_need = {1'b0, buf_count} + {1'b0, reserved_reg} + {2'b00, seg_rows};
  wire                  credit_ok = (credit_need <= ROW_DEPTH[ROW_CNT_W:0]);

  wire                  map_free;
  wire [`BFT_GMI_W-1:0] map_gmi;
  wire [           5:0] map_last;
  wire [      ID_W-1:0] map_id;

  wire                  issue = (host_can || ns_can) && map_free && credit_ok;
  wire                  issue_host = issue && !use_ns;
  wire                  issue_ns = issue && use_ns;
  assign range_pop = !seg_active_reg && range_valid;
  // the namespace id is reused only after the done of the range before
  reg ns_open_reg;
  reg nsdone_reg;
  assign nsq_ready = !ns_open_reg && alive_reg && rst_n;

  // per-range bookkeeping
  reg [OUT_W-1:0] outstanding_reg[0:IDS-1];
  reg [IDS-1:0] issued_all_reg;

  // A row result is packed and registered in the cycle it arrives and counted in the next,
  // because the result stream comes late in the cycle from the map cache.
  wire             mres_take = mres_valid && trim_mres_ready && (mres_client == `BFT_MCL_TRIM) &&
                               (mres_op == `BFT_MOP_UNMAP);
  reg take_reg;
  reg [ID_W-1:0] take_id_reg;
  reg take_last_reg;
  wire take = take_reg;
  wire [ID_W-1:0] take_id = take_id_reg;
  wire             take_final = take_last_reg && issued_all_reg[take_id] &&
                                (outstanding_reg[take_id] == {{(OUT_W - 1) {1'b0}}, 1'b1});

  always @(posedge clk) begin
    if (!rst_n) begin
      seg_active_reg <= 1'b0;
      seg_id_reg     <= {HOST_ID_W{1'b0}};
      seg_gmi_reg    <= {`BFT_GMI_W{1'b0}};
      seg_left_reg   <= 17'd0;
    end else if (range_pop) begin
      seg_active_reg <= 1'b1;
      seg_id_reg     <= range_data[RANGE_W-1-:HOST_ID_W];
      seg_gmi_reg    <= range_data[16+`BFT_GMI_W-:`BFT_GMI_W];
      seg_left_reg   <= range_data[16:0];
    end else if (issue_host) begin
      seg_gmi_reg  <= {seg_gmi_reg[`BFT_GMI_W-1:6] + 1'b1, 6'd0};
      seg_left_reg <= seg_left_reg - {10'd0, seg_room};
      if (seg_final) seg_active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) ns_open_reg <= 1'b0;
    else if (ns_take) ns_open_reg <= 1'b1;
    else if (nsdone_reg) ns_open_reg <= 1'b0;
  end

  // the namespace range waits for its fence before its first segment
  always @(posedge clk) begin
    if (!rst_n) begin
      ns_active_reg <= 1'b0;
      ns_wait_reg   <= 1'b0;
      ns_gmi_reg    <= {`BFT_GMI_W{1'b0}};
      ns_left_reg   <= 21'd0;
      turn_ns_reg   <= 1'b0;
    end else begin
      if (issue) turn_ns_reg <= !use_ns;
      if (ns_take) begin
        ns_active_reg <= 1'b1;
        ns_wait_reg   <= nsq_fence;
        ns_gmi_reg    <= nsq_gmi;
        ns_left_reg   <= nsq_count;
      end else begin
        if (ns_wait_reg && fence_clear) ns_wait_reg <= 1'b0;
        if (issue_ns) begin
          ns_gmi_reg  <= {ns_gmi_reg[`BFT_GMI_W-1:6] + 1'b1, 6'd0};
          ns_left_reg <= ns_left_reg - {14'd0, seg_room};
          if (seg_final) ns_active_reg <= 1'b0;
        end
      end
    end
  end

  bft_trim_fence u_fence (
      .clk      (clk),
      .rst_n    (rst_n),
      .cmd_valid(host_cmd_valid),
      .cmd_ready(host_cmd_ready),
      .cmd_tag  (host_cmd_tag),
      .cpl_valid(host_cpl_valid),
      .cpl_ready(host_cpl_ready),
      .cpl_data (host_cpl_data),
      .start    (ns_take && nsq_fence),
      .clear    (fence_clear)
  );

  // operations leave through a two-entry slice, so the map-cache ready ends there
  bft_skid #(
      .WIDTH(`BFT_GMI_W + 6 + ID_W)
  ) u_map (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(issue),
      .s_ready(map_free),
      .s_data ({cur_gmi, seg_last, cur_id}),
      .m_valid(trim_map_valid),
      .m_ready(trim_map_ready),
      .m_data ({map_gmi, map_last, map_id})
  );

  integer k;
  always @(posedge clk) begin
    if (!rst_n) begin
      issued_all_reg <= {IDS{1'b0}};
      for (k = 0; k < IDS; k = k + 1) outstanding_reg[k] <= {OUT_W{1'b0}};
    end else begin
      for (k = 0; k < IDS; k = k + 1) begin
        if (issue && (cur_id == k[ID_W-1:0]) && !(take && take_last_reg && (take_id == k[ID_W-1:0])))
          outstanding_reg[k] <= outstanding_reg[k] + 1'b1;
        else if (!(issue && (cur_id == k[ID_W-1:0])) && take && take_last_reg &&
                 (take_id == k[ID_W-1:0]))
          outstanding_reg[k] <= outstanding_reg[k] - 1'b1;
      end
      if (range_pop) issued_all_reg[{1'b0, range_data[RANGE_W-1-:HOST_ID_W]}] <= 1'b0;
      if (ns_take) issued_all_reg[NS_ID] <= 1'b0;
      if (issue && seg_final) issued_all_reg[cur_id] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) reserved_reg <= {ROW_CNT_W{1'b0}};
    else
      reserved_reg <= reserved_reg + (issue ? {1'b0, seg_rows} : {ROW_CNT_W{1'b0}}) -
                         (take ? {{(ROW_CNT_W - 1) {1'b0}}, 1'b1} : {ROW_CNT_W{1'b0}});
  end

  assign trim_map_op     = `BFT_MOP_UNMAP;
  assign trim_map_gmi    = map_gmi;
  assign trim_map_value  = {{(`BFT_PUA_W - 6) {1'b0}}, map_last};
  assign trim_map_expect = {`BFT_PUA_W{1'b0}};
  assign trim_map_ctx    = {{(`BFT_MCTX_W - ID_W) {1'b0}}, map_id};
  assign trim_mres_ready = rst_n;

  // pack each row result
  reg     [       ROWS-1:0] pack_pending;
  reg     [       ROWS-1:0] pack_bufres;
  reg     [ROWS*ROW_HI-1:0] pack_hi;
  reg     [     ROWS*2-1:0] pack_lo;
  reg     [ `BFT_PUA_W-1:0] old_value;

  integer                   r;
  always @(*) begin
    for (r = 0; r < ROWS; r = r + 1) begin
      old_value = mres_row[r*`BFT_PUA_W+:`BFT_PUA_W];
      pack_bufres[r] = mres_row_mask[r] && `BFT_IS_BUFRES(old_value);
      pack_pending[r] = mres_row_mask[r] && (`BFT_IS_BUFRES(old_value) || `BFT_IS_NAND(old_value));
      pack_hi[r*ROW_HI+:ROW_HI] = old_value[`BFT_PUA_BLOCK];
      pack_lo[r*2+:2] = old_value[`BFT_PUA_UNIT];
    end
  end

  reg [       ROWS-1:0] take_pending_reg;
  reg [       ROWS-1:0] take_bufres_reg;
  reg [ROWS*ROW_HI-1:0] take_hi_reg;
  reg [     ROWS*2-1:0] take_lo_reg;

  always @(posedge clk) begin
    if (!rst_n) take_reg <= 1'b0;
    else take_reg <= mres_take;
  end

  always @(posedge clk) begin
    if (mres_take) begin
      take_id_reg      <= mres_ctx[ID_W-1:0];
      take_last_reg    <= mres_last;
      take_pending_reg <= pack_pending;
      take_bufres_reg  <= pack_bufres;
      take_hi_reg      <= pack_hi;
      take_lo_reg      <= pack_lo;
    end
  end

  wire               buf_ready;
  wire               head_valid;
  wire [ENTRY_W-1:0] head;
  wire               head_pop;

  bft_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(ROW_DEPTH)
  ) u_rows (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(take),
      .s_ready(buf_ready),
      .s_data ({take_final, take_id, take_pending_reg, take_bufres_reg, take_hi_reg, take_lo_reg}),
      .m_valid(head_valid),
      .m_ready(head_pop),
      .m_data (head),
      .count  (buf_count)
  );

  wire                      head_final = head[ENTRY_W-1];
  wire    [       ID_W-1:0] head_id = head[ENTRY_W-2-:ID_W];
  wire    [       ROWS-1:0] head_pending = head[ENTRY_W-2-ID_W-:ROWS];
  wire    [       ROWS-1:0] head_bufres = head[ENTRY_W-2-ID_W-ROWS-:ROWS];
  wire    [ROWS*ROW_HI-1:0] head_hi = head[ROWS*2+:ROWS*ROW_HI];
  wire    [     ROWS*2-1:0] head_lo = head[ROWS*2-1:0];

  // drain, one entry a cycle
  reg     [       ROWS-1:0] done_mask_reg;
  reg                       done_wait_reg;
  reg     [       ID_W-1:0] done_id_reg;
  reg                       trdone_reg;
  reg     [  HOST_ID_W-1:0] trdone_id_reg;

  wire    [       ROWS-1:0] left = head_pending & ~done_mask_reg;
  reg     [            2:0] sel;
  integer                   e;
  always @(*) begin
    sel = 3'd0;
    for (e = ROWS - 1; e >= 0; e = e - 1) begin
      if (left[e]) sel = e[2:0];
    end
  end

  wire [ROWS-1:0] sel_bit = {{(ROWS - 1) {1'b0}}, 1'b1} << sel;
  wire sel_bufres = head_bufres[sel];
  wire [ROW_HI-1:0] sel_hi = head_hi[sel*ROW_HI+:ROW_HI];
  wire [1:0] sel_lo = head_lo[sel*2+:2];
  wire tcnt_free;
  wire tdrop_free;
  wire drain_on = head_valid && !done_wait_reg;
  wire emit = drain_on && (left != {ROWS{1'b0}}) && (sel_bufres ? tdrop_free : tcnt_free);
  wire [ROWS-1:0] left_after = left & ~(emit ? sel_bit : {ROWS{1'b0}});
  assign head_pop = drain_on && (left_after == {ROWS{1'b0}});
  wire done_fire = done_wait_reg && !tcnt_valid && !tdrop_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_mask_reg <= {ROWS{1'b0}};
      done_wait_reg <= 1'b0;
      done_id_reg   <= {ID_W{1'b0}};
      trdone_reg    <= 1'b0;
      trdone_id_reg <= {HOST_ID_W{1'b0}};
      nsdone_reg    <= 1'b0;
    end else begin
      trdone_reg <= done_fire && (done_id_reg != NS_ID);
      nsdone_reg <= done_fire && (done_id_reg == NS_ID);
      if (done_fire) begin
        done_wait_reg <= 1'b0;
        trdone_id_reg <= done_id_reg[HOST_ID_W-1:0];
      end
      if (head_pop) begin
        done_mask_reg <= {ROWS{1'b0}};
        if (head_final) begin
          done_wait_reg <= 1'b1;
          done_id_reg   <= head_id;
        end
      end else if (emit) begin
        done_mask_reg <= done_mask_reg | sel_bit;
      end
    end
  end

  // Decrements and drops leave through two-entry slices, so the drain sees only flops and
  // the readies of the count and slot units end at the slices.
  bft_skid #(
      .WIDTH(`BFT_SB_W)
  ) u_tcnt (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(emit && !sel_bufres),
      .s_ready(tcnt_free),
      .s_data (sel_hi),
      .m_valid(tcnt_valid),
      .m_ready(tcnt_ready),
      .m_data (tcnt_sb)
  );

  bft_skid #(
      .WIDTH(`BFT_SLOT_W)
  ) u_tdrop (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(emit && sel_bufres),
      .s_ready(tdrop_free),
      .s_data ({sel_hi, sel_lo}),
      .m_valid(tdrop_valid),
      .m_ready(tdrop_ready),
      .m_data (tdrop_slot)
  );

  assign trdone_valid = trdone_reg;
  assign trdone_id    = trdone_id_reg;
  assign nsdone_valid = nsdone_reg;

  // events
  reg segment_event_reg;
  always @(posedge clk) begin
    if (!rst_n) segment_event_reg <= 1'b0;
    else segment_event_reg <= trim_map_valid && trim_map_ready;
  end

  assign trim_events = {trdone_reg, segment_event_reg};

  // the segment number is carried in the context and the request, not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = &{mres_gmi, mres_ctx[`BFT_MCTX_W-1:ID_W], range_count, buf_ready};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
