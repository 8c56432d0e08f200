// Source handshake, block order and gap assertions for gft_feed_tx
module gft_feed_tx_checker
  import gft_pkg::*;
  import gft_feed_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         store_tx_init_done,
    input logic                         load,
    input logic                         fault,
    input logic                         request_tx_valid,
    input gft_feed_frame_word_t         request_tx_word,
    input logic                         tx_request_ready,
    input logic                         host_tx_valid,
    input gft_feed_frame_word_t         host_tx_word,
    input logic                         tx_host_ready,
    input logic                  [ 1:0] frame_state,
    input logic                  [ 2:0] action,
    input logic                         padding,
    input logic                         tail_pending,
    input logic                         fetch_empty,
    input logic                  [ 3:0] word_index,
    input logic                  [ 1:0] idles_owed,
    input logic                  [31:0] crc,
    input gft_xgmii_t                   xgmii,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the transmit events are this unit's
    input gft_feed_line_events_t        tx_regs_events
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Values of the unit's private enums
  localparam logic [1:0] FRAME_NONE = 2'd0;
  localparam logic [1:0] FRAME_SEND = 2'd2;
  localparam logic [1:0] FRAME_FLUSH = 2'd3;
  localparam logic [2:0] SEND_IDLE = 3'd0;
  localparam logic [2:0] SEND_START = 3'd1;

  localparam int unsigned GAP_MIN = 12;
  localparam int unsigned GAP_W = 5;
  localparam logic [GAP_W-1:0] GAP_SATURATED = 5'd16;

  // Source handshakes. Valid and the word hold until taken.
  a_one_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !(tx_request_ready && tx_host_ready))
  else $error("gft_feed_tx: both sources ready");

  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    !store_tx_init_done |-> !tx_request_ready && !tx_host_ready)
  else $error("gft_feed_tx: source ready before the initialization sweep ended");

  a_request_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    request_tx_valid && !tx_request_ready |=> request_tx_valid && $stable(
      request_tx_word
  ))
  else $error("gft_feed_tx: request word withdrawn before it was taken");

  a_host_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_tx_valid && !tx_host_ready |=> host_tx_valid && $stable(
      host_tx_word
  ))
  else $error("gft_feed_tx: host word withdrawn before it was taken");

  // Once a frame has started, its source must keep up with every load
  a_word_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    load && frame_state == FRAME_SEND && !tail_pending && !padding |-> !fetch_empty)
  else $error("gft_feed_tx: frame word missing at a load");

  a_no_start_in_fault :
  assert property (@(posedge clk) disable iff (!rst_n) load && action == SEND_START |-> !fault)
  else $error("gft_feed_tx: frame started during a link fault");

  a_mac_state_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !load |=> $stable(
      {word_index, padding, crc, idles_owed, tail_pending}
  ))
  else $error("gft_feed_tx: framing state moved without a load");

  a_idle_between_frames :
  assert property (@(posedge clk) disable iff (!rst_n)
    !tail_pending && (frame_state == FRAME_NONE || frame_state == FRAME_FLUSH)
    |-> action == SEND_IDLE)
  else $error("gft_feed_tx: frame block sent between frames");

  // Gap from each terminate character to the next start, counted on the
  // words loaded into the PCS
  logic [GAP_W-1:0] gap;
  logic [GAP_W-1:0] gap_next;
  logic             start_word;

  always_comb begin
    start_word = xgmii.ctrl[0] && xgmii.data[7:0] == GFT_CHAR_START;
    gap_next   = gap >= GAP_SATURATED - 5'd8 ? GAP_SATURATED : gap + 5'd8;
    for (int unsigned i = 0; i < 8; i++) begin
      if (xgmii.ctrl[i] && xgmii.data[8*i+:8] == GFT_CHAR_TERM) gap_next = GAP_W'(8 - i);
    end
    if (xgmii.ctrl == 8'h00) gap_next = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap <= GAP_SATURATED;
    end else if (load) begin
      gap <= start_word ? '0 : gap_next;
    end
  end

  a_gap :
  assert property (@(posedge clk) disable iff (!rst_n) load && start_word |-> 32'(gap) >= GAP_MIN)
  else $error("gft_feed_tx: start after a gap of %0d bytes", gap);

  // Events
  a_one_frame_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(tx_regs_events.tx_request_frame && tx_regs_events.tx_host_frame))
  else $error("gft_feed_tx: request and host frame ended in one cycle");

  c_flush :
  cover property (@(posedge clk) disable iff (!rst_n) tx_regs_events.tx_fault_flush);

  c_both_waiting :
  cover property (@(posedge clk) disable iff (!rst_n)
    frame_state == FRAME_NONE && store_tx_init_done && request_tx_valid && host_tx_valid);

  c_padding :
  cover property (@(posedge clk) disable iff (!rst_n) load && padding);

  c_remote_fault_sent :
  cover property (@(posedge clk) disable iff (!rst_n) load && xgmii.ctrl == 8'hf1);

endmodule

bind gft_feed_tx gft_feed_tx_checker u_feed_tx_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .store_tx_init_done(store_tx_init_done),
    .load              (load),
    .fault             (fault),
    .request_tx_valid  (request_tx_valid),
    .request_tx_word   (request_tx_word),
    .tx_request_ready  (tx_request_ready),
    .host_tx_valid     (host_tx_valid),
    .host_tx_word      (host_tx_word),
    .tx_host_ready     (tx_host_ready),
    .frame_state       (frame_state),
    .action            (action),
    .padding           (padding),
    .tail_pending      (tail_pending),
    .fetch_empty       (fetch_empty),
    .word_index        (word_index),
    .idles_owed        (idles_owed),
    .crc               (crc),
    .xgmii             (xgmii),
    .tx_regs_events    (tx_regs_events)
);
