// Front-end checker: handshakes it drives, host map rules and the tag table
module bft_cmd_in_check (
    input wire         clk,
    input wire         rst_n,
    input wire         init_active,
    input wire         s_cmd_valid,
    input wire         s_cmd_ready,
    input wire [127:0] s_cmd_data,
    input wire         cfg_io_enable,
    input wire         m_cpl_valid,
    input wire         m_cpl_ready,
    input wire [ 63:0] m_cpl_data,
    input wire         xlat_valid,
    input wire         xlat_rsp_valid,
    input wire         host_map_valid,
    input wire         host_map_ready,
    input wire [  3:0] host_map_op,
    input wire [ 30:0] host_map_gmi,
    input wire [ 31:0] host_map_value,
    input wire [ 31:0] host_map_expect,
    input wire [ 23:0] host_map_ctx,
    input wire         mres_valid,
    input wire         cmd_mres_ready,
    input wire         wslot_valid,
    input wire         wslot_ready,
    input wire [ 11:0] wslot_id,
    input wire         wsinit_valid,
    input wire [ 11:0] wsinit_slot,
    input wire         pace_allow,
    input wire         hrd_valid,
    input wire         hrd_ready,
    input wire [ 31:0] hrd_pua,
    input wire [ 15:0] hrd_opid,
    input wire [ 31:0] hrd_handle,
    input wire         hrst_valid,
    input wire         hrst_ready,
    input wire [ 15:0] hrst_opid,
    input wire         trq_valid,
    input wire         trq_ready,
    input wire [  2:0] trq_id,
    input wire [ 30:0] trq_gmi,
    input wire [ 16:0] trq_count,
    input wire [  3:0] rq_count,
    input wire [  3:0] wq_count,
    input wire [  3:0] resv_read,
    input wire [  3:0] resv_write,
    input wire         rfence_req,
    input wire         rfence_done
);

  localparam [3:0] OPC_READ = 4'd1;
  localparam [3:0] CPLT_DONE = 4'd1;
  localparam [3:0] CPLT_UNIT = 4'd2;
  localparam [3:0] CPLT_RELEASE = 4'd3;
  localparam [3:0] ST_OK = 4'd0;
  localparam [3:0] ST_DUP_TAG = 4'd5;

  // handshakes driven by the front end
  bft_hs_check #(
      .WIDTH(64)
  ) u_cpl_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (m_cpl_valid),
      .ready  (m_cpl_ready),
      .payload(m_cpl_data)
  );

  bft_hs_check #(
      .WIDTH(4 + 31 + 32 + 32 + 24)
  ) u_map_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (host_map_valid),
      .ready  (host_map_ready),
      .payload({host_map_op, host_map_gmi, host_map_value, host_map_expect, host_map_ctx})
  );

  bft_hs_check #(
      .WIDTH(32 + 16 + 32)
  ) u_hrd_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (hrd_valid),
      .ready  (hrd_ready),
      .payload({hrd_pua, hrd_opid, hrd_handle})
  );

  bft_hs_check #(
      .WIDTH(3 + 31 + 17)
  ) u_trq_hs (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (trq_valid),
      .ready  (trq_ready),
      .payload({trq_id, trq_gmi, trq_count})
  );

  // acceptance only while enabled and initialised, never in reset
  a_cmd_reset :
  assert property (@(posedge clk) !rst_n |-> !s_cmd_ready);
  a_cmd_init :
  assert property (@(posedge clk) disable iff (!rst_n) init_active |-> !s_cmd_ready);
  a_cmd_enable :
  assert property (@(posedge clk) disable iff (!rst_n) s_cmd_ready |-> cfg_io_enable);
  a_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !cmd_mres_ready && !hrst_ready && !wslot_ready);

  // host map operations
  a_map_ctx :
  assert property (@(posedge clk) disable iff (!rst_n) host_map_valid |-> !host_map_ctx[23]);
  a_map_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_map_valid |-> (host_map_op == 4'd0) || (host_map_op == 4'd1));

  // results move only when every consumer is ready
  a_mres_ready :
  assert property (@(posedge clk) disable iff (!rst_n) mres_valid |-> cmd_mres_ready);

  // bft_cfg answers two cycles after each request
  a_xlat_answer :
  assert property (@(posedge clk) disable iff (!rst_n) xlat_valid |-> ##2 xlat_rsp_valid);

  // slots: taken only while pacing allows, announced the next cycle
  a_slot_pace :
  assert property (@(posedge clk) disable iff (!rst_n) wslot_ready |-> pace_allow);
  a_slot_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      wslot_valid && wslot_ready |=> wsinit_valid && (wsinit_slot == $past(
      wslot_id
  )));

  // reads and trims
  a_hrd_class :
  assert property (@(posedge clk) disable iff (!rst_n) hrd_valid |-> (hrd_opid[15:13] == 3'd0));
  a_hrst_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      hrst_valid && hrst_ready |-> (hrst_opid[15:10] == 6'd0));
  a_trq_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      trq_valid |-> (trq_count != 17'd0) && (trq_count <= 17'd65536));

  // wait queues never pass their depth, reservations included
  a_rq_room :
  assert property (@(posedge clk) disable iff (!rst_n) rq_count + resv_read <= 4'd8);
  a_wq_room :
  assert property (@(posedge clk) disable iff (!rst_n) wq_count + resv_write <= 4'd8);

  // read fence: one answer per request, with at most 16 outstanding
  reg [4:0] fence_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      fence_open <= 5'd0;
    end else begin
      fence_open <= fence_open + {4'd0, rfence_req} - {4'd0, rfence_done};
    end
  end

  a_fence_answer :
  assert property (@(posedge clk) disable iff (!rst_n) rfence_done |-> (fence_open != 5'd0));
  a_fence_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fence_open <= 5'd16);
  a_fence_reset :
  assert property (@(posedge clk) !rst_n |=> !rfence_done);

  // -------------------------------------------------------------------------
  // Tag table shadow
  // -------------------------------------------------------------------------
  reg  [1023:0] shadow_live;
  reg  [1023:0] shadow_read;

  wire          cmd_fire = s_cmd_valid && s_cmd_ready;
  wire [   9:0] cmd_tag = s_cmd_data[89:80];
  wire          cpl_fire = m_cpl_valid && m_cpl_ready;
  wire [   3:0] cpl_type = m_cpl_data[63:60];
  wire [   3:0] cpl_status = m_cpl_data[59:56];
  wire          cpl_last = m_cpl_data[55];
  wire [   9:0] cpl_tag = m_cpl_data[49:40];
  wire          cpl_done = cpl_fire && (cpl_type == CPLT_DONE);
  wire          cpl_unit = cpl_fire && (cpl_type == CPLT_UNIT);
  wire          cpl_retire = (cpl_done && (cpl_status != ST_DUP_TAG)) || (cpl_unit && cpl_last);

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_live <= 1024'd0;
    end else begin
      if (cpl_retire) shadow_live[cpl_tag] <= 1'b0;
      if (cmd_fire && !(shadow_live[cmd_tag] && !(cpl_retire && (cpl_tag == cmd_tag)))) begin
        shadow_live[cmd_tag] <= 1'b1;
        shadow_read[cmd_tag] <= (s_cmd_data[103:100] == OPC_READ);
      end
    end
  end

  // a DONE names a tag in flight, and is never the OK end of a READ
  a_done_live :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_done |-> shadow_live[cpl_tag]);
  a_done_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_done && (cpl_status == ST_OK) |-> !shadow_read[cpl_tag]);
  // unit records only for a READ in flight; after its LAST the tag is gone
  a_unit_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_unit |-> shadow_live[cpl_tag] && shadow_read[cpl_tag]);
  a_record_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_fire |-> (cpl_type == CPLT_DONE) || (cpl_type == CPLT_UNIT) || (cpl_type == CPLT_RELEASE));

endmodule
