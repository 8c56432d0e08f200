// Strategy port: arm decision, the undecided order and its commit point.
// An arm is registered together with its session and template summaries,
// and the cycle after it compares them and sends the ORDER command to the
// frame builder. The undecided order then collects its late fields and its
// commit, and either reaches its commit point, where snd_nxt advances and
// the pool links the message, or ends with an abort cause.
module gft_tcp_tx_arm
  import gft_pkg::*;
  import gft_txc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic pool_ready,
    input logic rxbuf_ready,

    // Only some fields of the shared structs below are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input gft_link_t link,

    input  logic                      arm_valid,
    input  logic [ GFT_SESSION_W-1:0] arm_session,
    input  logic [GFT_TEMPLATE_W-1:0] arm_template,
    input  logic [     GFT_TAG_W-1:0] arm_tag,
    output logic                      reply_valid,
    output logic [     GFT_TAG_W-1:0] reply_tag,
    output logic [               3:0] reply_code,
    input  logic                      late_valid,
    input  logic [    GFT_LATE_W-1:0] late_index,
    input  logic                      strategy_commit,
    input  logic                      strategy_abort,
    output logic                      done_valid,
    output logic [     GFT_TAG_W-1:0] done_tag,
    output logic [               2:0] done_outcome,

    /* verilator lint_on UNUSEDSIGNAL */
    input gft_session_state_e                sess_state   [ GFT_SESSIONS],
    /* verilator lint_off UNUSEDSIGNAL */
    input gft_session_cfg_t                  sess_cfg     [ GFT_SESSIONS],
    input gft_session_init_t                 sess_init,
    input gft_session_op_t                   sess_op,
    input gft_template_info_t                template_info[GFT_TEMPLATES],
    input logic               [GFT_ROOM_W:0] window_room  [ GFT_SESSIONS],
    input pool_tcptx_t                       pool_status,

    input gft_order_event_t frame_late_miss,
    input gft_order_event_t frame_no_commit,
    input gft_order_event_t frame_order_start,
    input gft_frame_end_t   frame_end,
    /* verilator lint_on UNUSEDSIGNAL */

    output gft_order_event_t frame_commit,
    output gft_order_event_t frame_abort,
    output logic             order_valid,
    output gft_frame_cmd_t   order,
    output tcptx_pool_t      pool_req,

    output logic [31:0] snd_nxt[GFT_SESSIONS],

    output logic                     held_valid,
    output logic [GFT_SESSION_W-1:0] held_session,
    output logic [             31:0] held_seq,
    output logic [ GFT_SESSIONS-1:0] order_busy,
    output logic                     order_waiting,

    output logic event_arm_accept,
    output logic event_arm_refuse,
    output logic event_order_commit,
    output logic event_order_abort,
    output logic event_order_late_miss,
    output logic event_stray_command
);

  localparam int unsigned NEED_W = TXC_COUNT_W;
  localparam int unsigned SLOTS = 2;

  // Room in the quota per session, registered and saturated to what two
  // messages need, so only a narrow mux sits behind the arm's session index.
  // The register misses a reservation in the cycle before the arm and the
  // release of an abort in either of the two cycles before it, so the arm adds
  // those itself. Cells that the reclaimer returns show a cycle later, which
  // only refuses early.
  localparam int unsigned ROOM2_W = NEED_W + 1;
  localparam int unsigned TWO_MESSAGES = 2 * GFT_MSG_CELLS;

  logic [ROOM2_W-1:0] quota_room_q[GFT_SESSIONS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < GFT_SESSIONS; s++) begin
        quota_room_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < GFT_SESSIONS; s++) begin
        logic [GFT_QUOTA_W:0] room;
        room = {1'b0, sess_cfg[s].quota} - {1'b0, pool_status.cells[s]};
        if (room[GFT_QUOTA_W]) begin
          quota_room_q[s] <= '0;
        end else if (room > (GFT_QUOTA_W + 1)'(TWO_MESSAGES)) begin
          quota_room_q[s] <= ROOM2_W'(TWO_MESSAGES);
        end else begin
          quota_room_q[s] <= ROOM2_W'(room);
        end
      end
    end
  end

  // Cells per template message, ahead of the arm's template index
  logic [NEED_W-1:0] template_need[GFT_TEMPLATES];

  always_comb begin
    for (int t = 0; t < GFT_TEMPLATES; t++) begin
      template_need[t] = NEED_W'((template_info[t].length + 10'd127) >> 7);
    end
  end

  // Commit and reservation of the previous cycle, not yet in the room
  // registers. Only one order is undecided at a time, so a commit in the
  // previous cycle and one in the arm's own cycle never meet.
  logic                                   committed_valid;
  logic               [GFT_SESSION_W-1:0] committed_session;
  logic               [GFT_MSG_LEN_W-1:0] committed_length;
  logic                                   reserved_valid;
  logic               [GFT_SESSION_W-1:0] reserved_session;
  logic               [       NEED_W-1:0] reserved_need;
  logic               [GFT_SESSION_W-1:0] releasing_session;
  logic               [       NEED_W-1:0] releasing_need;
  logic                                   release_credit_valid;
  logic                                   activated_valid;
  logic               [GFT_SESSION_W-1:0] activated_session;

  // Arm summaries in cycle t
  logic               [    GFT_MSS_W-1:0] arm_mss;
  logic               [              1:0] arm_layout;
  gft_template_info_t                     arm_info;
  logic               [       NEED_W-1:0] arm_need;
  logic               [      ROOM2_W-1:0] arm_quota_room;
  logic               [        ROOM2_W:0] arm_need_total;
  logic               [        ROOM2_W:0] arm_quota_total;
  logic               [    TXC_AVAIL_W:0] pool_avail_after;
  logic               [    TXC_AVAIL_W:0] pool_ready_after;
  logic               [     GFT_ROOM_W:0] arm_room;
  logic               [     GFT_ROOM_W:0] arm_length_after;
  logic               [     GFT_ROOM_W:0] arm_length_prev;
  logic                                   arm_teardown;
  logic                                   commit_point;
  logic                                   undecided_valid;
  logic               [GFT_SESSION_W-1:0] undecided_session;
  logic               [GFT_MSG_LEN_W-1:0] undecided_length;

  assign arm_mss = sess_cfg[arm_session].mss;
  assign arm_layout = {sess_cfg[arm_session].ts_en, sess_cfg[arm_session].vlan_en};
  assign arm_info = template_info[arm_template];
  assign arm_need = template_need[arm_template];
  assign arm_room = window_room[arm_session];
  assign arm_quota_room = quota_room_q[arm_session];
  assign arm_length_after = (GFT_ROOM_W + 1)'(arm_info.length) + (GFT_ROOM_W + 1)'(undecided_length);
  assign arm_length_prev = (GFT_ROOM_W + 1)'(arm_info.length) + (GFT_ROOM_W + 1)'(committed_length);
  assign arm_need_total = (ROOM2_W + 1)'(arm_need)
      + ((reserved_valid && (reserved_session == arm_session)) ? (ROOM2_W + 1)'(reserved_need) : '0);
  assign arm_quota_total = (ROOM2_W + 1)'(arm_quota_room)
      + ((release_credit_valid && (releasing_session == arm_session))
         ? (ROOM2_W + 1)'(releasing_need) : '0);

  // The pool applies a release in the cycle after the abort, so its free and
  // ready counts miss it for one cycle. The sums start from flops and settle
  // before the arm's template index arrives.
  assign pool_avail_after = (TXC_AVAIL_W + 1)'(pool_status.avail)
      + (pool_req.release_valid ? (TXC_AVAIL_W + 1)'(releasing_need) : '0);
  assign pool_ready_after = (TXC_AVAIL_W + 1)'(pool_status.ready)
      + (pool_req.release_valid ? (TXC_AVAIL_W + 1)'(releasing_need) : '0);
  assign arm_teardown = sess_op.valid && (sess_op.session == arm_session)
                     && (sess_op.cmd != GFT_CMD_SNAPSHOT);

  // Decision stage registers
  logic                       valid_s0;
  logic [      GFT_TAG_W-1:0] tag_s0;
  logic [  GFT_SESSION_W-1:0] session_s0;
  logic [ GFT_TEMPLATE_W-1:0] template_s0;
  logic [  GFT_MSG_LEN_W-1:0] length_s0;
  logic [               15:0] payload_sum_s0;
  logic [GFT_LATE_FIELDS-1:0] late_en_s0;
  logic                       lane4_s0;
  logic [         NEED_W-1:0] need_s0;
  logic                       not_ready_s0;
  logic                       link_fault_s0;
  logic                       inactive_s0;
  logic                       template_bad_s0;
  logic [      GFT_MSS_W-1:0] mss_s0;
  logic [       GFT_ROOM_W:0] window_room_s0;
  logic [       GFT_ROOM_W:0] length_after_s0;
  logic [       GFT_ROOM_W:0] length_prev_s0;
  logic                       commit_same_s0;
  logic                       commit_prev_s0;
  logic                       pool_bad_s0;
  logic                       pool_short_s0;
  logic                       quota_bad_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
    end else begin
      valid_s0 <= arm_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_s0 <= '0;
      session_s0 <= '0;
      template_s0 <= '0;
      length_s0 <= '0;
      payload_sum_s0 <= '0;
      late_en_s0 <= '0;
      lane4_s0 <= 1'b0;
      need_s0 <= '0;
      not_ready_s0 <= 1'b1;
      link_fault_s0 <= 1'b0;
      inactive_s0 <= 1'b1;
      template_bad_s0 <= 1'b1;
      mss_s0 <= '0;
      window_room_s0 <= '0;
      length_after_s0 <= '0;
      length_prev_s0 <= '0;
      commit_same_s0 <= 1'b0;
      commit_prev_s0 <= 1'b0;
      pool_bad_s0 <= 1'b0;
      pool_short_s0 <= 1'b0;
      quota_bad_s0 <= 1'b0;
    end else if (arm_valid) begin
      tag_s0 <= arm_tag;
      session_s0 <= arm_session;
      template_s0 <= arm_template;
      length_s0 <= arm_info.length;
      payload_sum_s0 <= arm_info.payload_sum;
      late_en_s0 <= arm_info.late_en;
      lane4_s0 <= arm_info.lane4[arm_layout];
      need_s0 <= arm_need;
      not_ready_s0 <= !(pool_ready && rxbuf_ready);
      link_fault_s0 <= link.local_fault || link.remote_fault;
      // The room registers hold the old session's values for a cycle after
      // an activation, so an arm in that cycle is refused too.
      inactive_s0 <= (sess_state[arm_session] != GFT_SESSION_ACTIVE) || arm_teardown
                  || (activated_valid && (activated_session == arm_session));
      template_bad_s0 <= !arm_info.valid;
      mss_s0 <= arm_mss;
      window_room_s0 <= arm_room;
      length_after_s0 <= arm_length_after;
      length_prev_s0 <= arm_length_prev;
      commit_same_s0 <= commit_point && (undecided_session == arm_session);
      commit_prev_s0 <= committed_valid && (committed_session == arm_session);
      pool_bad_s0 <= (TXC_AVAIL_W + 1)'(arm_need) > pool_avail_after;
      // Backs up the free count only. The prefetch queue keeps ahead of
      // accepts, and the checker flags a POOL refusal made by this alone.
      pool_short_s0 <= (TXC_AVAIL_W + 1)'(arm_need) > pool_ready_after;
      quota_bad_s0 <= arm_need_total > arm_quota_total;
    end
  end

  // Orders in the frame builder
  logic [        SLOTS-1:0] slot_valid;
  logic [        SLOTS-1:0] slot_bank;
  logic [GFT_SESSION_W-1:0] slot_session   [SLOTS];
  logic [             31:0] slot_seq       [SLOTS];
  logic [        SLOTS-1:0] slot_committed;
  logic [        SLOTS-1:0] slot_started;
  logic                     waiting;

  assign waiting = |(slot_valid & ~slot_started);
  assign order_waiting = waiting;

  // Decision in t+1
  //
  // The MSS and window compares run here on registered operands, so the
  // arm's session index, which comes straight from an input port, only
  // drives muxes into registers.
  logic                      mss_bad;
  logic       [GFT_ROOM_W:0] window_length;
  logic                      window_bad;
  gft_reply_e                decision;
  logic                      accept;

  assign mss_bad = GFT_MSS_W'(length_s0) > mss_s0;
  assign window_length = commit_same_s0 ? length_after_s0
                       : commit_prev_s0 ? length_prev_s0 : (GFT_ROOM_W + 1)'(length_s0);
  assign window_bad = window_length > window_room_s0;

  always_comb begin
    if (undecided_valid || waiting) begin
      decision = GFT_REPLY_BUSY;
    end else if (not_ready_s0) begin
      decision = GFT_REPLY_NOT_READY;
    end else if (link_fault_s0) begin
      decision = GFT_REPLY_LINK_FAULT;
    end else if (inactive_s0) begin
      decision = GFT_REPLY_SESSION;
    end else if (template_bad_s0) begin
      decision = GFT_REPLY_TEMPLATE;
    end else if (mss_bad) begin
      decision = GFT_REPLY_MSS;
    end else if (window_bad) begin
      decision = GFT_REPLY_WINDOW;
    end else if (pool_bad_s0 || pool_short_s0) begin
      decision = GFT_REPLY_POOL;
    end else if (quota_bad_s0) begin
      decision = GFT_REPLY_QUOTA;
    end else begin
      decision = GFT_REPLY_ACCEPT;
    end
  end

  assign accept = valid_s0 && (decision == GFT_REPLY_ACCEPT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed_valid   <= 1'b0;
      committed_session <= '0;
      committed_length  <= '0;
      reserved_valid    <= 1'b0;
      reserved_session  <= '0;
      reserved_need     <= '0;
      releasing_session <= '0;
      releasing_need    <= '0;
      activated_valid   <= 1'b0;
      activated_session <= '0;
    end else begin
      committed_valid   <= commit_point;
      committed_session <= undecided_session;
      committed_length  <= undecided_length;
      reserved_valid    <= accept;
      reserved_session  <= session_s0;
      reserved_need     <= need_s0;
      // No order is undecided in the cycle after an abort, so the session
      // and count of its release hold for the two cycles it is credited.
      releasing_session <= undecided_session;
      releasing_need    <= NEED_W'((undecided_length + 10'd127) >> 7);
      activated_valid   <= sess_op.valid && (sess_op.cmd == GFT_CMD_ACTIVATE);
      activated_session <= sess_op.session;
    end
  end

  // ORDER command
  logic next_bank;

  always_comb begin
    order = '0;
    order.kind = GFT_FRAME_ORDER;
    order.session = session_s0;
    order.template_id = template_s0;
    order.tag = tag_s0;
    order.start_lane4 = lane4_s0;
    order.bank = next_bank;
    order.seq = snd_nxt[session_s0];
    order.length = length_s0;
    order.payload_sum = payload_sum_s0;
    order.cells = pool_status.prefetch;
    order.generation = pool_status.generation;
  end

  assign order_valid = accept;

  // An order aborted before its start frees its bank while the order ahead
  // of it may still be loading blocks, so plain alternation could hand out
  // the bank on the wire. Take the bank the oldest live order does not hold.
  // At an accept no other order waits, so slot 0 is the only one to avoid.
  assign next_bank   = slot_valid[0] ? !slot_bank[0] : 1'b0;

  // Reply in t+2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reply_valid <= 1'b0;
      reply_tag   <= '0;
      reply_code  <= '0;
    end else begin
      reply_valid <= valid_s0;
      if (valid_s0) begin
        reply_tag  <= tag_s0;
        reply_code <= decision;
      end
    end
  end

  // Undecided order
  logic                                            undecided_bank;
  logic      [      GFT_TAG_W-1:0]                 undecided_tag;
  logic      [               31:0]                 undecided_seq;
  logic      [               15:0]                 undecided_payload_sum;
  logic                                            undecided_lane4;
  logic      [GFT_LATE_FIELDS-1:0]                 undecided_late_en;
  logic      [GFT_LATE_FIELDS-1:0]                 undecided_late_seen;
  logic                                            undecided_commit_seen;
  logic      [  GFT_MSG_CELLS-1:0][GFT_CELL_W-1:0] undecided_cells;
  logic                                            undecided_pending_valid;
  gft_done_e                                       undecided_pending_outcome;
  logic                                            birth_fault;
  logic                                            birth_teardown;

  assign birth_fault = link.local_fault || link.remote_fault;
  assign birth_teardown = sess_op.valid && (sess_op.session == session_s0)
                       && ((sess_op.cmd == GFT_CMD_DRAIN) || (sess_op.cmd == GFT_CMD_FREEZE));

  // Abort causes, the strategy's first unless one came earlier
  logic      [GFT_LATE_FIELDS-1:0] late_now;
  logic      [GFT_LATE_FIELDS-1:0] late_after;
  logic                            late_complete;
  logic                            commit_after;
  logic                            cause_late_miss;
  logic                            cause_no_commit;
  logic                            cause_link;
  logic                            cause_session;
  logic                            abort_now;
  gft_done_e                       abort_outcome;
  logic                            outcome_valid;
  gft_done_e                       outcome;

  assign late_now = (late_valid && undecided_valid) ? (GFT_LATE_FIELDS'(1) << late_index) : '0;
  assign late_after = undecided_late_seen | (late_now & undecided_late_en);
  assign late_complete = (late_after == undecided_late_en);
  assign commit_after = undecided_commit_seen || strategy_commit;

  assign cause_late_miss = frame_late_miss.valid && (frame_late_miss.bank == undecided_bank);
  assign cause_no_commit = frame_no_commit.valid && (frame_no_commit.bank == undecided_bank);
  assign cause_link = link.local_fault || link.remote_fault;
  assign cause_session = sess_op.valid && (sess_op.session == undecided_session)
                      && ((sess_op.cmd == GFT_CMD_DRAIN) || (sess_op.cmd == GFT_CMD_FREEZE));

  always_comb begin
    abort_now = undecided_valid;
    abort_outcome = GFT_DONE_ABORTED;
    if (undecided_pending_valid) begin
      abort_outcome = undecided_pending_outcome;
    end else if (strategy_abort) begin
      abort_outcome = GFT_DONE_ABORTED;
    end else if (cause_late_miss) begin
      abort_outcome = GFT_DONE_LATE_MISS;
    end else if (cause_no_commit) begin
      abort_outcome = GFT_DONE_NO_COMMIT;
    end else if (cause_link) begin
      abort_outcome = GFT_DONE_LINK_FAULT;
    end else if (cause_session) begin
      abort_outcome = GFT_DONE_SESSION;
    end else begin
      abort_now = 1'b0;
    end
  end

  assign commit_point = undecided_valid && !abort_now && commit_after && late_complete;
  assign outcome_valid = abort_now || commit_point;
  assign outcome = abort_now ? abort_outcome : GFT_DONE_COMMITTED;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      undecided_valid <= 1'b0;
      undecided_session <= '0;
      undecided_length <= '0;
      undecided_bank <= 1'b0;
      undecided_tag <= '0;
      undecided_seq <= '0;
      undecided_payload_sum <= '0;
      undecided_lane4 <= 1'b0;
      undecided_late_en <= '0;
      undecided_late_seen <= '0;
      undecided_commit_seen <= 1'b0;
      undecided_cells <= '0;
      undecided_pending_valid <= 1'b0;
      undecided_pending_outcome <= GFT_DONE_ABORTED;
    end else if (accept) begin
      undecided_valid <= 1'b1;
      undecided_session <= session_s0;
      undecided_length <= length_s0;
      undecided_bank <= next_bank;
      undecided_tag <= tag_s0;
      undecided_seq <= order.seq;
      undecided_payload_sum <= payload_sum_s0;
      undecided_lane4 <= lane4_s0;
      undecided_late_en <= late_en_s0;
      undecided_late_seen <= '0;
      undecided_commit_seen <= 1'b0;
      undecided_cells <= pool_status.prefetch;
      undecided_pending_valid <= birth_fault || birth_teardown;
      undecided_pending_outcome <= birth_fault ? GFT_DONE_LINK_FAULT : GFT_DONE_SESSION;
    end else if (outcome_valid) begin
      undecided_valid <= 1'b0;
      undecided_pending_valid <= 1'b0;
    end else if (undecided_valid) begin
      undecided_late_seen   <= late_after;
      undecided_commit_seen <= commit_after;
    end
  end

  // Sequence state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < GFT_SESSIONS; s++) begin
        snd_nxt[s] <= '0;
      end
    end else begin
      for (int s = 0; s < GFT_SESSIONS; s++) begin
        if (sess_op.valid && (sess_op.cmd == GFT_CMD_ACTIVATE) && (sess_op.session == GFT_SESSION_W'(s))) begin
          snd_nxt[s] <= sess_init.snd_iss;
        end else if (commit_point && (undecided_session == GFT_SESSION_W'(s))) begin
          snd_nxt[s] <= snd_nxt[s] + 32'(undecided_length);
        end
      end
    end
  end

  // Outcome to the strategy, the frame builder and the pool
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
      done_tag <= '0;
      done_outcome <= '0;
      frame_commit <= '0;
      frame_abort <= '0;
      pool_req.commit <= '0;
      pool_req.release_valid <= 1'b0;
      release_credit_valid <= 1'b0;
    end else begin
      done_valid <= outcome_valid;
      if (outcome_valid) begin
        done_tag <= undecided_tag;
        done_outcome <= outcome;
      end
      frame_commit.valid <= commit_point;
      frame_commit.bank <= undecided_bank;
      // The frame builder ended a late miss or a missing commit itself.
      frame_abort.valid <= abort_now && (abort_outcome != GFT_DONE_LATE_MISS)
                        && (abort_outcome != GFT_DONE_NO_COMMIT);
      frame_abort.bank <= undecided_bank;
      pool_req.release_valid <= abort_now;
      // An abort in cycle a is in flight to the pool in a+1, applied there,
      // and in the room registers from a+3, so the quota credits a+1 and a+2.
      release_credit_valid <= abort_now || pool_req.release_valid;
      pool_req.commit.valid <= commit_point;
      if (commit_point) begin
        pool_req.commit.session <= undecided_session;
        pool_req.commit.seq <= undecided_seq;
        pool_req.commit.length <= undecided_length;
        pool_req.commit.payload_sum <= undecided_payload_sum;
        pool_req.commit.start_lane4 <= undecided_lane4;
        pool_req.commit.cells <= undecided_cells;
      end
    end
  end

  assign pool_req.reserve_valid   = accept;
  assign pool_req.reserve_session = session_s0;
  assign pool_req.reserve_count   = need_s0;

  // Order slots. A frame that ends on the wire frees the oldest slot. An
  // order aborted before its start block is loaded frees its slot at the
  // abort, so the next arm is not refused BUSY for it, and the frame
  // builder's later flush report for it is passed over.
  logic             end_order;
  logic [SLOTS-1:0] slot_remove;
  logic [SLOTS-1:0] start_mark;
  logic             undecided_slot;
  logic             drop_unstarted;

  assign end_order = frame_end.valid && (frame_end.kind == GFT_FRAME_ORDER) && !frame_end.flushed;
  assign undecided_slot = slot_valid[1];

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      start_mark[i] = frame_order_start.valid && slot_valid[i] && !slot_started[i]
                   && (slot_bank[i] == frame_order_start.bank);
    end
    drop_unstarted = abort_now && !slot_started[undecided_slot] && !start_mark[undecided_slot];
    slot_remove = '0;
    if (end_order) begin
      slot_remove[0] = 1'b1;
    end
    if (drop_unstarted) begin
      slot_remove[undecided_slot] = 1'b1;
    end
  end

  // An idle line loads the start block in the accept cycle itself.
  logic start_at_accept;

  assign start_at_accept = accept && frame_order_start.valid && (frame_order_start.bank == next_bank);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid <= '0;
      slot_bank <= '0;
      slot_committed <= '0;
      slot_started <= '0;
      for (int i = 0; i < SLOTS; i++) begin
        slot_session[i] <= '0;
        slot_seq[i] <= '0;
      end
    end else begin
      logic [SLOTS-1:0] valid_next;
      logic [SLOTS-1:0] bank_next;
      logic [SLOTS-1:0] committed_next;
      logic [SLOTS-1:0] started_next;
      logic [GFT_SESSION_W-1:0] session_next[SLOTS];
      logic [31:0] seq_next[SLOTS];
      logic fill;

      valid_next = slot_valid;
      bank_next = slot_bank;
      committed_next = slot_committed;
      started_next = slot_started | start_mark;
      for (int i = 0; i < SLOTS; i++) begin
        session_next[i] = slot_session[i];
        seq_next[i] = slot_seq[i];
      end

      // The undecided order is always the newest slot.
      if (commit_point) begin
        committed_next[slot_valid[1]] = 1'b1;
      end

      if (slot_remove == 2'b11) begin
        valid_next = '0;
      end else if (slot_remove[0]) begin
        valid_next = {1'b0, valid_next[1]};
        bank_next = {1'b0, bank_next[1]};
        committed_next = {1'b0, committed_next[1]};
        started_next = {1'b0, started_next[1]};
        session_next[0] = session_next[1];
        seq_next[0] = seq_next[1];
      end else if (slot_remove[1]) begin
        valid_next[1] = 1'b0;
      end

      fill = valid_next[0];
      if (accept) begin
        valid_next[fill] = 1'b1;
        bank_next[fill] = next_bank;
        committed_next[fill] = 1'b0;
        started_next[fill] = start_at_accept;
        session_next[fill] = session_s0;
        seq_next[fill] = order.seq;
      end

      slot_valid <= valid_next;
      slot_bank <= bank_next;
      slot_committed <= committed_next;
      slot_started <= started_next;
      for (int i = 0; i < SLOTS; i++) begin
        slot_session[i] <= session_next[i];
        slot_seq[i] <= seq_next[i];
      end
    end
  end

  // Committed order waiting for its start block
  always_comb begin
    held_valid = 1'b0;
    held_session = slot_session[0];
    held_seq = slot_seq[0];
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (slot_valid[i] && slot_committed[i] && !slot_started[i]) begin
        held_valid = 1'b1;
        held_session = slot_session[i];
        held_seq = slot_seq[i];
      end
    end
  end

  always_comb begin
    for (int s = 0; s < GFT_SESSIONS; s++) begin
      order_busy[s] = undecided_valid && (undecided_session == GFT_SESSION_W'(s));
      for (int i = 0; i < SLOTS; i++) begin
        if (slot_valid[i] && (slot_session[i] == GFT_SESSION_W'(s))) begin
          order_busy[s] = 1'b1;
        end
      end
    end
  end

  // Events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_arm_accept <= 1'b0;
      event_arm_refuse <= 1'b0;
      event_order_commit <= 1'b0;
      event_order_abort <= 1'b0;
      event_order_late_miss <= 1'b0;
      event_stray_command <= 1'b0;
    end else begin
      event_arm_accept <= accept;
      event_arm_refuse <= valid_s0 && !accept;
      event_order_commit <= commit_point;
      event_order_abort <= abort_now;
      event_order_late_miss <= abort_now && (abort_outcome == GFT_DONE_LATE_MISS);
      event_stray_command <= (strategy_commit || strategy_abort) && !undecided_valid;
    end
  end

endmodule
