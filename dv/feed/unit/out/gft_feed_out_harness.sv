// Message output unit with its struct ports spread over flat ones
module gft_feed_out_harness
  import gft_feed_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Output commands
    input  logic                              cmd_valid,
    input  logic [                       1:0] cmd_op,
    input  logic                              cmd_line,
    input  logic [            GFT_FEED_W-1:0] cmd_feed,
    input  logic [        GFT_FEED_SEQ_W-1:0] cmd_seq,
    input  logic [        GFT_FEED_SEQ_W-1:0] cmd_count,
    input  logic [       GFT_FEED_CELL_W-1:0] cmd_head,
    input  logic [       GFT_FEED_CELL_W-1:0] cmd_tail,
    input  logic [GFT_FEED_COUNT_CELLS_W-1:0] cmd_cells,
    input  logic [      GFT_FEED_WORDS_W-1:0] cmd_words,
    output logic                              cmd_ready,
    output logic                              status_cut_ready,
    output logic [ GFT_FEED_FIFO_LEVEL_W-1:0] status_fifo_free,

    // Flush of a host command
    input  logic                               flush_valid,
    input  logic [             GFT_FEED_W-1:0] flush_feed,
    input  logic [GFT_FEED_FLUSH_QUEUED_W-1:0] flush_queued,
    output logic [         GFT_FEED_FEEDS-1:0] flush_done,
    output logic                               resume_valid,
    output logic [             GFT_FEED_W-1:0] resume_feed,
    output logic [         GFT_FEED_SEQ_W-1:0] resume_seq,

    // Live words, one set of fields per line
    input logic [GFT_FEED_LINES-1:0]       live_valid,
    input logic [GFT_FEED_LINES-1:0]       live_sop,
    input logic [GFT_FEED_LINES-1:0]       live_eop,
    input logic [GFT_FEED_LINES-1:0][ 2:0] live_last_lane,
    input logic [GFT_FEED_LINES-1:0]       live_good,
    input logic [GFT_FEED_LINES-1:0][63:0] live_data,

    // Store side
    output logic                              read_valid,
    output logic [            GFT_FEED_W-1:0] read_feed,
    output logic [       GFT_FEED_CELL_W-1:0] read_head,
    output logic [       GFT_FEED_CELL_W-1:0] read_tail,
    output logic [GFT_FEED_COUNT_CELLS_W-1:0] read_cells,
    input  logic                              read_ready,
    input  logic                              store_valid,
    input  logic                              store_sop,
    input  logic                              store_eop,
    input  logic [                       2:0] store_last_lane,
    input  logic                              store_good,
    input  logic [                      63:0] store_data,
    output logic                              store_ready,
    output logic                              store_drop,

    // Message stream
    output logic                          tvalid,
    input  logic                          tready,
    output logic [    GFT_FEED_OUT_W-1:0] tdata,
    output logic [GFT_FEED_OUT_BYTES-1:0] tkeep,
    output logic                          tlast,
    output logic [        GFT_FEED_W-1:0] user_feed,
    output logic [    GFT_FEED_SEQ_W-1:0] user_seq,
    output logic [                   1:0] user_kind,
    output logic                          user_start,
    output logic                          user_end,
    output logic                          user_bad,

    // Events
    output logic event_message,
    output logic event_cancel,
    output logic event_malformed,
    output logic event_gap_marker
);

  gft_feed_out_cmd_t                         command;
  gft_feed_out_status_t                      status;
  gft_feed_flush_t                           flush;
  gft_feed_resume_t                          resume;
  gft_feed_word_t       [GFT_FEED_LINES-1:0] live_word;
  gft_feed_read_t                            read;
  gft_feed_word_t                            store_word;
  gft_feed_user_t                            user;
  /* verilator lint_off UNUSEDSIGNAL */
  gft_feed_events_t                          events;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    command = '0;
    command.valid = cmd_valid;
    command.op = gft_feed_out_op_e'(cmd_op);
    command.line = cmd_line;
    command.feed = cmd_feed;
    command.seq = cmd_seq;
    command.count = cmd_count;
    command.head = cmd_head;
    command.tail = cmd_tail;
    command.cells = cmd_cells;
    command.words = cmd_words;
  end

  always_comb begin
    flush.valid  = flush_valid;
    flush.feed   = flush_feed;
    flush.queued = flush_queued;
  end

  for (genvar line = 0; line < GFT_FEED_LINES; line++) begin : g_line
    always_comb begin
      live_word[line].sop = live_sop[line];
      live_word[line].eop = live_eop[line];
      live_word[line].last_lane = live_last_lane[line];
      live_word[line].good = live_good[line];
      live_word[line].data = live_data[line];
    end
  end

  always_comb begin
    store_word.sop = store_sop;
    store_word.eop = store_eop;
    store_word.last_lane = store_last_lane;
    store_word.good = store_good;
    store_word.data = store_data;
  end

  assign resume_valid = resume.valid;
  assign resume_feed = resume.feed;
  assign resume_seq = resume.seq;
  assign status_cut_ready = status.cut_ready;
  assign status_fifo_free = status.fifo_free;
  assign read_valid = read.valid;
  assign read_feed = read.feed;
  assign read_head = read.head;
  assign read_tail = read.tail;
  assign read_cells = read.cells;
  assign user_feed = user.feed;
  assign user_seq = user.seq;
  assign user_kind = user.kind;
  assign user_start = user.packet_start;
  assign user_end = user.packet_end;
  assign user_bad = user.packet_bad;
  assign event_message = events.out_message;
  assign event_cancel = events.out_cancel;
  assign event_malformed = events.out_malformed;
  assign event_gap_marker = events.out_gap_marker;

  gft_feed_out u_out (
      .clk                  (clk),
      .rst_n                (rst_n),
      .decide_out_cmd       (command),
      .out_decide_cmd_ready (cmd_ready),
      .out_decide_status    (status),
      .decide_out_flush     (flush),
      .out_decide_flush_done(flush_done),
      .out_decide_resume    (resume),
      .parse_out_valid      (live_valid),
      .parse_out_word       (live_word),
      .out_store_read       (read),
      .store_out_read_ready (read_ready),
      .store_out_valid      (store_valid),
      .store_out_word       (store_word),
      .out_store_ready      (store_ready),
      .out_store_drop       (store_drop),
      .out_stg_tvalid       (tvalid),
      .stg_out_tready       (tready),
      .out_stg_tdata        (tdata),
      .out_stg_tkeep        (tkeep),
      .out_stg_tlast        (tlast),
      .out_stg_tuser        (user),
      .out_regs_events      (events)
  );

endmodule
