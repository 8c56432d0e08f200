// TCP receiver: line-rate parser followed by the segment decision
module gft_tcp_rx
  import gft_pkg::*;
  import gft_rxp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input gft_global_cfg_t regs_tcprx_gcfg,

    input logic         macrx_tcprx_valid,
    input gft_rx_beat_t macrx_tcprx_beat,

    input gft_session_state_e       sess_tcprx_state     [GFT_SESSIONS],
    input gft_session_cfg_t         sess_tcprx_cfg       [GFT_SESSIONS],
    input logic               [3:0] sess_tcprx_generation[GFT_SESSIONS],
    input gft_session_init_t        sess_tcprx_init,
    input gft_session_op_t          sess_tcprx_op,

    input logic [31:0] tcptx_tcprx_snd_nxt[GFT_SESSIONS],

    output tcprx_rxbuf_t tcprx_rxbuf_req,
    input  rxbuf_tcprx_t rxbuf_tcprx_status,

    output logic [31:0] tcprx_all_snd_una  [GFT_SESSIONS],
    output logic [31:0] tcprx_all_snd_wnd  [GFT_SESSIONS],
    output logic [31:0] tcprx_all_rcv_nxt  [GFT_SESSIONS],
    output logic [31:0] tcprx_all_ts_recent[GFT_SESSIONS],

    output gft_ack_event_t   tcprx_tcptx_ack_event,
    output gft_ack_request_t tcprx_tcptx_ack_request,

    output logic                     tcprx_sess_freeze_valid,
    output logic [GFT_SESSION_W-1:0] tcprx_sess_freeze_session,

    output logic               tcprx_slow_valid,
    output gft_rx_beat_t       tcprx_slow_beat,
    output gft_slow_decision_t tcprx_slow_decision,

    output gft_events_t tcprx_regs_events
);

  rxp_write_t                                parse_rxbuf_write_s2;
  logic                                      parse_decide_valid_d0;
  rxp_record_t                               parse_decide_record_d0;
  logic              [GFT_SESSIONS-1:0]      parse_decide_match_d0;
  logic              [GFT_SESSIONS-1:0][3:0] parse_decide_generation_d0;
  logic                                      parse_decide_csum_ok_d3;
  logic                                      parse_decide_good_eof_s0;
  logic                                      parse_decide_good_eof_s1;
  rxp_finish_t                               decide_rxbuf_finish;
  rxp_probe_t                                decide_rxbuf_probe;
  rxp_advance_t                              decide_rxbuf_advance;
  logic                                      decide_rxbuf_release_grant;
  rxp_release_done_t                         decide_rxbuf_release_done;
  logic              [GFT_SESSIONS-1:0]      decide_rxbuf_pending;

  gft_tcp_rx_parse u_parse (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .regs_tcprx_gcfg           (regs_tcprx_gcfg),
      .macrx_tcprx_valid         (macrx_tcprx_valid),
      .macrx_tcprx_beat          (macrx_tcprx_beat),
      .sess_tcprx_state          (sess_tcprx_state),
      .sess_tcprx_cfg            (sess_tcprx_cfg),
      .sess_tcprx_generation     (sess_tcprx_generation),
      .parse_rxbuf_write_s2      (parse_rxbuf_write_s2),
      .parse_decide_valid_d0     (parse_decide_valid_d0),
      .parse_decide_record_d0    (parse_decide_record_d0),
      .parse_decide_match_d0     (parse_decide_match_d0),
      .parse_decide_generation_d0(parse_decide_generation_d0),
      .parse_decide_csum_ok_d3   (parse_decide_csum_ok_d3),
      .parse_decide_good_eof_s0  (parse_decide_good_eof_s0),
      .parse_decide_good_eof_s1  (parse_decide_good_eof_s1),
      .tcprx_slow_valid          (tcprx_slow_valid),
      .tcprx_slow_beat           (tcprx_slow_beat)
  );

  gft_tcp_rx_decide u_decide (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .sess_tcprx_state          (sess_tcprx_state),
      .sess_tcprx_cfg            (sess_tcprx_cfg),
      .sess_tcprx_generation     (sess_tcprx_generation),
      .sess_tcprx_init           (sess_tcprx_init),
      .sess_tcprx_op             (sess_tcprx_op),
      .tcptx_tcprx_snd_nxt       (tcptx_tcprx_snd_nxt),
      .parse_decide_valid_d0     (parse_decide_valid_d0),
      .parse_decide_record_d0    (parse_decide_record_d0),
      .parse_decide_match_d0     (parse_decide_match_d0),
      .parse_decide_generation_d0(parse_decide_generation_d0),
      .parse_decide_csum_ok_d3   (parse_decide_csum_ok_d3),
      .parse_decide_good_eof_s0  (parse_decide_good_eof_s0),
      .parse_decide_good_eof_s1  (parse_decide_good_eof_s1),
      .rxbuf_tcprx_status        (rxbuf_tcprx_status),
      .decide_rxbuf_finish       (decide_rxbuf_finish),
      .decide_rxbuf_probe        (decide_rxbuf_probe),
      .decide_rxbuf_advance      (decide_rxbuf_advance),
      .decide_rxbuf_release_grant(decide_rxbuf_release_grant),
      .decide_rxbuf_release_done (decide_rxbuf_release_done),
      .decide_rxbuf_pending      (decide_rxbuf_pending),
      .tcprx_all_snd_una         (tcprx_all_snd_una),
      .tcprx_all_snd_wnd         (tcprx_all_snd_wnd),
      .tcprx_all_rcv_nxt         (tcprx_all_rcv_nxt),
      .tcprx_all_ts_recent       (tcprx_all_ts_recent),
      .tcprx_tcptx_ack_event     (tcprx_tcptx_ack_event),
      .tcprx_tcptx_ack_request   (tcprx_tcptx_ack_request),
      .tcprx_sess_freeze_valid   (tcprx_sess_freeze_valid),
      .tcprx_sess_freeze_session (tcprx_sess_freeze_session),
      .tcprx_slow_decision       (tcprx_slow_decision),
      .decide_regs_events        (tcprx_regs_events)
  );

  assign tcprx_rxbuf_req = '{
          write: parse_rxbuf_write_s2,
          finish: decide_rxbuf_finish,
          probe: decide_rxbuf_probe,
          advance: decide_rxbuf_advance,
          release_grant: decide_rxbuf_release_grant,
          release_done: decide_rxbuf_release_done,
          pending: decide_rxbuf_pending,
          duplicate: (tcprx_tcptx_ack_request.valid && tcprx_tcptx_ack_request.duplicate)
              ? rxp_select(tcprx_tcptx_ack_request.session) : '0
      };

endmodule
