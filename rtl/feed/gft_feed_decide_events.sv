// Pending events of the decision unit and stage 0 of its pipeline. Route
// requests, verdicts, stored pulses, gap timers, deliveries and host commands
// wait here, and one a cycle is picked for the pipeline, route requests first.
// Each line queues its route records with their verdicts and its store records
// with their stored pulses, so a line's next packet never waits for the one
// ahead. The results of stage 3 come back here to the line records, the host
// commands, the output and chain queues and the unit's output registers.
module gft_feed_decide_events
  import gft_feed_pkg::*;
  import gft_feed_decide_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Parsers
    input  gft_feed_route_req_t [GFT_FEED_LINES-1:0] parse_decide_route_req,
    output gft_feed_route_t     [GFT_FEED_LINES-1:0] decide_parse_route,
    input  gft_feed_verdict_t   [GFT_FEED_LINES-1:0] parse_decide_verdict,

    // Store
    output gft_feed_alloc_req_t                      decide_store_alloc,
    input  gft_feed_alloc_t                          store_decide_alloc,
    input  gft_feed_stored_t    [GFT_FEED_LINES-1:0] store_decide_stored,
    output gft_feed_chain_t                          decide_store_chain,

    // Output unit
    output gft_feed_out_cmd_t                      decide_out_cmd,
    input  logic                                   out_decide_cmd_ready,
    input  logic              [GFT_FEED_FEEDS-1:0] out_decide_flush_done,
    input  gft_feed_resume_t                       out_decide_resume,

    // Requests
    output gft_feed_request_t decide_request,
    input  logic              request_decide_ready,

    // Registers
    input  gft_feed_host_cmd_t                      regs_decide_cmd,
    output logic                                    decide_regs_cmd_ready,
    output gft_feed_state_t    [GFT_FEED_FEEDS-1:0] decide_regs_state,
    output gft_feed_events_t                        decide_regs_events,

    // Stage 0 choice and what it sees of the pipeline
    output decide_event_t                            select_event,
    input  logic          [      GFT_FEED_FEEDS-1:0] feed_busy_early,
    input  logic          [      GFT_FEED_FEEDS-1:0] feed_busy,
    input  decide_view_t  [      GFT_FEED_FEEDS-1:0] feed_view,
    input  logic          [  DECIDE_OUT_LEVEL_W-1:0] out_reserved,
    input  logic          [DECIDE_CHAIN_LEVEL_W-1:0] chain_reserved,
    input  logic                                     timer_in_pipe,
    input  logic          [      GFT_FEED_FEEDS-1:0] timer_zero,
    output logic          [      GFT_FEED_FEEDS-1:0] timer_run,
    output logic          [  DECIDE_OUT_LEVEL_W-1:0] out_level,
    output logic                                     chain_idle,

    // Stage 3 results. Only the valid, kind, line, feed and command of the
    // done event are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  decide_event_t                                         done_event,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                  done_retry,
    input  logic                                                  answer_valid,
    input  gft_feed_route_e                                       answer_route,
    input  logic                                                  record_valid,
    input  decide_route_rec_t                                     record,
    input  gft_feed_alloc_req_t                                   alloc,
    input  logic                                                  alloc_lose,
    input  logic                [  $clog2(DECIDE_OUT_PUSH+1)-1:0] out_push_count,
    input  gft_feed_out_cmd_t   [            DECIDE_OUT_PUSH-1:0] out_push,
    input  logic                [$clog2(DECIDE_CHAIN_PUSH+1)-1:0] chain_push_count,
    input  gft_feed_chain_t     [          DECIDE_CHAIN_PUSH-1:0] chain_push,
    input  gft_feed_request_t                                     request,
    input  logic                                                  mismatch,
    input  logic                                                  gap_ended,
    input  logic                                                  host_flush,
    output logic                                                  stored_before_learn,
    input  gft_feed_events_t                                      pipe_events
);

  // Pending line events and their records
  logic                [      GFT_FEED_LINES-1:0]                           route_pending_q;
  gft_feed_route_req_t [      GFT_FEED_LINES-1:0]                           route_req_q;
  logic                [      GFT_FEED_LINES-1:0]                           verdict_busy_q;
  logic                [      GFT_FEED_LINES-1:0]                           stored_busy_q;
  decide_route_rec_t   [      GFT_FEED_LINES-1:0]                           route_rec_q;
  decide_route_rec_t   [      GFT_FEED_LINES-1:0]                           route_next_q;
  logic                [      GFT_FEED_LINES-1:0]                           record_shift;
  logic                [      GFT_FEED_LINES-1:0]                           store_push;
  logic                [      GFT_FEED_LINES-1:0]                           store_pop;

  decide_store_rec_t   [      GFT_FEED_LINES-1:0][DECIDE_STORE_RECORDS-1:0] store_rec_q;

  // Pending feed events
  logic                [      GFT_FEED_FEEDS-1:0]                           command_pending_q;
  logic                [      GFT_FEED_FEEDS-1:0]                           command_flush_q;
  decide_command_t     [      GFT_FEED_FEEDS-1:0]                           command_q;
  logic                [      GFT_FEED_FEEDS-1:0][      GFT_FEED_SEQ_W-1:0] command_value_q;
  logic                [      GFT_FEED_FEEDS-1:0]                           waiting_valid_q;
  decide_command_t     [      GFT_FEED_FEEDS-1:0]                           waiting_q;
  logic                [      GFT_FEED_FEEDS-1:0][      GFT_FEED_SEQ_W-1:0] waiting_value_q;
  logic                [      GFT_FEED_FEEDS-1:0]                           lost_pending_q;
  logic                [      GFT_FEED_FEEDS-1:0]                           mismatch_q;
  logic                                                                     learn_applied;

  // Queues
  logic                                                                     out_head_valid;
  gft_feed_out_cmd_t                                                        out_head;
  logic                                                                     chain_head_valid;
  gft_feed_chain_t                                                          chain_head;
  logic                [DECIDE_CHAIN_LEVEL_W-1:0]                           chain_level;

  // Cell answer context, aligned with the request and then with the answer
  typedef struct packed {
    logic                  valid;
    logic                  line;
    logic [GFT_FEED_W-1:0] feed;
    logic                  lose;
  } alloc_context_t;

  alloc_context_t                      alloc_context_q;
  alloc_context_t                      reply_context_q;
  logic                                reply_grant;

  // Verdicts that need no feed state are taken here
  logic           [GFT_FEED_LINES-1:0] verdict_to_pipe;
  logic           [GFT_FEED_LINES-1:0] verdict_direct;
  logic           [GFT_FEED_LINES-1:0] stored_direct;

  for (genvar line = 0; line < GFT_FEED_LINES; line++) begin : g_direct
    assign verdict_to_pipe[line] = route_rec_q[line].route == GFT_FEED_ROUTE_CUT
        || (route_rec_q[line].route == GFT_FEED_ROUTE_DROP && !route_rec_q[line].ignore
            && route_rec_q[line].pkt_kind != GFT_FEED_PKT_DATA && route_rec_q[line].good);
    assign verdict_direct[line] = route_rec_q[line].valid && route_rec_q[line].verdict
        && route_rec_q[line].final_route && !verdict_to_pipe[line];
    assign stored_direct[line] = store_rec_q[line][0].valid && store_rec_q[line][0].stored
        && !store_rec_q[line][0].good;
  end

  // Stage 0: route requests, then line events, then feeds round-robin
  logic                          route_last_q;
  logic [        GFT_FEED_W-1:0] feed_last_q;
  logic [    GFT_FEED_LINES-1:0] route_ready;
  logic [    GFT_FEED_LINES-1:0] verdict_ready;
  logic [    GFT_FEED_LINES-1:0] stored_ready;
  logic [    GFT_FEED_FEEDS-1:0] host_ready;
  logic [    GFT_FEED_FEEDS-1:0] lost_ready;
  logic [    GFT_FEED_FEEDS-1:0] timer_ready;
  logic [    GFT_FEED_FEEDS-1:0] deliver_want;
  logic [    GFT_FEED_FEEDS-1:0] deliver_ready;
  logic [    GFT_FEED_FEEDS-1:0] feed_ready;

  logic [  DECIDE_OUT_LEVEL_W:0] out_used_wide;
  logic [DECIDE_CHAIN_LEVEL_W:0] chain_used_wide;
  logic                          room_verdict;
  logic                          room_stored;
  logic                          room_host;
  logic                          room_one_out;
  logic                          request_free;

  // A record that starts with a DISABLE goes through the pipeline twice: the
  // DISABLE with its flush, then the rest once the output has answered
  function automatic decide_command_t command_step(decide_command_t entry);
    decide_command_t step;
    step = entry;
    if (entry.resume) begin
      step            = '0;
      step.flush      = 1'b1;
      step.enable_off = 1'b1;
    end
    return step;
  endfunction

  // A command merged behind the commands before it, as if applied right after them
  function automatic decide_command_t command_merge(decide_command_t entry, gft_feed_cmd_e code);
    decide_command_t merged;
    merged = entry;
    case (code)
      GFT_FEED_CMD_ENABLE: begin
        merged.enable_on  = 1'b1;
        merged.enable_off = 1'b0;
        merged.end_clear  = 1'b1;
      end
      GFT_FEED_CMD_DISABLE: begin
        merged.enable_on = 1'b0;
        merged.enable_off = 1'b1;
        merged.resume = entry.resume || !entry.flush;
        merged.flush = 1'b1;
      end
      GFT_FEED_CMD_SET_EXPECTED: begin
        merged.set_expected = 1'b1;
        merged.learn_on     = 1'b0;
        merged.learn_off    = 1'b1;
        merged.flush        = 1'b1;
      end
      GFT_FEED_CMD_LEARN: begin
        merged.learn_on     = 1'b1;
        merged.learn_off    = 1'b0;
        merged.flush        = 1'b1;
        merged.free_storing = 1'b1;
      end
      default: ;
    endcase
    return merged;
  endfunction

  assign out_used_wide   = (DECIDE_OUT_LEVEL_W + 1)'(out_level) + (DECIDE_OUT_LEVEL_W + 1)'(out_reserved);
  assign chain_used_wide = (DECIDE_CHAIN_LEVEL_W + 1)'(chain_level)
      + (DECIDE_CHAIN_LEVEL_W + 1)'(chain_reserved);
  assign room_verdict = 32'(chain_used_wide) + 3 <= DECIDE_CHAIN_DEPTH;
  assign room_stored = 32'(chain_used_wide) + 2 <= DECIDE_CHAIN_DEPTH;
  assign room_host = room_verdict;
  assign room_one_out = 32'(out_used_wide) + 1 <= DECIDE_OUT_DEPTH;
  assign request_free = !decide_request.valid && !timer_in_pipe;

  for (genvar line = 0; line < GFT_FEED_LINES; line++) begin : g_line_ready
    assign route_ready[line] = route_pending_q[line] && !feed_busy_early[route_req_q[line].feed];
    assign verdict_ready[line] = route_rec_q[line].valid && route_rec_q[line].verdict
        && !verdict_busy_q[line] && route_rec_q[line].final_route && verdict_to_pipe[line]
        && !feed_busy_early[route_rec_q[line].feed] && room_verdict;

    // Stored pulses give way to a waiting delivery, which needs the chain queue idle
    assign stored_ready[line] = store_rec_q[line][0].valid && store_rec_q[line][0].stored
        && store_rec_q[line][0].good && !stored_busy_q[line]
        && !feed_busy_early[store_rec_q[line][0].feed] && room_stored && !(|deliver_want);
  end

  for (genvar feed = 0; feed < GFT_FEED_FEEDS; feed++) begin : g_feed_ready
    logic waiting;

    assign waiting = !feed_view[feed].in_flight && !feed_view[feed].front_valid;
    assign host_ready[feed] = command_pending_q[feed] && !command_flush_q[feed]
        && !feed_view[feed].in_flight && !feed_view[feed].end_due && room_host;
    assign lost_ready[feed] = lost_pending_q[feed] && waiting && room_one_out;
    assign timer_ready[feed] = feed_view[feed].gap != GFT_FEED_GAP_NONE && timer_zero[feed]
        && waiting && room_one_out && request_free;
    assign deliver_want[feed] = feed_view[feed].front_valid && !feed_view[feed].in_flight
        && room_one_out;
    assign deliver_ready[feed] = deliver_want[feed] && chain_idle && chain_reserved == '0;
    assign feed_ready[feed] = !feed_busy[feed]
        && (host_ready[feed] || lost_ready[feed] || timer_ready[feed] || deliver_ready[feed]);
    assign timer_run[feed] = feed_view[feed].gap != GFT_FEED_GAP_NONE && waiting;
  end

  logic                  pick_route;
  logic                  pick_route_line;
  logic                  pick_verdict;
  logic                  pick_stored;
  logic                  pick_line;
  logic                  pick_feed;
  logic [GFT_FEED_W-1:0] pick_feed_index;

  always_comb begin
    pick_route      = |route_ready;
    pick_route_line = (route_ready[0] && route_ready[1]) ? !route_last_q : route_ready[1];
    pick_verdict    = !pick_route && |verdict_ready;
    pick_stored     = !pick_route && !pick_verdict && |stored_ready;
    pick_line       = pick_verdict ? !verdict_ready[0] : !stored_ready[0];
    pick_feed       = !pick_route && !pick_verdict && !pick_stored && |feed_ready;
    pick_feed_index = '0;
    for (int unsigned step = GFT_FEED_FEEDS; step >= 1; step--) begin
      logic [GFT_FEED_W-1:0] candidate;
      candidate = feed_last_q + GFT_FEED_W'(step);
      if (feed_ready[candidate]) pick_feed_index = candidate;
    end
  end

  always_comb begin
    select_event = '0;
    if (pick_route) begin
      select_event.valid      = 1'b1;
      select_event.kind       = DECIDE_EV_ROUTE;
      select_event.line       = pick_route_line;
      select_event.feed       = route_req_q[pick_route_line].feed;
      select_event.session_ok = route_req_q[pick_route_line].session_ok;
      select_event.pkt_kind   = route_req_q[pick_route_line].kind;
      select_event.seq        = route_req_q[pick_route_line].seq;
      select_event.count      = route_req_q[pick_route_line].count;
      select_event.length     = route_req_q[pick_route_line].length;
    end else if (pick_verdict) begin
      select_event.valid    = 1'b1;
      select_event.kind     = DECIDE_EV_VERDICT;
      select_event.line     = pick_line;
      select_event.feed     = route_rec_q[pick_line].feed;
      select_event.pkt_kind = route_rec_q[pick_line].pkt_kind;
      select_event.seq      = route_rec_q[pick_line].seq;
      select_event.seq_end  = route_rec_q[pick_line].seq_end;
      select_event.good     = route_rec_q[pick_line].good;
    end else if (pick_stored) begin
      select_event.valid   = 1'b1;
      select_event.kind    = DECIDE_EV_STORED;
      select_event.line    = pick_line;
      select_event.feed    = store_rec_q[pick_line][0].feed;
      select_event.seq     = store_rec_q[pick_line][0].seq;
      select_event.seq_end = store_rec_q[pick_line][0].seq_end;
      select_event.good    = 1'b1;
      select_event.head    = store_rec_q[pick_line][0].head;
      select_event.tail    = store_rec_q[pick_line][0].tail;
      select_event.cells   = store_rec_q[pick_line][0].cells;
    end else if (pick_feed) begin
      select_event.valid = 1'b1;
      select_event.feed  = pick_feed_index;
      if (host_ready[pick_feed_index]) begin
        select_event.kind = DECIDE_EV_HOST;
        select_event.cmd  = command_step(command_q[pick_feed_index]);
        select_event.seq  = command_value_q[pick_feed_index];
      end else if (lost_ready[pick_feed_index]) begin
        select_event.kind = DECIDE_EV_LOST;
      end else if (timer_ready[pick_feed_index]) begin
        select_event.kind = DECIDE_EV_TIMER;
      end else begin
        select_event.kind = DECIDE_EV_DELIVER;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      route_last_q <= 1'b0;
      feed_last_q  <= '0;
    end else begin
      if (pick_route) route_last_q <= pick_route_line;
      if (pick_feed) feed_last_q <= pick_feed_index;
    end
  end

  // Line events
  assign reply_grant = store_decide_alloc.valid && store_decide_alloc.grant;

  // A LEARN marks every packet of its feed that was routed to the store before
  // it, so that its stored pulse frees it whatever the feed has learned since.
  // The stored pulse in stage 3 is always the head of its line's store records.
  assign learn_applied = done_event.valid && done_event.kind == DECIDE_EV_HOST && !done_retry
      && done_event.cmd.free_storing;
  assign stored_before_learn = store_rec_q[done_event.line][0].before_learn;

  for (genvar line = 0; line < GFT_FEED_LINES; line++) begin : g_line
    logic picked;
    logic done_here;
    logic reply_here;

    assign picked = select_event.valid && select_event.line == line
        && (select_event.kind == DECIDE_EV_ROUTE || select_event.kind == DECIDE_EV_VERDICT
            || select_event.kind == DECIDE_EV_STORED);
    assign done_here = done_event.valid && done_event.line == line;
    assign reply_here = reply_context_q.valid && reply_context_q.line == line;

    // Route requests
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        route_pending_q[line] <= 1'b0;
      end else if (parse_decide_route_req[line].valid) begin
        route_pending_q[line] <= 1'b1;
      end else if (picked && select_event.kind == DECIDE_EV_ROUTE) begin
        route_pending_q[line] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (parse_decide_route_req[line].valid) route_req_q[line] <= parse_decide_route_req[line];
    end

    // Route records. The parser may ask for a packet's route before the
    // verdict of the packet ahead of it is taken, so each line keeps two
    // records, the older first. A cell answer belongs to the older record
    // still waiting for its route, and a verdict to the older one still
    // waiting for its verdict.
    decide_route_rec_t record_first;
    decide_route_rec_t record_second;
    decide_store_rec_t record_judged;

    assign record_shift[line] = verdict_direct[line]
        || (done_here && done_event.kind == DECIDE_EV_VERDICT);
    logic judged_first;

    assign judged_first = !route_rec_q[line].verdict;
    assign store_push[line] = parse_decide_verdict[line].valid && (judged_first
        ? route_rec_q[line].valid && route_rec_q[line].route == GFT_FEED_ROUTE_STORE
        : route_next_q[line].valid && route_next_q[line].route == GFT_FEED_ROUTE_STORE);

    always_comb begin
      record_judged = '0;
      record_judged.valid = 1'b1;
      record_judged.feed = judged_first ? route_rec_q[line].feed : route_next_q[line].feed;
      record_judged.seq = judged_first ? route_rec_q[line].seq : route_next_q[line].seq;
      record_judged.seq_end = judged_first ? route_rec_q[line].seq_end : route_next_q[line].seq_end;
      record_judged.before_learn = judged_first ? route_rec_q[line].before_learn
                                                : route_next_q[line].before_learn;
    end

    always_comb begin
      record_first  = route_rec_q[line];
      record_second = route_next_q[line];

      if (reply_here && route_rec_q[line].valid && !route_rec_q[line].final_route) begin
        record_first.final_route = 1'b1;
        record_first.route       = reply_grant ? GFT_FEED_ROUTE_STORE : GFT_FEED_ROUTE_DROP;
      end else if (reply_here) begin
        record_second.final_route = 1'b1;
        record_second.route       = reply_grant ? GFT_FEED_ROUTE_STORE : GFT_FEED_ROUTE_DROP;
      end

      if (parse_decide_verdict[line].valid && !route_rec_q[line].verdict) begin
        record_first.verdict = 1'b1;
        record_first.good    = parse_decide_verdict[line].good;
      end else if (parse_decide_verdict[line].valid) begin
        record_second.verdict = 1'b1;
        record_second.good    = parse_decide_verdict[line].good;
      end

      if (record_shift[line]) begin
        record_first        = record_second;
        record_second.valid = 1'b0;
      end

      if (record_valid && done_event.line == line) begin
        if (record_first.valid) begin
          record_second = record;
        end else begin
          record_first = record;
        end
      end

      if (learn_applied && record_first.feed == done_event.feed) record_first.before_learn = 1'b1;
      if (learn_applied && record_second.feed == done_event.feed) record_second.before_learn = 1'b1;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        route_rec_q[line]  <= '0;
        route_next_q[line] <= '0;
      end else begin
        route_rec_q[line]  <= record_first;
        route_next_q[line] <= record_second;
      end
    end

    // A verdict in the pipeline
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        verdict_busy_q[line] <= 1'b0;
      end else if (picked && select_event.kind == DECIDE_EV_VERDICT) begin
        verdict_busy_q[line] <= 1'b1;
      end else if (done_here && done_event.kind == DECIDE_EV_VERDICT) begin
        verdict_busy_q[line] <= 1'b0;
      end
    end

    // Store records, from a STORE verdict until its stored pulse is taken. A
    // pulse belongs to the oldest record still waiting for one, which may be
    // the record its verdict opens in the same cycle.
    decide_store_rec_t [DECIDE_STORE_RECORDS-1:0] store_next;

    assign store_pop[line] = stored_direct[line]
        || (done_here && done_event.kind == DECIDE_EV_STORED);

    always_comb begin
      logic marked;
      logic placed;

      store_next = store_rec_q[line];

      marked = 1'b0;
      for (int unsigned slot = 0; slot < DECIDE_STORE_RECORDS; slot++) begin
        if (store_decide_stored[line].valid && !marked && store_next[slot].valid
            && !store_next[slot].stored) begin
          store_next[slot].stored = 1'b1;
          store_next[slot].good   = store_decide_stored[line].good;
          store_next[slot].head   = store_decide_stored[line].head;
          store_next[slot].tail   = store_decide_stored[line].tail;
          store_next[slot].cells  = store_decide_stored[line].cells;
          marked                  = 1'b1;
        end
      end

      if (store_pop[line]) begin
        for (int unsigned slot = 0; slot + 1 < DECIDE_STORE_RECORDS; slot++) begin
          store_next[slot] = store_next[slot+1];
        end
        store_next[DECIDE_STORE_RECORDS-1].valid = 1'b0;
      end

      placed = 1'b0;
      for (int unsigned slot = 0; slot < DECIDE_STORE_RECORDS; slot++) begin
        if (store_push[line] && !placed && !store_next[slot].valid) begin
          store_next[slot] = record_judged;
          if (store_decide_stored[line].valid && !marked) begin
            store_next[slot].stored = 1'b1;
            store_next[slot].good   = store_decide_stored[line].good;
            store_next[slot].head   = store_decide_stored[line].head;
            store_next[slot].tail   = store_decide_stored[line].tail;
            store_next[slot].cells  = store_decide_stored[line].cells;
          end
          placed = 1'b1;
        end
      end

      for (int unsigned slot = 0; slot < DECIDE_STORE_RECORDS; slot++) begin
        if (learn_applied && store_next[slot].feed == done_event.feed) begin
          store_next[slot].before_learn = 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        store_rec_q[line]   <= '0;
        stored_busy_q[line] <= 1'b0;
      end else begin
        store_rec_q[line] <= store_next;
        if (picked && select_event.kind == DECIDE_EV_STORED) begin
          stored_busy_q[line] <= 1'b1;
        end else if (done_here && done_event.kind == DECIDE_EV_STORED) begin
          stored_busy_q[line] <= 1'b0;
        end
      end
    end

    // Route answers, from stage 3 or from the cell answer
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        decide_parse_route[line] <= '0;
      end else begin
        decide_parse_route[line].valid <= (answer_valid && done_event.line == line) || reply_here;
        decide_parse_route[line].route <= reply_here
            ? (reply_grant ? GFT_FEED_ROUTE_STORE : GFT_FEED_ROUTE_DROP) : answer_route;
      end
    end
  end

  // Cell request and answer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_store_alloc <= '0;
      alloc_context_q    <= '0;
      reply_context_q    <= '0;
    end else begin
      decide_store_alloc    <= alloc;
      alloc_context_q.valid <= alloc.valid;
      alloc_context_q.line  <= alloc.line;
      alloc_context_q.feed  <= alloc.feed;
      alloc_context_q.lose  <= alloc_lose;
      reply_context_q       <= alloc_context_q;
    end
  end

  // Feed events
  for (genvar feed = 0; feed < GFT_FEED_FEEDS; feed++) begin : g_feed
    logic done_here;
    logic command_take;

    assign done_here = done_event.valid && done_event.feed == GFT_FEED_W'(feed);
    assign command_take = regs_decide_cmd.valid && decide_regs_cmd_ready
        && regs_decide_cmd.feed == GFT_FEED_W'(feed) && regs_decide_cmd.cmd != GFT_FEED_CMD_NONE;

    // Every command is taken at once and merged into the feed's waiting
    // record. That record becomes the current one once the command before it
    // is done, so commands of one feed are applied in order and never wait
    // for the output unit at the port.
    logic            promote;
    decide_command_t waiting_base;

    assign promote = !command_pending_q[feed] && waiting_valid_q[feed];
    assign waiting_base = (waiting_valid_q[feed] && !promote) ? waiting_q[feed] : '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waiting_valid_q[feed] <= 1'b0;
        waiting_q[feed]       <= '0;
      end else if (promote || command_take) begin
        waiting_valid_q[feed] <= command_take;
        waiting_q[feed] <= command_take ? command_merge(waiting_base, regs_decide_cmd.cmd) : '0;
      end
    end

    always_ff @(posedge clk) begin
      if (command_take && (regs_decide_cmd.cmd == GFT_FEED_CMD_SET_EXPECTED
                           || !waiting_base.set_expected)) begin
        waiting_value_q[feed] <= regs_decide_cmd.value;
      end
    end

    // A command that flushes the output stays pending until the output unit
    // has stopped the feed's chain. After a DISABLE the rest of the record
    // then goes through the pipeline, with expected moved back to where the
    // feed's stream stopped unless a later SET_EXPECTED gives it.
    logic resume_here;
    logic flush_over;

    assign resume_here = out_decide_resume.valid && out_decide_resume.feed == GFT_FEED_W'(feed)
        && command_q[feed].resume;
    assign flush_over = command_flush_q[feed] && out_decide_flush_done[feed];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        command_pending_q[feed] <= 1'b0;
        command_flush_q[feed]   <= 1'b0;
        command_q[feed]         <= '0;
      end else if (promote) begin
        command_pending_q[feed] <= 1'b1;
        command_q[feed]         <= waiting_q[feed];
      end else if (done_here && done_event.kind == DECIDE_EV_HOST && !done_retry) begin
        command_pending_q[feed] <= host_flush;
        command_flush_q[feed]   <= host_flush;
      end else if (flush_over) begin
        command_pending_q[feed]      <= command_q[feed].resume;
        command_flush_q[feed]        <= 1'b0;
        command_q[feed].flush        <= 1'b0;
        command_q[feed].resume       <= 1'b0;
        command_q[feed].set_expected <= command_q[feed].set_expected || resume_here;
      end
    end

    always_ff @(posedge clk) begin
      if (promote) begin
        command_value_q[feed] <= waiting_value_q[feed];
      end else if (flush_over && resume_here && !command_q[feed].set_expected) begin
        command_value_q[feed] <= out_decide_resume.seq;
      end
    end

    // A refusal that only keeps the reserve declares nothing, because the
    // reserve is there for the packet that fills the gap. The mark ends with
    // its gap. A refusal answered in the cycle that gap ends was routed before
    // that decision, so the end wins.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lost_pending_q[feed] <= 1'b0;
      end else if (done_here && !done_retry
                   && (gap_ended || done_event.kind == DECIDE_EV_LOST)) begin
        lost_pending_q[feed] <= 1'b0;
      end else if (reply_context_q.valid && !reply_grant && reply_context_q.lose
                   && (store_decide_alloc.refuse_quota || store_decide_alloc.refuse_full)
                   && reply_context_q.feed == GFT_FEED_W'(feed)) begin
        lost_pending_q[feed] <= 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mismatch_q[feed] <= 1'b0;
      end else begin
        mismatch_q[feed] <= mismatch && done_here;
      end
    end

    // Readback. An ended feed still takes packets below the end until its
    // marker is sent.
    logic takes_packets;

    assign takes_packets = feed_view[feed].enabled
        && (!feed_view[feed].ended || feed_view[feed].end_due);

    always_comb begin
      decide_regs_state[feed]                 = '0;
      decide_regs_state[feed].mismatch        = mismatch_q[feed];
      decide_regs_state[feed].enabled         = takes_packets;
      decide_regs_state[feed].ended           = feed_view[feed].ended;
      decide_regs_state[feed].learning        = feed_view[feed].learning;
      decide_regs_state[feed].command_pending = command_pending_q[feed] || waiting_valid_q[feed];
      decide_regs_state[feed].in_flight       = feed_view[feed].in_flight;
      decide_regs_state[feed].front           = feed_view[feed].front_valid;
      decide_regs_state[feed].held            = feed_view[feed].held_valid;
      decide_regs_state[feed].standby         = feed_view[feed].standby_valid;
      decide_regs_state[feed].gap             = feed_view[feed].gap;
      decide_regs_state[feed].tries           = feed_view[feed].tries;
      decide_regs_state[feed].expected        = feed_view[feed].expected;
      decide_regs_state[feed].gap_end         = feed_view[feed].gap_end;
    end
  end

  assign decide_regs_cmd_ready = 1'b1;

  // Output commands
  gft_feed_decide_queue #(
      .WIDTH   ($bits(gft_feed_out_cmd_t)),
      .DEPTH   (DECIDE_OUT_DEPTH),
      .PUSH_MAX(DECIDE_OUT_PUSH)
  ) u_out_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_count(out_push_count),
      .push_data (out_push),
      .pop       (out_decide_cmd_ready),
      .head_valid(out_head_valid),
      .head_data (out_head),
      .level     (out_level)
  );

  always_comb begin
    decide_out_cmd = '0;
    if (out_head_valid) begin
      decide_out_cmd       = out_head;
      decide_out_cmd.valid = 1'b1;
    end
  end

  // Chain operations leave one a cycle
  gft_feed_decide_queue #(
      .WIDTH   ($bits(gft_feed_chain_t)),
      .DEPTH   (DECIDE_CHAIN_DEPTH),
      .PUSH_MAX(DECIDE_CHAIN_PUSH)
  ) u_chain_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_count(chain_push_count),
      .push_data (chain_push),
      .pop       (1'b1),
      .head_valid(chain_head_valid),
      .head_data (chain_head),
      .level     (chain_level)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_store_chain <= '0;
    end else if (chain_head_valid) begin
      decide_store_chain       <= chain_head;
      decide_store_chain.valid <= 1'b1;
    end else begin
      decide_store_chain <= '0;
    end
  end

  // A chain read must start two cycles after its last LINK, so a delivery
  // waits while a LINK is queued or on the port.
  assign chain_idle = !chain_head_valid
      && !(decide_store_chain.valid && decide_store_chain.op == GFT_FEED_CHAIN_LINK);

  // Requests
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_request <= '0;
    end else if (request.valid) begin
      decide_request <= request;
    end else if (request_decide_ready) begin
      decide_request.valid <= 1'b0;
    end
  end

  // Events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_regs_events <= '0;
    end else begin
      decide_regs_events <= pipe_events;
      decide_regs_events.decide_store <= reply_context_q.valid && reply_grant;
      decide_regs_events.decide_no_cells <= pipe_events.decide_no_cells
          || (reply_context_q.valid && !reply_grant);
    end
  end

endmodule
