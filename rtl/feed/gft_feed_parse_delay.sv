// Delay FIFO of one line: payload words wait here for their route and verdict.
// The words of a packet whose route request is still open are written but
// kept out of sight of the reader, so a rejected packet is taken back by
// moving the write pointer to its first word. The reader sends a packet at
// one word per cycle once its route is known, and holds the last word until
// the packet's verdict is in.
module gft_feed_parse_delay
  import gft_feed_pkg::*;
#(
    parameter int unsigned DEPTH  = 16,
    parameter int unsigned ROUTES = 4
) (
    input logic clk,
    input logic rst_n,

    // Words from the aligner
    input logic           word_push,
    input gft_feed_word_t word_in,
    input logic           packet_accept,
    input logic           packet_drop,

    // Route answers and verdicts, both in packet order
    input gft_feed_route_t decide_parse_route,
    input logic            verdict_push,
    input logic            verdict_good,

    output logic              parse_out_valid,
    output gft_feed_word_t    parse_out_word,
    output logic              parse_store_valid,
    output gft_feed_word_t    parse_store_word,
    output gft_feed_verdict_t parse_decide_verdict
);

  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned POINTER_W = INDEX_W + 1;
  localparam int unsigned ROUTE_W = $bits(gft_feed_route_e);

  // Storage and pointers
  gft_feed_word_t                 memory       [DEPTH];
  logic           [POINTER_W-1:0] write_q;
  logic           [POINTER_W-1:0] read_q;
  logic           [POINTER_W-1:0] visible_q;
  logic           [POINTER_W-1:0] start_q;
  logic                           pending_q;
  logic           [POINTER_W-1:0] write_next;
  logic                           pending_next;

  always_comb begin
    write_next = write_q + POINTER_W'(word_push);
    if (packet_drop && pending_q) begin
      write_next = start_q;
    end

    pending_next = pending_q;
    if (packet_drop || packet_accept) begin
      pending_next = 1'b0;
    end else if (word_push && word_in.sop) begin
      pending_next = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q   <= '0;
      visible_q <= '0;
      start_q   <= '0;
      pending_q <= 1'b0;
    end else begin
      write_q   <= write_next;
      pending_q <= pending_next;
      if (!pending_next) begin
        visible_q <= write_next;
      end
      if (word_push && word_in.sop) begin
        start_q <= write_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (word_push) begin
      memory[write_q[INDEX_W-1:0]] <= word_in;
    end
  end

  // Route answers that came before their packet reached the head
  logic                               route_empty;
  logic            [     ROUTE_W-1:0] route_head;
  logic                               route_take;
  logic                               route_bypass;
  logic                               route_ready;
  gft_feed_route_e                    route_now;
  logic                               unused_route_full;
  logic            [$clog2(ROUTES):0] unused_route_level;

  assign route_ready  = !route_empty || decide_parse_route.valid;
  assign route_bypass = route_take && route_empty;
  assign route_now    = route_empty ? decide_parse_route.route : gft_feed_route_e'(route_head);

  gft_fifo #(
      .WIDTH(ROUTE_W),
      .DEPTH(ROUTES)
  ) u_routes (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (decide_parse_route.valid && !route_bypass),
      .push_data(decide_parse_route.route),
      .full     (unused_route_full),
      .pop      (route_take && !route_empty),
      .pop_data (route_head),
      .empty    (route_empty),
      .level    (unused_route_level)
  );

  // Verdicts of packets whose last word has not left
  logic verdict_empty;
  logic verdict_head;
  logic verdict_take;
  logic unused_verdict_full;
  logic [$clog2(ROUTES):0] unused_verdict_level;

  gft_fifo #(
      .WIDTH(1),
      .DEPTH(ROUTES)
  ) u_verdicts (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (verdict_push),
      .push_data(verdict_good),
      .full     (unused_verdict_full),
      .pop      (verdict_take),
      .pop_data (verdict_head),
      .empty    (verdict_empty),
      .level    (unused_verdict_level)
  );

  // Reader
  gft_feed_word_t  head;
  logic            available;
  logic            pop;
  gft_feed_route_e route_current;
  gft_feed_route_e route_q;

  assign head = memory[read_q[INDEX_W-1:0]];
  assign available = visible_q != read_q;
  assign pop = available && (!head.sop || route_ready) && (!head.eop || !verdict_empty);
  assign route_take = pop && head.sop;
  assign verdict_take = pop && head.eop;
  assign route_current = head.sop ? route_now : route_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q  <= '0;
      route_q <= GFT_FEED_ROUTE_DROP;
    end else if (pop) begin
      read_q  <= read_q + 1'b1;
      route_q <= route_current;
    end
  end

  // Outputs
  gft_feed_word_t word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parse_out_valid      <= 1'b0;
      parse_store_valid    <= 1'b0;
      parse_decide_verdict <= '0;
    end else begin
      parse_out_valid            <= pop && route_current == GFT_FEED_ROUTE_CUT;
      parse_store_valid          <= pop && route_current == GFT_FEED_ROUTE_STORE;
      parse_decide_verdict.valid <= verdict_take;
      parse_decide_verdict.good  <= verdict_take && verdict_head;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      word_q      <= head;
      word_q.good <= head.eop && verdict_head;
    end
  end

  assign parse_out_word   = word_q;
  assign parse_store_word = word_q;

endmodule
