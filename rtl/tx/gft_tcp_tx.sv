// Transmit TCP: strategy port and arm stage, timers, per-session status
module gft_tcp_tx
  import gft_pkg::*;
  import gft_txc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic            pool_tcptx_ready,
    input logic            rxbuf_tcptx_ready,
    input gft_link_t       pcsrx_tcptx_link,
    input gft_global_cfg_t regs_tcptx_gcfg,
    input logic            regs_tcptx_us_tick,

    input  logic                      stg_tcptx_arm_valid,
    input  logic [ GFT_SESSION_W-1:0] stg_tcptx_arm_session,
    input  logic [GFT_TEMPLATE_W-1:0] stg_tcptx_arm_template,
    input  logic [     GFT_TAG_W-1:0] stg_tcptx_arm_tag,
    output logic                      tcptx_stg_reply_valid,
    output logic [     GFT_TAG_W-1:0] tcptx_stg_reply_tag,
    output logic [               3:0] tcptx_stg_reply_code,
    input  logic                      stg_tcptx_late_valid,
    input  logic [    GFT_LATE_W-1:0] stg_tcptx_late_index,
    input  logic                      stg_tcptx_commit,
    input  logic                      stg_tcptx_abort,
    output logic                      tcptx_stg_done_valid,
    output logic [     GFT_TAG_W-1:0] tcptx_stg_done_tag,
    output logic [               2:0] tcptx_stg_done_outcome,

    input gft_session_state_e sess_tcptx_state[GFT_SESSIONS],
    input gft_session_cfg_t   sess_tcptx_cfg  [GFT_SESSIONS],
    input gft_session_init_t  sess_tcptx_init,
    input gft_session_op_t    sess_tcptx_op,

    input gft_template_info_t frame_tcptx_template_info[GFT_TEMPLATES],

    input logic             [31:0] tcprx_tcptx_snd_una    [GFT_SESSIONS],
    input logic             [31:0] tcprx_tcptx_snd_wnd    [GFT_SESSIONS],
    input logic             [31:0] tcprx_tcptx_rcv_nxt    [GFT_SESSIONS],
    input gft_ack_event_t          tcprx_tcptx_ack_event,
    input gft_ack_request_t        tcprx_tcptx_ack_request,

    input logic                     rxbuf_tcptx_window_update,
    input logic [GFT_SESSION_W-1:0] rxbuf_tcptx_window_session,

    output tcptx_pool_t tcptx_pool_req,
    input  pool_tcptx_t pool_tcptx_status,
    output tcptx_arb_t  tcptx_arb_req,
    input  arb_tcptx_t  arb_tcptx_grant,

    output gft_order_event_t tcptx_frame_commit,
    output gft_order_event_t tcptx_frame_abort,
    input  gft_order_event_t frame_tcptx_late_miss,
    input  gft_order_event_t frame_tcptx_no_commit,
    input  gft_order_event_t frame_tcptx_order_start,
    input  gft_frame_end_t   frame_tcptx_frame_end,

    output logic        [             31:0] tcptx_all_snd_nxt        [GFT_SESSIONS],
    output logic        [ GFT_SESSIONS-1:0] tcptx_sess_busy,
    output logic                            tcptx_sess_freeze_valid,
    output logic        [GFT_SESSION_W-1:0] tcptx_sess_freeze_session,
    output gft_events_t                     tcptx_regs_events
);

  // Window room, longest template, ACK numbers and busy sessions
  logic           [     GFT_ROOM_W:0]       window_room_q         [GFT_SESSIONS];
  logic           [   GFT_ROOM_W-1:0]       timer_window_room     [GFT_SESSIONS];
  logic           [   GFT_ROOM_W-1:0]       longest_template;
  logic           [ GFT_SESSIONS-1:0][31:0] ack_seq;

  // Arm decision and orders
  logic                                     order_valid;
  gft_frame_cmd_t                           order;
  logic                                     held_valid;
  logic           [GFT_SESSION_W-1:0]       held_session;
  logic           [             31:0]       held_seq;
  logic           [ GFT_SESSIONS-1:0]       order_busy;
  logic                                     order_waiting;
  logic                                     event_arm_accept;
  logic                                     event_arm_refuse;
  logic                                     event_order_commit;
  logic                                     event_order_abort;
  logic                                     event_order_late_miss;
  logic                                     event_stray_command;

  gft_tcp_tx_arm u_arm (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pool_ready           (pool_tcptx_ready),
      .rxbuf_ready          (rxbuf_tcptx_ready),
      .link                 (pcsrx_tcptx_link),
      .arm_valid            (stg_tcptx_arm_valid),
      .arm_session          (stg_tcptx_arm_session),
      .arm_template         (stg_tcptx_arm_template),
      .arm_tag              (stg_tcptx_arm_tag),
      .reply_valid          (tcptx_stg_reply_valid),
      .reply_tag            (tcptx_stg_reply_tag),
      .reply_code           (tcptx_stg_reply_code),
      .late_valid           (stg_tcptx_late_valid),
      .late_index           (stg_tcptx_late_index),
      .strategy_commit      (stg_tcptx_commit),
      .strategy_abort       (stg_tcptx_abort),
      .done_valid           (tcptx_stg_done_valid),
      .done_tag             (tcptx_stg_done_tag),
      .done_outcome         (tcptx_stg_done_outcome),
      .sess_state           (sess_tcptx_state),
      .sess_cfg             (sess_tcptx_cfg),
      .sess_init            (sess_tcptx_init),
      .sess_op              (sess_tcptx_op),
      .template_info        (frame_tcptx_template_info),
      .window_room          (window_room_q),
      .pool_status          (pool_tcptx_status),
      .frame_late_miss      (frame_tcptx_late_miss),
      .frame_no_commit      (frame_tcptx_no_commit),
      .frame_order_start    (frame_tcptx_order_start),
      .frame_end            (frame_tcptx_frame_end),
      .frame_commit         (tcptx_frame_commit),
      .frame_abort          (tcptx_frame_abort),
      .order_valid          (order_valid),
      .order                (order),
      .pool_req             (tcptx_pool_req),
      .snd_nxt              (tcptx_all_snd_nxt),
      .held_valid           (held_valid),
      .held_session         (held_session),
      .held_seq             (held_seq),
      .order_busy           (order_busy),
      .order_waiting        (order_waiting),
      .event_arm_accept     (event_arm_accept),
      .event_arm_refuse     (event_arm_refuse),
      .event_order_commit   (event_order_commit),
      .event_order_abort    (event_order_abort),
      .event_order_late_miss(event_order_late_miss),
      .event_stray_command  (event_stray_command)
  );

  gft_tcp_tx_status u_status (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .frame_tcptx_template_info(frame_tcptx_template_info),
      .tcprx_tcptx_snd_una      (tcprx_tcptx_snd_una),
      .tcprx_tcptx_snd_wnd      (tcprx_tcptx_snd_wnd),
      .tcptx_all_snd_nxt        (tcptx_all_snd_nxt),
      .held_valid               (held_valid),
      .held_session             (held_session),
      .held_seq                 (held_seq),
      .order_busy               (order_busy),
      .arb_tcptx_grant          (arb_tcptx_grant),
      .frame_tcptx_frame_end    (frame_tcptx_frame_end),
      .pool_tcptx_status        (pool_tcptx_status),
      .window_room_q            (window_room_q),
      .timer_window_room        (timer_window_room),
      .longest_template         (longest_template),
      .ack_seq                  (ack_seq),
      .tcptx_sess_busy          (tcptx_sess_busy)
  );

  // Timers and ACK schedule
  logic [GFT_SESSIONS-1:0] open;
  logic [GFT_SESSIONS-1:0] ack_due;
  logic [GFT_SESSIONS-1:0] retrans_set;
  logic [GFT_SESSIONS-1:0] probe_set;
  logic                    event_rto_expiry;
  logic                    event_fast_retransmit;
  logic                    event_window_probe;
  logic                    event_tcp_tx_freeze;
  logic                    event_pure_ack_frame;
  logic                    event_retransmit_frame;

  gft_tcp_tx_timer u_timer (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .gcfg                  (regs_tcptx_gcfg),
      .us_tick               (regs_tcptx_us_tick),
      .sess_state            (sess_tcptx_state),
      .sess_cfg              (sess_tcptx_cfg),
      .sess_op               (sess_tcptx_op),
      .snd_una               (tcprx_tcptx_snd_una),
      .snd_nxt               (tcptx_all_snd_nxt),
      .rcv_nxt               (tcprx_tcptx_rcv_nxt),
      .window_room           (timer_window_room),
      .longest_template      (longest_template),
      .ack_event             (tcprx_tcptx_ack_event),
      .ack_request           (tcprx_tcptx_ack_request),
      .window_update         (rxbuf_tcptx_window_update),
      .window_session        (rxbuf_tcptx_window_session),
      .frame_end             (frame_tcptx_frame_end),
      .arb_grant             (arb_tcptx_grant),
      .open                  (open),
      .ack_due               (ack_due),
      .retrans_set           (retrans_set),
      .probe_set             (probe_set),
      .freeze_valid          (tcptx_sess_freeze_valid),
      .freeze_session        (tcptx_sess_freeze_session),
      .event_rto_expiry      (event_rto_expiry),
      .event_fast_retransmit (event_fast_retransmit),
      .event_window_probe    (event_window_probe),
      .event_tcp_tx_freeze   (event_tcp_tx_freeze),
      .event_pure_ack_frame  (event_pure_ack_frame),
      .event_retransmit_frame(event_retransmit_frame)
  );

  // Requests to the arbiter
  always_comb begin
    tcptx_arb_req = '0;
    tcptx_arb_req.order_valid = order_valid;
    tcptx_arb_req.order = order;
    tcptx_arb_req.order_waiting = order_waiting;
    tcptx_arb_req.open = open;
    tcptx_arb_req.ack_due = ack_due;
    tcptx_arb_req.ack_seq = ack_seq;
    tcptx_arb_req.retrans_set = retrans_set;
    tcptx_arb_req.probe_set = probe_set;
  end

  // Events
  always_comb begin
    tcptx_regs_events = '0;
    tcptx_regs_events.arm_accept = event_arm_accept;
    tcptx_regs_events.arm_refuse = event_arm_refuse;
    tcptx_regs_events.order_commit = event_order_commit;
    tcptx_regs_events.order_abort = event_order_abort;
    tcptx_regs_events.order_late_miss = event_order_late_miss;
    tcptx_regs_events.stray_command = event_stray_command;
    tcptx_regs_events.rto_expiry = event_rto_expiry;
    tcptx_regs_events.fast_retransmit = event_fast_retransmit;
    tcptx_regs_events.window_probe = event_window_probe;
    tcptx_regs_events.retransmit_frame = event_retransmit_frame;
    tcptx_regs_events.pure_ack_frame = event_pure_ack_frame;
    tcptx_regs_events.tcp_tx_freeze = event_tcp_tx_freeze;
  end

endmodule
