// Host frame path of both lines. Received frames that the parser keeps are
// held per line in a store-and-forward FIFO and leave on one AXI4-Stream
// master, the lines taking turns at frame boundaries. Frames from the host are
// steered to their line's store-and-forward FIFO by tuser and offered to that
// line's transmitter once complete.
module gft_feed_host
  import gft_pkg::*;
  import gft_feed_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic store_host_init_done,

    // Receive beats and the parser's keep decisions
    input logic         [GFT_FEED_LINES-1:0] macrx_host_valid,
    input gft_rx_beat_t [GFT_FEED_LINES-1:0] macrx_host_beat,
    input logic         [GFT_FEED_LINES-1:0] parse_host_valid,
    input logic         [GFT_FEED_LINES-1:0] parse_host_keep,

    // Received frames to the host, tuser is the line
    output logic        host_rx_tvalid,
    input  logic        host_rx_tready,
    output logic [63:0] host_rx_tdata,
    output logic [ 7:0] host_rx_tkeep,
    output logic        host_rx_tlast,
    output logic        host_rx_tuser,

    // Host frames to send, tuser is the line
    input  logic        host_tx_tvalid,
    output logic        host_tx_tready,
    input  logic [63:0] host_tx_tdata,
    input  logic [ 7:0] host_tx_tkeep,
    input  logic        host_tx_tlast,
    input  logic        host_tx_tuser,

    // Transmitters
    output logic                 [GFT_FEED_LINES-1:0] host_tx_valid,
    output gft_feed_frame_word_t [GFT_FEED_LINES-1:0] host_tx_word,
    input  logic                 [GFT_FEED_LINES-1:0] tx_host_ready,

    output gft_feed_line_events_t [GFT_FEED_LINES-1:0] host_regs_line_events,
    output gft_feed_events_t                           host_regs_events
);

  // The ports stay closed in this unit's own reset, whatever the store shows
  logic out_of_reset;
  logic init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
    end
  end

  assign init_done = out_of_reset && store_host_init_done;

  // Receive FIFOs
  logic                 [GFT_FEED_LINES-1:0] rx_mux_valid;
  logic                 [GFT_FEED_LINES-1:0] mux_rx_ready;
  gft_feed_frame_word_t [GFT_FEED_LINES-1:0] rx_mux_word;
  logic                 [GFT_FEED_LINES-1:0] rx_regs_drop;

  for (genvar line = 0; line < GFT_FEED_LINES; line++) begin : g_rx
    gft_feed_host_rx u_rx (
        .clk             (clk),
        .rst_n           (rst_n),
        .init_done       (init_done),
        .macrx_host_valid(macrx_host_valid[line]),
        .macrx_host_beat (macrx_host_beat[line]),
        .parse_host_valid(parse_host_valid[line]),
        .parse_host_keep (parse_host_keep[line]),
        .fifo_mux_valid  (rx_mux_valid[line]),
        .mux_fifo_ready  (mux_rx_ready[line]),
        .fifo_mux_word   (rx_mux_word[line]),
        .fifo_regs_drop  (rx_regs_drop[line])
    );
  end

  // Receive mux. A line is held from the first word it offers to its last
  // word, so the stream never changes under a waiting word.
  logic held;
  logic held_line;
  logic last_line;
  logic choice;
  logic rx_line;

  assign choice = rx_mux_valid[!last_line] ? !last_line : last_line;
  assign rx_line = held ? held_line : choice;

  assign host_rx_tvalid = rx_mux_valid[rx_line];
  assign host_rx_tdata = rx_mux_word[rx_line].data;
  assign host_rx_tkeep = rx_mux_word[rx_line].keep;
  assign host_rx_tlast = rx_mux_word[rx_line].last;
  assign host_rx_tuser = rx_line;

  always_comb begin
    mux_rx_ready = '0;
    mux_rx_ready[rx_line] = host_rx_tready;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held      <= 1'b0;
      held_line <= GFT_FEED_LINE_A;
      last_line <= GFT_FEED_LINE_B;
    end else if (host_rx_tvalid) begin
      held      <= !(host_rx_tready && host_rx_tlast);
      held_line <= rx_line;
      if (host_rx_tready && host_rx_tlast) begin
        last_line <= rx_line;
      end
    end
  end

  // Transmit steering. The line is taken from the first word of a frame and
  // kept to its last, so a frame never splits between lines.
  logic                      in_frame;
  logic                      frame_line;
  logic                      tx_line;
  logic [GFT_FEED_LINES-1:0] host_fifo_valid;
  logic [GFT_FEED_LINES-1:0] fifo_host_ready;
  logic [GFT_FEED_LINES-1:0] tx_regs_drop;

  assign tx_line = in_frame ? frame_line : host_tx_tuser;
  assign host_tx_tready = fifo_host_ready[tx_line];

  always_comb begin
    host_fifo_valid = '0;
    host_fifo_valid[tx_line] = host_tx_tvalid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame   <= 1'b0;
      frame_line <= GFT_FEED_LINE_A;
    end else if (host_tx_tvalid && host_tx_tready) begin
      in_frame   <= !host_tx_tlast;
      frame_line <= tx_line;
    end
  end

  for (genvar line = 0; line < GFT_FEED_LINES; line++) begin : g_tx
    gft_feed_host_tx u_tx (
        .clk            (clk),
        .rst_n          (rst_n),
        .init_done      (init_done),
        .host_fifo_valid(host_fifo_valid[line]),
        .fifo_host_ready(fifo_host_ready[line]),
        .host_fifo_data (host_tx_tdata),
        .host_fifo_keep (host_tx_tkeep),
        .host_fifo_last (host_tx_tlast),
        .host_tx_valid  (host_tx_valid[line]),
        .host_tx_word   (host_tx_word[line]),
        .tx_host_ready  (tx_host_ready[line]),
        .fifo_regs_drop (tx_regs_drop[line])
    );
  end

  // Events
  always_comb begin
    host_regs_line_events = '0;
    host_regs_events = '0;
    for (int line = 0; line < GFT_FEED_LINES; line++) begin
      host_regs_line_events[line].host_rx_drop = rx_regs_drop[line];
    end
    host_regs_events.host_tx_drop = |tx_regs_drop;
  end

endmodule
