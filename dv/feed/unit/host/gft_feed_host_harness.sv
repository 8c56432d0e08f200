// Host frame path with its structured ports flattened for the testbench
module gft_feed_host_harness
  import gft_pkg::*;
  import gft_feed_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_done,

    input logic [GFT_FEED_LINES-1:0] beat_valid,
    input logic [GFT_FEED_LINES-1:0] beat_sof,
    input logic [GFT_FEED_LINES-1:0] beat_eof,
    input logic [GFT_FEED_LINES*8-1:0] beat_keep,
    input logic [GFT_FEED_LINES*64-1:0] beat_data,
    input logic [GFT_FEED_LINES*4-1:0] beat_errors,
    input logic [GFT_FEED_LINES-1:0] decision_valid,
    input logic [GFT_FEED_LINES-1:0] decision_keep,

    output logic        rx_tvalid,
    input  logic        rx_tready,
    output logic [63:0] rx_tdata,
    output logic [ 7:0] rx_tkeep,
    output logic        rx_tlast,
    output logic        rx_tuser,

    input  logic        tx_tvalid,
    output logic        tx_tready,
    input  logic [63:0] tx_tdata,
    input  logic [ 7:0] tx_tkeep,
    input  logic        tx_tlast,
    input  logic        tx_tuser,

    output logic [   GFT_FEED_LINES-1:0] word_valid,
    output logic [   GFT_FEED_LINES-1:0] word_last,
    output logic [ GFT_FEED_LINES*8-1:0] word_keep,
    output logic [GFT_FEED_LINES*64-1:0] word_data,
    input  logic [   GFT_FEED_LINES-1:0] word_ready,

    output logic [GFT_FEED_LINES-1:0] event_rx_drop,
    output logic                      event_tx_drop,
    output logic                      events_other
);

  gft_rx_beat_t          [GFT_FEED_LINES-1:0] beat;
  gft_feed_frame_word_t  [GFT_FEED_LINES-1:0] word;
  gft_feed_line_events_t [GFT_FEED_LINES-1:0] line_events;
  gft_feed_line_events_t [GFT_FEED_LINES-1:0] line_events_other;
  gft_feed_events_t                           events;
  gft_feed_events_t                           events_masked;

  for (genvar line = 0; line < GFT_FEED_LINES; line++) begin : g_line
    assign beat[line] = '{
            sof: beat_sof[line],
            eof: beat_eof[line],
            keep: beat_keep[8*line+:8],
            data: beat_data[64*line+:64],
            err_crc: beat_errors[4*line],
            err_runt: beat_errors[4*line+1],
            err_oversize: beat_errors[4*line+2],
            err_code: beat_errors[4*line+3]
        };
    assign word_last[line] = word[line].last;
    assign word_keep[8*line+:8] = word[line].keep;
    assign word_data[64*line+:64] = word[line].data;
    assign event_rx_drop[line] = line_events[line].host_rx_drop;

    always_comb begin
      line_events_other[line] = line_events[line];
      line_events_other[line].host_rx_drop = 1'b0;
    end
  end

  always_comb begin
    events_masked = events;
    events_masked.host_tx_drop = 1'b0;
  end

  assign event_tx_drop = events.host_tx_drop;
  assign events_other  = (events_masked != '0) || (line_events_other != '0);

  gft_feed_host u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .store_host_init_done (init_done),
      .macrx_host_valid     (beat_valid),
      .macrx_host_beat      (beat),
      .parse_host_valid     (decision_valid),
      .parse_host_keep      (decision_keep),
      .host_rx_tvalid       (rx_tvalid),
      .host_rx_tready       (rx_tready),
      .host_rx_tdata        (rx_tdata),
      .host_rx_tkeep        (rx_tkeep),
      .host_rx_tlast        (rx_tlast),
      .host_rx_tuser        (rx_tuser),
      .host_tx_tvalid       (tx_tvalid),
      .host_tx_tready       (tx_tready),
      .host_tx_tdata        (tx_tdata),
      .host_tx_tkeep        (tx_tkeep),
      .host_tx_tlast        (tx_tlast),
      .host_tx_tuser        (tx_tuser),
      .host_tx_valid        (word_valid),
      .host_tx_word         (word),
      .tx_host_ready        (word_ready),
      .host_regs_line_events(line_events),
      .host_regs_events     (events)
  );

endmodule
