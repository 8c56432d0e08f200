// Decision unit: pending events and stage 0, the pipeline with the feed
// table, and the gap timers. Every decision of the feed handler is made here.
module gft_feed_decide
  import gft_feed_pkg::*;
  import gft_feed_decide_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input gft_feed_cfg_t regs_decide_cfg,
    input logic          store_decide_init_done,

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
    output gft_feed_out_cmd_t    decide_out_cmd,
    input  logic                 out_decide_cmd_ready,
    input  gft_feed_out_status_t out_decide_status,

    output gft_feed_flush_t                       decide_out_flush,
    input  logic             [GFT_FEED_FEEDS-1:0] out_decide_flush_done,
    input  gft_feed_resume_t                      out_decide_resume,

    // Requests
    output gft_feed_request_t decide_request,
    input  logic              request_decide_ready,

    // Registers
    input  gft_feed_host_cmd_t                      regs_decide_cmd,
    output logic                                    decide_regs_cmd_ready,
    output gft_feed_state_t    [GFT_FEED_FEEDS-1:0] decide_regs_state,
    output gft_feed_events_t                        decide_regs_events
);

  // Stage 0 and its view of the pipeline
  decide_event_t                                         select_event;
  logic                [             GFT_FEED_FEEDS-1:0] feed_busy_early;
  logic                [             GFT_FEED_FEEDS-1:0] feed_busy;
  decide_view_t        [             GFT_FEED_FEEDS-1:0] feed_view;
  logic                [         DECIDE_OUT_LEVEL_W-1:0] out_reserved;
  logic                [       DECIDE_CHAIN_LEVEL_W-1:0] chain_reserved;
  logic                                                  timer_in_pipe;
  logic                [             GFT_FEED_FEEDS-1:0] timer_zero;
  logic                [             GFT_FEED_FEEDS-1:0] timer_run;
  logic                [         DECIDE_OUT_LEVEL_W-1:0] out_level;
  logic                                                  chain_idle;

  // Stage 3 results
  decide_event_t                                         done_event;
  logic                                                  done_retry;
  logic                                                  answer_valid;
  gft_feed_route_e                                       answer_route;
  logic                                                  record_valid;
  decide_route_rec_t                                     record;
  gft_feed_alloc_req_t                                   alloc;
  logic                                                  alloc_lose;
  logic                [  $clog2(DECIDE_OUT_PUSH+1)-1:0] out_push_count;
  gft_feed_out_cmd_t   [            DECIDE_OUT_PUSH-1:0] out_push;
  logic                [$clog2(DECIDE_CHAIN_PUSH+1)-1:0] chain_push_count;
  gft_feed_chain_t     [          DECIDE_CHAIN_PUSH-1:0] chain_push;
  gft_feed_request_t                                     request;
  logic                                                  timer_load;
  logic                [           GFT_FEED_TIMER_W-1:0] timer_load_value;
  logic                                                  mismatch;
  logic                                                  gap_ended;
  logic                                                  stored_before_learn;
  gft_feed_events_t                                      pipe_events;
  logic                                                  host_flush;

  // Pending events, stage 0, queues and output registers
  gft_feed_decide_events u_events (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .parse_decide_route_req(parse_decide_route_req),
      .decide_parse_route    (decide_parse_route),
      .parse_decide_verdict  (parse_decide_verdict),
      .decide_store_alloc    (decide_store_alloc),
      .store_decide_alloc    (store_decide_alloc),
      .store_decide_stored   (store_decide_stored),
      .decide_store_chain    (decide_store_chain),
      .decide_out_cmd        (decide_out_cmd),
      .out_decide_cmd_ready  (out_decide_cmd_ready),
      .out_decide_flush_done (out_decide_flush_done),
      .out_decide_resume     (out_decide_resume),
      .decide_request        (decide_request),
      .request_decide_ready  (request_decide_ready),
      .regs_decide_cmd       (regs_decide_cmd),
      .decide_regs_cmd_ready (decide_regs_cmd_ready),
      .decide_regs_state     (decide_regs_state),
      .decide_regs_events    (decide_regs_events),
      .select_event          (select_event),
      .feed_busy_early       (feed_busy_early),
      .feed_busy             (feed_busy),
      .feed_view             (feed_view),
      .out_reserved          (out_reserved),
      .chain_reserved        (chain_reserved),
      .timer_in_pipe         (timer_in_pipe),
      .timer_zero            (timer_zero),
      .timer_run             (timer_run),
      .out_level             (out_level),
      .chain_idle            (chain_idle),
      .done_event            (done_event),
      .done_retry            (done_retry),
      .answer_valid          (answer_valid),
      .answer_route          (answer_route),
      .record_valid          (record_valid),
      .record                (record),
      .alloc                 (alloc),
      .alloc_lose            (alloc_lose),
      .out_push_count        (out_push_count),
      .out_push              (out_push),
      .chain_push_count      (chain_push_count),
      .chain_push            (chain_push),
      .request               (request),
      .mismatch              (mismatch),
      .gap_ended             (gap_ended),
      .host_flush            (host_flush),
      .stored_before_learn   (stored_before_learn),
      .pipe_events           (pipe_events)
  );

  // Pipeline and feed table
  gft_feed_decide_pipe u_pipe (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_decide_cfg       (regs_decide_cfg),
      .store_decide_init_done(store_decide_init_done),
      .select_event          (select_event),
      .feed_busy_early       (feed_busy_early),
      .feed_busy             (feed_busy),
      .feed_view             (feed_view),
      .out_reserved          (out_reserved),
      .chain_reserved        (chain_reserved),
      .timer_in_pipe         (timer_in_pipe),
      .timer_zero            (timer_zero),
      .out_decide_status     (out_decide_status),
      .out_level             (out_level),
      .chain_idle            (chain_idle),
      .decide_out_cmd        (decide_out_cmd),
      .out_decide_cmd_ready  (out_decide_cmd_ready),
      .host_flush            (host_flush),
      .decide_out_flush      (decide_out_flush),
      .done_event            (done_event),
      .done_retry            (done_retry),
      .answer_valid          (answer_valid),
      .answer_route          (answer_route),
      .record_valid          (record_valid),
      .record                (record),
      .alloc                 (alloc),
      .alloc_lose            (alloc_lose),
      .out_push_count        (out_push_count),
      .out_push              (out_push),
      .chain_push_count      (chain_push_count),
      .chain_push            (chain_push),
      .request               (request),
      .timer_load            (timer_load),
      .timer_load_value      (timer_load_value),
      .mismatch              (mismatch),
      .gap_ended             (gap_ended),
      .stored_before_learn   (stored_before_learn),
      .events                (pipe_events)
  );

  // Tick and gap timers
  gft_feed_decide_timers u_timers (
      .clk        (clk),
      .rst_n      (rst_n),
      .tick_period(regs_decide_cfg.tick_period),
      .timer_run  (timer_run),
      .load_valid (timer_load),
      .load_feed  (done_event.feed),
      .load_value (timer_load_value),
      .timer_zero (timer_zero)
  );

endmodule
