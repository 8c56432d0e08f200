// Handshake, ordering and delay FIFO assertions for gft_feed_parse
module gft_feed_parse_checker
  import gft_pkg::*;
  import gft_feed_pkg::*;
(
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    // Only some fields of the beats, words and requests are checked
    input logic                macrx_parse_valid,
    input gft_rx_beat_t        macrx_parse_beat,
    input gft_feed_route_req_t parse_decide_route_req,
    input gft_feed_route_t     decide_parse_route,
    input gft_feed_verdict_t   parse_decide_verdict,
    input logic                parse_out_valid,
    input gft_feed_word_t      parse_out_word,
    input logic                parse_store_valid,
    input gft_feed_word_t      parse_store_word,
    input logic                parse_host_valid,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic       in_frame_q,
    input logic       take,
    input logic       request_now,
    input logic       low_push,
    input logic       spill_q,
    input logic       packet_drop,
    input logic       pending_q,
    input logic [4:0] write_q,
    input logic [4:0] read_q,
    input logic [4:0] visible_q,
    input logic       verdict_short_q
);

  localparam int unsigned DEPTH = 16;
  localparam int unsigned ROUTE_WAIT_MAX = 12;
  localparam int unsigned ROUTES = 4;
  localparam int unsigned HOST_WAIT_MAX = 4;
  localparam int unsigned STAMP_W = 8;

  logic [4:0] level;
  logic [4:0] visible_level;

  assign level = write_q - read_q;
  assign visible_level = visible_q - read_q;

  // Outstanding route requests, with the cycle each was raised
  logic [STAMP_W-1:0] now_q;
  logic [STAMP_W-1:0] stamp_q       [ROUTES];
  logic [        1:0] stamp_head_q;
  logic [        1:0] stamp_tail_q;
  logic [        2:0] outstanding_q;
  logic [        3:0] unjudged_q;
  logic               requested_q;
  logic               out_open_q;
  logic               store_open_q;
  logic [        2:0] ends_q;
  logic [STAMP_W-1:0] oldest_age;

  assign oldest_age = now_q - stamp_q[stamp_head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q         <= '0;
      stamp_head_q  <= '0;
      stamp_tail_q  <= '0;
      outstanding_q <= '0;
      unjudged_q    <= '0;
      requested_q   <= 1'b0;
      out_open_q    <= 1'b0;
      store_open_q  <= 1'b0;
      ends_q        <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      if (parse_decide_route_req.valid) begin
        stamp_tail_q <= stamp_tail_q + 1'b1;
      end
      if (decide_parse_route.valid) begin
        stamp_head_q <= stamp_head_q + 1'b1;
      end
      outstanding_q <= outstanding_q + 3'(parse_decide_route_req.valid)
                       - 3'(decide_parse_route.valid);
      unjudged_q <= unjudged_q + 4'(parse_decide_route_req.valid) - 4'(parse_decide_verdict.valid);
      if (take && macrx_parse_beat.sof) begin
        requested_q <= request_now;
      end else if (request_now) begin
        requested_q <= 1'b1;
      end
      if (parse_out_valid) begin
        out_open_q <= !parse_out_word.eop;
      end
      if (parse_store_valid) begin
        store_open_q <= !parse_store_word.eop;
      end
      ends_q <= ends_q + 3'(macrx_parse_valid && macrx_parse_beat.eof) - 3'(parse_host_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (parse_decide_route_req.valid) begin
      stamp_q[stamp_tail_q] <= now_q;
    end
  end

  // Input framing, as the MAC gives it
  a_sof_outside_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    macrx_parse_valid && macrx_parse_beat.sof |-> !in_frame_q)
  else $error("gft_feed_parse: sof inside a frame");

  // Route requests and answers
  a_one_request_per_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    request_now |-> !(requested_q && !(take && macrx_parse_beat.sof)))
  else $error("gft_feed_parse: second route request in one frame");

  a_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) decide_parse_route.valid |-> outstanding_q != '0)
  else $error("gft_feed_parse: route answer without a request");

  a_answer_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    outstanding_q != '0 |-> oldest_age <= STAMP_W'(ROUTE_WAIT_MAX))
  else $error("gft_feed_parse: route answer %0d cycles after its request", oldest_age);

  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_q <= 3'(ROUTES))
  else $error("gft_feed_parse: %0d route requests outstanding", outstanding_q);

  // Verdicts and words
  a_verdict_expected :
  assert property (@(posedge clk) disable iff (!rst_n) parse_decide_verdict.valid |-> unjudged_q != '0)
  else $error("gft_feed_parse: verdict without a route request");

  a_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(parse_out_valid && parse_store_valid))
  else $error("gft_feed_parse: word on both ports");

  a_out_framing :
  assert property (@(posedge clk) disable iff (!rst_n)
    parse_out_valid |-> parse_out_word.sop == !out_open_q && !(parse_out_word.sop && parse_out_word.eop))
  else
    $error(
        "gft_feed_parse: out word sop %0d with a packet open %0d", parse_out_word.sop, out_open_q
    );

  a_store_framing :
  assert property (@(posedge clk) disable iff (!rst_n)
    parse_store_valid |-> parse_store_word.sop == !store_open_q
                          && !(parse_store_word.sop && parse_store_word.eop))
  else
    $error(
        "gft_feed_parse: store word sop %0d with a packet open %0d",
        parse_store_word.sop,
        store_open_q
    );

  a_out_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
    parse_out_valid && parse_out_word.eop |-> parse_decide_verdict.valid
                                              && parse_decide_verdict.good == parse_out_word.good)
  else $error("gft_feed_parse: out eop without its verdict");

  a_store_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
    parse_store_valid && parse_store_word.eop |-> parse_decide_verdict.valid
                                                  && parse_decide_verdict.good == parse_store_word.good)
  else $error("gft_feed_parse: store eop without its verdict");

  a_good_only_at_eop :
  assert property (@(posedge clk) disable iff (!rst_n)
    (parse_out_valid && !parse_out_word.eop |-> !parse_out_word.good)
    and (parse_store_valid && !parse_store_word.eop |-> !parse_store_word.good))
  else $error("gft_feed_parse: good set on a word before the eop");

  // Delay FIFO
  a_delay_level :
  assert property (@(posedge clk) disable iff (!rst_n) level <= 5'(DEPTH) && visible_level <= level)
  else $error("gft_feed_parse: delay FIFO level %0d, visible %0d", level, visible_level);

  a_delay_push_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    (low_push || spill_q) && !(packet_drop && pending_q) |-> level < 5'(DEPTH))
  else $error("gft_feed_parse: word pushed into a full delay FIFO");

  a_one_push :
  assert property (@(posedge clk) disable iff (!rst_n) !(low_push && spill_q))
  else $error("gft_feed_parse: aligned word and spilled word in one cycle");

  // Host decisions
  a_host_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) parse_host_valid |-> ends_q != '0)
  else $error("gft_feed_parse: host decision without a frame end");

  a_host_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    macrx_parse_valid && macrx_parse_beat.eof |-> ##[1:HOST_WAIT_MAX] parse_host_valid)
  else $error("gft_feed_parse: no host decision within %0d cycles of a frame end", HOST_WAIT_MAX);

  // Cover points
  c_answer_bypass :
  cover property (@(posedge clk) disable iff (!rst_n)
    decide_parse_route.valid && outstanding_q == 3'd1 && parse_out_valid);

  c_rollback :
  cover property (@(posedge clk) disable iff (!rst_n) packet_drop && pending_q);

  c_spill :
  cover property (@(posedge clk) disable iff (!rst_n) spill_q);

  c_short_packet :
  cover property (@(posedge clk) disable iff (!rst_n) parse_decide_verdict.valid && verdict_short_q);

  c_delay_deep :
  cover property (@(posedge clk) disable iff (!rst_n) level >= 5'(DEPTH - 2));

  c_two_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n) outstanding_q >= 3'd2);

endmodule

bind gft_feed_parse gft_feed_parse_checker u_parse_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .macrx_parse_valid     (macrx_parse_valid),
    .macrx_parse_beat      (macrx_parse_beat),
    .parse_decide_route_req(parse_decide_route_req),
    .decide_parse_route    (decide_parse_route),
    .parse_decide_verdict  (parse_decide_verdict),
    .parse_out_valid       (parse_out_valid),
    .parse_out_word        (parse_out_word),
    .parse_store_valid     (parse_store_valid),
    .parse_store_word      (parse_store_word),
    .parse_host_valid      (parse_host_valid),
    .in_frame_q            (in_frame_q),
    .take                  (take),
    .request_now           (request_now),
    .low_push              (low_push),
    .spill_q               (spill_q),
    .packet_drop           (reject_now),
    .pending_q             (u_delay.pending_q),
    .write_q               (u_delay.write_q),
    .read_q                (u_delay.read_q),
    .visible_q             (u_delay.visible_q),
    .verdict_short_q       (verdict_short_q)
);
