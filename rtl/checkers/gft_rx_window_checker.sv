// Right-edge assertions of the receive windows in gft_rx_buffer
module gft_rx_window_checker
  import gft_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the window size, the scales and the session of an op are read
    input gft_global_cfg_t                      regs_rxbuf_gcfg,
    input gft_session_cfg_t                     sess_rxbuf_cfg     [GFT_SESSIONS],
    input gft_session_op_t                      sess_rxbuf_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic             [             31:0] tcprx_rxbuf_rcv_nxt[GFT_SESSIONS],
    input logic             [             15:0] rxbuf_all_window   [GFT_SESSIONS],
    input logic             [ GFT_SESSIONS-1:0] window_hold
);

  // Right edge of every session. The window register follows a change of
  // scale or size one cycle late, so two cycles after one are not checked.
  // In a duplicate ACK hold the field is the one the last frame carried,
  // which can lie below a window that no frame has carried, so a held
  // session is checked only once the hold ends.
  for (genvar session = 0; session < GFT_SESSIONS; session++) begin : g_edge
    logic [31:0] edge_now;
    logic [31:0] edge_q;
    logic [31:0] unit;
    logic [31:0] moved;
    logic [ 3:0] scale;
    logic [ 3:0] scale_q;
    logic [15:0] size_q;
    logic        changed;
    logic        changed_q;

    assign scale = sess_rxbuf_cfg[session].rcv_scale;
    assign unit = 32'd1 << scale;
    assign edge_now = tcprx_rxbuf_rcv_nxt[session] + (32'(rxbuf_all_window[session]) << scale);
    assign moved = edge_now - edge_q;
    assign changed = scale != scale_q || regs_rxbuf_gcfg.rx_window != size_q
                   || (sess_rxbuf_op.valid && sess_rxbuf_op.session == GFT_SESSION_W'(session));

    always_ff @(posedge clk) begin
      edge_q <= edge_now;
      scale_q <= scale;
      size_q <= regs_rxbuf_gcfg.rx_window;
      changed_q <= changed;
    end

    a_edge_not_left :
    assert property (@(posedge clk) disable iff (!rst_n) ready && !changed && !changed_q && !$past(
        changed_q
    ) && !window_hold[session] |-> !moved[31] || (-moved) < unit)
    else
      $error(
          "gft_rx_window: right edge of session %0d moved from %h to %h", session, edge_q, edge_now
      );
  end

endmodule

bind gft_rx_buffer gft_rx_window_checker u_rx_window_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .ready              (rxbuf_all_ready),
    .regs_rxbuf_gcfg    (regs_rxbuf_gcfg),
    .sess_rxbuf_cfg     (sess_rxbuf_cfg),
    .sess_rxbuf_op      (sess_rxbuf_op),
    .tcprx_rxbuf_rcv_nxt(tcprx_rxbuf_rcv_nxt),
    .rxbuf_all_window   (rxbuf_all_window),
    .window_hold        (window_hold)
);
