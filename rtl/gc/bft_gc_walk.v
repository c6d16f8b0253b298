// Summary walker: issues the summary-unit reads of one victim into its GC staging half.
// Summary unit k sits k positions after summary unit 0 in placement order, so the shared
// superblock walk gives the read positions. The first read waits until the walk is ready.
`include "bft_defs.vh"

module bft_gc_walk (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [              6:0] reg_geom_dies,
    input  wire [              2:0] reg_geom_planes,
    input  wire [             11:0] reg_geom_pages,
    // start of a victim
    input  wire                     start_valid,
    input  wire                     start_victim,
    input  wire [   `BFT_PUA_W-1:0] start_pua,
    input  wire [`BFT_BADMAP_W-1:0] start_bad,
    input  wire [             27:0] start_stage,
    output wire                     busy,
    // in-flight limit from the owner
    input  wire                     hold,
    // summary reads
    output wire                     rd_valid,
    input  wire                     rd_ready,
    output wire [   `BFT_PUA_W-1:0] rd_pua,
    output wire [  `BFT_OPID_W-1:0] rd_opid,
    output wire [`BFT_HANDLE_W-1:0] rd_ref
);

  localparam ST_IDLE = 2'd0;
  localparam ST_RUN = 2'd1;

  reg  [ 1:0] state_reg;
  reg         victim_reg;
  reg  [11:0] index_reg;
  reg  [27:0] ref_reg;

  wire        walk_start = (state_reg == ST_IDLE) && start_valid;
  wire        walk_ready;
  wire        last = (index_reg == reg_geom_pages - 1'b1);
  wire        fire = rd_valid && rd_ready;

  bft_sb_walk u_place (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_geom_dies  (reg_geom_dies),
      .reg_geom_planes(reg_geom_planes),
      .start          (walk_start),
      .start_pua      (start_pua),
      .start_bad      (start_bad),
      .step           (fire),
      .ready          (walk_ready),
      .pua            (rd_pua)
  );

  assign busy     = (state_reg != ST_IDLE);
  assign rd_valid = (state_reg == ST_RUN) && walk_ready && !hold;
  assign rd_opid  = {`BFT_OIC_GC_READ, 1'b1, victim_reg, index_reg[10:0]};
  assign rd_ref   = {4'd0, ref_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE: if (start_valid) state_reg <= ST_RUN;
        ST_RUN:  if (fire && last) state_reg <= ST_IDLE;
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (walk_start) begin
      victim_reg <= start_victim;
      index_reg  <= 12'd0;
      ref_reg    <= start_stage;
    end else if (fire) begin
      index_reg <= index_reg + 1'b1;
      ref_reg   <= ref_reg + 1'b1;
    end
  end

endmodule
