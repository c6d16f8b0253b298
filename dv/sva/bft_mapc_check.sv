// Map cache port rules: client and DDR handshakes, the result stream under stall
module bft_mapc_check (
    input wire         clk,
    input wire         rst_n,
    input wire [  5:0] client_valid,
    input wire [  5:0] client_ready,
    input wire [  5:0] held_valid,
    input wire [  5:0] held_head,
    input wire [125:0] host_payload,
    input wire [125:0] wbuf_payload,
    input wire [125:0] trim_payload,
    input wire [125:0] jrnl_payload,
    input wire [125:0] gc_payload,
    input wire [125:0] csr_payload,
    input wire         mres_valid,
    input wire         mres_ready,
    input wire [391:0] mres_payload,
    input wire         ar_valid,
    input wire         ar_ready,
    input wire [ 47:0] ar_payload,
    input wire         aw_valid,
    input wire         aw_ready,
    input wire [ 47:0] aw_payload,
    input wire         w_valid,
    input wire         w_ready,
    input wire [288:0] w_payload,
    input wire         mapc_fatal
);

  // client requests
  bft_hs_check #(
      .WIDTH(126)
  ) u_host (
      .clk(clk),
      .rst_n(rst_n),
      .valid(client_valid[0]),
      .ready(client_ready[0]),
      .payload(host_payload)
  );
  bft_hs_check #(
      .WIDTH(126)
  ) u_wbuf (
      .clk(clk),
      .rst_n(rst_n),
      .valid(client_valid[1]),
      .ready(client_ready[1]),
      .payload(wbuf_payload)
  );
  bft_hs_check #(
      .WIDTH(126)
  ) u_trim (
      .clk(clk),
      .rst_n(rst_n),
      .valid(client_valid[2]),
      .ready(client_ready[2]),
      .payload(trim_payload)
  );
  bft_hs_check #(
      .WIDTH(126)
  ) u_jrnl (
      .clk(clk),
      .rst_n(rst_n),
      .valid(client_valid[3]),
      .ready(client_ready[3]),
      .payload(jrnl_payload)
  );
  bft_hs_check #(
      .WIDTH(126)
  ) u_gc (
      .clk(clk),
      .rst_n(rst_n),
      .valid(client_valid[4]),
      .ready(client_ready[4]),
      .payload(gc_payload)
  );
  bft_hs_check #(
      .WIDTH(126)
  ) u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .valid(client_valid[5]),
      .ready(client_ready[5]),
      .payload(csr_payload)
  );

  // a stalled result holds, so none is dropped or changed
  bft_hs_check #(
      .WIDTH(392)
  ) u_mres (
      .clk(clk),
      .rst_n(rst_n),
      .valid(mres_valid),
      .ready(mres_ready),
      .payload(mres_payload)
  );

  // DDR requests
  bft_hs_check #(
      .WIDTH(48)
  ) u_ar (
      .clk(clk),
      .rst_n(rst_n),
      .valid(ar_valid),
      .ready(ar_ready),
      .payload(ar_payload)
  );
  bft_hs_check #(
      .WIDTH(48)
  ) u_aw (
      .clk(clk),
      .rst_n(rst_n),
      .valid(aw_valid),
      .ready(aw_ready),
      .payload(aw_payload)
  );
  bft_hs_check #(
      .WIDTH(289)
  ) u_w (
      .clk(clk),
      .rst_n(rst_n),
      .valid(w_valid),
      .ready(w_ready),
      .payload(w_payload)
  );

  // nothing is accepted in a reset cycle
  a_no_accept_in_reset :
  assert property (@(posedge clk) !rst_n |-> client_ready == 6'd0);

  // a port whose register holds a request takes no other
  a_held_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (held_valid & client_ready) == 6'd0);

  // held requests have one strict age order, so exactly one is the oldest
  a_one_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) |held_valid |-> $onehot(held_head));

  // fatal status is sticky until reset
  a_fatal_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      mapc_fatal
  ) && $past(
      rst_n
  ) |-> mapc_fatal);

endmodule
