// Strategy port, retransmit pool and arbiter together, with flat ports
// where the frame builder, the TCP receiver and the session table sit
module gft_txctl_harness
  import gft_pkg::*;
  import gft_txc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic us_tick,

    input logic [GFT_RTO_W-1:0] rto_base,
    input logic [         31:0] snd_iss,
    input logic                 op_valid,
    input logic [          2:0] op_cmd,
    input logic [          4:0] op_session,
    input logic [         31:0] active_mask,

    input logic [GFT_MSG_LEN_W-1:0] template_length,

    input  logic                      arm_valid,
    input  logic [ GFT_SESSION_W-1:0] arm_session,
    input  logic [GFT_TEMPLATE_W-1:0] arm_template,
    input  logic [     GFT_TAG_W-1:0] arm_tag,
    output logic                      reply_valid,
    output logic [               3:0] reply_code,
    input  logic                      strategy_commit,
    input  logic                      strategy_abort,
    output logic                      done_valid,
    output logic [     GFT_TAG_W-1:0] done_tag,
    output logic [               2:0] done_outcome,

    input logic [GFT_SESSIONS*32-1:0] snd_una_flat,
    input logic                       ack_event_valid,
    input logic [  GFT_SESSION_W-1:0] ack_event_session,
    input logic                       ack_event_new_data,

    output logic                                cmd_valid,
    output logic [                         1:0] cmd_kind,
    output logic [           GFT_SESSION_W-1:0] cmd_session,
    output logic [                        31:0] cmd_seq,
    output logic [           GFT_MSG_LEN_W-1:0] cmd_length,
    output logic [GFT_MSG_CELLS*GFT_CELL_W-1:0] cmd_cells,
    output logic                                cmd_bounded,
    output logic                                cmd_bank,
    output logic [        GFT_GENERATION_W-1:0] cmd_generation,
    input  logic                                frame_ready,
    input  logic                                order_start_valid,
    input  logic                                order_start_bank,

    input logic                     end_valid,
    input logic [              1:0] end_kind,
    input logic [GFT_SESSION_W-1:0] end_session,
    input logic                     end_flushed,

    input  logic                  write_valid,
    input  logic [GFT_GENERATION_W-1:0] write_generation,
    input  logic [GFT_CELL_W-1:0] write_cell,
    input  logic [           1:0] write_word,
    input  logic                  write_last,
    input  logic [GFT_WORD_W-1:0] write_data,
    input  logic                  read_valid,
    input  logic [GFT_CELL_W-1:0] read_cell,
    input  logic [           1:0] read_word,
    output logic                  read_ready,
    output logic                  read_data_valid,
    output logic [GFT_WORD_W-1:0] read_data,

    output logic                    pool_ready,
    output logic [    GFT_CELL_W:0] free_count,
    output logic [ GFT_QUOTA_W-1:0] session_cells,
    output logic [GFT_SESSIONS-1:0] busy
);

  localparam int unsigned POOL_CELLS = 8;

  gft_global_cfg_t           gcfg;
  gft_link_t                 link;
  gft_session_state_e        sess_state   [ GFT_SESSIONS];
  gft_session_cfg_t          sess_cfg     [ GFT_SESSIONS];
  gft_session_init_t         sess_init;
  gft_session_op_t           sess_op;
  gft_template_info_t        template_info[GFT_TEMPLATES];
  logic               [31:0] snd_una      [ GFT_SESSIONS];
  logic               [31:0] snd_wnd      [ GFT_SESSIONS];
  logic               [31:0] rcv_nxt      [ GFT_SESSIONS];
  // snd_nxt is checked through the pool's view of the committed messages.
  /* verilator lint_off UNUSEDSIGNAL */
  logic               [31:0] snd_nxt      [ GFT_SESSIONS];
  /* verilator lint_on UNUSEDSIGNAL */
  gft_ack_event_t            ack_event;
  gft_ack_request_t          ack_request;
  gft_frame_end_t            frame_end;
  gft_order_event_t          order_start;
  gft_pool_write_t           pool_write;
  gft_pool_read_t            pool_read;

  always_comb begin
    gcfg = '0;
    gcfg.ack_delay_us = 16'd40;
    gcfg.ack_bound = 16'd1024;
    gcfg.retrans_bound = 16'd4096;
    gcfg.host_bound = 16'd8192;
    gcfg.expiry_limit = 4'd8;
    gcfg.probe_limit = 4'd15;
    gcfg.rto_max = GFT_RTO_W'(2000000);
    link = '0;
    for (int s = 0; s < GFT_SESSIONS; s++) begin
      sess_state[s] = active_mask[s] ? GFT_SESSION_ACTIVE : GFT_SESSION_FREE;
      sess_cfg[s] = '0;
      sess_cfg[s].mss = GFT_MSS_W'(1460);
      sess_cfg[s].quota = GFT_QUOTA_W'(POOL_CELLS);
      sess_cfg[s].rto_base = rto_base;
      snd_una[s] = snd_una_flat[32*s+:32];
      snd_wnd[s] = 32'd65535;
      rcv_nxt[s] = 32'd0;
    end
    sess_init = '0;
    sess_init.snd_iss = snd_iss;
    sess_op = '0;
    sess_op.valid = op_valid;
    sess_op.cmd = gft_session_cmd_e'(op_cmd);
    sess_op.session = op_session;
    for (int t = 0; t < GFT_TEMPLATES; t++) begin
      template_info[t] = '0;
    end
    template_info[1].valid = 1'b1;
    template_info[1].length = template_length;
    ack_event = '0;
    ack_event.valid = ack_event_valid;
    ack_event.session = ack_event_session;
    ack_event.new_data = ack_event_new_data;
    ack_request = '0;
    frame_end = '0;
    frame_end.valid = end_valid;
    frame_end.kind = gft_frame_kind_e'(end_kind);
    frame_end.session = end_session;
    frame_end.flushed = end_flushed;
    order_start = '0;
    order_start.valid = order_start_valid;
    order_start.bank = order_start_bank;
    pool_write = '0;
    pool_write.valid = write_valid;
    pool_write.generation = write_generation;
    pool_write.cell_index = write_cell;
    pool_write.word = write_word;
    pool_write.last = write_last;
    pool_write.data = write_data;
    pool_read = '0;
    pool_read.valid = read_valid;
    pool_read.cell_index = read_cell;
    pool_read.word = read_word;
  end

  tcptx_pool_t                          tcptx_pool_req;
  pool_tcptx_t                          pool_tcptx_status;
  tcptx_arb_t                           tcptx_arb_req;
  arb_tcptx_t                           arb_tcptx_grant;
  arb_pool_t                            arb_pool_req;
  pool_arb_t                            pool_arb_message;
  // The bench reads only some of what the units produce.
  /* verilator lint_off UNUSEDSIGNAL */
  gft_frame_cmd_t                       command;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  gft_order_event_t                     frame_commit;
  gft_order_event_t                     frame_abort;
  logic                                 freeze_valid;
  logic             [GFT_SESSION_W-1:0] freeze_session;
  gft_events_t                          events;
  logic             [    GFT_TAG_W-1:0] reply_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [  GFT_QUOTA_W-1:0] cells             [GFT_SESSIONS];

  gft_tcp_tx u_tcp_tx (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .pool_tcptx_ready          (pool_ready),
      .rxbuf_tcptx_ready         (1'b1),
      .pcsrx_tcptx_link          (link),
      .regs_tcptx_gcfg           (gcfg),
      .regs_tcptx_us_tick        (us_tick),
      .stg_tcptx_arm_valid       (arm_valid),
      .stg_tcptx_arm_session     (arm_session),
      .stg_tcptx_arm_template    (arm_template),
      .stg_tcptx_arm_tag         (arm_tag),
      .tcptx_stg_reply_valid     (reply_valid),
      .tcptx_stg_reply_tag       (reply_tag),
      .tcptx_stg_reply_code      (reply_code),
      .stg_tcptx_late_valid      (1'b0),
      .stg_tcptx_late_index      ('0),
      .stg_tcptx_commit          (strategy_commit),
      .stg_tcptx_abort           (strategy_abort),
      .tcptx_stg_done_valid      (done_valid),
      .tcptx_stg_done_tag        (done_tag),
      .tcptx_stg_done_outcome    (done_outcome),
      .sess_tcptx_state          (sess_state),
      .sess_tcptx_cfg            (sess_cfg),
      .sess_tcptx_init           (sess_init),
      .sess_tcptx_op             (sess_op),
      .frame_tcptx_template_info (template_info),
      .tcprx_tcptx_snd_una       (snd_una),
      .tcprx_tcptx_snd_wnd       (snd_wnd),
      .tcprx_tcptx_rcv_nxt       (rcv_nxt),
      .tcprx_tcptx_ack_event     (ack_event),
      .tcprx_tcptx_ack_request   (ack_request),
      .rxbuf_tcptx_window_update (1'b0),
      .rxbuf_tcptx_window_session('0),
      .tcptx_pool_req            (tcptx_pool_req),
      .pool_tcptx_status         (pool_tcptx_status),
      .tcptx_arb_req             (tcptx_arb_req),
      .arb_tcptx_grant           (arb_tcptx_grant),
      .tcptx_frame_commit        (frame_commit),
      .tcptx_frame_abort         (frame_abort),
      .frame_tcptx_late_miss     ('0),
      .frame_tcptx_no_commit     ('0),
      .frame_tcptx_order_start   (order_start),
      .frame_tcptx_frame_end     (frame_end),
      .tcptx_all_snd_nxt         (snd_nxt),
      .tcptx_sess_busy           (busy),
      .tcptx_sess_freeze_valid   (freeze_valid),
      .tcptx_sess_freeze_session (freeze_session),
      .tcptx_regs_events         (events)
  );

  gft_tx_pool #(
      .NUM_CELLS(POOL_CELLS)
  ) u_tx_pool (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pool_all_ready       (pool_ready),
      .sess_pool_op         (sess_op),
      .tcprx_pool_snd_una   (snd_una),
      .tcptx_pool_req       (tcptx_pool_req),
      .pool_tcptx_status    (pool_tcptx_status),
      .arb_pool_req         (arb_pool_req),
      .pool_arb_message     (pool_arb_message),
      .frame_pool_write     (pool_write),
      .frame_pool_read      (pool_read),
      .pool_frame_read_ready(read_ready),
      .pool_frame_read_valid(read_data_valid),
      .pool_frame_read_data (read_data),
      .frame_pool_frame_end (frame_end),
      .pool_all_cells       (cells),
      .pool_all_free_count  (free_count)
  );

  gft_tx_arb u_tx_arb (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_arb_gcfg        (gcfg),
      .tcptx_arb_req        (tcptx_arb_req),
      .arb_tcptx_grant      (arb_tcptx_grant),
      .arb_pool_req         (arb_pool_req),
      .pool_arb_message     (pool_arb_message),
      .slow_arb_host_pending(1'b0),
      .arb_frame_cmd_valid  (cmd_valid),
      .arb_frame_cmd        (command),
      .frame_arb_ready      (frame_ready),
      .frame_arb_frame_end  (frame_end)
  );

  assign cmd_kind = command.kind;
  assign cmd_session = command.session;
  assign cmd_seq = command.seq;
  assign cmd_length = command.length;
  assign cmd_cells = command.cells;
  assign cmd_generation = command.generation;
  assign cmd_bounded = command.bounded;
  assign cmd_bank = command.bank;
  assign session_cells = cells[1];

endmodule
