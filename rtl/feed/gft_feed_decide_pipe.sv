// Decision pipeline and feed table. Stage 1 reads the feed's entry and adds
// seq and count, stage 2 runs every 64-bit compare and the gap difference, and
// stage 3 applies the rules to those bits and writes the entry back. Stage 0
// holds a feed back while stage 1 carries it, and an entry that stage 3
// writes in the cycle stage 1 reads it goes straight into the stage 2
// register, so the compares always see every earlier decision.
module gft_feed_decide_pipe
  import gft_feed_pkg::*;
  import gft_feed_decide_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input gft_feed_cfg_t regs_decide_cfg,
    input logic          store_decide_init_done,

    // Stage 0 choice
    input decide_event_t select_event,

    // Stage and table view for stage 0 and the readback
    output logic         [      GFT_FEED_FEEDS-1:0] feed_busy_early,
    output logic         [      GFT_FEED_FEEDS-1:0] feed_busy,
    output decide_view_t [      GFT_FEED_FEEDS-1:0] feed_view,
    output logic         [  DECIDE_OUT_LEVEL_W-1:0] out_reserved,
    output logic         [DECIDE_CHAIN_LEVEL_W-1:0] chain_reserved,
    output logic                                    timer_in_pipe,
    input  logic         [      GFT_FEED_FEEDS-1:0] timer_zero,

    // Side conditions seen by stage 3
    input gft_feed_out_status_t                          out_decide_status,
    input logic                 [DECIDE_OUT_LEVEL_W-1:0] out_level,
    input logic                                          chain_idle,

    // Output commands taken from the queue, and the flush of a host command.
    // Only the op and feed of a taken command are counted.
    /* verilator lint_off UNUSEDSIGNAL */
    input  gft_feed_out_cmd_t decide_out_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              out_decide_cmd_ready,
    output logic              host_flush,
    output gft_feed_flush_t   decide_out_flush,

    // Stage 3 results
    output decide_event_t                                         done_event,
    output logic                                                  done_retry,
    output logic                                                  answer_valid,
    output gft_feed_route_e                                       answer_route,
    output logic                                                  record_valid,
    output decide_route_rec_t                                     record,
    output gft_feed_alloc_req_t                                   alloc,
    output logic                                                  alloc_lose,
    output logic                [  $clog2(DECIDE_OUT_PUSH+1)-1:0] out_push_count,
    output gft_feed_out_cmd_t   [            DECIDE_OUT_PUSH-1:0] out_push,
    output logic                [$clog2(DECIDE_CHAIN_PUSH+1)-1:0] chain_push_count,
    output gft_feed_chain_t     [          DECIDE_CHAIN_PUSH-1:0] chain_push,
    output gft_feed_request_t                                     request,
    output logic                                                  timer_load,
    output logic                [           GFT_FEED_TIMER_W-1:0] timer_load_value,
    output logic                                                  mismatch,
    output logic                                                  gap_ended,
    input  logic                                                  stored_before_learn,
    output gft_feed_events_t                                      events
);

  // Stage registers
  decide_feed_t    [GFT_FEED_FEEDS-1:0] feed_table;
  decide_event_t                        s1_event_q;
  decide_event_t                        s2_event_q;
  decide_feed_t                         s2_state_q;
  logic                                 s2_timer_zero_q;
  decide_event_t                        s3_event_q;
  decide_feed_t                         s3_state_q;
  logic                                 s3_timer_zero_q;
  decide_compare_t                      s3_compare_q;
  logic            [GFT_FEED_SEQ_W-1:0] s3_gap_count_q;

  decide_feed_t                         s1_state;
  logic                                 s1_bypass;
  logic                                 s1_timer_zero;
  decide_feed_t                         next_state;
  logic            [GFT_FEED_SEQ_W-1:0] s1_seq_end;
  decide_compare_t                      s2_compare;

  // Output and chain room an event may take
  function automatic logic [1:0] out_need(decide_event_t event_in);
    if (!event_in.valid) return 2'd0;
    case (event_in.kind)
      DECIDE_EV_DELIVER, DECIDE_EV_TIMER, DECIDE_EV_LOST: return 2'd1;
      default: return 2'd0;
    endcase
  endfunction

  function automatic logic [1:0] chain_need(decide_event_t event_in);
    if (!event_in.valid) return 2'd0;
    case (event_in.kind)
      DECIDE_EV_VERDICT, DECIDE_EV_HOST: return 2'd3;
      DECIDE_EV_STORED: return 2'd2;
      default: return 2'd0;
    endcase
  endfunction

  logic [DECIDE_OUT_LEVEL_W-1:0] out_reserved_early;

  assign out_reserved_early = DECIDE_OUT_LEVEL_W'(out_need(
      s1_event_q
  )) + DECIDE_OUT_LEVEL_W'(out_need(
      s2_event_q
  ));
  assign out_reserved = out_reserved_early + DECIDE_OUT_LEVEL_W'(out_need(s3_event_q));
  assign chain_reserved = DECIDE_CHAIN_LEVEL_W'(chain_need(
      s1_event_q
  )) + DECIDE_CHAIN_LEVEL_W'(chain_need(
      s2_event_q
  )) + DECIDE_CHAIN_LEVEL_W'(chain_need(
      s3_event_q
  ));
  assign timer_in_pipe = (s1_event_q.valid && s1_event_q.kind == DECIDE_EV_TIMER)
      || (s2_event_q.valid && s2_event_q.kind == DECIDE_EV_TIMER)
      || (s3_event_q.valid && s3_event_q.kind == DECIDE_EV_TIMER);

  // Interlock view. A feed event also waits while a feed event of its feed is
  // in stage 2 or 3, whose pending mark only clears at stage 3.
  logic s2_feed_event;
  logic s3_feed_event;

  assign s2_feed_event = s2_event_q.kind inside {DECIDE_EV_DELIVER, DECIDE_EV_TIMER, DECIDE_EV_LOST,
                                                 DECIDE_EV_HOST};
  assign s3_feed_event = s3_event_q.kind inside {DECIDE_EV_DELIVER, DECIDE_EV_TIMER, DECIDE_EV_LOST,
                                                 DECIDE_EV_HOST};

  for (genvar feed = 0; feed < GFT_FEED_FEEDS; feed++) begin : g_busy
    assign feed_busy_early[feed] = s1_event_q.valid && s1_event_q.feed == GFT_FEED_W'(feed);
    assign feed_busy[feed] = feed_busy_early[feed]
        || (s2_event_q.valid && s2_event_q.feed == GFT_FEED_W'(feed) && s2_feed_event)
        || (s3_event_q.valid && s3_event_q.feed == GFT_FEED_W'(feed) && s3_feed_event);
  end

  // Stage 1: table read and the 64-bit end
  assign s1_bypass = s1_event_q.valid && s3_event_q.valid && s3_event_q.feed == s1_event_q.feed;
  assign s1_state = s1_bypass ? next_state : feed_table[s1_event_q.feed];
  assign s1_timer_zero = (s1_bypass && timer_load) ? timer_load_value == '0
                                                   : timer_zero[s1_event_q.feed];
  assign s1_seq_end = (s1_event_q.kind == DECIDE_EV_ROUTE)
      ? s1_event_q.seq + GFT_FEED_SEQ_W'(s1_event_q.count) : s1_event_q.seq_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_event_q <= '0;
      s2_event_q <= '0;
      s3_event_q <= '0;
    end else begin
      s1_event_q         <= select_event;
      s2_event_q         <= s1_event_q;
      s2_event_q.seq_end <= s1_seq_end;
      s3_event_q         <= s2_event_q;
    end
  end

  always_ff @(posedge clk) begin
    s2_state_q      <= s1_state;
    s2_timer_zero_q <= s1_timer_zero;
    s3_state_q      <= s2_state_q;
    s3_timer_zero_q <= s2_timer_zero_q;
    s3_compare_q    <= s2_compare;
    s3_gap_count_q  <= s2_state_q.gap_end - s2_state_q.expected;
  end

  // Stage 2: compares
  always_comb begin
    logic         [GFT_FEED_SEQ_W-1:0] seq;
    logic         [GFT_FEED_SEQ_W-1:0] seq_end;
    decide_feed_t                      state;

    seq                                  = s2_event_q.seq;
    seq_end                              = s2_event_q.seq_end;
    state                                = s2_state_q;

    s2_compare.end_le_expected           = seq_end <= state.expected;
    s2_compare.end_le_front_end          = seq_end <= state.front_end;
    s2_compare.held_start_le_seq         = state.held_start <= seq;
    s2_compare.end_le_held_end           = seq_end <= state.held_end;
    s2_compare.seq_le_claim_end          = seq <= state.claim_end;
    s2_compare.claim_end_lt_end          = state.claim_end < seq_end;
    s2_compare.seq_le_expected           = seq <= state.expected;
    s2_compare.expected_lt_end           = state.expected < seq_end;
    s2_compare.end_le_claim_end          = seq_end <= state.claim_end;
    s2_compare.seq_le_front_end          = seq <= state.front_end;
    s2_compare.front_end_lt_end          = state.front_end < seq_end;
    s2_compare.seq_lt_held_start         = seq < state.held_start;
    s2_compare.held_start_le_end         = state.held_start <= seq_end;
    s2_compare.seq_le_held_end           = seq <= state.held_end;
    s2_compare.held_end_lt_end           = state.held_end < seq_end;
    s2_compare.front_end_le_claim_end    = state.front_end <= state.claim_end;
    s2_compare.held_end_le_claim_end     = state.held_end <= state.claim_end;
    s2_compare.held_start_le_claim_end   = state.held_start <= state.claim_end;
    s2_compare.gap_end_le_claim_end      = state.gap_end <= state.claim_end;
    s2_compare.gap_end_le_front_end      = state.gap_end <= state.front_end;
    s2_compare.gap_end_lt_seq            = state.gap_end < seq;
    s2_compare.held_start_le_standby_end = state.held_start <= state.standby_end;
    s2_compare.standby_end_lt_held_end   = state.standby_end < state.held_end;
    s2_compare.heartbeat_lt_seq          = state.heartbeat_end < seq;
    s2_compare.seq_lt_heartbeat          = seq < state.heartbeat_end;
    s2_compare.end_le_heartbeat          = seq_end <= state.heartbeat_end;
    s2_compare.expected_lt_heartbeat     = state.expected < state.heartbeat_end;
    s2_compare.claim_end_lt_heartbeat    = state.claim_end < state.heartbeat_end;
    s2_compare.front_end_lt_heartbeat    = state.front_end < state.heartbeat_end;
    s2_compare.gap_end_lt_heartbeat      = state.gap_end < state.heartbeat_end;
  end

  // Stage 3: the rules
  gft_feed_chain_t   chain_standby;
  gft_feed_chain_t   chain_front;
  gft_feed_chain_t   chain_held;
  gft_feed_out_cmd_t out_main;
  gft_feed_out_cmd_t out_end;
  gft_feed_flush_t   flush;

  function automatic gft_feed_chain_t chain_free(logic [GFT_FEED_W-1:0] feed, decide_chain_t chain);
    gft_feed_chain_t op;
    op            = '0;
    op.valid      = 1'b1;
    op.op         = GFT_FEED_CHAIN_FREE;
    op.feed       = feed;
    op.first_cell = chain.head;
    op.last_cell  = chain.tail;
    op.cells      = chain.cells;
    return op;
  endfunction

  function automatic gft_feed_chain_t chain_link(logic [GFT_FEED_W-1:0] feed,
                                                 logic [GFT_FEED_CELL_W-1:0] tail,
                                                 logic [GFT_FEED_CELL_W-1:0] head);
    gft_feed_chain_t op;
    op            = '0;
    op.valid      = 1'b1;
    op.op         = GFT_FEED_CHAIN_LINK;
    op.feed       = feed;
    op.first_cell = tail;
    op.last_cell  = head;
    return op;
  endfunction

  always_comb begin
    decide_event_t                          event_in;
    decide_feed_t                           state;
    decide_compare_t                        compare;
    decide_chain_t                          packet;
    logic                                   learn;
    logic                                   duplicate;
    logic                                   cut;
    logic                                   progress;
    logic                                   progress_closes;
    logic                                   declare_lost;
    logic                                   end_taken;
    logic                                   end_empty;
    logic                                   send_end;
    logic                                   join_reach;
    logic            [  GFT_FEED_SEQ_W-1:0] join_end;
    logic                                   front_kept;
    logic                                   heartbeat_above;
    logic            [GFT_FEED_WORDS_W-1:0] words;
    logic            [GFT_FEED_COUNT_W-1:0] request_count;

    event_in = s3_event_q;
    state = s3_state_q;
    compare = s3_compare_q;

    packet = '0;
    packet.valid = 1'b1;
    packet.head = event_in.head;
    packet.tail = event_in.tail;
    packet.cells = GFT_FEED_COUNT_CELLS_W'(event_in.cells);

    next_state = state;
    done_event = event_in;
    done_retry = 1'b0;
    answer_valid = 1'b0;
    answer_route = GFT_FEED_ROUTE_DROP;
    record_valid = 1'b0;
    record = '0;
    alloc = '0;
    alloc_lose = 1'b0;
    chain_standby = '0;
    chain_front = '0;
    chain_held = '0;
    out_main = '0;
    out_end = '0;
    flush = '0;
    request = '0;
    timer_load = 1'b0;
    timer_load_value = regs_decide_cfg.gap_wait;
    mismatch = 1'b0;
    gap_ended = 1'b0;
    events = '0;

    learn = 1'b0;
    duplicate = 1'b0;
    cut = 1'b0;
    progress = 1'b0;
    progress_closes = 1'b0;
    declare_lost = 1'b0;
    send_end = 1'b0;
    join_reach = 1'b0;
    join_end = state.front_end;
    front_kept = 1'b0;
    heartbeat_above = compare.expected_lt_heartbeat;
    words = GFT_FEED_WORDS_W'((32'(event_in.length) + 32'd7) >> 3);
    // Before the session-end marker a data packet below the end still
    // counts, and the marker goes once nothing below the end is missing. A
    // learning feed owes nothing below the end only while it could still
    // learn, so a packet behind its learned packet in flight counts.
    end_taken = state.end_due && !(state.learning && !state.in_flight)
        && event_in.pkt_kind == GFT_FEED_PKT_DATA && compare.end_le_heartbeat;
    end_empty = state.end_due && !state.held.valid && (compare.gap_end_le_claim_end || state.learning);
    request_count = (s3_gap_count_q > GFT_FEED_SEQ_W'(regs_decide_cfg.request_max))
        ? regs_decide_cfg.request_max : s3_gap_count_q[GFT_FEED_COUNT_W-1:0];

    if (event_in.valid) begin
      case (event_in.kind)

        // Route request
        DECIDE_EV_ROUTE: begin
          record_valid       = 1'b1;
          record.valid       = 1'b1;
          record.final_route = 1'b1;
          record.route       = GFT_FEED_ROUTE_DROP;
          record.pkt_kind    = event_in.pkt_kind;
          record.feed        = event_in.feed;
          record.seq         = event_in.seq;
          record.seq_end     = event_in.seq_end;
          answer_valid       = 1'b1;

          if (!event_in.session_ok) begin
            record.ignore                  = 1'b1;
            mismatch                       = 1'b1;
            events.decide_session_mismatch = 1'b1;
          end else if (!state.enabled || (state.ended && !end_taken)) begin
            record.ignore          = 1'b1;
            events.decide_disabled = 1'b1;
          end else if (event_in.pkt_kind == GFT_FEED_PKT_DATA) begin
            learn = state.learning && !state.in_flight;
            if (learn) begin
              next_state.expected  = event_in.seq;
              next_state.claim_end = event_in.seq;
              heartbeat_above      = compare.seq_lt_heartbeat;
            end
            duplicate = !learn && (compare.end_le_expected
                || (state.front.valid && compare.end_le_front_end)
                || (state.held.valid && compare.held_start_le_seq && compare.end_le_held_end));
            cut = !state.in_flight && !state.front.valid && !state.standby.valid
                && (learn || (compare.seq_le_claim_end && compare.claim_end_lt_end))
                && out_level == '0 && out_reserved_early < DECIDE_OUT_LEVEL_W'(DECIDE_OUT_DEPTH)
                && out_decide_status.cut_ready
                && out_decide_status.fifo_free >= GFT_FEED_FIFO_LEVEL_W'(words);

            if (duplicate) begin
              events.decide_duplicate = 1'b1;
            end else if (cut) begin
              next_state.in_flight   = 1'b1;
              next_state.flight_line = event_in.line;
              next_state.claim_end   = event_in.seq_end;
              out_main.valid         = 1'b1;
              out_main.op            = GFT_FEED_OUT_CUT;
              out_main.line          = event_in.line;
              out_main.feed          = event_in.feed;
              out_main.seq           = learn ? event_in.seq : state.claim_end;
              out_main.words         = words;
              record.route           = GFT_FEED_ROUTE_CUT;
              answer_route           = GFT_FEED_ROUTE_CUT;
              events.decide_cut      = 1'b1;
            end else if (!store_decide_init_done) begin
              events.decide_no_cells = 1'b1;
            end else begin
              // The packet is judged at its end against this expected, so
              // no later header may learn again
              next_state.learning = 1'b0;
              alloc.valid = 1'b1;
              alloc.line = event_in.line;
              alloc.feed = event_in.feed;
              alloc.cells = GFT_FEED_PACKET_CELLS_W'((32'(event_in.length) + 32'd127) >> 7);
              alloc.covers_expected = learn || (compare.seq_le_expected && compare.expected_lt_end);
              alloc_lose = !learn && (state.gap != GFT_FEED_GAP_NONE || !compare.seq_le_expected);
              record.final_route = 1'b0;
              record.route = GFT_FEED_ROUTE_STORE;
              answer_valid = 1'b0;
            end
          end
        end

        // Verdict of a cut-through packet, a heartbeat or a session end
        DECIDE_EV_VERDICT: begin
          if (event_in.pkt_kind == GFT_FEED_PKT_DATA) begin
            next_state.in_flight = 1'b0;
            if (event_in.good) begin
              next_state.expected = state.claim_end;
              heartbeat_above     = compare.claim_end_lt_heartbeat;
              progress            = 1'b1;
              progress_closes     = compare.gap_end_le_claim_end;
              if (state.standby.valid) begin
                chain_standby            = chain_free(event_in.feed, state.standby);
                next_state.standby.valid = 1'b0;
              end
              front_kept = state.front.valid && !compare.front_end_le_claim_end;
              if (state.front.valid && compare.front_end_le_claim_end) begin
                chain_front            = chain_free(event_in.feed, state.front);
                next_state.front.valid = 1'b0;
              end
              if (state.held.valid && compare.held_end_le_claim_end) begin
                chain_held            = chain_free(event_in.feed, state.held);
                next_state.held.valid = 1'b0;
              end else if (state.held.valid && compare.held_start_le_claim_end && !front_kept) begin
                next_state.front      = state.held;
                next_state.front_end  = state.held_end;
                next_state.held.valid = 1'b0;
              end
            end else begin
              next_state.claim_end     = state.expected;
              events.decide_bad_packet = 1'b1;
              if (state.standby.valid) begin
                next_state.standby.valid = 1'b0;
                if (!state.front.valid) begin
                  next_state.front = state.standby;
                  next_state.front_end = state.standby_end;
                  events.decide_standby_used = 1'b1;
                  join_reach = state.held.valid && compare.held_start_le_standby_end;
                  join_end = compare.standby_end_lt_held_end ? state.held_end : state.standby_end;
                end else begin
                  chain_standby = chain_free(event_in.feed, state.standby);
                end
              end
            end
          end else if (state.enabled && !state.ended) begin
            if (event_in.pkt_kind == GFT_FEED_PKT_HEARTBEAT) begin
              events.decide_heartbeat = 1'b1;
              if (compare.heartbeat_lt_seq) next_state.heartbeat_end = event_in.seq;
              heartbeat_above = compare.expected_lt_heartbeat || !compare.seq_le_expected;
              if (!compare.seq_le_expected && !state.held.valid && state.gap != GFT_FEED_GAP_NONE
                  && compare.gap_end_lt_seq) begin
                next_state.gap_end = event_in.seq;
              end
            end else begin
              events.decide_session_end = 1'b1;
              next_state.ended          = 1'b1;
              next_state.end_due        = 1'b1;
              next_state.heartbeat_end  = event_in.seq;
              heartbeat_above           = !compare.seq_le_expected;

              // An open gap now runs to the end, held start permitting, and
              // keeps its wait. The marker itself always goes from a later
              // timer event, so that this verdict never waits for room in the
              // output queue while the line's next records pile up behind it.
              if (state.gap != GFT_FEED_GAP_NONE) begin
                next_state.gap_end = event_in.seq;
                timer_load         = !state.held.valid
                    && (compare.seq_le_expected || (state.learning && !state.in_flight));
              end
            end
          end else begin
            // Routed before the feed was disabled or ended: dropped here
            events.decide_disabled = 1'b1;
          end
        end

        // A stored packet that ended good
        DECIDE_EV_STORED: begin
          // A packet routed before a LEARN is freed with the chains it freed
          if (stored_before_learn) begin
            chain_standby = chain_free(event_in.feed, packet);
          end else if (!state.enabled
                       || (state.ended && (!state.end_due || !compare.end_le_heartbeat))) begin
            // Routed before the feed was disabled or ended, or reaching past the end
            chain_standby          = chain_free(event_in.feed, packet);
            events.decide_disabled = 1'b1;
          end else if (compare.end_le_expected
                       || (state.front.valid && compare.end_le_front_end)
                       || (state.held.valid && compare.held_start_le_seq && compare.end_le_held_end)) begin
            chain_standby           = chain_free(event_in.feed, packet);
            events.decide_duplicate = 1'b1;
          end else if (state.in_flight && compare.expected_lt_end && compare.end_le_claim_end
                       && compare.seq_le_expected) begin
            if (!state.standby.valid) begin
              next_state.standby     = packet;
              next_state.standby_end = event_in.seq_end;
            end else begin
              chain_standby = chain_free(event_in.feed, packet);
            end
          end else if (state.front.valid && compare.seq_le_front_end && compare.front_end_lt_end) begin
            chain_standby = chain_link(event_in.feed, state.front.tail, event_in.head);
            next_state.front.tail = event_in.tail;
            next_state.front.cells = state.front.cells + packet.cells;
            next_state.front_end = event_in.seq_end;
            join_reach = state.held.valid && compare.held_start_le_end;
            join_end = compare.held_end_lt_end ? event_in.seq_end : state.held_end;
          end else if (state.in_flight && compare.expected_lt_end && compare.end_le_claim_end) begin
            // Inside the range in flight without covering expected
            chain_standby              = chain_free(event_in.feed, packet);
            events.decide_not_adjacent = 1'b1;
          end else if (!state.front.valid && compare.seq_le_expected && compare.expected_lt_end) begin
            next_state.front     = packet;
            next_state.front_end = event_in.seq_end;
            join_reach           = state.held.valid && compare.held_start_le_end;
            join_end             = compare.held_end_lt_end ? event_in.seq_end : state.held_end;
          end else if (!compare.seq_le_expected && !(state.front.valid && compare.seq_le_front_end)) begin
            if (!state.held.valid) begin
              next_state.held       = packet;
              next_state.held_start = event_in.seq;
              next_state.held_end   = event_in.seq_end;
            end else if (compare.seq_lt_held_start && compare.held_start_le_end) begin
              chain_standby = chain_link(event_in.feed, event_in.tail, state.held.head);
              next_state.held.head = event_in.head;
              next_state.held.cells = state.held.cells + packet.cells;
              next_state.held_start = event_in.seq;
              if (compare.held_end_lt_end) next_state.held_end = event_in.seq_end;
            end else if (compare.held_start_le_seq && compare.seq_le_held_end
                         && compare.held_end_lt_end) begin
              chain_standby = chain_link(event_in.feed, state.held.tail, event_in.head);
              next_state.held.tail = event_in.tail;
              next_state.held.cells = state.held.cells + packet.cells;
              next_state.held_end = event_in.seq_end;
            end else begin
              chain_standby              = chain_free(event_in.feed, packet);
              events.decide_not_adjacent = 1'b1;
            end
          end else begin
            chain_standby              = chain_free(event_in.feed, packet);
            events.decide_not_adjacent = 1'b1;
          end
        end

        // Front chain to the output
        DECIDE_EV_DELIVER: begin
          if (state.front.valid && !state.in_flight && chain_idle) begin
            out_main.valid         = 1'b1;
            out_main.op            = GFT_FEED_OUT_CHAIN;
            out_main.feed          = event_in.feed;
            out_main.seq           = state.expected;
            out_main.head          = state.front.head;
            out_main.tail          = state.front.tail;
            out_main.cells         = state.front.cells;
            next_state.expected    = state.front_end;
            next_state.claim_end   = state.front_end;
            next_state.front.valid = 1'b0;
            heartbeat_above        = compare.front_end_lt_heartbeat;
            progress               = 1'b1;
            progress_closes        = compare.gap_end_le_front_end;
          end else begin
            done_retry = 1'b1;
          end
        end

        // Gap timer ran out
        DECIDE_EV_TIMER: begin
          if (state.gap != GFT_FEED_GAP_NONE && s3_timer_zero_q && !state.in_flight
              && !state.front.valid) begin
            if (end_empty) begin
              send_end = 1'b1;
            end else if ((state.gap == GFT_FEED_GAP_WAIT && regs_decide_cfg.request_tries != '0)
                || (state.gap == GFT_FEED_GAP_REQUEST && state.tries < regs_decide_cfg.request_tries)) begin
              request.valid = 1'b1;
              request.feed = event_in.feed;
              request.seq = state.expected;
              request.count = request_count;
              request.attempt = (state.gap == GFT_FEED_GAP_WAIT) ? '0 : state.tries;
              next_state.gap = GFT_FEED_GAP_REQUEST;
              next_state.tries       = (state.gap == GFT_FEED_GAP_WAIT) ? GFT_FEED_TRIES_W'(1)
                                                                        : state.tries + GFT_FEED_TRIES_W'(1);
              timer_load = 1'b1;
              timer_load_value = regs_decide_cfg.request_wait;
              events.decide_request = 1'b1;
            end else begin
              declare_lost = 1'b1;
            end
          end
        end

        // Store refusal while a gap was open. A packet routed just before may
        // have closed the gap for a time, and the mark then waits. The empty
        // gap before a session-end marker has nothing to lose.
        DECIDE_EV_LOST: begin
          declare_lost = state.gap != GFT_FEED_GAP_NONE && !state.in_flight && !state.front.valid
              && !end_empty;
          done_retry = state.gap != GFT_FEED_GAP_NONE && (state.in_flight || state.front.valid);
        end

        // Host commands, once nothing of the feed is in flight and no end
        // marker is due. A disabled feed resumes where its stream stopped
        // through set_expected.
        DECIDE_EV_HOST: begin
          if (state.in_flight || state.end_due) begin
            done_retry = 1'b1;
          end else begin
            if (event_in.cmd.flush) begin
              flush.valid = 1'b1;
              flush.feed  = event_in.feed;
              if (state.front.valid) chain_front = chain_free(event_in.feed, state.front);
              if (state.held.valid) chain_held = chain_free(event_in.feed, state.held);
              if (state.standby.valid) chain_standby = chain_free(event_in.feed, state.standby);
              next_state.front.valid   = 1'b0;
              next_state.held.valid    = 1'b0;
              next_state.standby.valid = 1'b0;
              next_state.gap           = GFT_FEED_GAP_NONE;
              next_state.tries         = '0;
              next_state.heartbeat_end = '0;
              heartbeat_above          = 1'b0;
              gap_ended                = 1'b1;
            end
            if (event_in.cmd.enable_on) next_state.enabled = 1'b1;
            if (event_in.cmd.enable_off) next_state.enabled = 1'b0;
            if (event_in.cmd.end_clear) next_state.ended = 1'b0;
            if (event_in.cmd.set_expected) begin
              next_state.expected  = event_in.seq;
              next_state.claim_end = event_in.seq;
            end
            if (event_in.cmd.learn_on) next_state.learning = 1'b1;
            if (event_in.cmd.learn_off) next_state.learning = 1'b0;
          end
        end

        default: ;
      endcase

      if (send_end) begin
        out_end.valid            = 1'b1;
        out_end.op               = GFT_FEED_OUT_END;
        out_end.feed             = event_in.feed;
        out_end.seq              = next_state.heartbeat_end;
        next_state.end_due       = 1'b0;
        next_state.gap           = GFT_FEED_GAP_NONE;
        next_state.tries         = '0;
        next_state.heartbeat_end = '0;
        heartbeat_above          = 1'b0;
        timer_load               = 1'b0;
        gap_ended                = 1'b1;
      end

      // Front chain reaches the held chain
      if (join_reach) begin
        chain_held = chain_link(event_in.feed, next_state.front.tail, state.held.head);
        next_state.front.tail = state.held.tail;
        next_state.front.cells = next_state.front.cells + state.held.cells;
        next_state.front_end = join_end;
        next_state.held.valid = 1'b0;
        events.decide_chain_join = 1'b1;
      end

      // Lost gap: marker, expected jumps to its end and the held chain flows
      if (declare_lost) begin
        out_main.valid         = 1'b1;
        out_main.op            = GFT_FEED_OUT_GAP;
        out_main.feed          = event_in.feed;
        out_main.seq           = state.expected;
        out_main.count         = s3_gap_count_q;
        next_state.expected    = state.gap_end;
        next_state.claim_end   = state.gap_end;
        next_state.gap         = GFT_FEED_GAP_NONE;
        next_state.tries       = '0;
        next_state.learning    = 1'b0;
        heartbeat_above        = compare.gap_end_lt_heartbeat;
        gap_ended              = 1'b1;
        events.decide_gap_lost = 1'b1;
        if (state.held.valid) begin
          next_state.front      = state.held;
          next_state.front_end  = state.held_end;
          next_state.held.valid = 1'b0;
        end
      end

      // Progress closes the gap or restarts its wait
      if (progress) begin
        next_state.learning = 1'b0;
        if (state.gap != GFT_FEED_GAP_NONE) begin
          next_state.tries = '0;
          if (progress_closes) begin
            next_state.gap           = GFT_FEED_GAP_NONE;
            gap_ended                = 1'b1;
            events.decide_gap_filled = 1'b1;
          end else begin
            next_state.gap = GFT_FEED_GAP_WAIT;
            timer_load     = 1'b1;
          end
        end
      end

      // The gap follows the held chain's start
      if (next_state.held.valid && next_state.gap != GFT_FEED_GAP_NONE) begin
        next_state.gap_end = next_state.held_start;
      end

      // A learning feed owes nothing below a session end
      if (next_state.end_due && next_state.learning) heartbeat_above = 1'b0;

      // Gap opens on a held chain or a heartbeat above expected, with nothing
      // ahead. Before a session end's marker an empty gap opens too, so that
      // its timer event sends the marker.
      if (next_state.gap == GFT_FEED_GAP_NONE && !next_state.front.valid && !next_state.in_flight
          && (next_state.held.valid || heartbeat_above || next_state.end_due)) begin
        next_state.gap         = GFT_FEED_GAP_WAIT;
        next_state.gap_end     = next_state.heartbeat_end;
        next_state.tries       = '0;
        timer_load             = 1'b1;
        timer_load_value       = regs_decide_cfg.gap_wait;
        events.decide_gap_open = next_state.held.valid || heartbeat_above;
        if (next_state.held.valid) next_state.gap_end = next_state.held_start;
      end

      // The empty gap at a session end only waits for its marker
      if (next_state.end_due && !next_state.held.valid && !heartbeat_above) timer_load_value = '0;
    end
  end

  // CHAIN and GAP commands of each feed in the output queue, so that a flush
  // can tell the output unit how many of them are stale
  logic [GFT_FEED_FEEDS-1:0][DECIDE_OUT_LEVEL_W-1:0] stream_queued_q;
  logic [GFT_FEED_FEEDS-1:0][DECIDE_OUT_LEVEL_W-1:0] stream_queued_d;

  for (genvar feed = 0; feed < GFT_FEED_FEEDS; feed++) begin : g_queued
    logic push_here;
    logic pop_here;

    assign push_here = out_main.valid && out_main.feed == GFT_FEED_W'(feed)
        && (out_main.op == GFT_FEED_OUT_CHAIN || out_main.op == GFT_FEED_OUT_GAP);
    assign pop_here = decide_out_cmd.valid && out_decide_cmd_ready
        && decide_out_cmd.feed == GFT_FEED_W'(feed)
        && (decide_out_cmd.op == GFT_FEED_OUT_CHAIN || decide_out_cmd.op == GFT_FEED_OUT_GAP);
    assign stream_queued_d[feed] = stream_queued_q[feed] + DECIDE_OUT_LEVEL_W'(push_here)
        - DECIDE_OUT_LEVEL_W'(pop_here);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stream_queued_q[feed] <= '0;
      end else begin
        stream_queued_q[feed] <= stream_queued_d[feed];
      end
    end
  end

  gft_feed_flush_t flush_counted;

  assign host_flush = flush.valid;

  always_comb begin
    flush_counted        = flush;
    flush_counted.queued = GFT_FEED_FLUSH_QUEUED_W'(stream_queued_d[flush.feed]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_out_flush <= '0;
    end else begin
      decide_out_flush <= flush_counted;
    end
  end

  // Pack the pushes to the front of each queue
  assign out_push_count = $clog2(
      DECIDE_OUT_PUSH + 1
  )'(out_main.valid) + $clog2(
      DECIDE_OUT_PUSH + 1
  )'(out_end.valid);
  assign out_push[0] = out_main.valid ? out_main : out_end;
  assign out_push[1] = out_end;

  assign chain_push_count = $clog2(
      DECIDE_CHAIN_PUSH + 1
  )'(chain_standby.valid) + $clog2(
      DECIDE_CHAIN_PUSH + 1
  )'(chain_front.valid) + $clog2(
      DECIDE_CHAIN_PUSH + 1
  )'(chain_held.valid);
  assign chain_push[0] = chain_standby.valid ? chain_standby : (chain_front.valid ? chain_front : chain_held);
  assign chain_push[1] = (chain_standby.valid && chain_front.valid) ? chain_front : chain_held;
  assign chain_push[2] = chain_held;

  // Feed table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned feed = 0; feed < GFT_FEED_FEEDS; feed++) begin
        feed_table[feed]           <= '0;
        feed_table[feed].gap       <= GFT_FEED_GAP_NONE;
        feed_table[feed].expected  <= GFT_FEED_SEQ_W'(1);
        feed_table[feed].claim_end <= GFT_FEED_SEQ_W'(1);
      end
    end else if (s3_event_q.valid) begin
      feed_table[s3_event_q.feed] <= next_state;
    end
  end

  // Entry fields read by stage 0 and the readback
  for (genvar feed = 0; feed < GFT_FEED_FEEDS; feed++) begin : g_view
    assign feed_view[feed].enabled       = feed_table[feed].enabled;
    assign feed_view[feed].ended         = feed_table[feed].ended;
    assign feed_view[feed].learning      = feed_table[feed].learning;
    assign feed_view[feed].end_due       = feed_table[feed].end_due;
    assign feed_view[feed].in_flight     = feed_table[feed].in_flight;
    assign feed_view[feed].front_valid   = feed_table[feed].front.valid;
    assign feed_view[feed].held_valid    = feed_table[feed].held.valid;
    assign feed_view[feed].standby_valid = feed_table[feed].standby.valid;
    assign feed_view[feed].gap           = feed_table[feed].gap;
    assign feed_view[feed].tries         = feed_table[feed].tries;
    assign feed_view[feed].expected      = feed_table[feed].expected;
    assign feed_view[feed].gap_end       = feed_table[feed].gap_end;
  end

endmodule
