// Receive buffer: the cell store and the window accounting, kept as two
// children so that each is laid out on its own.
module gft_rx_buffer
  import gft_pkg::*;
  import gft_rxp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic rxbuf_all_ready,

    input gft_global_cfg_t  regs_rxbuf_gcfg,
    input gft_session_cfg_t sess_rxbuf_cfg [GFT_SESSIONS],
    input gft_session_op_t  sess_rxbuf_op,

    input tcprx_rxbuf_t tcprx_rxbuf_req,
    output rxbuf_tcprx_t rxbuf_tcprx_status,
    input logic [31:0] tcprx_rxbuf_rcv_nxt[GFT_SESSIONS],
    input gft_frame_end_t frame_rxbuf_frame_end,

    output logic [             15:0] rxbuf_all_window          [GFT_SESSIONS],
    output logic                     rxbuf_tcptx_window_update,
    output logic [GFT_SESSION_W-1:0] rxbuf_tcptx_window_session,
    output logic [ GFT_SESSIONS-1:0] rxbuf_sess_busy,

    output logic                     rxbuf_stg_tvalid,
    input  logic                     stg_rxbuf_tready,
    output logic [             63:0] rxbuf_stg_tdata,
    output logic [              7:0] rxbuf_stg_tkeep,
    output logic                     rxbuf_stg_tlast,
    output logic [GFT_SESSION_W-1:0] rxbuf_stg_tuser,

    output gft_events_t rxbuf_regs_events
);

  logic        [             15:0]       window_size;
  logic signed [  RXP_AVAIL_W-1:0]       window_size_delta;
  logic                                  drained;
  logic        [GFT_SESSION_W-1:0]       drained_session;
  logic        [ GFT_SESSIONS-1:0]       drained_select;
  logic        [              3:0]       drained_bytes;
  logic        [ GFT_SESSIONS-1:0][15:0] window_bytes;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the checker, which skips the edge check in a hold
  logic        [ GFT_SESSIONS-1:0]       window_hold;
  /* verilator lint_on UNUSEDSIGNAL */

  gft_rx_store u_store (
      .clk                (clk),
      .rst_n              (rst_n),
      .rxbuf_all_ready    (rxbuf_all_ready),
      .regs_rxbuf_gcfg    (regs_rxbuf_gcfg),
      .sess_rxbuf_op      (sess_rxbuf_op),
      .tcprx_rxbuf_req    (tcprx_rxbuf_req),
      .rxbuf_tcprx_status (rxbuf_tcprx_status),
      .tcprx_rxbuf_rcv_nxt(tcprx_rxbuf_rcv_nxt),
      .rxbuf_sess_busy    (rxbuf_sess_busy),
      .rxbuf_stg_tvalid   (rxbuf_stg_tvalid),
      .stg_rxbuf_tready   (stg_rxbuf_tready),
      .rxbuf_stg_tdata    (rxbuf_stg_tdata),
      .rxbuf_stg_tkeep    (rxbuf_stg_tkeep),
      .rxbuf_stg_tlast    (rxbuf_stg_tlast),
      .rxbuf_stg_tuser    (rxbuf_stg_tuser),
      .rxbuf_regs_events  (rxbuf_regs_events),
      .window_size        (window_size),
      .window_size_delta  (window_size_delta),
      .drained            (drained),
      .drained_session    (drained_session),
      .drained_select     (drained_select),
      .drained_bytes      (drained_bytes),
      .window_bytes       (window_bytes)
  );

  gft_rx_window u_window (
      .clk                  (clk),
      .rst_n                (rst_n),
      .window_size          (window_size),
      .window_size_delta    (window_size_delta),
      .sess_rxbuf_cfg       (sess_rxbuf_cfg),
      .sess_rxbuf_op        (sess_rxbuf_op),
      .advance              (tcprx_rxbuf_req.advance),
      .duplicate            (tcprx_rxbuf_req.duplicate),
      .tcprx_rxbuf_rcv_nxt  (tcprx_rxbuf_rcv_nxt),
      .frame_end            (frame_rxbuf_frame_end),
      .drained              (drained),
      .drained_session      (drained_session),
      .drained_select       (drained_select),
      .drained_bytes        (drained_bytes),
      .window_field         (rxbuf_all_window),
      .window_bytes         (window_bytes),
      .window_hold          (window_hold),
      .window_update        (rxbuf_tcptx_window_update),
      .window_update_session(rxbuf_tcptx_window_session)
  );

endmodule
