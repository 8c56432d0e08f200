// Flat ports around gft_tx_arb for the cocotb bench
module gft_tx_arb_harness
  import gft_pkg::*;
  import gft_txc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [15:0] ack_bound,
    input logic [15:0] retrans_bound,
    input logic [15:0] host_bound,

    input logic                       order_valid,
    input logic [  GFT_SESSION_W-1:0] order_session,
    input logic [      GFT_TAG_W-1:0] order_tag,
    input logic [               31:0] order_seq,
    input logic                       order_waiting,
    input logic [   GFT_SESSIONS-1:0] open,
    input logic [   GFT_SESSIONS-1:0] ack_due,
    input logic [GFT_SESSIONS*32-1:0] ack_seq_flat,
    input logic [   GFT_SESSIONS-1:0] retrans_set,
    input logic [   GFT_SESSIONS-1:0] probe_set,
    input logic                       host_pending,

    output logic                     grant_valid,
    output logic [              1:0] grant_kind,
    output logic                     grant_probe,
    output logic [GFT_SESSION_W-1:0] grant_session,

    output logic                     lookup_valid,
    output logic [GFT_SESSION_W-1:0] lookup_session,
    output logic                     lookup_lock,
    output logic                     lookup_reissue,
    output logic                     lookup_cut,
    input  logic                     answer_valid,
    input  logic                     answer_present,
    input  logic                     answer_hold,
    input  logic [             31:0] answer_seq,
    input  logic [GFT_MSG_LEN_W-1:0] answer_length,

    output logic                     cmd_valid,
    output logic [              1:0] cmd_kind,
    output logic [GFT_SESSION_W-1:0] cmd_session,
    output logic [    GFT_TAG_W-1:0] cmd_tag,
    output logic [             31:0] cmd_seq,
    output logic [GFT_MSG_LEN_W-1:0] cmd_length,
    output logic                     cmd_probe,
    output logic                     cmd_bounded,
    input  logic                     frame_ready,

    input logic                     end_valid,
    input logic [              1:0] end_kind,
    input logic [GFT_SESSION_W-1:0] end_session,
    input logic                     end_flushed,
    input logic                     end_errored,
    input logic                     end_committed
);

  gft_global_cfg_t gcfg;
  tcptx_arb_t      request;
  arb_tcptx_t      grant;
  arb_pool_t       lookup;
  pool_arb_t       answer;
  // Only the fields the bench checks leave the harness.
  /* verilator lint_off UNUSEDSIGNAL */
  gft_frame_cmd_t  command;
  /* verilator lint_on UNUSEDSIGNAL */
  gft_frame_end_t  frame_end;

  always_comb begin
    gcfg = '0;
    gcfg.ack_bound = ack_bound;
    gcfg.retrans_bound = retrans_bound;
    gcfg.host_bound = host_bound;
    request = '0;
    request.order_valid = order_valid;
    request.order_waiting = order_waiting;
    request.order.kind = GFT_FRAME_ORDER;
    request.order.session = order_session;
    request.order.tag = order_tag;
    request.order.seq = order_seq;
    request.open = open;
    request.ack_due = ack_due;
    for (int s = 0; s < GFT_SESSIONS; s++) begin
      request.ack_seq[s] = ack_seq_flat[32*s+:32];
    end
    request.retrans_set = retrans_set;
    request.probe_set = probe_set;
    answer = '0;
    answer.valid = answer_valid;
    answer.present = answer_present;
    answer.hold = answer_hold;
    answer.message.seq = answer_seq;
    answer.message.length = answer_length;
    frame_end = '0;
    frame_end.valid = end_valid;
    frame_end.kind = gft_frame_kind_e'(end_kind);
    frame_end.session = end_session;
    frame_end.flushed = end_flushed;
    frame_end.errored = end_errored;
    frame_end.committed = end_committed;
  end

  gft_tx_arb u_tx_arb (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_arb_gcfg        (gcfg),
      .tcptx_arb_req        (request),
      .arb_tcptx_grant      (grant),
      .arb_pool_req         (lookup),
      .pool_arb_message     (answer),
      .slow_arb_host_pending(host_pending),
      .arb_frame_cmd_valid  (cmd_valid),
      .arb_frame_cmd        (command),
      .frame_arb_ready      (frame_ready),
      .frame_arb_frame_end  (frame_end)
  );

  assign grant_valid = grant.valid;
  assign grant_kind = grant.kind;
  assign grant_probe = grant.probe;
  assign grant_session = grant.session;
  assign lookup_valid = lookup.valid;
  assign lookup_session = lookup.session;
  assign lookup_lock = lookup.lock;
  assign lookup_reissue = lookup.reissue;
  assign lookup_cut = lookup.cut;
  assign cmd_kind = command.kind;
  assign cmd_session = command.session;
  assign cmd_tag = command.tag;
  assign cmd_seq = command.seq;
  assign cmd_length = command.length;
  assign cmd_probe = command.probe;
  assign cmd_bounded = command.bounded;

endmodule
