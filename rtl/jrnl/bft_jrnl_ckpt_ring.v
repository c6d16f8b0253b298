// Checkpoint unit ring: hand-off on jal, positions, in-order retirement
//
// Every unit that a round puts on the map/journal stream (map pages, directory
// units, snapshot and index units) takes a ring entry and goes to bft_alloc
// with id 0x80 + entry. An entry retires once its latest position lies below
// mj_durable_pos, in hand-off order, so a staging page is reused only after
// its program is durable. Retiring a map page writes its PUA into the
// directory, and retiring a directory unit writes its PUA into the index.
`include "bft_defs.vh"

module bft_jrnl_ckpt_ring #(
    parameter STAGE_W = 1
) (
    input wire        clk,
    input wire        rst_n,
    input wire [27:0] stage_base,
    input wire [27:0] snap_base,
    input wire [27:0] index_base,
    input wire [27:0] dir_base,

    // staged map pages
    input  wire               page_valid,
    output wire               page_ready,
    input  wire [       16:0] page_group,
    input  wire [        3:0] page_index,
    input  wire               page_last,
    input  wire [STAGE_W+3:0] page_stage,
    output reg                stage_free,

    // snapshot and index units
    input  wire       snap_valid,
    output wire       snap_ready,
    input  wire [3:0] snap_index,
    input  wire       index_valid,
    output wire       index_ready,
    input  wire       index_index,

    // allocator
    output reg                      jal_valid,
    input  wire                     jal_ready,
    output reg  [`BFT_HANDLE_W-1:0] jal_ref,
    output reg  [              7:0] jal_id,
    input  wire                     jpos_valid,
    input  wire [              7:0] jpos_id,
    input  wire [             31:0] jpos_pos,
    input  wire [   `BFT_PUA_W-1:0] jpos_pua,
    input  wire [             31:0] mj_durable_pos,

    // directory and index writes
    output wire                       w_valid,
    input  wire                       w_ready,
    output wire [               34:0] w_addr,
    output wire [`BFT_DDR_DATA_W-1:0] w_data,
    output wire [`BFT_DDR_STRB_W-1:0] w_strb,
    input  wire [               15:0] w_push_count,
    input  wire [               15:0] w_ack_count,

    output reg  [`BFT_PUA_W-1:0] snap_pua0,
    output reg  [`BFT_PUA_W-1:0] snap_pua1,
    output reg  [`BFT_PUA_W-1:0] snap_pua2,
    output reg  [`BFT_PUA_W-1:0] snap_pua3,
    output reg  [`BFT_PUA_W-1:0] snap_pua4,
    output reg  [         255:0] snap_bad_puas,
    output reg  [`BFT_PUA_W-1:0] index_pua0,
    output reg  [`BFT_PUA_W-1:0] index_pua1,
    output wire                  idle,
    output wire [           7:0] held
);

  localparam RING_W = 7;
  localparam RING = 1 << RING_W;
  localparam PTR_W = RING_W + 1;
  localparam ENTRY_W = 24;

  localparam [1:0] KIND_PAGE = 2'd0;
  localparam [1:0] KIND_DIR = 2'd1;
  localparam [1:0] KIND_SNAP = 2'd2;
  localparam [1:0] KIND_INDEX = 2'd3;

  localparam [1:0] RT_IDLE = 2'd0;
  localparam [1:0] RT_READ = 2'd1;
  localparam [1:0] RT_CHECK = 2'd2;
  localparam [1:0] RT_ACT = 2'd3;

  reg  [          PTR_W-1:0] load_ptr_reg;
  reg  [          PTR_W-1:0] issue_ptr_reg;
  reg  [          PTR_W-1:0] tail_ptr_reg;
  reg  [           RING-1:0] known_reg;
  reg  [                1:0] rstate_reg;
  reg                        hazard_reg;
  reg  [               31:0] gap_reg;
  reg  [        ENTRY_W-1:0] act_entry_reg;
  reg  [     `BFT_PUA_W-1:0] act_pua_reg;
  reg  [`BFT_DDR_DATA_W-1:0] dir_beat_reg;

  wire [          PTR_W-1:0] used = load_ptr_reg - tail_ptr_reg;
  wire [         RING_W-1:0] tail_at = tail_ptr_reg[RING_W-1:0];
  wire [         RING_W-1:0] load_at = load_ptr_reg[RING_W-1:0];

  assign held = used;

  // -------------------------------------------------------------------------
  // Directory units wait for their directory writes
  // -------------------------------------------------------------------------
  wire        dirq_push;
  wire        dirq_room;
  wire        load_dir;
  wire        dirq_valid;
  wire [26:0] dirq_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ 2:0] dirq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  // only the sign of a wrapping distance matters
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] dir_fence_gap = w_ack_count - dirq_data[15:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire        dir_ready_head = dirq_valid && !dir_fence_gap[15];
  wire [10:0] act_row = act_entry_reg[21:11];

  bft_fifo #(
      .WIDTH(27),
      .DEPTH(4)
  ) u_dir_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(dirq_push),
      .s_ready(dirq_room),
      .s_data ({act_row, w_push_count + 16'd1}),
      .m_valid(dirq_valid),
      .m_ready(load_dir),
      .m_data (dirq_data),
      .count  (dirq_count)
  );

  // -------------------------------------------------------------------------
  // Load and hand-off, one unit per two cycles
  // -------------------------------------------------------------------------
  wire can_load = !jal_valid && (used != RING[PTR_W-1:0]);
  assign load_dir = can_load && dir_ready_head;
  wire load_snap = can_load && !dir_ready_head && snap_valid;
  wire load_index = can_load && !dir_ready_head && !snap_valid && index_valid;
  wire load_page = can_load && !dir_ready_head && !snap_valid && !index_valid && page_valid;
  wire load = load_dir || load_snap || load_index || load_page;

  assign snap_ready  = load_snap;
  assign index_ready = load_index;
  assign page_ready  = load_page;

  reg [ENTRY_W-1:0] load_entry;
  reg [       27:0] load_base;
  reg [       10:0] load_offset;

  always @(*) begin
    load_entry  = {KIND_PAGE, page_group, page_index, page_last};
    load_base   = stage_base;
    load_offset = {{(7 - STAGE_W) {1'b0}}, page_stage};
    if (load_dir) begin
      load_entry  = {KIND_DIR, 11'd0, dirq_data[26:16]};
      load_base   = dir_base;
      load_offset = dirq_data[26:16];
    end else if (load_snap) begin
      // snapshot units from 4 on, the summary addresses and the bad maps, are staged past the root
      load_entry  = {KIND_SNAP, 18'd0, snap_index};
      load_base   = snap_base;
      load_offset = {6'd0, (snap_index >= 4'd4) ? {1'b0, snap_index} + 5'd4 : {1'b0, snap_index}};
    end else if (load_index) begin
      load_entry  = {KIND_INDEX, 21'd0, index_index};
      load_base   = index_base;
      load_offset = {10'd0, index_index};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      jal_valid <= 1'b0;
      jal_ref   <= {`BFT_HANDLE_W{1'b0}};
      jal_id    <= 8'd0;
    end else if (load) begin
      jal_valid <= 1'b1;
      jal_ref   <= {4'd0, load_base + {17'd0, load_offset}};
      jal_id    <= {1'b1, load_at};
    end else if (jal_ready) begin
      jal_valid <= 1'b0;
    end
  end

  // -------------------------------------------------------------------------
  // Entry and position tables
  // -------------------------------------------------------------------------
  wire jpos_ckpt = jpos_valid && jpos_id[7];
  wire [RING_W-1:0] jpos_at = jpos_id[RING_W-1:0];
  wire rd_start = (rstate_reg == RT_IDLE) && (tail_ptr_reg != issue_ptr_reg) && known_reg[tail_at];
  wire [ENTRY_W-1:0] rd_entry;
  wire [63:0] rd_pos;

  bft_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(RING)
  ) u_entries (
      .clk    (clk),
      .rd_en  (rd_start),
      .rd_addr(tail_at),
      .rd_data(rd_entry),
      .wr_en  (load),
      .wr_addr(load_at),
      .wr_data(load_entry)
  );

  bft_ram_1r1w #(
      .WIDTH(64),
      .DEPTH(RING)
  ) u_positions (
      .clk    (clk),
      .rd_en  (rd_start),
      .rd_addr(tail_at),
      .rd_data(rd_pos),
      .wr_en  (jpos_ckpt),
      .wr_addr(jpos_at),
      .wr_data({jpos_pua, jpos_pos})
  );

  // -------------------------------------------------------------------------
  // Retirement
  // -------------------------------------------------------------------------
  wire [1:0] act_kind = act_entry_reg[ENTRY_W-1-:2];
  wire [2:0] act_lane = act_entry_reg[3:1];
  wire act_page_end = act_entry_reg[4:1] == 4'd15;
  wire act_last = act_entry_reg[0];
  wire [16:0] act_group = act_entry_reg[21:5];
  wire act_page = (rstate_reg == RT_ACT) && (act_kind == KIND_PAGE);
  wire act_dir = (rstate_reg == RT_ACT) && (act_kind == KIND_DIR);
  wire need_write = (act_page && (act_lane == 3'd7)) || act_dir;
  wire need_queue = act_page && act_page_end && act_last;
  wire act_go = (rstate_reg == RT_ACT) && (!need_write || w_ready) && (!need_queue || dirq_room);
  wire jpos_tail = jpos_ckpt && (jpos_at == tail_at);

  assign dirq_push = act_go && need_queue;

  reg [`BFT_DDR_DATA_W-1:0] page_beat;
  always @(*) begin
    page_beat = dir_beat_reg;
    page_beat[{act_lane, 5'd0}+:32] = act_pua_reg;
  end

  wire [10:0] dir_row = act_entry_reg[10:0];
  assign w_valid = (rstate_reg == RT_ACT) && need_write;
  assign w_addr = act_dir ? {index_base + {27'd0, dir_row[10]}, dir_row[9:3]} :
                            {dir_base + {17'd0, act_group[16:6]}, act_group[5:0], act_entry_reg[4]};
  assign w_data = act_dir ? {8{act_pua_reg}} : page_beat;
  assign w_strb = act_dir ? (32'h0000_000F << {dir_row[2:0], 2'b00}) : {`BFT_DDR_STRB_W{1'b1}};

  always @(posedge clk) begin
    if (!rst_n) begin
      rstate_reg    <= RT_IDLE;
      hazard_reg    <= 1'b0;
      load_ptr_reg  <= {PTR_W{1'b0}};
      issue_ptr_reg <= {PTR_W{1'b0}};
      tail_ptr_reg  <= {PTR_W{1'b0}};
      known_reg     <= {RING{1'b0}};
      stage_free    <= 1'b0;
    end else begin
      stage_free <= 1'b0;
      if (load) load_ptr_reg <= load_ptr_reg + 1'b1;
      if (jal_valid && jal_ready) issue_ptr_reg <= issue_ptr_reg + 1'b1;
      if (load) known_reg[load_at] <= 1'b0;
      if (jpos_ckpt) known_reg[jpos_at] <= 1'b1;

      // A position that changes while the tail is checked was reissued, so
      // the check starts over with the new one.
      case (rstate_reg)
        RT_IDLE: begin
          if (rd_start) begin
            rstate_reg <= RT_READ;
            hazard_reg <= jpos_tail;
          end
        end
        RT_READ: begin
          rstate_reg <= RT_CHECK;
          hazard_reg <= hazard_reg || jpos_tail;
        end
        RT_CHECK: begin
          if (!hazard_reg && !jpos_tail && !gap_reg[31] && (gap_reg != 32'd0)) begin
            rstate_reg <= RT_ACT;
          end else begin
            rstate_reg <= RT_IDLE;
          end
        end
        RT_ACT: begin
          if (act_go) begin
            rstate_reg   <= RT_IDLE;
            tail_ptr_reg <= tail_ptr_reg + 1'b1;
            stage_free   <= act_page && act_page_end;
          end
        end
        default: rstate_reg <= RT_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (rstate_reg == RT_READ) begin
      gap_reg       <= mj_durable_pos - rd_pos[31:0];
      act_pua_reg   <= rd_pos[63:32];
      act_entry_reg <= rd_entry;
    end
    if (act_go && act_page) begin
      if (act_lane == 3'd7) dir_beat_reg <= {`BFT_DDR_DATA_W{1'b0}};
      else dir_beat_reg <= page_beat;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      snap_pua0 <= `BFT_MAP_UNMAPPED;
      snap_pua1 <= `BFT_MAP_UNMAPPED;
      snap_pua2 <= `BFT_MAP_UNMAPPED;
      snap_pua3 <= `BFT_MAP_UNMAPPED;
      snap_pua4 <= `BFT_MAP_UNMAPPED;
      snap_bad_puas <= {8{`BFT_MAP_UNMAPPED}};
      index_pua0 <= `BFT_MAP_UNMAPPED;
      index_pua1 <= `BFT_MAP_UNMAPPED;
    end else if (act_go) begin
      if (act_kind == KIND_SNAP) begin
        case (act_entry_reg[3:0])
          4'd0: snap_pua0 <= act_pua_reg;
          4'd1: snap_pua1 <= act_pua_reg;
          4'd2: snap_pua2 <= act_pua_reg;
          4'd3: snap_pua3 <= act_pua_reg;
          4'd4: snap_pua4 <= act_pua_reg;
          default: snap_bad_puas[{act_entry_reg[2:0]-3'd5, 5'd0}+:32] <= act_pua_reg;
        endcase
      end
      if (act_kind == KIND_INDEX) begin
        if (act_entry_reg[0]) index_pua1 <= act_pua_reg;
        else index_pua0 <= act_pua_reg;
      end
    end
  end

  assign idle = (used == {PTR_W{1'b0}}) && !dirq_valid && (rstate_reg == RT_IDLE);

endmodule
