// Handshake and line choice assertions for gft_feed_request
module gft_feed_request_checker
  import gft_pkg::*;
  import gft_feed_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the fault bits and the request line are checked
    input gft_feed_cfg_t                             regs_request_cfg,
    input gft_link_t            [GFT_FEED_LINES-1:0] pcsrx_request_link,
    input gft_feed_request_t                         decide_request,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                      request_decide_ready,
    input logic                 [GFT_FEED_LINES-1:0] request_tx_valid,
    input gft_feed_frame_word_t [GFT_FEED_LINES-1:0] request_tx_word,
    input logic                 [GFT_FEED_LINES-1:0] tx_request_ready,
    input logic                 [               1:0] phase,
    input logic                                      held_line
);

  localparam logic [1:0] PHASE_IDLE = 2'd0;

  logic                      accept;
  logic [GFT_FEED_LINES-1:0] clear;
  logic                      expected_line;

  assign accept = decide_request.valid && request_decide_ready;

  // The attempt's line unless it is in fault and the other line is clear
  always_comb begin
    for (int unsigned line = 0; line < GFT_FEED_LINES; line++) begin
      clear[line] = !pcsrx_request_link[line].local_fault && !pcsrx_request_link[line].remote_fault;
    end
    expected_line = regs_request_cfg.request_line ^ decide_request.attempt[0];
    if (!clear[expected_line] && clear[!expected_line]) begin
      expected_line = !expected_line;
    end
  end

  a_line_choice :
  assert property (@(posedge clk) disable iff (!rst_n) accept |=> held_line == $past(expected_line))
  else $error("gft_feed_request: request sent to line %0d", held_line);

  a_ready_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) request_decide_ready |-> phase == PHASE_IDLE)
  else $error("gft_feed_request: request taken while a frame is under way");

  a_one_line :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(request_tx_valid))
  else $error("gft_feed_request: frame offered to both lines");

  a_no_offer_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) phase == PHASE_IDLE |-> request_tx_valid == '0)
  else $error("gft_feed_request: word offered with no request held");

  for (genvar line = 0; line < GFT_FEED_LINES; line++) begin : g_line
    a_word_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
      request_tx_valid[line] && !tx_request_ready[line]
      |=> request_tx_valid[line] && $stable(
        request_tx_word[line]
    ))
    else $error("gft_feed_request: word on line %0d withdrawn before it was taken", line);

    c_line_away_from_fault :
    cover property (@(posedge clk) disable iff (!rst_n)
      accept && expected_line == line && !clear[!line]);
  end

endmodule

bind gft_feed_request gft_feed_request_checker u_feed_request_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .regs_request_cfg    (regs_request_cfg),
    .pcsrx_request_link  (pcsrx_request_link),
    .decide_request      (decide_request),
    .request_decide_ready(request_decide_ready),
    .request_tx_valid    (request_tx_valid),
    .request_tx_word     (request_tx_word),
    .tx_request_ready    (tx_request_ready),
    .phase               (phase),
    .held_line           (held.line)
);
