// Types of the decision unit's pipeline and feed table
package gft_feed_decide_pkg;
  import gft_feed_pkg::*;

  localparam int unsigned DECIDE_OUT_DEPTH = 4;
  localparam int unsigned DECIDE_OUT_LEVEL_W = $clog2(DECIDE_OUT_DEPTH + 1);
  localparam int unsigned DECIDE_CHAIN_DEPTH = 8;
  localparam int unsigned DECIDE_CHAIN_LEVEL_W = $clog2(DECIDE_CHAIN_DEPTH + 1);
  localparam int unsigned DECIDE_OUT_PUSH = 2;
  localparam int unsigned DECIDE_CHAIN_PUSH = 3;
  localparam int unsigned DECIDE_STORE_RECORDS = 4;

  typedef enum logic [2:0] {
    DECIDE_EV_ROUTE = 3'd0,
    DECIDE_EV_VERDICT = 3'd1,
    DECIDE_EV_STORED = 3'd2,
    DECIDE_EV_DELIVER = 3'd3,
    DECIDE_EV_TIMER = 3'd4,
    DECIDE_EV_LOST = 3'd5,
    DECIDE_EV_HOST = 3'd6
  } decide_kind_e;

  // Host commands of one feed, merged in the order they came. resume marks a
  // record whose first flushing command was a DISABLE, and free_storing one
  // that holds a LEARN, even if a later SET_EXPECTED ended its learning.
  typedef struct packed {
    logic flush;
    logic resume;
    logic enable_on;
    logic enable_off;
    logic end_clear;
    logic set_expected;
    logic learn_on;
    logic learn_off;
    logic free_storing;
  } decide_command_t;

  // One event in the pipeline. Host commands carry their value in seq.
  typedef struct packed {
    logic                               valid;
    decide_kind_e                       kind;
    logic                               line;
    logic [GFT_FEED_W-1:0]              feed;
    logic                               session_ok;
    gft_feed_pkt_kind_e                 pkt_kind;
    logic [GFT_FEED_SEQ_W-1:0]          seq;
    logic [GFT_FEED_SEQ_W-1:0]          seq_end;
    logic [GFT_FEED_COUNT_W-1:0]        count;
    logic [GFT_FEED_LEN_W-1:0]          length;
    logic                               good;
    logic [GFT_FEED_CELL_W-1:0]         head;
    logic [GFT_FEED_CELL_W-1:0]         tail;
    logic [GFT_FEED_PACKET_CELLS_W-1:0] cells;
    decide_command_t                    cmd;
  } decide_event_t;

  // A chain of cells in the store
  typedef struct packed {
    logic                              valid;
    logic [GFT_FEED_CELL_W-1:0]        head;
    logic [GFT_FEED_CELL_W-1:0]        tail;
    logic [GFT_FEED_COUNT_CELLS_W-1:0] cells;
  } decide_chain_t;

  // Feed table entry, written only by the last pipeline stage
  typedef struct packed {
    logic                        enabled;
    logic                        ended;
    logic                        learning;
    logic                        end_due;
    logic                        in_flight;
    logic                        flight_line;
    decide_chain_t               front;
    logic [GFT_FEED_SEQ_W-1:0]   front_end;
    decide_chain_t               held;
    logic [GFT_FEED_SEQ_W-1:0]   held_start;
    logic [GFT_FEED_SEQ_W-1:0]   held_end;
    decide_chain_t               standby;
    logic [GFT_FEED_SEQ_W-1:0]   standby_end;
    gft_feed_gap_e               gap;
    logic [GFT_FEED_SEQ_W-1:0]   gap_end;
    logic [GFT_FEED_TRIES_W-1:0] tries;
    logic [GFT_FEED_SEQ_W-1:0]   heartbeat_end;
    logic [GFT_FEED_SEQ_W-1:0]   expected;
    logic [GFT_FEED_SEQ_W-1:0]   claim_end;
  } decide_feed_t;

  // What stage 0 and the readback see of a feed table entry
  typedef struct packed {
    logic                        enabled;
    logic                        ended;
    logic                        learning;
    logic                        end_due;
    logic                        in_flight;
    logic                        front_valid;
    logic                        held_valid;
    logic                        standby_valid;
    gft_feed_gap_e               gap;
    logic [GFT_FEED_TRIES_W-1:0] tries;
    logic [GFT_FEED_SEQ_W-1:0]   expected;
    logic [GFT_FEED_SEQ_W-1:0]   gap_end;
  } decide_view_t;

  // Compares of stage 2, named as the relation they hold
  typedef struct packed {
    logic end_le_expected;
    logic end_le_front_end;
    logic held_start_le_seq;
    logic end_le_held_end;
    logic seq_le_claim_end;
    logic claim_end_lt_end;
    logic seq_le_expected;
    logic expected_lt_end;
    logic end_le_claim_end;
    logic seq_le_front_end;
    logic front_end_lt_end;
    logic seq_lt_held_start;
    logic held_start_le_end;
    logic seq_le_held_end;
    logic held_end_lt_end;
    logic front_end_le_claim_end;
    logic held_end_le_claim_end;
    logic held_start_le_claim_end;
    logic gap_end_le_claim_end;
    logic gap_end_le_front_end;
    logic gap_end_lt_seq;
    logic held_start_le_standby_end;
    logic standby_end_lt_held_end;
    logic heartbeat_lt_seq;
    logic seq_lt_heartbeat;
    logic end_le_heartbeat;
    logic expected_lt_heartbeat;
    logic claim_end_lt_heartbeat;
    logic front_end_lt_heartbeat;
    logic gap_end_lt_heartbeat;
  } decide_compare_t;

  // Route record of one line, from the route decision until its verdict is taken
  typedef struct packed {
    logic                      valid;
    logic                      final_route;
    gft_feed_route_e           route;
    gft_feed_pkt_kind_e        pkt_kind;
    logic                      ignore;
    logic                      before_learn;
    logic                      verdict;
    logic                      good;
    logic [GFT_FEED_W-1:0]     feed;
    logic [GFT_FEED_SEQ_W-1:0] seq;
    logic [GFT_FEED_SEQ_W-1:0] seq_end;
  } decide_route_rec_t;

  // A STORE packet from its verdict until its stored pulse is taken
  typedef struct packed {
    logic                               valid;
    logic [GFT_FEED_W-1:0]              feed;
    logic [GFT_FEED_SEQ_W-1:0]          seq;
    logic [GFT_FEED_SEQ_W-1:0]          seq_end;
    logic                               before_learn;
    logic                               stored;
    logic                               good;
    logic [GFT_FEED_CELL_W-1:0]         head;
    logic [GFT_FEED_CELL_W-1:0]         tail;
    logic [GFT_FEED_PACKET_CELLS_W-1:0] cells;
  } decide_store_rec_t;

endpackage
