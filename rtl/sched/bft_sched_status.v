// Status return of the scheduler.
// Each channel's status enters a skid buffer and is routed by the class of its op id to one
// of five output registers, each arbitrated round robin across the channels. A channel
// whose destination is busy holds only its own skid, so the other channels keep moving.
// The channel's own ABORT statuses enter the same skid ahead of s_nstat, and the OK of a
// group program sent without its fenced planes enters it as an ABORT.
`include "bft_defs.vh"

module bft_sched_status (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                live,
    input  wire [           `BFT_CHANNELS-1:0] s_nstat_valid,
    output wire [           `BFT_CHANNELS-1:0] s_nstat_ready,
    input  wire [`BFT_CHANNELS*`BFT_NST_W-1:0] s_nstat_data,
    input  wire [           `BFT_CHANNELS-1:0] abort_valid,
    output wire [           `BFT_CHANNELS-1:0] abort_ready,
    input  wire [`BFT_CHANNELS*`BFT_NST_W-1:0] abort_data,
    input  wire [         `BFT_CHANNELS*8-1:0] stripped,
    output wire [           `BFT_CHANNELS-1:0] stat_valid,
    output wire [`BFT_CHANNELS*`BFT_NST_W-1:0] stat_data,
    output wire [           `BFT_CHANNELS-1:0] stat_take,
    output wire                                hrst_valid,
    input  wire                                hrst_ready,
    output wire [             `BFT_OPID_W-1:0] hrst_opid,
    output wire [                         3:0] hrst_status,
    output wire                                pst_valid,
    input  wire                                pst_ready,
    output wire [             `BFT_OPID_W-1:0] pst_opid,
    output wire [                         3:0] pst_status,
    output wire [              `BFT_DIE_W-1:0] pst_die,
    output wire [            `BFT_PLANE_W-1:0] pst_plane,
    output wire                                est_valid,
    input  wire                                est_ready,
    output wire [             `BFT_OPID_W-1:0] est_opid,
    output wire [                         3:0] est_status,
    output wire [              `BFT_DIE_W-1:0] est_die,
    output wire [            `BFT_PLANE_W-1:0] est_plane,
    output wire                                jst_valid,
    input  wire                                jst_ready,
    output wire [             `BFT_OPID_W-1:0] jst_opid,
    output wire [                         3:0] jst_status,
    output wire                                gst_valid,
    input  wire                                gst_ready,
    output wire [             `BFT_OPID_W-1:0] gst_opid,
    output wire [                         3:0] gst_status,
    output wire                                drop
);

  localparam CH = `BFT_CHANNELS;
  localparam DESTS = 5;
  localparam [2:0] DST_HOST = 3'd0;
  localparam [2:0] DST_PROGRAM = 3'd1;
  localparam [2:0] DST_ERASE = 3'd2;
  localparam [2:0] DST_JRNL = 3'd3;
  localparam [2:0] DST_GC = 3'd4;
  localparam [2:0] DST_NONE = 3'd5;

  // -------------------------------------------------------------------------
  // Channel skids
  // -------------------------------------------------------------------------
  wire [CH-1:0] skid_ready;
  wire [CH-1:0] out_take;

  genvar c;
  generate
    for (c = 0; c < CH; c = c + 1) begin : g_skid
      wire [`BFT_NST_W-1:0] nstat = s_nstat_data[c*`BFT_NST_W+:`BFT_NST_W];
      // only the die within the channel and the op class are read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`BFT_DIE_W-1:0] nstat_die = nstat[`BFT_NST_DIE];
      wire [`BFT_OPID_W-1:0] nstat_opid = nstat[`BFT_NST_OPID];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [7:0] chan_stripped = stripped[c*8+:8];
      wire strip_ok = chan_stripped[nstat_die[`BFT_DIE_W-1:3]] &&
                      (nstat_opid[`BFT_OPID_CLASS] == `BFT_OIC_PROGRAM) &&
                      (nstat[`BFT_NST_STATUS] == `BFT_NSTS_OK);
      reg [`BFT_NST_W-1:0] nstat_in;
      always @(*) begin
        nstat_in = nstat;
        if (strip_ok) nstat_in[`BFT_NST_STATUS] = `BFT_NSTS_ABORT;
      end

      bft_skid #(
          .WIDTH(`BFT_NST_W)
      ) u_skid (
          .clk(clk),
          .rst_n(rst_n),
          .s_valid((s_nstat_valid[c] && live) || abort_valid[c]),
          .s_ready(skid_ready[c]),
          .s_data(abort_valid[c] ? abort_data[c*`BFT_NST_W+:`BFT_NST_W] : nstat_in),
          .m_valid(stat_valid[c]),
          .m_ready(out_take[c]),
          .m_data(stat_data[c*`BFT_NST_W+:`BFT_NST_W])
      );
    end
  endgenerate

  assign s_nstat_ready = skid_ready & {CH{live}} & ~abort_valid;
  assign abort_ready = skid_ready;
  assign stat_take = out_take;

  // -------------------------------------------------------------------------
  // Routing by op id class
  // -------------------------------------------------------------------------
  reg [2:0] dest[0:CH-1];
  integer i;
  always @(*) begin
    for (i = 0; i < CH; i = i + 1) begin
      case (stat_data[i*`BFT_NST_W+13+:3])
        `BFT_OIC_HOST_READ: dest[i] = DST_HOST;
        `BFT_OIC_PROGRAM:   dest[i] = DST_PROGRAM;
        `BFT_OIC_ERASE:     dest[i] = DST_ERASE;
        `BFT_OIC_JRNL:      dest[i] = DST_JRNL;
        `BFT_OIC_GC_READ:   dest[i] = DST_GC;
        default:            dest[i] = DST_NONE;
      endcase
    end
  end

  reg [DESTS-1:0] out_valid_reg;
  reg [`BFT_NST_W-1:0] out_data_reg[0:DESTS-1];
  wire [DESTS-1:0] out_ready = {gst_ready, jst_ready, est_ready, pst_ready, hrst_ready};
  wire [DESTS-1:0] out_free = ~out_valid_reg | out_ready;
  wire [CH-1:0] grant[0:DESTS-1];
  wire [DESTS-1:0] grant_any;
  reg [CH-1:0] request[0:DESTS-1];
  reg [CH-1:0] drop_take;

  integer k;
  always @(*) begin
    for (k = 0; k < DESTS; k = k + 1) begin
      for (i = 0; i < CH; i = i + 1) begin
        request[k][i] = stat_valid[i] && (dest[i] == k[2:0]) && out_free[k];
      end
    end
    for (i = 0; i < CH; i = i + 1) drop_take[i] = stat_valid[i] && (dest[i] == DST_NONE);
  end

  genvar t;
  generate
    for (t = 0; t < DESTS; t = t + 1) begin : g_dest
      bft_rr_arb #(
          .N(CH)
      ) u_arb (
          .clk        (clk),
          .rst_n      (rst_n),
          .request    (request[t]),
          .accept     (grant_any[t]),
          .grant      (grant[t]),
          .grant_valid(grant_any[t])
      );
    end
  endgenerate

  assign out_take = grant[0] | grant[1] | grant[2] | grant[3] | grant[4] | drop_take;
  assign drop = |drop_take;

  reg [`BFT_NST_W-1:0] winner[0:DESTS-1];
  always @(*) begin
    for (k = 0; k < DESTS; k = k + 1) begin
      winner[k] = {`BFT_NST_W{1'b0}};
      for (i = 0; i < CH; i = i + 1) begin
        if (grant[k][i]) winner[k] = stat_data[i*`BFT_NST_W+:`BFT_NST_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= {DESTS{1'b0}};
    end else begin
      for (k = 0; k < DESTS; k = k + 1) begin
        if (out_free[k]) out_valid_reg[k] <= grant_any[k];
      end
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < DESTS; k = k + 1) begin
      if (out_free[k] && grant_any[k]) out_data_reg[k] <= winner[k];
    end
  end

  // -------------------------------------------------------------------------
  // Outputs
  // -------------------------------------------------------------------------
  assign hrst_valid  = out_valid_reg[DST_HOST];
  assign hrst_opid   = out_data_reg[DST_HOST][`BFT_NST_OPID];
  assign hrst_status = out_data_reg[DST_HOST][`BFT_NST_STATUS];
  assign pst_valid   = out_valid_reg[DST_PROGRAM];
  assign pst_opid    = out_data_reg[DST_PROGRAM][`BFT_NST_OPID];
  assign pst_status  = out_data_reg[DST_PROGRAM][`BFT_NST_STATUS];
  assign pst_die     = out_data_reg[DST_PROGRAM][`BFT_NST_DIE];
  assign pst_plane   = out_data_reg[DST_PROGRAM][`BFT_NST_PLANE];
  assign est_valid   = out_valid_reg[DST_ERASE];
  assign est_opid    = out_data_reg[DST_ERASE][`BFT_NST_OPID];
  assign est_status  = out_data_reg[DST_ERASE][`BFT_NST_STATUS];
  assign est_die     = out_data_reg[DST_ERASE][`BFT_NST_DIE];
  assign est_plane   = out_data_reg[DST_ERASE][`BFT_NST_PLANE];
  assign jst_valid   = out_valid_reg[DST_JRNL];
  assign jst_opid    = out_data_reg[DST_JRNL][`BFT_NST_OPID];
  assign jst_status  = out_data_reg[DST_JRNL][`BFT_NST_STATUS];
  assign gst_valid   = out_valid_reg[DST_GC];
  assign gst_opid    = out_data_reg[DST_GC][`BFT_NST_OPID];
  assign gst_status  = out_data_reg[DST_GC][`BFT_NST_STATUS];

endmodule
