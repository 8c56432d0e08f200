// Transmit control: types between the strategy port, the pool and the arbiter
package gft_txc_pkg;
  import gft_pkg::*;

  // Pool sizes seen by the strategy port
  localparam int unsigned TXC_PREFETCH = 8;
  localparam int unsigned TXC_PREFETCH_SLOTS = TXC_PREFETCH + GFT_MSG_CELLS;
  localparam int unsigned TXC_AVAIL_W = $clog2(TXC_PREFETCH_SLOTS + 1);
  localparam int unsigned TXC_COUNT_W = $clog2(GFT_MSG_CELLS) + 1;

  // Message record kept at a message's first cell
  typedef struct packed {
    logic [31:0]                              seq;
    logic [GFT_MSG_LEN_W-1:0]                 length;
    logic [15:0]                              payload_sum;
    logic                                     start_lane4;
    logic [GFT_MSG_CELLS-1:0][GFT_CELL_W-1:0] cells;
  } txc_message_t;

  // Reservation at accept, commit point, release on abort
  typedef struct packed {
    logic                     reserve_valid;
    logic [GFT_SESSION_W-1:0] reserve_session;
    logic [TXC_COUNT_W-1:0]   reserve_count;
    logic                     release_valid;
    gft_commit_t              commit;
  } tcptx_pool_t;

  // Free cells (free list and prefetch queue) and the cells an accept can
  // take at once, both saturated
  typedef struct packed {
    logic [GFT_GENERATION_W-1:0]              generation;  // tag of the next reservation
    logic [TXC_AVAIL_W-1:0]                   avail;
    logic [TXC_AVAIL_W-1:0]                   ready;
    logic [GFT_MSG_CELLS-1:0][GFT_CELL_W-1:0] prefetch;
    logic [GFT_SESSIONS-1:0][GFT_QUOTA_W-1:0] cells;
    logic [GFT_SESSIONS-1:0]                  busy;
  } pool_tcptx_t;

  // Order command and per-session frame requests
  typedef struct packed {
    logic                          order_valid;
    gft_frame_cmd_t                order;
    logic                          order_waiting;  // accepted, start block not loaded
    logic [GFT_SESSIONS-1:0]       open;
    logic [GFT_SESSIONS-1:0]       ack_due;
    logic [GFT_SESSIONS-1:0][31:0] ack_seq;
    logic [GFT_SESSIONS-1:0]       retrans_set;
    logic [GFT_SESSIONS-1:0]       probe_set;
  } tcptx_arb_t;

  // Non-order frame taken by the frame builder
  typedef struct packed {
    logic                     valid;
    gft_frame_kind_e          kind;
    logic                     probe;
    logic [GFT_SESSION_W-1:0] session;
  } arb_tcptx_t;

  // Head-of-list lookup for a retransmission
  typedef struct packed {
    logic                     valid;
    logic [GFT_SESSION_W-1:0] session;
    logic                     lock;
    logic                     reissue;  // again after a flush: drop unless the same head
    logic                     unlock;   // lookup answered but never granted
    logic                     cut;      // the session's cut message, not its head
  } arb_pool_t;

  typedef struct packed {
    logic         valid;
    logic         present;  // head message to send, locked if asked
    logic         hold;     // head locked, covered or not yet written: ask again
    txc_message_t message;
  } pool_arb_t;

  // Serial number compare, a at or beyond b
  function automatic logic gft_seq_ge(input logic [31:0] a, input logic [31:0] b);
    return $signed(a - b) >= 0;
  endfunction

endpackage
