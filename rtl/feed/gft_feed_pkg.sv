// Shared types and constants of the market-data feed handler
package gft_feed_pkg;

  // Sizes
  localparam int unsigned GFT_FEED_LINES = 2;
  localparam int unsigned GFT_FEED_FEEDS = 8;
  localparam int unsigned GFT_FEED_W = $clog2(GFT_FEED_FEEDS);
  localparam int unsigned GFT_FEED_SEQ_W = 64;
  localparam int unsigned GFT_FEED_COUNT_W = 16;
  localparam int unsigned GFT_FEED_SESSION_W = 80;
  localparam int unsigned GFT_FEED_TRIES_W = 4;
  localparam int unsigned GFT_FEED_TIMER_W = 16;

  // Packets. The UDP payload is the MoldUDP64 header and the message blocks.
  localparam int unsigned GFT_FEED_HEADER_BYTES = 20;
  localparam int unsigned GFT_FEED_PAYLOAD_MAX = 1472;
  localparam int unsigned GFT_FEED_LEN_W = 11;
  localparam int unsigned GFT_FEED_PAYLOAD_WORDS_MAX = GFT_FEED_PAYLOAD_MAX / 8;
  localparam int unsigned GFT_FEED_WORDS_W = 9;
  localparam logic [15:0] GFT_FEED_COUNT_END = 16'hffff;

  // Store
  localparam int unsigned GFT_FEED_CELLS = 512;
  localparam int unsigned GFT_FEED_CELL_W = $clog2(GFT_FEED_CELLS);
  localparam int unsigned GFT_FEED_CELL_BYTES = 128;
  localparam int unsigned GFT_FEED_RAM_W = 256;
  localparam int unsigned GFT_FEED_RAM_DEPTH = GFT_FEED_CELLS * GFT_FEED_CELL_BYTES * 8 / GFT_FEED_RAM_W;
  localparam int unsigned GFT_FEED_PACKET_CELLS_MAX =
      (GFT_FEED_PAYLOAD_MAX + GFT_FEED_CELL_BYTES - 1) / GFT_FEED_CELL_BYTES;
  localparam int unsigned GFT_FEED_PACKET_CELLS_W = 4;
  localparam int unsigned GFT_FEED_COUNT_CELLS_W = GFT_FEED_CELL_W + 1;

  // Output
  localparam int unsigned GFT_FEED_FIFO_WORDS = 256;
  localparam int unsigned GFT_FEED_FIFO_LEVEL_W = $clog2(GFT_FEED_FIFO_WORDS) + 1;
  localparam int unsigned GFT_FEED_OUT_W = 128;
  localparam int unsigned GFT_FEED_OUT_BYTES = GFT_FEED_OUT_W / 8;

  // Line index
  localparam logic GFT_FEED_LINE_A = 1'b0;
  localparam logic GFT_FEED_LINE_B = 1'b1;

  // Message stream, tuser
  typedef enum logic [1:0] {
    GFT_FEED_KIND_MESSAGE = 2'd0,
    GFT_FEED_KIND_GAP = 2'd1,
    GFT_FEED_KIND_END = 2'd2
  } gft_feed_kind_e;

  typedef struct packed {
    logic                      packet_bad;
    logic                      packet_end;
    logic                      packet_start;
    gft_feed_kind_e            kind;
    logic [GFT_FEED_W-1:0]     feed;
    logic [GFT_FEED_SEQ_W-1:0] seq;
  } gft_feed_user_t;

  localparam int unsigned GFT_FEED_USER_W = $bits(gft_feed_user_t);

  // Packet payload word, UDP payload bytes from lane 0. last_lane and good
  // count only on the eop word, which carries the packet's verdict.
  typedef struct packed {
    logic        sop;
    logic        eop;
    logic [2:0]  last_lane;
    logic        good;
    logic [63:0] data;
  } gft_feed_word_t;

  // Frame word on the transmit side, frame bytes from the destination MAC,
  // no FCS. keep is contiguous from lane 0 and all ones before the last word.
  typedef struct packed {
    logic        last;
    logic [7:0]  keep;
    logic [63:0] data;
  } gft_feed_frame_word_t;

  // Route request of one line, raised once the MoldUDP64 header is in
  typedef enum logic [1:0] {
    GFT_FEED_PKT_DATA = 2'd0,
    GFT_FEED_PKT_HEARTBEAT = 2'd1,
    GFT_FEED_PKT_END = 2'd2
  } gft_feed_pkt_kind_e;

  typedef struct packed {
    logic                        valid;
    logic [GFT_FEED_W-1:0]       feed;
    logic                        answer;      // sent to the unicast response address
    logic                        session_ok;  // session field equals the feed's
    gft_feed_pkt_kind_e          kind;
    logic [GFT_FEED_SEQ_W-1:0]   seq;
    logic [GFT_FEED_COUNT_W-1:0] count;
    logic [GFT_FEED_LEN_W-1:0]   length;      // UDP payload bytes
  } gft_feed_route_req_t;

  typedef enum logic [1:0] {
    GFT_FEED_ROUTE_DROP = 2'd0,
    GFT_FEED_ROUTE_CUT = 2'd1,
    GFT_FEED_ROUTE_STORE = 2'd2
  } gft_feed_route_e;

  typedef struct packed {
    logic            valid;
    gft_feed_route_e route;
  } gft_feed_route_t;

  // Verdict at the frame end of a packet that had a route request
  typedef struct packed {
    logic valid;
    logic good;
  } gft_feed_verdict_t;

  // Cell grant for a packet to be stored
  typedef struct packed {
    logic                               valid;
    logic                               line;
    logic [GFT_FEED_W-1:0]              feed;
    logic [GFT_FEED_PACKET_CELLS_W-1:0] cells;
    logic                               covers_expected;  // may use the reserve
  } gft_feed_alloc_req_t;

  typedef struct packed {
    logic valid;
    logic grant;
    logic refuse_quota;
    logic refuse_full;
  } gft_feed_alloc_t;

  // A stored packet whose last word is written
  typedef struct packed {
    logic                               valid;
    logic                               line;
    logic                               good;
    logic [GFT_FEED_CELL_W-1:0]         head;
    logic [GFT_FEED_CELL_W-1:0]         tail;
    logic [GFT_FEED_PACKET_CELLS_W-1:0] cells;
  } gft_feed_stored_t;

  // Chain operations on the cell links
  typedef enum logic {
    GFT_FEED_CHAIN_LINK = 1'b0,  // first_cell is a tail, link it to last_cell
    GFT_FEED_CHAIN_FREE = 1'b1   // chain first_cell to last_cell joins the free list
  } gft_feed_chain_op_e;

  typedef struct packed {
    logic                              valid;
    gft_feed_chain_op_e                op;
    logic [GFT_FEED_W-1:0]             feed;
    logic [GFT_FEED_CELL_W-1:0]        first_cell;
    logic [GFT_FEED_CELL_W-1:0]        last_cell;
    logic [GFT_FEED_COUNT_CELLS_W-1:0] cells;
  } gft_feed_chain_t;

  // Commands to the output unit, carried out in the order given
  typedef enum logic [1:0] {
    GFT_FEED_OUT_CUT = 2'd0,    // next packet of line is cut through
    GFT_FEED_OUT_CHAIN = 2'd1,  // read a chain from the store and free it
    GFT_FEED_OUT_GAP = 2'd2,    // gap marker
    GFT_FEED_OUT_END = 2'd3     // session-end marker
  } gft_feed_out_op_e;

  typedef struct packed {
    logic                              valid;
    gft_feed_out_op_e                  op;
    logic                              line;
    logic [GFT_FEED_W-1:0]             feed;
    logic [GFT_FEED_SEQ_W-1:0]         seq;     // CUT, CHAIN: deliver from; GAP: first lost; END: its sequence number
    logic [GFT_FEED_SEQ_W-1:0]         count;   // GAP: messages lost
    logic [GFT_FEED_CELL_W-1:0]        head;    // CHAIN
    logic [GFT_FEED_CELL_W-1:0]        tail;    // CHAIN
    logic [GFT_FEED_COUNT_CELLS_W-1:0] cells;   // CHAIN
    logic [GFT_FEED_WORDS_W-1:0]       words;   // CUT: payload words to reserve
  } gft_feed_out_cmd_t;

  // A host command stops the feed's chains in the output unit. queued counts
  // the feed's CHAIN and GAP commands still waiting in the decision unit.
  localparam int unsigned GFT_FEED_FLUSH_QUEUED_W = 3;

  typedef struct packed {
    logic                               valid;
    logic [GFT_FEED_W-1:0]              feed;
    logic [GFT_FEED_FLUSH_QUEUED_W-1:0] queued;
  } gft_feed_flush_t;

  // Where a flushed feed's stream stopped, the first message it did not send
  typedef struct packed {
    logic                      valid;
    logic [GFT_FEED_W-1:0]     feed;
    logic [GFT_FEED_SEQ_W-1:0] seq;
  } gft_feed_resume_t;

  typedef struct packed {
    logic                             cut_ready;   // a CUT given now starts with no wait
    logic [GFT_FEED_FIFO_LEVEL_W-1:0] fifo_free;   // words free and not reserved
  } gft_feed_out_status_t;

  // Chain read from the output unit to the store
  typedef struct packed {
    logic                              valid;
    logic [GFT_FEED_W-1:0]             feed;
    logic [GFT_FEED_CELL_W-1:0]        head;
    logic [GFT_FEED_CELL_W-1:0]        tail;
    logic [GFT_FEED_COUNT_CELLS_W-1:0] cells;
  } gft_feed_read_t;

  // Retransmission request
  typedef struct packed {
    logic                        valid;
    logic [GFT_FEED_W-1:0]       feed;
    logic [GFT_FEED_SEQ_W-1:0]   seq;
    logic [GFT_FEED_COUNT_W-1:0] count;
    logic [GFT_FEED_TRIES_W-1:0] attempt;  // 0 for the first request of a gap
  } gft_feed_request_t;

  // Host commands, taken by the decision unit and applied between packets
  typedef enum logic [2:0] {
    GFT_FEED_CMD_NONE = 3'd0,
    GFT_FEED_CMD_ENABLE = 3'd1,
    GFT_FEED_CMD_DISABLE = 3'd2,
    GFT_FEED_CMD_SET_EXPECTED = 3'd3,
    GFT_FEED_CMD_LEARN = 3'd4
  } gft_feed_cmd_e;

  typedef struct packed {
    logic                      valid;
    gft_feed_cmd_e             cmd;
    logic [GFT_FEED_W-1:0]     feed;
    logic [GFT_FEED_SEQ_W-1:0] value;
  } gft_feed_host_cmd_t;

  // Per-feed state for readback
  typedef enum logic [1:0] {
    GFT_FEED_GAP_NONE = 2'd0,
    GFT_FEED_GAP_WAIT = 2'd1,      // waiting for the other line
    GFT_FEED_GAP_REQUEST = 2'd2    // a request is out
  } gft_feed_gap_e;

  typedef struct packed {
    logic                        mismatch;
    logic                        enabled;
    logic                        ended;
    logic                        learning;
    logic                        command_pending;
    logic                        in_flight;
    logic                        front;
    logic                        held;
    logic                        standby;
    gft_feed_gap_e               gap;
    logic [GFT_FEED_TRIES_W-1:0] tries;
    logic [GFT_FEED_SEQ_W-1:0]   expected;
    logic [GFT_FEED_SEQ_W-1:0]   gap_end;
  } gft_feed_state_t;

  // Configuration from the registers
  typedef struct packed {
    logic [47:0]                 local_mac;
    logic [31:0]                 local_ip;
    logic [15:0]                 local_port;
    logic [47:0]                 server_mac;
    logic [31:0]                 server_ip;
    logic [15:0]                 server_port;
    logic                        vlan_enable;
    logic [11:0]                 vlan_id;
    logic                        request_line;
    logic [GFT_FEED_COUNT_W-1:0] request_max;
    logic [GFT_FEED_TRIES_W-1:0] request_tries;
    logic [GFT_FEED_TIMER_W-1:0] gap_wait;
    logic [GFT_FEED_TIMER_W-1:0] request_wait;
    logic [15:0]                 tick_period;  // eighths of a cycle
  } gft_feed_cfg_t;

  typedef struct packed {
    logic [GFT_FEED_LINES-1:0][31:0] group;
    logic [GFT_FEED_LINES-1:0][15:0] port;
    logic [GFT_FEED_SESSION_W-1:0]   session;
    logic [GFT_FEED_CELL_W-1:0]      quota;
  } gft_feed_feed_cfg_t;

  // Countable events of one line, one bit each
  typedef struct packed {
    logic pcs_lock_lost;
    logic pcs_hi_ber;
    logic pcs_errored_block;
    logic pcs_rx_local_fault;
    logic mac_rx_good;
    logic mac_rx_crc_error;
    logic mac_rx_runt;
    logic mac_rx_oversize;
    logic mac_rx_code_error;
    logic parse_feed_packet;
    logic parse_ip_checksum_error;
    logic parse_udp_checksum_error;
    logic parse_length_error;
    logic parse_to_host;
    logic host_rx_drop;
    logic tx_request_frame;
    logic tx_host_frame;
    logic tx_fault_flush;
  } gft_feed_line_events_t;

  // Countable events of the whole block, one bit each
  typedef struct packed {
    logic decide_cut;
    logic decide_store;
    logic decide_duplicate;
    logic decide_no_cells;
    logic decide_disabled;
    logic decide_session_mismatch;
    logic decide_session_end;
    logic decide_heartbeat;
    logic decide_bad_packet;
    logic decide_standby_used;
    logic decide_not_adjacent;
    logic decide_chain_join;
    logic decide_gap_open;
    logic decide_gap_filled;
    logic decide_gap_lost;
    logic decide_request;
    logic out_message;
    logic out_cancel;
    logic out_malformed;
    logic out_gap_marker;
    logic host_tx_drop;
  } gft_feed_events_t;

  localparam int unsigned GFT_FEED_LINE_EVENTS = $bits(gft_feed_line_events_t);
  localparam int unsigned GFT_FEED_EVENTS = $bits(gft_feed_events_t);

endpackage
