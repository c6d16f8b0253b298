// Summary writer: places one summary on the map/journal stream as a run of units
//
// A request names the summary's units either in DDR (unit k at addr + k) or
// on NAND (unit 0 at PUA addr, the rest in the placement order of the
// superblock that holds it). NAND units are first read into a staging area of
// our own. The units then go on jal back to back while we own the port, and
// the run counts only if every unit was announced once, at consecutive
// positions of one superblock, and the stream is durable past the last one.
// Otherwise the whole run is placed again. A run for bft_alloc is answered
// with the PUA of unit 0; any other sets the superblock's summary address in
// bft_sbt and, if that was applied, appends a SUMMARY_SET record.
`include "bft_defs.vh"

module bft_jrnl_sumw (
    input wire        clk,
    input wire        rst_n,
    input wire [ 6:0] reg_geom_dies,
    input wire [ 2:0] reg_geom_planes,
    input wire [11:0] reg_geom_pages,
    input wire [27:0] reg_p2l_base,

    // requests from the sequencer
    input  wire                     req_valid,
    output wire                     req_ready,
    input  wire [    `BFT_SB_W-1:0] req_sb,
    input  wire [`BFT_ECOUNT_W-1:0] req_ecount,
    input  wire                     req_nand,
    input  wire [   `BFT_PUA_W-1:0] req_addr,
    input  wire                     req_return,
    input  wire                     req_filter,
    input  wire [   `BFT_DIE_W-1:0] req_die,
    output reg                      done_valid,
    output reg                      done_ok,
    output reg  [   `BFT_PUA_W-1:0] done_pua,

    // bad map of the holding superblock
    output wire                     jbad_valid,
    output wire [    `BFT_SB_W-1:0] jbad_sb,
    input  wire                     jbad_done,
    input  wire [`BFT_BADMAP_W-1:0] jbad_map,

    // single-unit reads
    output wire                     rd_valid,
    input  wire                     rd_ready,
    output wire [   `BFT_PUA_W-1:0] rd_pua,
    output wire [`BFT_HANDLE_W-1:0] rd_ref,
    output wire [  `BFT_OPID_W-1:0] rd_opid,
    input  wire                     st_valid,
    input  wire [              3:0] st_status,

    // map/journal stream
    output wire                     jal_want,
    output wire                     jal_valid,
    input  wire                     jal_ready,
    output wire [`BFT_HANDLE_W-1:0] jal_ref,
    output wire [              7:0] jal_id,
    output wire                     pad,
    input  wire                     jpos_valid,
    input  wire [              7:0] jpos_id,
    input  wire [             31:0] jpos_pos,
    input  wire [   `BFT_PUA_W-1:0] jpos_pua,
    input  wire [             31:0] mj_durable_pos,

    // summary address set
    output wire                     sset_valid,
    input  wire                     sset_ready,
    output wire [    `BFT_SB_W-1:0] sset_sb,
    output wire [   `BFT_PUA_W-1:0] sset_pua,
    output wire [`BFT_ECOUNT_W-1:0] sset_ecount,
    input  wire                     sset_done_valid,
    input  wire                     sset_done_ok,

    // SUMMARY_SET record
    output wire                  rec_valid,
    input  wire                  rec_ready,
    output wire [`BFT_REC_W-1:0] rec_data,

    output reg  ev_write,
    output reg  ev_retry,
    output wire busy
);

  // the staging area follows the GC summary staging in the P2L region
  localparam [27:0] STAGE_OFF = 28'h0012000;
  localparam [5:0] READS_MAX = 6'd32;
  localparam [7:0] ID_LAST = 8'h7F;

  localparam [3:0] W_IDLE = 4'd0;
  localparam [3:0] W_BAD = 4'd1;
  localparam [3:0] W_DRY = 4'd2;
  localparam [3:0] W_READ = 4'd3;
  localparam [3:0] W_RUN = 4'd4;
  localparam [3:0] W_ANNOUNCE = 4'd5;
  localparam [3:0] W_DURABLE = 4'd6;
  localparam [3:0] W_JUDGE = 4'd7;
  localparam [3:0] W_SSET = 4'd8;
  localparam [3:0] W_SWAIT = 4'd9;
  localparam [3:0] W_REC = 4'd10;
  localparam [3:0] W_DONE = 4'd11;

  reg  [              3:0] state_reg;
  reg  [    `BFT_SB_W-1:0] sb_reg;
  reg  [`BFT_ECOUNT_W-1:0] ecount_reg;
  reg  [   `BFT_PUA_W-1:0] addr_reg;
  reg                      return_reg;
  reg                      filter_reg;
  reg  [   `BFT_DIE_W-1:0] die_reg;
  reg                      ok_reg;
  reg  [             27:0] stage_reg;
  reg  [`BFT_HANDLE_W-1:0] base_reg;
  reg  [`BFT_HANDLE_W-1:0] ref_reg;
  reg  [             11:0] count_reg;
  reg  [             11:0] last_reg;
  reg                      issued_reg;
  reg  [              5:0] reads_reg;
  reg  [             11:0] back_reg;
  reg                      read_bad_reg;

  // walk of the holding superblock's placement order
  wire                     walk_start;
  wire                     walk_step;
  wire                     walk_ready;
  wire [   `BFT_PUA_W-1:0] walk_pua;

  bft_sb_walk u_walk (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_geom_dies  (reg_geom_dies),
      .reg_geom_planes(reg_geom_planes),
      .start          (walk_start),
      .start_pua      (addr_reg),
      .start_bad      (jbad_map),
      .step           (walk_step),
      .ready          (walk_ready),
      .pua            (walk_pua)
  );

  wire count_last = (count_reg == last_reg);
  wire dry_hit = walk_ready && (walk_pua[`BFT_PUA_DIE] == die_reg);
  wire read_fire = rd_valid && rd_ready;
  wire jal_fire = jal_valid && jal_ready;

  assign busy = (state_reg != W_IDLE);
  assign req_ready = rst_n && (state_reg == W_IDLE);
  assign jbad_valid = (state_reg == W_BAD);
  assign jbad_sb = addr_reg[`BFT_PUA_BLOCK];
  assign walk_start = ((state_reg == W_BAD) && jbad_done) ||
                      ((state_reg == W_DRY) && walk_ready && dry_hit);
  assign walk_step = ((state_reg == W_DRY) && walk_ready && !dry_hit) || read_fire;

  assign rd_valid = (state_reg == W_READ) && walk_ready && !issued_reg && (reads_reg != READS_MAX);
  assign rd_pua = walk_pua;
  assign rd_ref = ref_reg;
  assign rd_opid = {`BFT_OIC_JRNL, 1'b0, 1'b1, count_reg[10:0]};

  assign jal_want = (state_reg == W_RUN);
  assign jal_valid = (state_reg == W_RUN);
  assign jal_ref = ref_reg;
  assign jal_id = count_last ? ID_LAST : {3'b010, count_reg[4:0]};
  assign pad = (state_reg == W_ANNOUNCE);

  // -------------------------------------------------------------------------
  // Announcements of the run: expected ids in order, consecutive positions,
  // one superblock. The last unit has an id of its own, and its latest
  // position is the one the durable prefix must pass.
  // -------------------------------------------------------------------------
  reg ann_valid_reg;
  reg [7:0] ann_id_reg;
  reg [31:0] ann_pos_reg;
  reg [`BFT_PUA_W-1:0] ann_pua_reg;
  reg [12:0] ann_count_reg;
  reg ann_good_reg;
  reg [31:0] ann_next_reg;
  reg [`BFT_PUA_W-1:0] first_pua_reg;
  reg last_seen_reg;
  reg [31:0] last_pos_reg;
  reg durable_reg;

  wire ann_ours = ann_valid_reg && (ann_id_reg[7:6] == 2'b01);
  wire ann_first = (ann_count_reg == 13'd0);
  wire ann_at_last = (ann_count_reg == {1'b0, last_reg});
  wire [7:0] ann_expect = ann_at_last ? ID_LAST : {3'b010, ann_count_reg[4:0]};
  wire ann_over = (ann_count_reg > {1'b0, last_reg});
  wire                 ann_bad = (ann_id_reg != ann_expect) || ann_over ||
                                 (!ann_first && ((ann_pos_reg != ann_next_reg) ||
                                  (ann_pua_reg[`BFT_PUA_BLOCK] != first_pua_reg[`BFT_PUA_BLOCK])));
  wire [31:0] durable_gap = mj_durable_pos - last_pos_reg;
  wire                 run_start = (state_reg == W_JUDGE) ? !(ok_reg && ann_good_reg) :
                                   ((state_reg == W_READ) && (back_reg == last_reg + 12'd1)) ||
                                   ((state_reg == W_IDLE) && req_valid && !req_nand);

  always @(posedge clk) begin
    if (!rst_n) ann_valid_reg <= 1'b0;
    else ann_valid_reg <= jpos_valid;
    ann_id_reg  <= jpos_id;
    ann_pos_reg <= jpos_pos;
    ann_pua_reg <= jpos_pua;
  end

  always @(posedge clk) begin
    if (!rst_n || run_start) begin
      ann_count_reg <= 13'd0;
      ann_good_reg  <= 1'b1;
      last_seen_reg <= 1'b0;
      durable_reg   <= 1'b0;
    end else begin
      if (ann_ours) begin
        if (!ann_over) ann_count_reg <= ann_count_reg + 13'd1;
        if (ann_bad) ann_good_reg <= 1'b0;
        if (ann_id_reg == ID_LAST) last_seen_reg <= 1'b1;
      end
      durable_reg <= last_seen_reg && !durable_gap[31] && (durable_gap != 32'd0);
    end
  end

  always @(posedge clk) begin
    if (ann_ours) begin
      ann_next_reg <= ann_pos_reg + 32'd1;
      if (ann_first) first_pua_reg <= ann_pua_reg;
      if (ann_id_reg == ID_LAST) last_pos_reg <= ann_pos_reg;
    end
  end

  // -------------------------------------------------------------------------
  // Request sequence
  // -------------------------------------------------------------------------
  wire read_back = st_valid && (state_reg == W_READ);

  always @(posedge clk) begin
    stage_reg <= reg_p2l_base + STAGE_OFF;
    last_reg  <= reg_geom_pages - 12'd1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg    <= W_IDLE;
      done_valid   <= 1'b0;
      done_ok      <= 1'b0;
      ev_write     <= 1'b0;
      ev_retry     <= 1'b0;
      ok_reg       <= 1'b0;
      issued_reg   <= 1'b0;
      reads_reg    <= 6'd0;
      back_reg     <= 12'd0;
      read_bad_reg <= 1'b0;
      count_reg    <= 12'd0;
    end else begin
      done_valid <= 1'b0;
      ev_write   <= 1'b0;
      ev_retry   <= 1'b0;

      case (state_reg)
        W_IDLE: begin
          count_reg <= 12'd0;
          if (req_valid) state_reg <= req_nand ? W_BAD : W_RUN;
        end

        W_BAD: begin
          issued_reg   <= 1'b0;
          reads_reg    <= 6'd0;
          back_reg     <= 12'd0;
          read_bad_reg <= 1'b0;
          if (jbad_done) state_reg <= filter_reg ? W_DRY : W_READ;
        end

        // dry walk: a summary with no unit on the die stays where it is
        W_DRY: begin
          if (walk_ready) begin
            if (dry_hit) begin
              count_reg <= 12'd0;
              state_reg <= W_READ;
            end else if (count_last) begin
              ok_reg    <= 1'b0;
              state_reg <= W_DONE;
            end else begin
              count_reg <= count_reg + 12'd1;
            end
          end
        end

        W_READ: begin
          if (read_fire) begin
            count_reg <= count_last ? 12'd0 : count_reg + 12'd1;
            if (count_last) issued_reg <= 1'b1;
          end
          reads_reg <= reads_reg + {5'd0, read_fire} - {5'd0, read_back};
          if (read_back) begin
            back_reg <= back_reg + 12'd1;
            if (st_status != `BFT_NSTS_OK) read_bad_reg <= 1'b1;
          end
          // an unreadable unit leaves the summary where it is
          if (back_reg == last_reg + 12'd1) state_reg <= read_bad_reg ? W_DONE : W_RUN;
          if ((back_reg == last_reg + 12'd1) && read_bad_reg) ok_reg <= 1'b0;
        end

        W_RUN: begin
          if (jal_fire) begin
            count_reg <= count_reg + 12'd1;
            if (count_last) state_reg <= W_ANNOUNCE;
          end
        end

        W_ANNOUNCE: begin
          if (last_seen_reg) state_reg <= W_DURABLE;
        end

        W_DURABLE: begin
          ok_reg <= ann_count_reg == {1'b0, last_reg} + 13'd1;
          if (durable_reg) state_reg <= W_JUDGE;
        end

        W_JUDGE: begin
          count_reg <= 12'd0;
          if (!(ok_reg && ann_good_reg)) begin
            ev_retry  <= 1'b1;
            state_reg <= W_RUN;
          end else begin
            ev_write  <= 1'b1;
            state_reg <= return_reg ? W_DONE : W_SSET;
          end
        end

        W_SSET: begin
          if (sset_ready) state_reg <= W_SWAIT;
        end
        W_SWAIT: begin
          if (sset_done_valid) begin
            ok_reg    <= sset_done_ok;
            state_reg <= sset_done_ok ? W_REC : W_DONE;
          end
        end
        W_REC: begin
          if (rec_ready) state_reg <= W_DONE;
        end

        W_DONE: begin
          done_valid <= 1'b1;
          done_ok    <= ok_reg;
          state_reg  <= W_IDLE;
        end
        default: state_reg <= W_IDLE;
      endcase
    end
  end

  // request fields, and the unit reference of the read or the run
  always @(posedge clk) begin
    if ((state_reg == W_IDLE) && req_valid) begin
      sb_reg     <= req_sb;
      ecount_reg <= req_ecount;
      addr_reg   <= req_addr;
      return_reg <= req_return;
      filter_reg <= req_filter;
      die_reg    <= req_die;
      base_reg   <= req_addr;
      ref_reg    <= req_addr;
    end else if ((state_reg == W_BAD) || ((state_reg == W_DRY) && dry_hit)) begin
      base_reg <= {4'd0, stage_reg};
      ref_reg  <= {4'd0, stage_reg};
    end else if (read_fire || jal_fire) begin
      ref_reg <= ref_reg + 32'd1;
    end else if ((state_reg == W_READ) && (back_reg == last_reg + 12'd1)) begin
      ref_reg <= base_reg;
    end else if (state_reg == W_JUDGE) begin
      ref_reg <= base_reg;
    end
    if (state_reg == W_DONE) done_pua <= first_pua_reg;
  end

  assign sset_valid  = (state_reg == W_SSET);
  assign sset_sb     = sb_reg;
  assign sset_pua    = first_pua_reg;
  assign sset_ecount = ecount_reg;

  assign rec_valid   = (state_reg == W_REC);
  assign rec_data    = {1'b0, `BFT_RT_SUMMARY_SET, ecount_reg, first_pua_reg, sb_reg};

endmodule
