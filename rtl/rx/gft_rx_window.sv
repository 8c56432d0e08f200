// Receive windows of all sessions: the advertised window, the window field
// that frames carry, and the window updates. The window follows every
// arrival and drained word. An update is judged on each drained word against
// the right edge the session's last frame carried, which rounding can move
// left, or the edge of an update still waiting for its frame. While a
// duplicate ACK is owed the field stays the one of the last frame sent.
module gft_rx_window
  import gft_pkg::*;
  import gft_rxp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        [         15:0] window_size,
    input logic signed [RXP_AVAIL_W-1:0] window_size_delta,
    // Only the MSS and the receive scale are read
    /* verilator lint_off UNUSEDSIGNAL */
    input gft_session_cfg_t sess_rxbuf_cfg[GFT_SESSIONS],
    /* verilator lint_on UNUSEDSIGNAL */
    input gft_session_op_t sess_rxbuf_op,

    input rxp_advance_t            advance,
    input logic [GFT_SESSIONS-1:0] duplicate,
    input logic [            31:0] tcprx_rxbuf_rcv_nxt[GFT_SESSIONS],
    // Only the frame kind, outcome, session, ACK number and right edge are read
    /* verilator lint_off UNUSEDSIGNAL */
    input gft_frame_end_t          frame_end,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                     drained,
    input logic [GFT_SESSION_W-1:0] drained_session,
    input logic [ GFT_SESSIONS-1:0] drained_select,
    input logic [              3:0] drained_bytes,

    output logic [             15:0] window_field [GFT_SESSIONS],
    output logic [ GFT_SESSIONS-1:0][15:0] window_bytes,
    output logic [ GFT_SESSIONS-1:0] window_hold,
    output logic                     window_update,
    output logic [GFT_SESSION_W-1:0] window_update_session
);

  localparam int unsigned AVAIL_W = RXP_AVAIL_W;

  logic signed  [      AVAIL_W-1:0] avail_q             [GFT_SESSIONS];
  logic signed  [      AVAIL_W-1:0] avail_next          [GFT_SESSIONS];
  logic signed  [      AVAIL_W-1:0] base_q              [GFT_SESSIONS];
  logic         [             15:0] window_q            [GFT_SESSIONS];
  logic         [ GFT_SESSIONS-1:0] activate;
  logic                             check_q;
  logic         [GFT_SESSION_W-1:0] check_session_q;
  logic signed  [      AVAIL_W-1:0] check_gain;
  logic         [             15:0] check_threshold;
  logic                             update;
  logic                             sent_q;
  logic         [GFT_SESSION_W-1:0] sent_session_q;
  logic         [      AVAIL_W-1:0] sent_edge_q;
  logic                             measure_q;
  logic         [GFT_SESSION_W-1:0] measure_session_q;
  logic signed  [      AVAIL_W-1:0] measure_gain_q;
  logic signed  [      AVAIL_W-1:0] measure_told_q;
  logic         [             15:0] measure_threshold_q;
  logic         [ GFT_SESSIONS-1:0] hold_q;
  logic         [ GFT_SESSIONS-1:0] hold;
  logic         [ GFT_SESSIONS-1:0] told_current_q;
  logic         [             15:0] told_q              [GFT_SESSIONS];

  // Window base: the sent edge less rcv_nxt, moved like avail by the advance
  // of rcv_nxt and by a change of the window size. A sent edge is compared
  // with the base edge in the cycle after the frame end and applied in the
  // next, as a gain, so that the per-session update stays one sum. The base
  // edge does not move with rcv_nxt, so the gain stays right across that
  // cycle. A sent edge can lie left of the base, because the field is
  // rounded down to the receive scale, and it then moves the base left.
  //
  // An update that fires stands for the window it will carry, so the words
  // drained while it waits for its frame do not fire it again. Until a frame
  // ends whose edge is greater than that base less one scale unit, edges
  // further left are ignored. A frame built after the update always
  // carries such an edge, because the unrounded edge never moves left, and a
  // frame built before it and ending after it carries an older one.
  logic signed [AVAIL_W-1:0] base_next[GFT_SESSIONS];
  logic signed [AVAIL_W-1:0] sent_gain;
  logic signed [AVAIL_W-1:0] sent_gain_q;
  logic                      sent_apply_q;
  logic [GFT_SESSION_W-1:0]  sent_apply_session_q;
  logic [GFT_SESSIONS-1:0]   pending_q;
  logic                      sent_near;

  assign sent_gain = $signed(sent_edge_q - tcprx_rxbuf_rcv_nxt[sent_session_q][AVAIL_W-1:0]
                             - base_q[sent_session_q] - window_size_delta);
  assign sent_near = sent_gain + $signed(AVAIL_W'(1) << sess_rxbuf_cfg[sent_session_q].rcv_scale) > 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_gain_q <= '0;
      sent_apply_q <= 1'b0;
      sent_apply_session_q <= '0;
    end else begin
      sent_gain_q <= sent_gain;
      sent_apply_q <= sent_q && (!pending_q[sent_session_q] || sent_near)
          && !(update && measure_session_q == sent_session_q);
      sent_apply_session_q <= sent_session_q;
    end
  end

  // Update waiting for a frame that carries its edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      for (int session = 0; session < GFT_SESSIONS; session++) begin
        if (update && measure_session_q == GFT_SESSION_W'(session)) begin
          pending_q[session] <= 1'b1;
        end else if (activate[session]
                     || (sent_apply_q && sent_apply_session_q == GFT_SESSION_W'(session))) begin
          pending_q[session] <= 1'b0;
        end
      end
    end
  end

  // The reference of a new session is RX_WINDOW rounded down to its receive
  // scale. The session's configuration is written in the cycle after the
  // activation, so the rounding is applied then.
  logic                      activated_q;
  logic [GFT_SESSION_W-1:0]  activated_session_q;
  logic signed [AVAIL_W-1:0] activated_base;

  assign activated_base = $signed(AVAIL_W'(window_size)
      & ({AVAIL_W{1'b1}} << sess_rxbuf_cfg[activated_session_q].rcv_scale)) + window_size_delta;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      activated_q <= 1'b0;
      activated_session_q <= '0;
    end else begin
      activated_q <= sess_rxbuf_op.valid && sess_rxbuf_op.cmd == GFT_CMD_ACTIVATE;
      activated_session_q <= sess_rxbuf_op.session;
    end
  end

  logic signed [AVAIL_W-1:0] update_base;

  assign update_base = measure_told_q + window_size_delta
      - ((advance.valid && advance.select[measure_session_q]) ? AVAIL_W'(advance.bytes) : '0);

  always_comb begin
    for (int session = 0; session < GFT_SESSIONS; session++) begin
      logic signed [AVAIL_W-1:0] gain;
      gain = '0;
      if (sent_apply_q && sent_apply_session_q == GFT_SESSION_W'(session)) begin
        gain = sent_gain_q;
      end
      base_next[session] = base_q[session] + gain + window_size_delta
          - ((advance.valid && advance.select[session]) ? AVAIL_W'(advance.bytes) : '0);
      if (update && measure_session_q == GFT_SESSION_W'(session)) begin
        base_next[session] = update_base;
      end
    end
  end

  always_comb begin
    for (int session = 0; session < GFT_SESSIONS; session++) begin
      activate[session] = sess_rxbuf_op.valid && sess_rxbuf_op.cmd == GFT_CMD_ACTIVATE
                          && sess_rxbuf_op.session == GFT_SESSION_W'(session);
      avail_next[session] = avail_q[session] + window_size_delta;
      if (advance.valid && advance.select[session]) begin
        avail_next[session] = avail_next[session] - AVAIL_W'(advance.bytes);
      end
      if (drained_select[session]) begin
        avail_next[session] = avail_next[session] + AVAIL_W'(drained_bytes);
      end
      if (activate[session]) begin
        avail_next[session] = AVAIL_W'(window_size);
      end
    end
  end

  function automatic logic [15:0] scaled_window(input logic signed [AVAIL_W-1:0] avail,
                                                input logic [3:0] scale);
    logic [AVAIL_W-1:0] shifted;
    if (avail < 0) begin
      return '0;
    end
    shifted = $unsigned(avail) >> scale;
    return (shifted > AVAIL_W'(16'hffff)) ? 16'hffff : shifted[15:0];
  endfunction

  // A window update is due when draining has opened the window by
  // min(MSS, RX_WINDOW / 2) beyond the right edge that the last frame sent
  // carried, or the last update stood for. We keep that edge as a window
  // against the current rcv_nxt, so base follows every advance of rcv_nxt.
  // The gain is measured in one cycle and compared in the next.
  //
  // The gain is taken on the window rounded down to the receive scale, the
  // one the peer can be told. It can then be negative by up to one scale unit,
  // because the base is not a whole number of units once rcv_nxt has moved,
  // so the compare must stay signed.
  logic [AVAIL_W-1:0] check_unit_mask_q;
  logic signed [AVAIL_W-1:0] check_told;

  assign check_told = avail_q[check_session_q] & check_unit_mask_q;
  assign check_gain = check_told - base_q[check_session_q];
  assign check_threshold = (16'(sess_rxbuf_cfg[check_session_q].mss) < window_size >> 1)
                           ? 16'(sess_rxbuf_cfg[check_session_q].mss)
                           : window_size >> 1;
  // The word measured right after an update still saw the old base
  assign update = measure_q && measure_gain_q >= $signed(AVAIL_W'(measure_threshold_q))
      && !(window_update && window_update_session == measure_session_q)
      && !hold[measure_session_q];

  // Duplicate ACK hold. A peer counts an ACK as a duplicate only if its
  // window equals that of the ACK before (RFC 5681, section 2), so from a
  // segment that is owed a duplicate ACK until rcv_nxt moves, every frame of
  // the session carries the field of the last good frame it sent, and no
  // update is judged. That field is kept at each frame end whose ACK number
  // is the current rcv_nxt. When the last frame carried an older ACK number,
  // the first duplicate is a new ACK anyway, and the field of that moment is
  // kept instead. A frame built before the hold and ending in it leaves its
  // own field, because it reaches the peer before any frame built later.
  logic [GFT_SESSION_W-1:0] end_session;
  logic                     end_good;
  logic                     end_current;
  logic [      AVAIL_W-1:0] end_span;
  logic [             15:0] end_field;

  assign end_session = frame_end.session;
  assign end_good = frame_end.valid && !frame_end.errored && !frame_end.flushed
                    && (frame_end.kind != GFT_FRAME_HOST);
  assign end_current = frame_end.ack[AVAIL_W-1:0] == tcprx_rxbuf_rcv_nxt[end_session][AVAIL_W-1:0];
  assign end_span = frame_end.right_edge[AVAIL_W-1:0] - frame_end.ack[AVAIL_W-1:0];
  assign end_field = 16'(end_span >> sess_rxbuf_cfg[end_session].rcv_scale);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= '0;
      told_current_q <= '0;
      for (int session = 0; session < GFT_SESSIONS; session++) begin
        told_q[session] <= '0;
      end
    end else begin
      for (int session = 0; session < GFT_SESSIONS; session++) begin
        logic moved;
        logic end_here;
        moved = (advance.valid && advance.select[session]) || activate[session];
        end_here = end_good && end_session == GFT_SESSION_W'(session);

        if (duplicate[session]) begin
          hold_q[session] <= 1'b1;
        end else if (moved || window_size_delta != '0) begin
          hold_q[session] <= 1'b0;
        end

        if (moved) begin
          told_current_q[session] <= 1'b0;
        end else if (end_here && end_current) begin
          told_current_q[session] <= 1'b1;
        end

        if (end_here && end_current && !moved) begin
          told_q[session] <= end_field;
        end else if (duplicate[session] && !hold_q[session] && !told_current_q[session]) begin
          told_q[session] <= window_q[session];
        end
      end
    end
  end

  assign hold = hold_q | duplicate;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_q <= 1'b0;
      check_session_q <= '0;
      check_unit_mask_q <= '1;
      measure_q <= 1'b0;
      measure_session_q <= '0;
      measure_gain_q <= '0;
      measure_told_q <= '0;
      measure_threshold_q <= '0;
      sent_q <= 1'b0;
      sent_session_q <= '0;
      sent_edge_q <= '0;
      window_update <= 1'b0;
      window_update_session <= '0;
      for (int session = 0; session < GFT_SESSIONS; session++) begin
        avail_q[session] <= '0;
        base_q[session] <= '0;
        window_q[session] <= '0;
      end
    end else begin
      check_q <= drained;
      check_session_q <= drained_session;
      check_unit_mask_q <= {AVAIL_W{1'b1}} << sess_rxbuf_cfg[drained_session].rcv_scale;
      measure_q <= check_q;
      measure_session_q <= check_session_q;
      measure_gain_q <= check_gain;
      // The rounded window as a base against the rcv_nxt of the next cycle
      measure_told_q <= check_told + window_size_delta
          - ((advance.valid && advance.select[check_session_q]) ? AVAIL_W'(advance.bytes) : '0);
      measure_threshold_q <= check_threshold;
      window_update <= update;
      window_update_session <= measure_session_q;
      // Sent edges are taken a cycle late. The edge is absolute, so the
      // rcv_nxt of the next cycle gives the same window base.
      sent_q <= end_good;
      sent_session_q <= end_session;
      sent_edge_q <= frame_end.right_edge[AVAIL_W-1:0];
      for (int session = 0; session < GFT_SESSIONS; session++) begin
        avail_q[session]  <= avail_next[session];
        window_q[session] <= scaled_window(avail_next[session], sess_rxbuf_cfg[session].rcv_scale);
        if (activate[session]) begin
          base_q[session] <= AVAIL_W'(window_size);
        end else if (activated_q && activated_session_q == GFT_SESSION_W'(session)) begin
          base_q[session] <= activated_base;
        end else begin
          base_q[session] <= base_next[session];
        end
      end
    end
  end

  always_comb begin
    for (int session = 0; session < GFT_SESSIONS; session++) begin
      window_field[session] = hold_q[session] ? told_q[session] : window_q[session];
      window_bytes[session] = scaled_window(avail_q[session], 4'd0);
    end
  end

  assign window_hold = hold_q;

endmodule
