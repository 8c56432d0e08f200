// Handshake and request-state assertions for gft_tx_arb
module gft_tx_arb_checker
  import gft_pkg::*;
  import gft_txc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // The checker looks at a few fields of each struct.
    /* verilator lint_off UNUSEDSIGNAL */
    input tcptx_arb_t                        tcptx_arb_req,
    input arb_tcptx_t                        arb_tcptx_grant,
    input arb_pool_t                         arb_pool_req,
    input pool_arb_t                         pool_arb_message,
    input gft_frame_end_t                    frame_arb_frame_end,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                              arb_frame_cmd_valid,
    input gft_frame_cmd_t                    arb_frame_cmd,
    input logic                              frame_arb_ready,
    input logic                              grant,
    input logic                              host_in_flight,
    input logic           [            15:0] host_age,
    input logic                              host_end_good,
    input logic           [GFT_SESSIONS-1:0] ack_in_flight,
    input logic           [GFT_SESSIONS-1:0] retrans_in_flight,
    input logic                              end_order_cut,
    input logic           [GFT_SESSIONS-1:0] cut_pending
);

  // A committed order frame cut on the wire leaves its session asking for a
  // retransmission of that message, unless the session has closed meanwhile.
  // An uncommitted one asks for nothing.
  logic                     cut_q;
  logic [GFT_SESSION_W-1:0] cut_session_q;

  always_ff @(posedge clk) begin
    cut_q <= end_order_cut;
    cut_session_q <= frame_arb_frame_end.session;
  end

  a_cut_order_requests :
  assert property (@(posedge clk) disable iff (!rst_n)
      cut_q |-> cut_pending[cut_session_q] || !tcptx_arb_req.open[cut_session_q])
  else $error("gft_tx_arb: committed order of session %0d cut on the wire asked for no retransmission",
              cut_session_q);

  a_uncommitted_cut_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_arb_frame_end.valid && (frame_arb_frame_end.kind == GFT_FRAME_ORDER)
      && !frame_arb_frame_end.committed && !cut_pending[frame_arb_frame_end.session]
      |=> !cut_pending[$past(frame_arb_frame_end.session)])
  else $error("gft_tx_arb: uncommitted order end asked for a retransmission");

  // Orders pass straight through in their accept cycle
  a_order_through :
  assert property (@(posedge clk) disable iff (!rst_n)
      tcptx_arb_req.order_valid |-> arb_frame_cmd_valid && (arb_frame_cmd == tcptx_arb_req.order))
  else $error("gft_tx_arb: order not passed through in its accept cycle");

  a_other_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      arb_frame_cmd_valid && !tcptx_arb_req.order_valid |-> frame_arb_ready
          && (arb_frame_cmd.kind != GFT_FRAME_ORDER))
  else $error("gft_tx_arb: non-order command without frame_arb_ready");

  a_order_unbounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      tcptx_arb_req.order_valid |-> !arb_frame_cmd.bounded)
  else $error("gft_tx_arb: order marked bounded");

  // One frame per session and class in flight, except owed duplicate ACKs,
  // which may overlap, but never with a probe
  a_ack_probe_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant && (arb_frame_cmd.kind == GFT_FRAME_ACK) && ack_in_flight[arb_frame_cmd.session]
      |-> !arb_frame_cmd.probe)
  else $error("gft_tx_arb: probe of session %0d granted beside a pure ACK", arb_frame_cmd.session);

  a_retrans_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant && (arb_frame_cmd.kind == GFT_FRAME_RETRANS) |-> !retrans_in_flight[arb_frame_cmd.session])
  else $error("gft_tx_arb: second retransmission of session %0d in flight", arb_frame_cmd.session);

  a_host_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant && (arb_frame_cmd.kind == GFT_FRAME_HOST) |-> !host_in_flight)
  else $error("gft_tx_arb: second host frame in flight");

  // A host frame that yields is rewound in the FIFO and asked for again,
  // and its wait goes on from where it was.
  a_host_age_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_in_flight && !host_end_good |=> host_age != '0)
  else $error("gft_tx_arb: wait age of a granted host frame restarted before it was sent");

  // Lookups
  logic lookup_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_open <= 1'b0;
    end else if (arb_pool_req.valid) begin
      lookup_open <= 1'b1;
    end else if (pool_arb_message.valid) begin
      lookup_open <= 1'b0;
    end
  end

  a_lookup_single :
  assert property (@(posedge clk) disable iff (!rst_n) arb_pool_req.valid |-> !lookup_open)
  else $error("gft_tx_arb: second lookup before the answer");

  a_grant_report :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant |=> arb_tcptx_grant.valid && (arb_tcptx_grant.session == $past(
      arb_frame_cmd.session
  )))
  else $error("gft_tx_arb: grant not reported to the strategy port");

  c_bounded_grant :
  cover property (@(posedge clk) disable iff (!rst_n) grant && arb_frame_cmd.bounded);

  c_order_over_presented :
  cover property (@(posedge clk) disable iff (!rst_n)
      tcptx_arb_req.order_valid && frame_arb_ready && !grant);

endmodule

bind gft_tx_arb gft_tx_arb_checker u_tx_arb_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .tcptx_arb_req      (tcptx_arb_req),
    .arb_tcptx_grant    (arb_tcptx_grant),
    .arb_pool_req       (arb_pool_req),
    .pool_arb_message   (pool_arb_message),
    .frame_arb_frame_end(frame_arb_frame_end),
    .arb_frame_cmd_valid(arb_frame_cmd_valid),
    .arb_frame_cmd      (arb_frame_cmd),
    .frame_arb_ready    (frame_arb_ready),
    .grant              (grant),
    .host_in_flight     (host_in_flight),
    .host_age           (host_age),
    .host_end_good      (host_end_good),
    .ack_in_flight      (ack_in_flight),
    .retrans_in_flight  (retrans_in_flight),
    .end_order_cut      (end_order_cut),
    .cut_pending        (cut_pending)
);
