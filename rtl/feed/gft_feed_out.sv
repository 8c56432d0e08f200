// Message output of the feed handler.
// Output commands pick the packet source in order (a live line or a chain read
// from the store) and fill a 2 KiB elastic FIFO. The splitter walks each
// packet's message blocks, drops messages below the delivery threshold and
// sends every other message to the strategy aligned to lane 0, with gap and
// session-end markers in between.
module gft_feed_out
  import gft_feed_pkg::*;
  import gft_feed_out_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  gft_feed_out_cmd_t    decide_out_cmd,
    output logic                 out_decide_cmd_ready,
    output gft_feed_out_status_t out_decide_status,

    input  gft_feed_flush_t                       decide_out_flush,
    output logic             [GFT_FEED_FEEDS-1:0] out_decide_flush_done,
    output gft_feed_resume_t                      out_decide_resume,

    input logic           [GFT_FEED_LINES-1:0] parse_out_valid,
    input gft_feed_word_t [GFT_FEED_LINES-1:0] parse_out_word,

    output gft_feed_read_t out_store_read,
    input  logic           store_out_read_ready,
    input  logic           store_out_valid,
    input  gft_feed_word_t store_out_word,
    output logic           out_store_ready,
    output logic           out_store_drop,

    output logic                                    out_stg_tvalid,
    input  logic                                    stg_out_tready,
    output logic           [    GFT_FEED_OUT_W-1:0] out_stg_tdata,
    output logic           [GFT_FEED_OUT_BYTES-1:0] out_stg_tkeep,
    output logic                                    out_stg_tlast,
    output gft_feed_user_t                          out_stg_tuser,

    output gft_feed_events_t out_regs_events
);

  // Source to FIFO and splitter
  logic                                                  fifo_push;
  gft_feed_out_entry_t                                   fifo_push_entry;
  logic                                                  fifo_full;
  logic                                                  fifo_pop;
  gft_feed_out_entry_t                                   fifo_head;
  logic                                                  fifo_empty;
  logic                [GFT_FEED_FIFO_LEVEL_W-1:0]       fifo_level;
  logic                                                  job_empty;
  gft_feed_out_job_t                                     job_head;
  logic                                                  job_pop;

  // Splitter to stream master
  logic                [       OUT_RING_WORDS-1:0][63:0] ring_data;
  logic                [         OUT_STREAM_W-1:0]       ring_written;
  logic                                                  ring_tail_eop;
  logic                [                      2:0]       ring_tail_lane;
  logic                [         OUT_STREAM_W-1:0]       ring_free_base;
  logic                [         OUT_STREAM_W-1:0]       walk_keep;
  logic                                                  desc_empty;
  gft_feed_out_desc_t                                    desc_head;
  logic                                                  desc_pop;

  gft_feed_out_source u_source (
      .clk                  (clk),
      .rst_n                (rst_n),
      .decide_out_cmd       (decide_out_cmd),
      .out_decide_cmd_ready (out_decide_cmd_ready),
      .out_decide_status    (out_decide_status),
      .decide_out_flush     (decide_out_flush),
      .out_decide_flush_done(out_decide_flush_done),
      .out_decide_resume    (out_decide_resume),
      .parse_out_valid      (parse_out_valid),
      .parse_out_word       (parse_out_word),
      .out_store_read       (out_store_read),
      .store_out_read_ready (store_out_read_ready),
      .store_out_valid      (store_out_valid),
      .store_out_word       (store_out_word),
      .out_store_ready      (out_store_ready),
      .out_store_drop       (out_store_drop),
      .fifo_push            (fifo_push),
      .fifo_push_entry      (fifo_push_entry),
      .fifo_full            (fifo_full),
      .fifo_pop             (fifo_pop),
      .fifo_level           (fifo_level),
      .job_empty            (job_empty),
      .job_head             (job_head),
      .job_pop              (job_pop)
  );

  gft_feed_out_fifo u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (fifo_push),
      .push_entry(fifo_push_entry),
      .full      (fifo_full),
      .pop       (fifo_pop),
      .pop_entry (fifo_head),
      .empty     (fifo_empty),
      .level     (fifo_level)
  );

  gft_feed_out_split u_split (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_empty     (job_empty),
      .job_head      (job_head),
      .job_pop       (job_pop),
      .fifo_empty    (fifo_empty),
      .fifo_head     (fifo_head),
      .fifo_pop      (fifo_pop),
      .ring_data     (ring_data),
      .ring_written  (ring_written),
      .ring_tail_eop (ring_tail_eop),
      .ring_tail_lane(ring_tail_lane),
      .ring_free_base(ring_free_base),
      .walk_keep     (walk_keep),
      .desc_empty    (desc_empty),
      .desc_head     (desc_head),
      .desc_pop      (desc_pop)
  );

  gft_feed_out_stream u_stream (
      .clk            (clk),
      .rst_n          (rst_n),
      .desc_empty     (desc_empty),
      .desc_head      (desc_head),
      .desc_pop       (desc_pop),
      .ring_data      (ring_data),
      .ring_written   (ring_written),
      .ring_tail_eop  (ring_tail_eop),
      .ring_tail_lane (ring_tail_lane),
      .walk_keep      (walk_keep),
      .ring_free_base (ring_free_base),
      .out_stg_tvalid (out_stg_tvalid),
      .stg_out_tready (stg_out_tready),
      .out_stg_tdata  (out_stg_tdata),
      .out_stg_tkeep  (out_stg_tkeep),
      .out_stg_tlast  (out_stg_tlast),
      .out_stg_tuser  (out_stg_tuser),
      .out_regs_events(out_regs_events)
  );

endmodule
