// Map cache data path: row read, compute and row write with the result.
// The array is eight one-port banks, one per row of a segment, read and
// written in whole rows. Computed rows go into a four-entry row buffer that
// merges writes to one row and drains into a bank whenever that bank is not
// being read, and every array read is forwarded from the buffer, so a row
// written a cycle ago is never read stale. The line engine gets a bank in the
// cycles that passes and drains leave free.
`include "bft_defs.vh"
`include "bft_mapc_defs.vh"

module bft_mapc_data (
    input wire clk,
    input wire rst_n,

    // passes from the way compare
    input  wire                          p_valid,
    output wire                          p_ready,
    input  wire [    `BFT_MAPC_PK_W-1:0] p_kind,
    input  wire [    `BFT_MAPC_RS_W-1:0] p_src,
    input  wire [  `BFT_MAPC_AROW_W-1:0] p_arow,
    input  wire [  `BFT_MAPC_MSHR_W-1:0] p_mshr,
    input  wire [   `BFT_MAPC_OPB_W-1:0] p_opb,
    input  wire                          p_res,
    input  wire                          p_last,
    input  wire                          p_rbw,
    input  wire                          p_wpush,
    input  wire                          p_cpush,
    input  wire [        `BFT_SEG_W-1:0] p_wseg,
    input  wire [`BFT_MAPC_ROWSEL_W-1:0] p_wrow,
    input  wire [`BFT_MAPC_ROWSEL_W-1:0] p_wlen,
    input  wire [    `BFT_MAPC_BK_W-1:0] p_bkind,
    input  wire [  `BFT_MAPC_MSHR_W-1:0] p_bidx,
    input  wire                          p_hrel,

    // line engine access
    input  wire                          lw_valid,
    input  wire [  `BFT_MAPC_AROW_W-1:0] lw_arow,
    input  wire                          lw_urgent,
    output wire                          lw_grant,
    output wire [        `BFT_ROW_W-1:0] lw_rdata,
    input  wire                          lf_valid,
    input  wire [  `BFT_MAPC_MSHR_W-1:0] lf_mshr,
    input  wire [`BFT_MAPC_ROWSEL_W-1:0] lf_row,
    output wire                          lf_grant,
    output wire [        `BFT_ROW_W-1:0] lf_rdata,
    input  wire                          la_valid,
    input  wire [  `BFT_MAPC_AROW_W-1:0] la_arow,
    input  wire [        `BFT_ROW_W-1:0] la_data,
    input  wire                          la_urgent,
    output wire                          la_grant,

    // fetched beats into the MSHR buffer
    input wire                  mb_we,
    input wire [           1:0] mb_bank,
    input wire [           5:0] mb_addr,
    input wire [`BFT_ROW_W-1:0] mb_wdata,

    // write beats and bursts
    output reg                           wq_valid,
    output reg  [        `BFT_ROW_W-1:0] wq_data,
    output reg  [   `BFT_DDR_STRB_W-1:0] wq_strb,
    output reg                           wq_last,
    output reg                           aq_valid,
    output wire [        `BFT_SEG_W-1:0] aq_seg,
    output wire [`BFT_MAPC_ROWSEL_W-1:0] aq_row,
    output wire [`BFT_MAPC_ROWSEL_W-1:0] aq_len,
    output wire [    `BFT_MAPC_BK_W-1:0] aq_bkind,
    output wire [  `BFT_MAPC_MSHR_W-1:0] aq_bidx,
    output wire [   `BFT_MAPC_OPB_W-1:0] aq_opb,

    // rows for the copy engine
    output reg                        cq_valid,
    output wire [     `BFT_ROW_W-1:0] cq_data,
    output wire                       cq_last,
    output wire [`BFT_MAPC_OPB_W-1:0] cq_opb,

    // MSHR hold release and unused write credit
    output reg                         hold_dec,
    output wire [`BFT_MAPC_MSHR_W-1:0] hold_dec_idx,
    output reg                         cas_fail,

    // results
    output wire                        mres_valid,
    output wire [      `BFT_MCL_W-1:0] mres_client,
    output wire [      `BFT_MOP_W-1:0] mres_op,
    output wire [      `BFT_GMI_W-1:0] mres_gmi,
    output wire [      `BFT_PUA_W-1:0] mres_old,
    output wire [      `BFT_PUA_W-1:0] mres_new,
    output wire                        mres_ok,
    output wire [     `BFT_MCTX_W-1:0] mres_ctx,
    output wire [      `BFT_ROW_W-1:0] mres_row,
    output wire [`BFT_ROW_ENTRIES-1:0] mres_row_mask,
    output wire                        mres_last,
    input  wire                        mres_ready
);

  localparam RB = `BFT_MAPC_RB_ENTRIES;
  localparam AW = `BFT_MAPC_AROW_W;
  localparam OW = `BFT_MAPC_OPB_W;
  localparam DW = `BFT_ROW_W;

  integer i;
  genvar g;

  // -------------------------------------------------------------------------
  // Row read stage
  // -------------------------------------------------------------------------
  reg                           s3_valid_reg;
  reg  [    `BFT_MAPC_PK_W-1:0] s3_kind_reg;
  reg  [    `BFT_MAPC_RS_W-1:0] s3_src_reg;
  reg  [                AW-1:0] s3_arow_reg;
  reg  [  `BFT_MAPC_MSHR_W-1:0] s3_mshr_reg;
  reg  [                OW-1:0] s3_opb_reg;
  reg                           s3_res_reg;
  reg                           s3_last_reg;
  reg                           s3_rbw_reg;
  reg                           s3_wpush_reg;
  reg                           s3_cpush_reg;
  reg  [        `BFT_SEG_W-1:0] s3_wseg_reg;
  reg  [`BFT_MAPC_ROWSEL_W-1:0] s3_wrow_reg;
  reg  [`BFT_MAPC_ROWSEL_W-1:0] s3_wlen_reg;
  reg  [    `BFT_MAPC_BK_W-1:0] s3_bkind_reg;
  reg  [  `BFT_MAPC_MSHR_W-1:0] s3_bidx_reg;
  reg                           s3_hrel_reg;

  // row buffer
  reg  [                RB-1:0] rb_valid_reg;
  reg  [                AW-1:0] rb_addr_reg   [0:RB-1];
  reg  [                DW-1:0] rb_data_reg   [0:RB-1];

  wire                          s4_free;
  reg                           s4_valid_reg;
  reg  [                AW-1:0] s4_arow_reg;
  reg                           s3_rbhit;
  reg  [                   2:0] rb_free_count;

  always @(*) begin
    s3_rbhit = 1'b0;
    rb_free_count = 3'd0;
    for (i = 0; i < RB; i = i + 1) begin
      if (rb_valid_reg[i] && rb_addr_reg[i] == s3_arow_reg) s3_rbhit = 1'b1;
      if (!rb_valid_reg[i]) rb_free_count = rb_free_count + 3'd1;
    end
  end

  // one entry for the stage ahead, one for this pass
  wire s3_space_ok = !s3_rbw_reg || rb_free_count >= 3'd2;

  // A pass waiting for row buffer space does not read, so that any bank can drain.
  wire [2:0] s3_bank = s3_arow_reg[2:0];
  wire s3_want_array = s3_valid_reg && s3_src_reg == `BFT_MAPC_RS_ARRAY && !s3_rbhit && s3_space_ok;
  wire s3_rd_mbuf = s3_valid_reg && s3_src_reg == `BFT_MAPC_RS_MBUF;
  wire s3_mbuf_clash = s3_rd_mbuf && mb_we && mb_bank == s3_arow_reg[1:0];

  // The line engine may touch a row only when no pass and no buffer entry holds it.
  reg lw_busy;
  reg la_busy;
  always @(*) begin
    lw_busy = (s3_valid_reg && s3_arow_reg == lw_arow) || (s4_valid_reg && s4_arow_reg == lw_arow);
    la_busy = (s3_valid_reg && s3_arow_reg == la_arow) || (s4_valid_reg && s4_arow_reg == la_arow);
    for (i = 0; i < RB; i = i + 1) begin
      if (rb_valid_reg[i] && rb_addr_reg[i] == lw_arow) lw_busy = 1'b1;
      if (rb_valid_reg[i] && rb_addr_reg[i] == la_arow) la_busy = 1'b1;
    end
  end

  // An engine request that waited three cycles takes its bank ahead of the pass,
  // so a run of passes to one bank cannot hold back a fill forever.
  wire [2:0] lw_bank = lw_arow[2:0];
  wire [2:0] la_bank = la_arow[2:0];
  wire lw_ok = lw_valid && !lw_busy;
  wire la_ok = la_valid && !la_busy;
  wire steal_w = lw_ok && lw_urgent;
  wire steal_f = la_ok && la_urgent && !(steal_w && lw_bank == la_bank);
  wire s3_stolen = s3_want_array &&
      ((steal_w && lw_bank == s3_bank) || (steal_f && la_bank == s3_bank));
  wire s3_rd_array = s3_want_array && !s3_stolen;
  wire s3_adv = s3_valid_reg && s4_free && s3_space_ok && !s3_mbuf_clash && !s3_stolen;

  assign p_ready = !s3_valid_reg || s3_adv;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= 1'b0;
    end else if (p_ready) begin
      s3_valid_reg <= p_valid;
    end
  end

  always @(posedge clk) begin
    if (p_ready && p_valid) begin
      s3_kind_reg  <= p_kind;
      s3_src_reg   <= p_src;
      s3_arow_reg  <= p_arow;
      s3_mshr_reg  <= p_mshr;
      s3_opb_reg   <= p_opb;
      s3_res_reg   <= p_res;
      s3_last_reg  <= p_last;
      s3_rbw_reg   <= p_rbw;
      s3_wpush_reg <= p_wpush;
      s3_cpush_reg <= p_cpush;
      s3_wseg_reg  <= p_wseg;
      s3_wrow_reg  <= p_wrow;
      s3_wlen_reg  <= p_wlen;
      s3_bkind_reg <= p_bkind;
      s3_bidx_reg  <= p_bidx;
      s3_hrel_reg  <= p_hrel;
    end
  end

  // -------------------------------------------------------------------------
  // Compute stage
  // -------------------------------------------------------------------------
  reg                           s4_fresh_reg;
  reg  [    `BFT_MAPC_PK_W-1:0] s4_kind_reg;
  reg  [    `BFT_MAPC_RS_W-1:0] s4_src_reg;
  reg  [  `BFT_MAPC_MSHR_W-1:0] s4_mshr_reg;
  reg  [                OW-1:0] s4_opb_reg;
  reg                           s4_res_reg;
  reg                           s4_last_reg;
  reg                           s4_wpush_reg;
  reg                           s4_cpush_reg;
  reg  [        `BFT_SEG_W-1:0] s4_wseg_reg;
  reg  [`BFT_MAPC_ROWSEL_W-1:0] s4_wrow_reg;
  reg  [`BFT_MAPC_ROWSEL_W-1:0] s4_wlen_reg;
  reg  [    `BFT_MAPC_BK_W-1:0] s4_bkind_reg;
  reg  [  `BFT_MAPC_MSHR_W-1:0] s4_bidx_reg;
  reg                           s4_hrel_reg;
  reg  [                DW-1:0] s4_hold_reg;

  // A COPY row also waits for the result stage to drain, so that every UPDATE
  // result ahead of it has reached bft_wbuf before the copy engine asks for a
  // previous value.
  // The result stage has a second entry, so a pass leaves compute on registered
  // state only and the consumer readies stop at the result stage. A COPY row
  // still waits until every result ahead of it has left.
  reg                           s5_valid_reg;
  reg                           s5b_valid_reg;
  wire                          s4_adv = s4_valid_reg && (s4_cpush_reg ? !s5_valid_reg && !s5b_valid_reg :
                                                          !s4_res_reg || !s5b_valid_reg);
  assign s4_free = !s4_valid_reg || s4_adv;

  always @(posedge clk) begin
    if (!rst_n) begin
      s4_valid_reg <= 1'b0;
      s4_fresh_reg <= 1'b0;
    end else begin
      if (s4_free) s4_valid_reg <= s3_adv;
      s4_fresh_reg <= s3_adv;
    end
  end

  always @(posedge clk) begin
    if (s3_adv) begin
      s4_kind_reg  <= s3_kind_reg;
      s4_src_reg   <= s3_src_reg;
      s4_arow_reg  <= s3_arow_reg;
      s4_mshr_reg  <= s3_mshr_reg;
      s4_opb_reg   <= s3_opb_reg;
      s4_res_reg   <= s3_res_reg;
      s4_last_reg  <= s3_last_reg;
      s4_wpush_reg <= s3_wpush_reg;
      s4_cpush_reg <= s3_cpush_reg;
      s4_wseg_reg  <= s3_wseg_reg;
      s4_wrow_reg  <= s3_wrow_reg;
      s4_wlen_reg  <= s3_wlen_reg;
      s4_bkind_reg <= s3_bkind_reg;
      s4_bidx_reg  <= s3_bidx_reg;
      s4_hrel_reg  <= s3_hrel_reg;
    end
  end

  // row buffer match of the compute stage
  reg       s4_rbhit;
  reg [1:0] s4_rbidx;
  reg [1:0] rb_free_idx;
  always @(*) begin
    s4_rbhit = 1'b0;
    s4_rbidx = 2'd0;
    rb_free_idx = 2'd0;
    for (i = RB - 1; i >= 0; i = i - 1) begin
      if (rb_valid_reg[i] && rb_addr_reg[i] == s4_arow_reg) begin
        s4_rbhit = 1'b1;
        s4_rbidx = i[1:0];
      end
      if (!rb_valid_reg[i]) rb_free_idx = i[1:0];
    end
  end

  // bank outputs
  wire [DW-1:0] array_rdata[0:`BFT_MAPC_BANKS-1];
  wire [DW-1:0] mbuf_rdata[0:`BFT_MAPC_MBUF_BANKS-1];
  wire [DW-1:0] raw_row = (s4_src_reg == `BFT_MAPC_RS_MBUF) ? mbuf_rdata[s4_arow_reg[1:0]]
                                                             : array_rdata[s4_arow_reg[2:0]];
  wire [DW-1:0] held_row = s4_fresh_reg ? raw_row : s4_hold_reg;
  wire s4_forward = s4_src_reg == `BFT_MAPC_RS_ARRAY && s4_rbhit;
  wire [DW-1:0] row_in = s4_forward ? rb_data_reg[s4_rbidx] : held_row;

  always @(posedge clk) begin
    if (s4_fresh_reg) s4_hold_reg <= raw_row;
  end

  // entry compute
  wire [     `BFT_MOP_W-1:0] s4_op = s4_opb_reg[`BFT_MAPC_OPB_OP];
  wire [                2:0] s4_entry = s4_opb_reg[`BFT_MAPC_OPB_ENTRY];
  wire [     `BFT_PUA_W-1:0] s4_value = s4_opb_reg[`BFT_MAPC_OPB_VALUE];
  wire [     `BFT_PUA_W-1:0] s4_expect = s4_opb_reg[`BFT_MAPC_OPB_EXPECT];
  wire [     `BFT_PUA_W-1:0] s4_old = row_in[s4_entry*32+:32];
  wire                       s4_is_cas = s4_op == `BFT_MOP_CAS || s4_op == `BFT_MOP_GC_CAS;
  wire                       s4_is_write = s4_op == `BFT_MOP_UPDATE || s4_op == `BFT_MOP_RAW_WRITE;
  wire                       s4_cas_ok = s4_old == s4_expect;
  wire                       s4_op_ok = s4_is_cas ? s4_cas_ok : 1'b1;
  wire                       s4_op_wr = s4_is_write || (s4_is_cas && s4_cas_ok);

  // unmap range of this row
  wire [                5:0] um_first = s4_opb_reg[`BFT_MAPC_OPB_FIRST];
  wire [                5:0] um_last_in = s4_opb_reg[`BFT_MAPC_OPB_LAST];
  wire [                5:0] um_last = (um_last_in < um_first) ? um_first : um_last_in;
  wire [                2:0] s4_row = s4_arow_reg[2:0];
  reg  [                7:0] um_range;
  reg  [                7:0] um_changed;
  reg  [             DW-1:0] um_row;
  reg  [`BFT_DDR_STRB_W-1:0] um_strb;
  always @(*) begin
    for (i = 0; i < 8; i = i + 1) begin
      um_range[i] = ({s4_row, i[2:0]} >= um_first) && ({s4_row, i[2:0]} <= um_last);
      um_changed[i] = um_range[i] && row_in[i*32+:32] != `BFT_MAP_UNMAPPED;
      um_row[i*32+:32] = um_range[i] ? `BFT_MAP_UNMAPPED : row_in[i*32+:32];
      um_strb[i*4+:4] = {4{um_changed[i]}};
    end
  end

  reg [DW-1:0] op_row;
  always @(*) begin
    op_row = row_in;
    if (s4_op_wr) op_row[s4_entry*32+:32] = s4_value;
  end

  // per-kind outcome
  reg                        s4_rb_we;
  reg  [             DW-1:0] s4_new_row;
  reg                        s4_wq;
  reg                        s4_aq;
  reg  [`BFT_DDR_STRB_W-1:0] s4_strb;
  reg                        s4_hold_dec;
  reg                        s4_cas_fail;
  reg  [     `BFT_PUA_W-1:0] s4_res_old;
  reg  [     `BFT_PUA_W-1:0] s4_res_new;
  reg                        s4_res_ok;
  reg  [     `BFT_GMI_W-1:0] s4_res_gmi;
  reg  [                7:0] s4_res_mask;
  wire                       s4_from_mbuf = s4_src_reg == `BFT_MAPC_RS_MBUF;

  always @(*) begin
    s4_rb_we    = 1'b0;
    s4_new_row  = row_in;
    s4_wq       = 1'b0;
    s4_aq       = 1'b0;
    s4_strb     = {`BFT_DDR_STRB_W{1'b1}};
    s4_hold_dec = 1'b0;
    s4_cas_fail = 1'b0;
    s4_res_old  = s4_old;
    s4_res_new  = s4_old;
    s4_res_ok   = 1'b1;
    s4_res_gmi  = s4_opb_reg[`BFT_MAPC_OPB_GMI];
    s4_res_mask = 8'd0;
    case (s4_kind_reg)
      `BFT_MAPC_PK_OP: begin
        s4_new_row = op_row;
        s4_res_ok  = s4_op_ok;
        if (s4_is_write || s4_is_cas) s4_res_new = s4_value;
        if (s4_from_mbuf) begin
          if (s4_op == `BFT_MOP_GC_CAS && s4_cas_ok) begin
            s4_wq   = 1'b1;
            s4_aq   = 1'b1;
            s4_strb = {{(`BFT_DDR_STRB_W - 4) {1'b0}}, 4'hF} << {s4_entry, 2'b00};
          end else begin
            s4_hold_dec = 1'b1;
            s4_cas_fail = s4_op == `BFT_MOP_GC_CAS;
          end
        end else begin
          s4_rb_we = s4_op_wr;
        end
      end
      `BFT_MAPC_PK_UNMAP: begin
        s4_new_row  = um_row;
        // every row result carries the request's range, as the journal's trim
        // record takes it from whichever row comes last
        s4_res_new  = s4_value;
        s4_res_gmi  = s4_opb_reg[`BFT_MAPC_OPB_GMI];
        s4_res_mask = um_changed;
        if (s4_from_mbuf) begin
          s4_wq   = 1'b1;
          s4_aq   = s4_last_reg;
          s4_strb = um_strb;
        end else begin
          s4_rb_we = um_changed != 8'd0;
        end
      end
      `BFT_MAPC_PK_WB: begin
        s4_wq = 1'b1;
        s4_aq = s4_last_reg;
      end
      `BFT_MAPC_PK_COPY: begin
        s4_hold_dec = s4_hrel_reg;
      end
      default: begin
        s4_res_old = {`BFT_PUA_W{1'b0}};
        s4_res_new = {`BFT_PUA_W{1'b0}};
        s4_res_ok  = s4_op <= `BFT_MOP_GC_CAS;
      end
    endcase
  end

  // outputs of the compute stage
  always @(*) begin
    wq_valid = s4_adv && s4_wpush_reg && s4_wq;
    wq_data  = s4_new_row;
    wq_strb  = s4_strb;
    wq_last  = s4_last_reg || s4_kind_reg == `BFT_MAPC_PK_OP;
    aq_valid = s4_adv && s4_wpush_reg && s4_aq;
    cq_valid = s4_adv && s4_cpush_reg;
    hold_dec = s4_adv && s4_hold_dec;
    cas_fail = s4_adv && s4_cas_fail;
  end

  assign aq_seg = s4_wseg_reg;
  assign aq_row = s4_wrow_reg;
  assign aq_len = s4_wlen_reg;
  assign aq_bkind = s4_bkind_reg;
  assign aq_bidx = s4_bidx_reg;
  assign aq_opb = s4_opb_reg;
  assign cq_data = row_in;
  assign cq_last = s4_last_reg;
  assign cq_opb = s4_opb_reg;
  assign hold_dec_idx = s4_mshr_reg;

  // -------------------------------------------------------------------------
  // Row buffer write and drain
  // -------------------------------------------------------------------------
  wire       rb_write = s4_adv && s4_rb_we;
  wire [1:0] rb_write_idx = s4_rbhit ? s4_rbidx : rb_free_idx;

  // never drain a row that the row read or compute stage relies on
  reg        drain_valid;
  reg  [1:0] drain_idx;
  always @(*) begin
    drain_valid = 1'b0;
    drain_idx   = 2'd0;
    for (i = RB - 1; i >= 0; i = i - 1) begin
      if (rb_valid_reg[i] &&
          !(s3_valid_reg && rb_addr_reg[i] == s3_arow_reg) &&
          !(s4_valid_reg && rb_addr_reg[i] == s4_arow_reg) &&
          !(s3_rd_array && rb_addr_reg[i][2:0] == s3_bank) &&
          !(steal_w && rb_addr_reg[i][2:0] == lw_bank) &&
          !(steal_f && rb_addr_reg[i][2:0] == la_bank)) begin
        drain_valid = 1'b1;
        drain_idx   = i[1:0];
      end
    end
  end

  wire [AW-1:0] drain_addr = rb_addr_reg[drain_idx];
  wire [DW-1:0] drain_data = rb_data_reg[drain_idx];

  // engine grants in the banks that the pass and the drain leave
  assign lw_grant = lw_ok && (steal_w || (!(s3_rd_array && s3_bank == lw_bank) &&
      !(drain_valid && drain_addr[2:0] == lw_bank) && !(steal_f && la_bank == lw_bank)));
  assign la_grant = la_ok && (steal_f || (!(s3_rd_array && s3_bank == la_bank) &&
      !(drain_valid && drain_addr[2:0] == la_bank) && !(lw_grant && lw_bank == la_bank)));

  wire s3_mbuf_read = s3_rd_mbuf && !s3_mbuf_clash;
  assign lf_grant = lf_valid && !(mb_we && mb_bank == lf_row[1:0]) &&
      !(s3_mbuf_read && s3_arow_reg[1:0] == lf_row[1:0]);

  reg [2:0] lw_bank_reg;
  reg [1:0] lf_bank_reg;
  always @(posedge clk) begin
    if (lw_grant) lw_bank_reg <= lw_bank;
    if (lf_grant) lf_bank_reg <= lf_row[1:0];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rb_valid_reg <= {RB{1'b0}};
    end else begin
      if (drain_valid) rb_valid_reg[drain_idx] <= 1'b0;
      if (rb_write) rb_valid_reg[rb_write_idx] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rb_write) begin
      rb_addr_reg[rb_write_idx] <= s4_arow_reg;
      rb_data_reg[rb_write_idx] <= s4_new_row;
    end
  end

  // -------------------------------------------------------------------------
  // Data array and MSHR buffer banks
  // -------------------------------------------------------------------------
  generate
    for (g = 0; g < `BFT_MAPC_BANKS; g = g + 1) begin : g_bank
      wire bank_rd = s3_rd_array && s3_bank == g;
      wire bank_wr = drain_valid && drain_addr[2:0] == g;
      wire eng_rd = lw_grant && lw_bank == g;
      wire eng_wr = la_grant && la_bank == g;
      reg [AW-4:0] bank_addr;
      always @(*) begin
        if (bank_wr) bank_addr = drain_addr[AW-1:3];
        else if (eng_wr) bank_addr = la_arow[AW-1:3];
        else if (eng_rd) bank_addr = lw_arow[AW-1:3];
        else bank_addr = s3_arow_reg[AW-1:3];
      end
      bft_ram_1p #(
          .WIDTH(DW),
          .DEPTH(`BFT_MAPC_BANK_DEPTH)
      ) u_bank (
          .clk  (clk),
          .en   (bank_rd || bank_wr || eng_rd || eng_wr),
          .we   (bank_wr || eng_wr),
          .addr (bank_addr),
          .wdata(bank_wr ? drain_data : la_data),
          .rdata(array_rdata[g])
      );
    end

    for (g = 0; g < `BFT_MAPC_MBUF_BANKS; g = g + 1) begin : g_mbuf
      wire mbuf_wr = mb_we && mb_bank == g;
      wire mbuf_rd = s3_mbuf_read && s3_arow_reg[1:0] == g;
      wire fill_rd = lf_grant && lf_row[1:0] == g;
      reg [5:0] mbuf_addr;
      always @(*) begin
        if (mbuf_wr) mbuf_addr = mb_addr;
        else if (mbuf_rd) mbuf_addr = {s3_mshr_reg, s3_arow_reg[2]};
        else mbuf_addr = {lf_mshr, lf_row[2]};
      end
      bft_ram_1p #(
          .WIDTH(DW),
          .DEPTH(`BFT_MAPC_MBUF_DEPTH)
      ) u_mbuf (
          .clk  (clk),
          .en   (mbuf_wr || mbuf_rd || fill_rd),
          .we   (mbuf_wr),
          .addr (mbuf_addr),
          .wdata(mb_wdata),
          .rdata(mbuf_rdata[g])
      );
    end
  endgenerate

  assign lw_rdata = array_rdata[lw_bank_reg];
  assign lf_rdata = mbuf_rdata[lf_bank_reg];

  // -------------------------------------------------------------------------
  // Result stage
  // -------------------------------------------------------------------------
  reg  [ `BFT_MCL_W-1:0] s5_client_reg;
  reg  [ `BFT_MOP_W-1:0] s5_op_reg;
  reg  [ `BFT_GMI_W-1:0] s5_gmi_reg;
  reg  [ `BFT_PUA_W-1:0] s5_old_reg;
  reg  [ `BFT_PUA_W-1:0] s5_new_reg;
  reg                    s5_ok_reg;
  reg  [`BFT_MCTX_W-1:0] s5_ctx_reg;
  reg  [         DW-1:0] s5_row_reg;
  reg  [            7:0] s5_mask_reg;
  reg                    s5_last_reg;

  wire                   s5_fire = s5_valid_reg && mres_ready;
  wire s5_load = s4_adv && s4_res_reg;

  // result bundle {client, op, gmi, old, new, ok, ctx, row, mask, last}
  localparam RES_W = `BFT_MCL_W + `BFT_MOP_W + `BFT_GMI_W + 2 * `BFT_PUA_W + 1 + `BFT_MCTX_W + DW + 9;
  wire [RES_W-1:0] res_in = {
    s4_opb_reg[`BFT_MAPC_OPB_CLIENT],
    s4_op,
    s4_res_gmi,
    s4_res_old,
    s4_res_new,
    s4_res_ok,
    s4_opb_reg[`BFT_MAPC_OPB_CTX],
    row_in,
    s4_res_mask,
    s4_kind_reg != `BFT_MAPC_PK_UNMAP || s4_last_reg
  };
  reg [RES_W-1:0] s5b_res_reg;

  // the main entry takes a new result when it is empty or leaving, else the second one does
  wire s5_take_new = s5_load && (!s5_valid_reg || s5_fire);
  wire s5_take_second = s5_fire && s5b_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s5_valid_reg  <= 1'b0;
      s5b_valid_reg <= 1'b0;
    end else begin
      if (s5_take_second) begin
        s5_valid_reg  <= 1'b1;
        s5b_valid_reg <= 1'b0;
      end else if (s5_load) begin
        s5_valid_reg  <= 1'b1;
        s5b_valid_reg <= !s5_take_new;
      end else if (s5_fire) begin
        s5_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (s5_load && !s5_take_new) s5b_res_reg <= res_in;
  end

  always @(posedge clk) begin
    if (s5_take_second || s5_take_new) begin
      {s5_client_reg, s5_op_reg, s5_gmi_reg, s5_old_reg, s5_new_reg, s5_ok_reg, s5_ctx_reg,
       s5_row_reg, s5_mask_reg, s5_last_reg} <= s5_take_second ? s5b_res_reg : res_in;
    end
  end

  // raised only when every consumer is ready, so valid is the transfer strobe
  assign mres_valid    = s5_valid_reg && mres_ready;
  assign mres_client   = s5_client_reg;
  assign mres_op       = s5_op_reg;
  assign mres_gmi      = s5_gmi_reg;
  assign mres_old      = s5_old_reg;
  assign mres_new      = s5_new_reg;
  assign mres_ok       = s5_ok_reg;
  assign mres_ctx      = s5_ctx_reg;
  assign mres_row      = s5_row_reg;
  assign mres_row_mask = s5_mask_reg;
  assign mres_last     = s5_last_reg;

endmodule
