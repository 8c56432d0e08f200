// Stream handshake, framing and decision timing assertions for gft_feed_host
module gft_feed_host_checker
  import gft_pkg::*;
  import gft_feed_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic store_host_init_done,

    input logic         [GFT_FEED_LINES-1:0] macrx_host_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the frame marks are checked
    input gft_rx_beat_t [GFT_FEED_LINES-1:0] macrx_host_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [GFT_FEED_LINES-1:0] parse_host_valid,

    input logic        host_rx_tvalid,
    input logic        host_rx_tready,
    input logic [63:0] host_rx_tdata,
    input logic [ 7:0] host_rx_tkeep,
    input logic        host_rx_tlast,
    input logic        host_rx_tuser,

    input logic        host_tx_tvalid,
    input logic        host_tx_tready,
    input logic [63:0] host_tx_tdata,
    input logic [ 7:0] host_tx_tkeep,
    input logic        host_tx_tlast,
    input logic        host_tx_tuser,

    input logic                 [GFT_FEED_LINES-1:0] host_tx_valid,
    input gft_feed_frame_word_t [GFT_FEED_LINES-1:0] host_tx_word,
    input logic                 [GFT_FEED_LINES-1:0] tx_host_ready,

    /* verilator lint_off UNUSEDSIGNAL */
    // Only this unit's own event fields are checked
    input gft_feed_line_events_t [GFT_FEED_LINES-1:0] host_regs_line_events,
    input gft_feed_events_t                           host_regs_events
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned DECISION_WAIT = 4;
  localparam int unsigned COUNT_W = 4;

  gft_feed_line_events_t own_line_events;
  gft_feed_events_t      own_events;

  always_comb begin
    own_line_events = '0;
    own_line_events.host_rx_drop = 1'b1;
    own_events = '0;
    own_events.host_tx_drop = 1'b1;
  end

  function automatic logic keep_ok(input logic [7:0] keep, input logic last);
    return last ? ((keep & (keep + 8'd1)) == '0) : (keep == 8'hff);
  endfunction

  // Host side of the streams
  a_tx_source_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_tx_tvalid && !host_tx_tready |=> host_tx_tvalid
      && $stable(
      {host_tx_tdata, host_tx_tkeep, host_tx_tlast, host_tx_tuser}
  ))
  else $error("host frame word dropped or changed before tready");

  a_tx_source_keep :
  assert property (@(posedge clk) disable iff (!rst_n) host_tx_tvalid |-> keep_ok(
      host_tx_tkeep, host_tx_tlast
  ))
  else $error("host frame word with keep %h, last %b", host_tx_tkeep, host_tx_tlast);

  // Receive stream
  a_rx_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_rx_tvalid && !host_rx_tready |=> host_rx_tvalid
      && $stable(
      {host_rx_tdata, host_rx_tkeep, host_rx_tlast, host_rx_tuser}
  ))
  else $error("received frame word dropped or changed before tready");

  a_rx_keep :
  assert property (@(posedge clk) disable iff (!rst_n) host_rx_tvalid |-> keep_ok(
      host_rx_tkeep, host_rx_tlast
  ))
  else $error("received frame word with keep %h, last %b", host_rx_tkeep, host_rx_tlast);

  logic rx_open;
  logic rx_open_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_open <= 1'b0;
      rx_open_line <= 1'b0;
    end else if (host_rx_tvalid && host_rx_tready) begin
      rx_open <= !host_rx_tlast;
      rx_open_line <= host_rx_tuser;
    end
  end

  a_rx_line_whole_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_rx_tvalid && rx_open |-> host_rx_tuser == rx_open_line)
  else $error("received frames of the two lines interleaved");

  // Transmit side
  a_tx_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) host_tx_tready |-> store_host_init_done)
  else $error("host frame taken before the store sweep ended");

  for (genvar line = 0; line < GFT_FEED_LINES; line++) begin : g_line
    a_tx_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        host_tx_valid[line] && !tx_host_ready[line] |=> host_tx_valid[line]
        && $stable(
        host_tx_word[line]
    ))
    else $error("line %0d: frame word dropped or changed before ready", line);

    a_tx_no_bubble :
    assert property (@(posedge clk) disable iff (!rst_n)
        host_tx_valid[line] && tx_host_ready[line] && !host_tx_word[line].last
        |=> host_tx_valid[line])
    else $error("line %0d: frame offered with a gap between its words", line);

    a_tx_keep :
    assert property (@(posedge clk) disable iff (!rst_n) host_tx_valid[line] |-> keep_ok(
        host_tx_word[line].keep, host_tx_word[line].last
    ) && host_tx_word[line].keep != '0)
    else $error("line %0d: frame word with keep %h", line, host_tx_word[line].keep);

    // Parser decisions: one per frame, never ahead of its last beat and at
    // most DECISION_WAIT cycles behind it
    logic                     eof;
    logic [DECISION_WAIT-2:0] eof_history;
    logic [      COUNT_W-1:0] outstanding;
    logic [      COUNT_W-1:0] outstanding_after;
    logic [      COUNT_W-1:0] recent;

    assign eof = macrx_host_valid[line] && macrx_host_beat[line].eof;
    assign outstanding_after = outstanding + COUNT_W'(eof) - COUNT_W'(parse_host_valid[line]);

    always_comb begin
      recent = COUNT_W'(eof);
      for (int age = 0; age < DECISION_WAIT - 1; age++) begin
        recent = recent + COUNT_W'(eof_history[age]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        eof_history <= '0;
        outstanding <= '0;
      end else begin
        eof_history <= {eof_history[DECISION_WAIT-3:0], eof};
        outstanding <= outstanding_after;
      end
    end

    a_decision_after_frame :
    assert property (@(posedge clk) disable iff (!rst_n) !outstanding_after[COUNT_W-1])
    else $error("line %0d: keep decision without a frame", line);

    a_decision_in_time :
    assert property (@(posedge clk) disable iff (!rst_n)
        outstanding_after[COUNT_W-1] || outstanding_after <= recent)
    else $error("line %0d: keep decision later than %0d cycles", line, DECISION_WAIT);

    a_line_events_own :
    assert property (@(posedge clk) disable iff (!rst_n)
        (host_regs_line_events[line] & ~own_line_events) == '0)
    else $error("line %0d: event other than host_rx_drop", line);
  end

  a_events_own :
  assert property (@(posedge clk) disable iff (!rst_n) (host_regs_events & ~own_events) == '0)
  else $error("event other than host_tx_drop");

endmodule

bind gft_feed_host gft_feed_host_checker u_host_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .store_host_init_done (store_host_init_done),
    .macrx_host_valid     (macrx_host_valid),
    .macrx_host_beat      (macrx_host_beat),
    .parse_host_valid     (parse_host_valid),
    .host_rx_tvalid       (host_rx_tvalid),
    .host_rx_tready       (host_rx_tready),
    .host_rx_tdata        (host_rx_tdata),
    .host_rx_tkeep        (host_rx_tkeep),
    .host_rx_tlast        (host_rx_tlast),
    .host_rx_tuser        (host_rx_tuser),
    .host_tx_tvalid       (host_tx_tvalid),
    .host_tx_tready       (host_tx_tready),
    .host_tx_tdata        (host_tx_tdata),
    .host_tx_tkeep        (host_tx_tkeep),
    .host_tx_tlast        (host_tx_tlast),
    .host_tx_tuser        (host_tx_tuser),
    .host_tx_valid        (host_tx_valid),
    .host_tx_word         (host_tx_word),
    .tx_host_ready        (tx_host_ready),
    .host_regs_line_events(host_regs_line_events),
    .host_regs_events     (host_regs_events)
);
