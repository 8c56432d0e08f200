// Goldfield-TOE top level: one port of order-entry TCP with 32 sessions.
// The transmit side runs from the strategy port through the frame builder,
// MAC and PCS to the gearbox; the receive side runs from the gearbox through
// PCS, MAC and the TCP receiver to the payload stream and the host.
module gft_toe
  import gft_pkg::*;
#(
  parameter int unsigned POOL_CELLS = GFT_POOL_CELLS
) (
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic                     cfg_speed_25g,

  // Gearbox transmit
  input  logic                     gbx_toe_tx_request,
  output logic [GFT_BLOCK_W-1:0]   toe_gbx_tx_block,

  // Gearbox receive
  input  logic                     gbx_toe_rx_valid,
  input  logic [GFT_BLOCK_W-1:0]   gbx_toe_rx_block,
  output logic                     toe_gbx_rx_slip,

  // Strategy port
  input  logic                     stg_toe_arm_valid,
  input  logic [GFT_SESSION_W-1:0] stg_toe_arm_session,
  input  logic [GFT_TEMPLATE_W-1:0] stg_toe_arm_template,
  input  logic [GFT_TAG_W-1:0]     stg_toe_arm_tag,
  output logic                     toe_stg_reply_valid,
  output logic [GFT_TAG_W-1:0]     toe_stg_reply_tag,
  output logic [3:0]               toe_stg_reply_code,
  input  logic                     stg_toe_late_valid,
  input  logic [GFT_LATE_W-1:0]    stg_toe_late_index,
  input  logic [63:0]              stg_toe_late_value,
  input  logic                     stg_toe_commit,
  input  logic                     stg_toe_abort,
  output logic                     toe_stg_done_valid,
  output logic [GFT_TAG_W-1:0]     toe_stg_done_tag,
  output logic [2:0]               toe_stg_done_outcome,

  // Receive payload to the strategy
  output logic                     toe_stg_rx_tvalid,
  input  logic                     stg_toe_rx_tready,
  output logic [63:0]              toe_stg_rx_tdata,
  output logic [7:0]               toe_stg_rx_tkeep,
  output logic                     toe_stg_rx_tlast,
  output logic [GFT_SESSION_W-1:0] toe_stg_rx_tuser,

  // Slow path: received frames to the host
  output logic                     toe_host_rx_tvalid,
  input  logic                     host_toe_rx_tready,
  output logic [63:0]              toe_host_rx_tdata,
  output logic [7:0]               toe_host_rx_tkeep,
  output logic                     toe_host_rx_tlast,
  output logic [7:0]               toe_host_rx_tuser,

  // Slow path: host frames to send
  input  logic                     host_toe_tx_tvalid,
  output logic                     toe_host_tx_tready,
  input  logic [63:0]              host_toe_tx_tdata,
  input  logic [7:0]               host_toe_tx_tkeep,
  input  logic                     host_toe_tx_tlast,

  // Registers, AXI4-Lite
  input  logic                     host_toe_awvalid,
  output logic                     toe_host_awready,
  input  logic [15:0]              host_toe_awaddr,
  input  logic                     host_toe_wvalid,
  output logic                     toe_host_wready,
  input  logic [31:0]              host_toe_wdata,
  input  logic [3:0]               host_toe_wstrb,
  output logic                     toe_host_bvalid,
  input  logic                     host_toe_bready,
  output logic [1:0]               toe_host_bresp,
  input  logic                     host_toe_arvalid,
  output logic                     toe_host_arready,
  input  logic [15:0]              host_toe_araddr,
  output logic                     toe_host_rvalid,
  input  logic                     host_toe_rready,
  output logic [31:0]              toe_host_rdata,
  output logic [1:0]               toe_host_rresp,

  // Interrupt
  output logic                     toe_host_irq
);

  // Reset
  logic rst_sync_n;

  gft_reset_sync u_reset_sync (
    .clk       (clk),
    .rst_in_n  (rst_n),
    .rst_out_n (rst_sync_n)
  );

  // Shared state
  gft_link_t                        pcsrx_all_link;
  gft_global_cfg_t                  regs_all_gcfg;
  logic                             regs_all_us_tick;
  logic [31:0]                      regs_all_us_count;
  logic                             pool_all_ready;
  logic                             rxbuf_all_ready;

  gft_session_state_e               sess_all_state      [GFT_SESSIONS];
  gft_session_cfg_t                 sess_all_cfg        [GFT_SESSIONS];
  logic [3:0]                       sess_all_generation [GFT_SESSIONS];
  gft_session_init_t                sess_all_init;
  gft_session_op_t                  sess_all_op;

  logic [31:0]                      tcptx_all_snd_nxt   [GFT_SESSIONS];
  logic [31:0]                      tcprx_all_snd_una   [GFT_SESSIONS];
  logic [31:0]                      tcprx_all_snd_wnd   [GFT_SESSIONS];
  logic [31:0]                      tcprx_all_rcv_nxt   [GFT_SESSIONS];
  logic [31:0]                      tcprx_all_ts_recent [GFT_SESSIONS];
  logic [15:0]                      rxbuf_all_window    [GFT_SESSIONS];
  logic [GFT_QUOTA_W-1:0]           pool_all_cells      [GFT_SESSIONS];
  logic [GFT_CELL_W:0]              pool_all_free_count;

  logic [GFT_SESSIONS-1:0]          tcptx_sess_busy;
  logic [GFT_SESSIONS-1:0]          rxbuf_sess_busy;

  // Transmit datapath
  gft_xgmii_t                       mactx_pcstx_xgmii;
  logic                             frame_mactx_valid;
  gft_preblock_t                    frame_mactx_preblock;
  logic                             frame_mactx_start;
  logic                             frame_mactx_start_lane4;
  logic                             mactx_pcstx_start;
  logic                             mactx_pcstx_start_lane4;
  logic                             mactx_frame_pop;
  logic [1:0]                       mactx_frame_start_ok;
  logic                             mactx_frame_end;

  logic                             arb_frame_cmd_valid;
  gft_frame_cmd_t                   arb_frame_cmd;
  logic                             frame_arb_ready;
  gft_frame_end_t                   frame_all_frame_end;
  gft_order_event_t                 tcptx_frame_commit;
  gft_order_event_t                 tcptx_frame_abort;
  gft_order_event_t                 frame_tcptx_late_miss;
  gft_order_event_t                 frame_tcptx_no_commit;
  gft_order_event_t                 frame_tcptx_order_start;
  gft_template_info_t               frame_all_template_info [GFT_TEMPLATES];

  gft_pool_write_t                  frame_pool_write;
  gft_pool_read_t                   frame_pool_read;
  logic                             pool_frame_read_ready;
  logic                             pool_frame_read_valid;
  logic [GFT_WORD_W-1:0]            pool_frame_read_data;

  logic                             slow_arb_host_pending;
  gft_host_word_t                   slow_frame_host_word;
  gft_host_read_t                   frame_slow_host_read;

  // Transmit control
  gft_txc_pkg::tcptx_pool_t         tcptx_pool_req;
  gft_txc_pkg::pool_tcptx_t         pool_tcptx_status;
  gft_txc_pkg::tcptx_arb_t          tcptx_arb_req;
  gft_txc_pkg::arb_tcptx_t          arb_tcptx_grant;
  gft_txc_pkg::arb_pool_t           arb_pool_req;
  gft_txc_pkg::pool_arb_t           pool_arb_message;
  logic                             tcptx_sess_freeze_valid;
  logic [GFT_SESSION_W-1:0]         tcptx_sess_freeze_session;

  // Receive path
  logic                             pcsrx_macrx_valid;
  gft_xgmii_t                       pcsrx_macrx_xgmii;
  logic                             macrx_tcprx_valid;
  gft_rx_beat_t                     macrx_tcprx_beat;
  gft_rxp_pkg::tcprx_rxbuf_t        tcprx_rxbuf_req;
  gft_rxp_pkg::rxbuf_tcprx_t        rxbuf_tcprx_status;
  gft_ack_event_t                   tcprx_tcptx_ack_event;
  gft_ack_request_t                 tcprx_tcptx_ack_request;
  logic                             rxbuf_tcptx_window_update;
  logic [GFT_SESSION_W-1:0]         rxbuf_tcptx_window_session;
  logic                             tcprx_sess_freeze_valid;
  logic [GFT_SESSION_W-1:0]         tcprx_sess_freeze_session;
  logic                             tcprx_slow_valid;
  gft_rx_beat_t                     tcprx_slow_beat;
  gft_slow_decision_t               tcprx_slow_decision;

  // Control
  gft_ctl_pkg::regs_sess_t          regs_sess_req;
  gft_ctl_pkg::sess_regs_t          sess_regs_status;
  gft_ctl_pkg::regs_slow_t          regs_slow_cfg;
  gft_ctl_pkg::slow_regs_t          slow_regs_status;
  gft_template_req_t                regs_frame_template;
  gft_template_status_t             frame_regs_template;

  // Events
  gft_events_t                      pcsrx_regs_events;
  gft_events_t                      macrx_regs_events;
  gft_events_t                      mactx_regs_events;
  gft_events_t                      frame_regs_events;
  gft_events_t                      tcptx_regs_events;
  gft_events_t                      tcprx_regs_events;
  gft_events_t                      rxbuf_regs_events;
  gft_events_t                      slow_regs_events;
  gft_events_t                      all_regs_events;

  assign all_regs_events = pcsrx_regs_events | macrx_regs_events | mactx_regs_events
                         | frame_regs_events | tcptx_regs_events | tcprx_regs_events
                         | rxbuf_regs_events | slow_regs_events;

  // Transmit PCS
  gft_pcs_tx u_pcs_tx (
    .clk                (clk),
    .rst_n              (rst_sync_n),
    .gbx_pcstx_request  (gbx_toe_tx_request),
    .mactx_pcstx_xgmii  (mactx_pcstx_xgmii),
    .mactx_pcstx_start  (mactx_pcstx_start),
    .mactx_pcstx_start_lane4 (mactx_pcstx_start_lane4),
    .pcstx_gbx_block    (toe_gbx_tx_block)
  );

  // Transmit MAC
  gft_mac_tx u_mac_tx (
    .clk                   (clk),
    .rst_n                 (rst_sync_n),
    .gbx_mactx_load        (gbx_toe_tx_request),
    .pcsrx_mactx_link      (pcsrx_all_link),
    .frame_mactx_valid     (frame_mactx_valid),
    .frame_mactx_preblock  (frame_mactx_preblock),
    .frame_mactx_start     (frame_mactx_start),
    .frame_mactx_start_lane4 (frame_mactx_start_lane4),
    .mactx_frame_pop       (mactx_frame_pop),
    .mactx_frame_start_ok  (mactx_frame_start_ok),
    .mactx_frame_end       (mactx_frame_end),
    .mactx_pcstx_xgmii     (mactx_pcstx_xgmii),
    .mactx_pcstx_start     (mactx_pcstx_start),
    .mactx_pcstx_start_lane4 (mactx_pcstx_start_lane4),
    .mactx_regs_events     (mactx_regs_events)
  );

  // Frame builder
  gft_tx_frame u_tx_frame (
    .clk                      (clk),
    .rst_n                    (rst_sync_n),
    .gbx_frame_load           (gbx_toe_tx_request),
    .pcsrx_frame_link         (pcsrx_all_link),
    .regs_frame_gcfg          (regs_all_gcfg),
    .regs_frame_us_count      (regs_all_us_count),
    .sess_frame_cfg           (sess_all_cfg),
    .sess_frame_op            (sess_all_op),
    .tcprx_frame_rcv_nxt      (tcprx_all_rcv_nxt),
    .tcprx_frame_ts_recent    (tcprx_all_ts_recent),
    .rxbuf_frame_window       (rxbuf_all_window),
    .arb_frame_cmd_valid      (arb_frame_cmd_valid),
    .arb_frame_cmd            (arb_frame_cmd),
    .frame_arb_ready          (frame_arb_ready),
    .tcptx_frame_commit       (tcptx_frame_commit),
    .tcptx_frame_abort        (tcptx_frame_abort),
    .frame_tcptx_late_miss    (frame_tcptx_late_miss),
    .frame_tcptx_no_commit    (frame_tcptx_no_commit),
    .frame_tcptx_order_start  (frame_tcptx_order_start),
    .stg_frame_late_valid     (stg_toe_late_valid),
    .stg_frame_late_index     (stg_toe_late_index),
    .stg_frame_late_value     (stg_toe_late_value),
    .frame_all_frame_end      (frame_all_frame_end),
    .frame_all_template_info  (frame_all_template_info),
    .frame_mactx_valid        (frame_mactx_valid),
    .frame_mactx_preblock     (frame_mactx_preblock),
    .frame_mactx_start        (frame_mactx_start),
    .frame_mactx_start_lane4  (frame_mactx_start_lane4),
    .mactx_frame_pop          (mactx_frame_pop),
    .mactx_frame_start_ok     (mactx_frame_start_ok),
    .mactx_frame_end          (mactx_frame_end),
    .frame_pool_write         (frame_pool_write),
    .frame_pool_read          (frame_pool_read),
    .pool_frame_read_ready    (pool_frame_read_ready),
    .pool_frame_read_valid    (pool_frame_read_valid),
    .pool_frame_read_data     (pool_frame_read_data),
    .slow_frame_host_word     (slow_frame_host_word),
    .frame_slow_host_read     (frame_slow_host_read),
    .regs_frame_template      (regs_frame_template),
    .frame_regs_template      (frame_regs_template),
    .frame_regs_events        (frame_regs_events)
  );

  // Strategy port and TCP transmit state
  gft_tcp_tx u_tcp_tx (
    .clk                        (clk),
    .rst_n                      (rst_sync_n),
    .pool_tcptx_ready           (pool_all_ready),
    .rxbuf_tcptx_ready          (rxbuf_all_ready),
    .pcsrx_tcptx_link           (pcsrx_all_link),
    .regs_tcptx_gcfg            (regs_all_gcfg),
    .regs_tcptx_us_tick         (regs_all_us_tick),
    .stg_tcptx_arm_valid        (stg_toe_arm_valid),
    .stg_tcptx_arm_session      (stg_toe_arm_session),
    .stg_tcptx_arm_template     (stg_toe_arm_template),
    .stg_tcptx_arm_tag          (stg_toe_arm_tag),
    .tcptx_stg_reply_valid      (toe_stg_reply_valid),
    .tcptx_stg_reply_tag        (toe_stg_reply_tag),
    .tcptx_stg_reply_code       (toe_stg_reply_code),
    .stg_tcptx_late_valid       (stg_toe_late_valid),
    .stg_tcptx_late_index       (stg_toe_late_index),
    .stg_tcptx_commit           (stg_toe_commit),
    .stg_tcptx_abort            (stg_toe_abort),
    .tcptx_stg_done_valid       (toe_stg_done_valid),
    .tcptx_stg_done_tag         (toe_stg_done_tag),
    .tcptx_stg_done_outcome     (toe_stg_done_outcome),
    .sess_tcptx_state           (sess_all_state),
    .sess_tcptx_cfg             (sess_all_cfg),
    .sess_tcptx_init            (sess_all_init),
    .sess_tcptx_op              (sess_all_op),
    .frame_tcptx_template_info  (frame_all_template_info),
    .tcprx_tcptx_snd_una        (tcprx_all_snd_una),
    .tcprx_tcptx_snd_wnd        (tcprx_all_snd_wnd),
    .tcprx_tcptx_rcv_nxt        (tcprx_all_rcv_nxt),
    .tcprx_tcptx_ack_event      (tcprx_tcptx_ack_event),
    .tcprx_tcptx_ack_request    (tcprx_tcptx_ack_request),
    .rxbuf_tcptx_window_update  (rxbuf_tcptx_window_update),
    .rxbuf_tcptx_window_session (rxbuf_tcptx_window_session),
    .tcptx_pool_req             (tcptx_pool_req),
    .pool_tcptx_status          (pool_tcptx_status),
    .tcptx_arb_req              (tcptx_arb_req),
    .arb_tcptx_grant            (arb_tcptx_grant),
    .tcptx_frame_commit         (tcptx_frame_commit),
    .tcptx_frame_abort          (tcptx_frame_abort),
    .frame_tcptx_late_miss      (frame_tcptx_late_miss),
    .frame_tcptx_no_commit      (frame_tcptx_no_commit),
    .frame_tcptx_order_start    (frame_tcptx_order_start),
    .frame_tcptx_frame_end      (frame_all_frame_end),
    .tcptx_all_snd_nxt          (tcptx_all_snd_nxt),
    .tcptx_sess_busy            (tcptx_sess_busy),
    .tcptx_sess_freeze_valid    (tcptx_sess_freeze_valid),
    .tcptx_sess_freeze_session  (tcptx_sess_freeze_session),
    .tcptx_regs_events          (tcptx_regs_events)
  );

  // Retransmit pool
  gft_tx_pool #(
    .NUM_CELLS (POOL_CELLS)
  ) u_tx_pool (
    .clk                    (clk),
    .rst_n                  (rst_sync_n),
    .pool_all_ready         (pool_all_ready),
    .sess_pool_op           (sess_all_op),
    .tcprx_pool_snd_una     (tcprx_all_snd_una),
    .tcptx_pool_req         (tcptx_pool_req),
    .pool_tcptx_status      (pool_tcptx_status),
    .arb_pool_req           (arb_pool_req),
    .pool_arb_message       (pool_arb_message),
    .frame_pool_write       (frame_pool_write),
    .frame_pool_read        (frame_pool_read),
    .pool_frame_read_ready  (pool_frame_read_ready),
    .pool_frame_read_valid  (pool_frame_read_valid),
    .pool_frame_read_data   (pool_frame_read_data),
    .frame_pool_frame_end   (frame_all_frame_end),
    .pool_all_cells         (pool_all_cells),
    .pool_all_free_count    (pool_all_free_count)
  );

  // Transmit arbiter
  gft_tx_arb u_tx_arb (
    .clk                    (clk),
    .rst_n                  (rst_sync_n),
    .regs_arb_gcfg          (regs_all_gcfg),
    .tcptx_arb_req          (tcptx_arb_req),
    .arb_tcptx_grant        (arb_tcptx_grant),
    .arb_pool_req           (arb_pool_req),
    .pool_arb_message       (pool_arb_message),
    .slow_arb_host_pending  (slow_arb_host_pending),
    .arb_frame_cmd_valid    (arb_frame_cmd_valid),
    .arb_frame_cmd          (arb_frame_cmd),
    .frame_arb_ready        (frame_arb_ready),
    .frame_arb_frame_end    (frame_all_frame_end)
  );

  // Receive PCS
  gft_pcs_rx u_pcs_rx (
    .clk                (clk),
    .rst_n              (rst_sync_n),
    .cfg_speed_25g      (cfg_speed_25g),
    .gbx_pcsrx_valid    (gbx_toe_rx_valid),
    .gbx_pcsrx_block    (gbx_toe_rx_block),
    .pcsrx_gbx_slip     (toe_gbx_rx_slip),
    .pcsrx_macrx_valid  (pcsrx_macrx_valid),
    .pcsrx_macrx_xgmii  (pcsrx_macrx_xgmii),
    .pcsrx_all_link     (pcsrx_all_link),
    .pcsrx_regs_events  (pcsrx_regs_events)
  );

  // Receive MAC
  gft_mac_rx u_mac_rx (
    .clk                (clk),
    .rst_n              (rst_sync_n),
    .pcsrx_macrx_valid  (pcsrx_macrx_valid),
    .pcsrx_macrx_xgmii  (pcsrx_macrx_xgmii),
    .macrx_tcprx_valid  (macrx_tcprx_valid),
    .macrx_tcprx_beat   (macrx_tcprx_beat),
    .macrx_regs_events  (macrx_regs_events)
  );

  // TCP receive
  gft_tcp_rx u_tcp_rx (
    .clk                        (clk),
    .rst_n                      (rst_sync_n),
    .regs_tcprx_gcfg            (regs_all_gcfg),
    .macrx_tcprx_valid          (macrx_tcprx_valid),
    .macrx_tcprx_beat           (macrx_tcprx_beat),
    .sess_tcprx_state           (sess_all_state),
    .sess_tcprx_cfg             (sess_all_cfg),
    .sess_tcprx_generation      (sess_all_generation),
    .sess_tcprx_init            (sess_all_init),
    .sess_tcprx_op              (sess_all_op),
    .tcptx_tcprx_snd_nxt        (tcptx_all_snd_nxt),
    .tcprx_rxbuf_req            (tcprx_rxbuf_req),
    .rxbuf_tcprx_status         (rxbuf_tcprx_status),
    .tcprx_all_snd_una          (tcprx_all_snd_una),
    .tcprx_all_snd_wnd          (tcprx_all_snd_wnd),
    .tcprx_all_rcv_nxt          (tcprx_all_rcv_nxt),
    .tcprx_all_ts_recent        (tcprx_all_ts_recent),
    .tcprx_tcptx_ack_event      (tcprx_tcptx_ack_event),
    .tcprx_tcptx_ack_request    (tcprx_tcptx_ack_request),
    .tcprx_sess_freeze_valid    (tcprx_sess_freeze_valid),
    .tcprx_sess_freeze_session  (tcprx_sess_freeze_session),
    .tcprx_slow_valid           (tcprx_slow_valid),
    .tcprx_slow_beat            (tcprx_slow_beat),
    .tcprx_slow_decision        (tcprx_slow_decision),
    .tcprx_regs_events          (tcprx_regs_events)
  );

  // Receive buffer
  gft_rx_buffer u_rx_buffer (
    .clk                         (clk),
    .rst_n                       (rst_sync_n),
    .rxbuf_all_ready             (rxbuf_all_ready),
    .regs_rxbuf_gcfg             (regs_all_gcfg),
    .sess_rxbuf_cfg              (sess_all_cfg),
    .sess_rxbuf_op               (sess_all_op),
    .tcprx_rxbuf_req             (tcprx_rxbuf_req),
    .rxbuf_tcprx_status          (rxbuf_tcprx_status),
    .tcprx_rxbuf_rcv_nxt         (tcprx_all_rcv_nxt),
    .frame_rxbuf_frame_end       (frame_all_frame_end),
    .rxbuf_all_window            (rxbuf_all_window),
    .rxbuf_tcptx_window_update   (rxbuf_tcptx_window_update),
    .rxbuf_tcptx_window_session  (rxbuf_tcptx_window_session),
    .rxbuf_sess_busy             (rxbuf_sess_busy),
    .rxbuf_stg_tvalid            (toe_stg_rx_tvalid),
    .stg_rxbuf_tready            (stg_toe_rx_tready),
    .rxbuf_stg_tdata             (toe_stg_rx_tdata),
    .rxbuf_stg_tkeep             (toe_stg_rx_tkeep),
    .rxbuf_stg_tlast             (toe_stg_rx_tlast),
    .rxbuf_stg_tuser             (toe_stg_rx_tuser),
    .rxbuf_regs_events           (rxbuf_regs_events)
  );

  // Slow path
  gft_slowpath u_slowpath (
    .clk                    (clk),
    .rst_n                  (rst_sync_n),
    .pool_slow_ready        (pool_all_ready),
    .rxbuf_slow_ready       (rxbuf_all_ready),
    .regs_slow_cfg          (regs_slow_cfg),
    .slow_regs_status       (slow_regs_status),
    .tcprx_slow_valid       (tcprx_slow_valid),
    .tcprx_slow_beat        (tcprx_slow_beat),
    .tcprx_slow_decision    (tcprx_slow_decision),
    .slow_host_tvalid       (toe_host_rx_tvalid),
    .host_slow_tready       (host_toe_rx_tready),
    .slow_host_tdata        (toe_host_rx_tdata),
    .slow_host_tkeep        (toe_host_rx_tkeep),
    .slow_host_tlast        (toe_host_rx_tlast),
    .slow_host_tuser        (toe_host_rx_tuser),
    .host_slow_tvalid       (host_toe_tx_tvalid),
    .slow_host_tready       (toe_host_tx_tready),
    .host_slow_tdata        (host_toe_tx_tdata),
    .host_slow_tkeep        (host_toe_tx_tkeep),
    .host_slow_tlast        (host_toe_tx_tlast),
    .slow_arb_host_pending  (slow_arb_host_pending),
    .slow_frame_host_word   (slow_frame_host_word),
    .frame_slow_host_read   (frame_slow_host_read),
    .slow_regs_events       (slow_regs_events)
  );

  // Session table
  gft_session_table u_session_table (
    .clk                        (clk),
    .rst_n                      (rst_sync_n),
    .regs_sess_req              (regs_sess_req),
    .sess_regs_status           (sess_regs_status),
    .tcprx_sess_freeze_valid    (tcprx_sess_freeze_valid),
    .tcprx_sess_freeze_session  (tcprx_sess_freeze_session),
    .tcptx_sess_freeze_valid    (tcptx_sess_freeze_valid),
    .tcptx_sess_freeze_session  (tcptx_sess_freeze_session),
    .tcptx_sess_busy            (tcptx_sess_busy),
    .rxbuf_sess_busy            (rxbuf_sess_busy),
    .tcptx_sess_snd_nxt         (tcptx_all_snd_nxt),
    .tcprx_sess_snd_una         (tcprx_all_snd_una),
    .sess_all_state             (sess_all_state),
    .sess_all_cfg               (sess_all_cfg),
    .sess_all_generation        (sess_all_generation),
    .sess_all_init              (sess_all_init),
    .sess_all_op                (sess_all_op)
  );

  // Registers
  gft_regs u_regs (
    .clk                    (clk),
    .rst_n                  (rst_sync_n),
    .cfg_speed_25g          (cfg_speed_25g),
    .pool_regs_ready        (pool_all_ready),
    .rxbuf_regs_ready       (rxbuf_all_ready),
    .host_regs_awvalid      (host_toe_awvalid),
    .regs_host_awready      (toe_host_awready),
    .host_regs_awaddr       (host_toe_awaddr),
    .host_regs_wvalid       (host_toe_wvalid),
    .regs_host_wready       (toe_host_wready),
    .host_regs_wdata        (host_toe_wdata),
    .host_regs_wstrb        (host_toe_wstrb),
    .regs_host_bvalid       (toe_host_bvalid),
    .host_regs_bready       (host_toe_bready),
    .regs_host_bresp        (toe_host_bresp),
    .host_regs_arvalid      (host_toe_arvalid),
    .regs_host_arready      (toe_host_arready),
    .host_regs_araddr       (host_toe_araddr),
    .regs_host_rvalid       (toe_host_rvalid),
    .host_regs_rready       (host_toe_rready),
    .regs_host_rdata        (toe_host_rdata),
    .regs_host_rresp        (toe_host_rresp),
    .regs_host_irq          (toe_host_irq),
    .regs_all_gcfg          (regs_all_gcfg),
    .regs_all_us_tick       (regs_all_us_tick),
    .regs_all_us_count      (regs_all_us_count),
    .pcsrx_regs_link        (pcsrx_all_link),
    .all_regs_events        (all_regs_events),
    .regs_sess_req          (regs_sess_req),
    .sess_regs_status       (sess_regs_status),
    .regs_slow_cfg          (regs_slow_cfg),
    .slow_regs_status       (slow_regs_status),
    .regs_frame_template    (regs_frame_template),
    .frame_regs_template    (frame_regs_template),
    .sess_regs_state        (sess_all_state),
    .sess_regs_generation   (sess_all_generation),
    .tcptx_regs_snd_nxt     (tcptx_all_snd_nxt),
    .tcprx_regs_snd_una     (tcprx_all_snd_una),
    .tcprx_regs_snd_wnd     (tcprx_all_snd_wnd),
    .tcprx_regs_rcv_nxt     (tcprx_all_rcv_nxt),
    .tcprx_regs_ts_recent   (tcprx_all_ts_recent),
    .pool_regs_cells        (pool_all_cells),
    .pool_regs_free_count   (pool_all_free_count)
  );

endmodule
