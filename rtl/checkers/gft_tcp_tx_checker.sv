// Strategy port and order-state assertions for gft_tcp_tx
module gft_tcp_tx_checker
  import gft_pkg::*;
  import gft_txc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                 arm_valid,
    input logic             [GFT_SESSION_W-1:0] arm_session,
    input logic             [    GFT_TAG_W-1:0] arm_tag,
    input logic             [  TXC_COUNT_W-1:0] arm_need,
    input logic                                 reply_valid,
    input logic             [    GFT_TAG_W-1:0] reply_tag,
    input logic             [              3:0] reply_code,
    input logic                                 done_valid,
    input logic                                 accept,
    input logic                                 undecided_valid,
    input logic             [GFT_SESSION_W-1:0] undecided_session,
    input logic             [GFT_MSG_LEN_W-1:0] undecided_length,
    input logic                                 commit_point,
    input logic                                 abort_now,
    input logic                                 order_valid,
    input logic                                 valid_s0,
    input gft_reply_e                           decision,
    input logic                                 pool_bad_s0,
    // The checker looks at a few fields of each struct.
    /* verilator lint_off UNUSEDSIGNAL */
    input gft_frame_cmd_t                       order,
    input tcptx_pool_t                          pool_req,
    input pool_tcptx_t                          pool_status,
    input gft_session_cfg_t                     sess_cfg         [GFT_SESSIONS],
    input gft_order_event_t                     frame_commit,
    input gft_order_event_t                     frame_abort,
    input gft_session_op_t                      sess_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic             [             31:0] snd_nxt          [GFT_SESSIONS]
);

  // Reply two cycles after every arm, with its tag
  // The antecedent takes the sampled reset, so an arm at the edge that
  // releases the unit from reset, which the unit ignores, starts no attempt.
  a_reply_latency :
  assert property (@(posedge clk) disable iff (!rst_n) (rst_n && arm_valid) |-> ##2 reply_valid)
  else $error("gft_tcp_tx: arm without a reply two cycles later");

  a_reply_only_for_arm :
  assert property (@(posedge clk) disable iff (!rst_n) reply_valid |-> $past(arm_valid, 2))
  else $error("gft_tcp_tx: reply without an arm");

  a_reply_tag :
  assert property (@(posedge clk) disable iff (!rst_n) reply_valid |-> reply_tag == $past(
      arm_tag, 2
  ))
  else $error("gft_tcp_tx: reply tag differs from the arm");

  a_reply_code :
  assert property (@(posedge clk) disable iff (!rst_n) reply_valid |-> reply_code <= 4'd9)
  else $error("gft_tcp_tx: reply code %0d out of range", reply_code);

  // A POOL refusal means the pool lacks the cells, never that the prefetch
  // queue fell behind.
  a_pool_refusal_real :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s0 && (decision == GFT_REPLY_POOL) |-> pool_bad_s0)
  else $error("gft_tcp_tx: arm refused POOL with the free cells it needs");

  // Free and held cells as the arm checks must see them, from the pool's
  // counts: an abort's cells count as free from the cycle after the abort,
  // and the quota takes the cells of cycle t-1 with that cycle's reservation
  // and releases.
  logic                     aborted_valid;
  logic [GFT_SESSION_W-1:0] aborted_session;
  logic [  TXC_COUNT_W-1:0] aborted_cells;
  logic                     applied_valid;
  logic [GFT_SESSION_W-1:0] applied_session;
  logic [  TXC_COUNT_W-1:0] applied_cells;
  logic                     reserved_valid;
  logic [GFT_SESSION_W-1:0] reserved_session;
  logic [  TXC_COUNT_W-1:0] reserved_cells;
  logic [  GFT_QUOTA_W-1:0] cells_before         [GFT_SESSIONS];
  logic [  GFT_QUOTA_W-1:0] quota_before         [GFT_SESSIONS];
  logic                     pool_short_expected;
  logic                     quota_short_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborted_valid    <= 1'b0;
      aborted_session  <= '0;
      aborted_cells    <= '0;
      applied_valid    <= 1'b0;
      applied_session  <= '0;
      applied_cells    <= '0;
      reserved_valid   <= 1'b0;
      reserved_session <= '0;
      reserved_cells   <= '0;
      for (int s = 0; s < GFT_SESSIONS; s++) begin
        cells_before[s] <= '0;
        quota_before[s] <= '0;
      end
    end else begin
      aborted_valid    <= abort_now;
      aborted_session  <= undecided_session;
      aborted_cells    <= TXC_COUNT_W'((32'(undecided_length) + 127) / 128);
      applied_valid    <= pool_req.release_valid;
      applied_session  <= aborted_session;
      applied_cells    <= aborted_cells;
      reserved_valid   <= pool_req.reserve_valid;
      reserved_session <= pool_req.reserve_session;
      reserved_cells   <= pool_req.reserve_count;
      for (int s = 0; s < GFT_SESSIONS; s++) begin
        cells_before[s] <= pool_status.cells[s];
        quota_before[s] <= sess_cfg[s].quota;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_short_expected  <= 1'b0;
      quota_short_expected <= 1'b0;
    end else begin
      int free;
      int held;
      free = int'(pool_status.avail) + (aborted_valid ? int'(aborted_cells) : 0);
      held = int'(cells_before[arm_session])
           + ((reserved_valid && reserved_session == arm_session) ? int'(reserved_cells) : 0)
           - ((applied_valid && applied_session == arm_session) ? int'(applied_cells) : 0)
           - ((aborted_valid && aborted_session == arm_session) ? int'(aborted_cells) : 0);
      pool_short_expected  <= int'(arm_need) > free;
      quota_short_expected <= held + int'(arm_need) > int'(quota_before[arm_session]);
    end
  end

  a_pool_refusal_counts_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s0 && (decision == GFT_REPLY_POOL) |-> pool_short_expected)
  else $error("gft_tcp_tx: arm refused POOL with the free cells it needs, an abort's included");

  a_quota_refusal_counts_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s0 && (decision == GFT_REPLY_QUOTA) |-> quota_short_expected)
  else $error("gft_tcp_tx: arm refused QUOTA with room for it, an abort's cells included");

  // One undecided order
  a_accept_alone :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !undecided_valid)
  else $error("gft_tcp_tx: accept with an undecided order");

  a_order_reserves :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_valid |-> pool_req.reserve_valid
          && (32'(pool_req.reserve_count) == (32'(order.length) + 127) / 128))
  else $error("gft_tcp_tx: order without its cell reservation");

  a_outcome_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(commit_point && abort_now))
  else $error("gft_tcp_tx: commit point and abort together");

  a_done_follows_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> $past(
      commit_point || abort_now
  ))
  else $error("gft_tcp_tx: done without an outcome");

  a_frame_events :
  assert property (@(posedge clk) disable iff (!rst_n) !(frame_commit.valid && frame_abort.valid))
  else $error("gft_tcp_tx: frame commit and abort together");

  a_pool_events :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pool_req.commit.valid && pool_req.release_valid))
  else $error("gft_tcp_tx: pool commit and release together");

  // snd_nxt moves only at a commit point, by the message length, or at activation
  //
  // The previous value and the expected step are held in flops here. In
  // $stable and $past, release 5.052 of Verilator samples nets declared in
  // this loop out of step past its first iteration, so both checks failed
  // there on every session but the first, while the simulator passed them.
  for (genvar s = 0; s < GFT_SESSIONS; s++) begin : g_session
    logic        committed_here;
    logic        activated_here;
    logic [31:0] snd_nxt_here;
    logic        hold_expected;
    logic        step_expected;
    logic [31:0] snd_nxt_before;
    logic [31:0] snd_nxt_stepped;

    assign snd_nxt_here = snd_nxt[s];
    assign committed_here = commit_point && (undecided_session == GFT_SESSION_W'(s));
    assign activated_here = sess_op.valid && (sess_op.cmd == GFT_CMD_ACTIVATE)
                         && (sess_op.session == GFT_SESSION_W'(s));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_expected   <= 1'b0;
        step_expected   <= 1'b0;
        snd_nxt_before  <= '0;
        snd_nxt_stepped <= '0;
      end else begin
        hold_expected   <= !committed_here && !activated_here;
        step_expected   <= committed_here && !activated_here;
        snd_nxt_before  <= snd_nxt_here;
        snd_nxt_stepped <= snd_nxt_here + 32'(undecided_length);
      end
    end

    a_snd_nxt_moves :
    assert property (@(posedge clk) disable iff (!rst_n) hold_expected |-> snd_nxt_here == snd_nxt_before)
    else $error("gft_tcp_tx: snd_nxt of session %0d moved without a commit point", s);

    a_snd_nxt_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        step_expected |-> snd_nxt_here == snd_nxt_stepped)
    else $error("gft_tcp_tx: snd_nxt of session %0d stepped by the wrong length", s);
  end

  c_commit_with_arm :
  cover property (@(posedge clk) disable iff (!rst_n) commit_point && arm_valid);

  c_abort_and_commit :
  cover property (@(posedge clk) disable iff (!rst_n) abort_now && commit_point == 1'b0 && undecided_valid);

endmodule

bind gft_tcp_tx_arm gft_tcp_tx_checker u_tcp_tx_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .arm_valid        (arm_valid),
    .arm_session      (arm_session),
    .arm_tag          (arm_tag),
    .arm_need         (arm_need),
    .reply_valid      (reply_valid),
    .reply_tag        (reply_tag),
    .reply_code       (reply_code),
    .done_valid       (done_valid),
    .accept           (accept),
    .undecided_valid  (undecided_valid),
    .undecided_session(undecided_session),
    .undecided_length (undecided_length),
    .commit_point     (commit_point),
    .abort_now        (abort_now),
    .order_valid      (order_valid),
    .valid_s0         (valid_s0),
    .decision         (decision),
    .pool_bad_s0      (pool_bad_s0),
    .order            (order),
    .pool_req         (pool_req),
    .pool_status      (pool_status),
    .sess_cfg         (sess_cfg),
    .frame_commit     (frame_commit),
    .frame_abort      (frame_abort),
    .sess_op          (sess_op),
    .snd_nxt          (snd_nxt)
);
