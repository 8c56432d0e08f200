// Types shared by the parts of the message output unit
package gft_feed_out_pkg;
  import gft_feed_pkg::*;

  // Splitter word ring and positions
  localparam int unsigned OUT_RING_WORDS = 8;
  localparam int unsigned OUT_RING_W = $clog2(OUT_RING_WORDS);
  localparam int unsigned OUT_STREAM_W = 9;
  localparam int unsigned OUT_POS_W = 11;
  localparam logic [OUT_POS_W-1:0] OUT_POS_MAX = '1;
  localparam logic [OUT_POS_W-1:0] OUT_FIRST_BLOCK = OUT_POS_W'(GFT_FEED_HEADER_BYTES);

  // Queue depths
  localparam int unsigned OUT_CMD_DEPTH = 4;
  localparam int unsigned OUT_JOB_DEPTH = 4;
  localparam int unsigned OUT_ITEM_DEPTH = 4;
  localparam int unsigned OUT_DESC_DEPTH = 4;

  // One job per command, from the source mux to the splitter
  typedef struct packed {
    gft_feed_out_op_e          op;
    logic [GFT_FEED_W-1:0]     feed;
    logic [GFT_FEED_SEQ_W-1:0] seq;
    logic [GFT_FEED_SEQ_W-1:0] count;
  } gft_feed_out_job_t;

  // Elastic FIFO entry. job_last marks the last word of a CUT or CHAIN, and
  // job_close ends a stopped CHAIN with no word.
  typedef struct packed {
    logic           job_close;
    logic           job_last;
    gft_feed_word_t word;
  } gft_feed_out_entry_t;

  // Packet headers and markers, from the intake to the block walker
  typedef enum logic [1:0] {
    OUT_ITEM_PACKET = 2'd0,
    OUT_ITEM_GAP    = 2'd1,
    OUT_ITEM_END    = 2'd2
  } gft_feed_out_item_e;

  typedef struct packed {
    gft_feed_out_item_e          kind;
    logic [GFT_FEED_W-1:0]       feed;
    logic [GFT_FEED_SEQ_W-1:0]   seq;    // packet or marker sequence number
    logic [GFT_FEED_SEQ_W-1:0]   value;  // PACKET: first message to deliver; GAP: count
    logic [GFT_FEED_COUNT_W-1:0] count;  // PACKET: message count
    logic [GFT_FEED_COUNT_W-1:0] skip;   // PACKET: leading messages below the threshold
  } gft_feed_out_item_t;

  // Work for the stream master, from the block walker
  typedef enum logic [1:0] {
    OUT_DESC_MESSAGE = 2'd0,
    OUT_DESC_CLOSE   = 2'd1,
    OUT_DESC_GAP     = 2'd2,
    OUT_DESC_END     = 2'd3
  } gft_feed_out_desc_e;

  typedef struct packed {
    gft_feed_out_desc_e          kind;
    logic [GFT_FEED_W-1:0]       feed;
    logic [GFT_FEED_SEQ_W-1:0]   seq;        // MESSAGE, markers; CLOSE: seq of an added cancel
    logic [GFT_FEED_SEQ_W-1:0]   value;      // GAP: count; CLOSE: first lost
    logic [GFT_FEED_COUNT_W-1:0] length;     // MESSAGE: bytes; CLOSE: messages lost
    logic [OUT_POS_W-1:0]        position;   // MESSAGE: first byte; CLOSE: packet bytes
    logic [OUT_STREAM_W-1:0]     word;       // MESSAGE: word of first byte; CLOSE: word after
    logic                        first;      // MESSAGE: packet start; CLOSE: nothing delivered
    logic                        last;       // MESSAGE: last message of the packet
    logic                        good;       // CLOSE: good verdict and well formed
    logic                        malformed;  // CLOSE
  } gft_feed_out_desc_t;

endpackage
