// Interlock, answer time, line queue, handshake and session-end assertions for gft_feed_decide
module gft_feed_decide_checker
  import gft_feed_pkg::*;
  import gft_feed_decide_pkg::*;
#(
    // Two cycles inside the parser's limit of 12
    localparam int unsigned ROUTE_ANSWER_MAX = 10
) (
    input logic clk,
    input logic rst_n,

    input gft_feed_route_req_t [GFT_FEED_LINES-1:0] parse_decide_route_req,
    input gft_feed_route_t     [GFT_FEED_LINES-1:0] decide_parse_route,
    input gft_feed_verdict_t   [GFT_FEED_LINES-1:0] parse_decide_verdict,
    // Only valid and the line matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input gft_feed_alloc_req_t                      decide_store_alloc,
    input gft_feed_alloc_t                          store_decide_alloc,
    input gft_feed_stored_t    [GFT_FEED_LINES-1:0] store_decide_stored,
    input gft_feed_out_cmd_t                        decide_out_cmd,
    input gft_feed_request_t                        decide_request,
    input decide_event_t                            s1_event,
    input decide_event_t                            s2_event,
    input decide_event_t                            s3_event,
    input decide_feed_t        [GFT_FEED_FEEDS-1:0] feed_table,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                     out_decide_cmd_ready,
    input logic                                     request_decide_ready,

    input logic [GFT_FEED_LINES-1:0] route_pending,
    input decide_route_rec_t [GFT_FEED_LINES-1:0] route_rec,
    input decide_route_rec_t [GFT_FEED_LINES-1:0] route_next,
    input logic [GFT_FEED_LINES-1:0] record_shift,
    /* verilator lint_off UNUSEDSIGNAL */
    input decide_store_rec_t [GFT_FEED_LINES-1:0][DECIDE_STORE_RECORDS-1:0] store_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [GFT_FEED_LINES-1:0] store_push,
    input logic [GFT_FEED_LINES-1:0] store_pop,
    input logic [$clog2(DECIDE_OUT_PUSH+1)-1:0] out_push_count,
    input logic [DECIDE_OUT_LEVEL_W-1:0] out_level,
    input logic [$clog2(DECIDE_CHAIN_PUSH+1)-1:0] chain_push_count,
    input logic [DECIDE_CHAIN_LEVEL_W-1:0] chain_level,
    input logic record_valid,
    input logic record_line,

    // Session end and gap waits
    /* verilator lint_off UNUSEDSIGNAL */
    input gft_feed_cfg_t                            regs_decide_cfg,
    input gft_feed_out_cmd_t [ DECIDE_OUT_PUSH-1:0] out_push,
    input decide_route_rec_t                        record,
    input decide_event_t                            done_event,
    input decide_feed_t                             next_state,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                     timer_load,
    input logic              [GFT_FEED_TIMER_W-1:0] timer_load_value
);

  // Interlock: decisions on one feed are at least two stages apart, and stage
  // 1 takes the entry from stage 3 when both carry the feed
  property stages_apart(logic first_valid, logic [GFT_FEED_W-1:0] first_feed, logic second_valid,
                        logic [GFT_FEED_W-1:0] second_feed);
    @(posedge clk) disable iff (!rst_n) first_valid && second_valid |-> first_feed != second_feed;
  endproperty

  a_interlock_12 :
  assert property (stages_apart(s1_event.valid, s1_event.feed, s2_event.valid, s2_event.feed));
  a_interlock_23 :
  assert property (stages_apart(s2_event.valid, s2_event.feed, s3_event.valid, s3_event.feed));

  logic s1_feed_event;
  logic s3_feed_event;

  assign s1_feed_event = s1_event.kind inside {DECIDE_EV_DELIVER, DECIDE_EV_TIMER, DECIDE_EV_LOST,
                                               DECIDE_EV_HOST};
  assign s3_feed_event = s3_event.kind inside {DECIDE_EV_DELIVER, DECIDE_EV_TIMER, DECIDE_EV_LOST,
                                               DECIDE_EV_HOST};

  a_feed_events_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_event.valid && s3_event.valid && s1_event.feed == s3_event.feed
      |-> !(s1_feed_event && s3_feed_event));

  for (genvar line = 0; line < GFT_FEED_LINES; line++) begin : g_line
    // Every route request is answered once, in time
    a_route_answer :
    assert property (@(posedge clk) disable iff (!rst_n)
        parse_decide_route_req[line].valid |-> ##[1:ROUTE_ANSWER_MAX] decide_parse_route[line].valid);

    a_route_not_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
        parse_decide_route_req[line].valid |-> !route_pending[line]);

    // A verdict belongs to the older route record still without one, whose
    // route is known
    logic judged_known;

    assign judged_known = route_rec[line].verdict
        ? route_next[line].valid && !route_next[line].verdict && route_next[line].final_route
        : route_rec[line].valid && route_rec[line].final_route;

    a_verdict_record :
    assert property (@(posedge clk) disable iff (!rst_n)
        parse_decide_verdict[line].valid |-> judged_known);

    // At most two route records per line, and the older one goes first
    a_record_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        record_valid && record_line == line |-> !route_next[line].valid || record_shift[line]);

    a_record_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        route_next[line].valid |-> route_rec[line].valid);

    // The store records never overflow, and a stored pulse always finds the
    // STORE verdict it belongs to
    logic store_full;
    logic store_waiting;

    assign store_full = store_rec[line][DECIDE_STORE_RECORDS-1].valid;
    always_comb begin
      store_waiting = 1'b0;
      for (int unsigned slot = 0; slot < DECIDE_STORE_RECORDS; slot++) begin
        if (store_rec[line][slot].valid && !store_rec[line][slot].stored) store_waiting = 1'b1;
      end
    end

    a_store_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        store_push[line] |-> !store_full || store_pop[line]);

    a_stored_known :
    assert property (@(posedge clk) disable iff (!rst_n)
        store_decide_stored[line].valid |-> store_waiting || store_push[line]);

    a_store_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        store_rec[line][1].valid |-> store_rec[line][0].valid);
  end

  // The store answers every cell request exactly one cycle later
  a_alloc_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_store_alloc.valid |=> store_decide_alloc.valid);

  // Output commands and requests hold until taken
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_out_cmd.valid && !out_decide_cmd_ready |=> decide_out_cmd.valid
      && $stable(
      decide_out_cmd
  ));

  a_request_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_request.valid && !request_decide_ready |=> decide_request.valid
      && $stable(
      decide_request
  ));

  // Queues never overflow
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(out_level) + 32'(out_push_count) <= DECIDE_OUT_DEPTH);

  a_chain_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(chain_level) + 32'(chain_push_count) <= DECIDE_CHAIN_DEPTH);

  // Feed table invariants
  for (genvar feed = 0; feed < GFT_FEED_FEEDS; feed++) begin : g_feed
    a_claim_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        !feed_table[feed].in_flight |-> feed_table[feed].claim_end == feed_table[feed].expected);

    a_standby_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n)
        feed_table[feed].standby.valid |-> feed_table[feed].in_flight);

    a_front_ahead :
    assert property (@(posedge clk) disable iff (!rst_n)
        feed_table[feed].front.valid |-> feed_table[feed].expected < feed_table[feed].front_end);

    a_held_above :
    assert property (@(posedge clk) disable iff (!rst_n)
        feed_table[feed].held.valid |-> feed_table[feed].expected < feed_table[feed].held_start
        && (!feed_table[feed].front.valid || feed_table[feed].front_end < feed_table[feed].held_start));

    a_gap_at_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        feed_table[feed].held.valid && feed_table[feed].gap != GFT_FEED_GAP_NONE
        |-> feed_table[feed].gap_end == feed_table[feed].held_start);

    a_end_due_ended :
    assert property (@(posedge clk) disable iff (!rst_n)
        feed_table[feed].end_due |-> feed_table[feed].ended && feed_table[feed].enabled);
  end

  // Session end. The entry of the feed in stage 3 is the table's entry, so the
  // pushes of stage 3 are checked against feed_table.
  for (genvar slot = 0; slot < DECIDE_OUT_PUSH; slot++) begin : g_push
    // Only the end, chain and gap fields matter here
    /* verilator lint_off UNUSEDSIGNAL */
    decide_feed_t pushed;
    /* verilator lint_on UNUSEDSIGNAL */

    assign pushed = feed_table[out_push[slot].feed];

    // The marker goes only once nothing below the end is missing
    a_end_marker :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(out_push_count) > slot && out_push[slot].op == GFT_FEED_OUT_END
        |-> pushed.end_due && !pushed.in_flight && !pushed.front.valid && !pushed.held.valid
        && (pushed.learning || pushed.heartbeat_end <= pushed.expected)
        && out_push[slot].seq == pushed.heartbeat_end);

    // A gap marker covers at least one message
    a_gap_marker :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(out_push_count) > slot && out_push[slot].op == GFT_FEED_OUT_GAP
        |-> pushed.expected < pushed.gap_end && out_push[slot].count != '0);
  end

  // A data packet of an ended feed is taken only while its marker is due and
  // only when it ends at or below the end
  a_end_route :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid && !record.ignore && record.pkt_kind == GFT_FEED_PKT_DATA
      && feed_table[record.feed].ended
      |-> feed_table[record.feed].end_due
      && record.seq_end <= feed_table[record.feed].heartbeat_end);

  // The gap below a session end waits like any other, and only the empty gap
  // at the end is loaded with no wait
  logic end_gap;
  logic end_gap_empty;

  assign end_gap = next_state.end_due && next_state.gap != GFT_FEED_GAP_NONE;
  assign end_gap_empty = !next_state.held.valid
      && (next_state.learning || next_state.gap_end <= next_state.expected);

  a_end_gap_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_event.valid && timer_load && end_gap && !end_gap_empty
      |-> timer_load_value == ((next_state.gap == GFT_FEED_GAP_REQUEST)
      ? regs_decide_cfg.request_wait : regs_decide_cfg.gap_wait));

  a_end_gap_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_event.valid && timer_load && end_gap && end_gap_empty |-> timer_load_value == '0);

endmodule

bind gft_feed_decide gft_feed_decide_checker u_gft_feed_decide_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .parse_decide_route_req(parse_decide_route_req),
    .decide_parse_route    (decide_parse_route),
    .parse_decide_verdict  (parse_decide_verdict),
    .decide_store_alloc    (decide_store_alloc),
    .store_decide_alloc    (store_decide_alloc),
    .store_decide_stored   (store_decide_stored),
    .decide_out_cmd        (decide_out_cmd),
    .decide_request        (decide_request),
    .s1_event              (u_pipe.s1_event_q),
    .s2_event              (u_pipe.s2_event_q),
    .s3_event              (u_pipe.s3_event_q),
    .feed_table            (u_pipe.feed_table),
    .out_decide_cmd_ready  (out_decide_cmd_ready),
    .request_decide_ready  (request_decide_ready),
    .route_pending         (u_events.route_pending_q),
    .route_rec             (u_events.route_rec_q),
    .route_next            (u_events.route_next_q),
    .record_shift          (u_events.record_shift),
    .store_rec             (u_events.store_rec_q),
    .store_push            (u_events.store_push),
    .store_pop             (u_events.store_pop),
    .out_push_count        (out_push_count),
    .out_level             (out_level),
    .chain_push_count      (chain_push_count),
    .chain_level           (u_events.chain_level),
    .record_valid          (record_valid),
    .record_line           (done_event.line),
    .regs_decide_cfg       (regs_decide_cfg),
    .out_push              (out_push),
    .record                (record),
    .done_event            (done_event),
    .next_state            (u_pipe.next_state),
    .timer_load            (timer_load),
    .timer_load_value      (timer_load_value)
);
