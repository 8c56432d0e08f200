// Receive path: types between the TCP receiver and the receive buffer
package gft_rxp_pkg;
  import gft_pkg::*;

  // Payload bytes of one segment, at most 1460
  localparam int unsigned RXP_LEN_W = 11;
  // Window in bytes, signed, with room for a change of RX_WINDOW
  localparam int unsigned RXP_AVAIL_W = 18;
  localparam int unsigned RXP_IP_MTU = 1500;

  // Frame byte positions
  localparam int unsigned RXP_POS_W = 17;
  localparam int unsigned RXP_HEADER_BEATS = 9;
  localparam int unsigned RXP_INDEX_W = 8;

  // Receive buffer geometry
  localparam int unsigned RXP_CELL_LINES = GFT_CELL_BYTES / GFT_WORD_BYTES;
  localparam int unsigned RXP_RAM_DEPTH = GFT_RX_CELLS * RXP_CELL_LINES;
  localparam int unsigned RXP_QUEUE_DEPTH = GFT_RX_CELLS;
  localparam int unsigned RXP_QUEUE_SPARE = 3;
  localparam int unsigned RXP_OOO_W = $clog2(GFT_OOO_ENTRIES);

  // Slow-path beats trail the MAC by this many cycles, so the decision of a
  // frame shares the cycle of its eof beat. A frame cut by a start block can
  // be followed by the next frame's first beat in the very next cycle, so a
  // later decision could land behind it.
  localparam int unsigned RXP_SLOW_DELAY = 6;

  typedef enum logic [1:0] {
    RXP_DISCARD = 2'd0,
    RXP_DELIVER = 2'd1,
    RXP_HOLD    = 2'd2
  } rxp_verdict_e;

  // Payload word realigned to lane 0
  typedef struct packed {
    logic        valid;
    logic        first;
    logic        last;
    logic [7:0]  keep;
    logic [63:0] data;
  } rxp_write_t;

  // Verdict for the segment last written
  typedef struct packed {
    logic                     valid;
    rxp_verdict_e             verdict;
    logic [GFT_SESSION_W-1:0] session;
    logic [31:0]              seq;
    logic [31:0]              seq_end;
    logic [RXP_LEN_W-1:0]     length;
    logic [RXP_LEN_W-1:0]     trim;
  } rxp_finish_t;

  // Out-of-order room and overlap query
  typedef struct packed {
    logic                     valid;
    logic [GFT_SESSION_W-1:0] session;
    logic [31:0]              seq;
    logic [31:0]              seq_end;
  } rxp_probe_t;

  // rcv_nxt moved: bytes now count against the window. The session comes
  // decoded, for the per-session adders.
  typedef struct packed {
    logic                    valid;
    logic [GFT_SESSIONS-1:0] select;
    logic [RXP_LEN_W-1:0]    bytes;
  } rxp_advance_t;

  // Outcome of a held segment handed back for delivery
  typedef struct packed {
    logic                 valid;
    logic                 covered;
    logic [RXP_LEN_W-1:0] trim;
  } rxp_release_done_t;

  typedef struct packed {
    rxp_write_t              write;
    rxp_finish_t             finish;
    rxp_probe_t              probe;
    rxp_advance_t            advance;
    logic                    release_grant;
    rxp_release_done_t       release_done;
    // Sessions with a segment past its state check and not yet written.
    // They count as busy, so a remove cannot slip in between.
    logic [GFT_SESSIONS-1:0] pending;
    // Session owed a duplicate ACK by the segment decided now
    logic [GFT_SESSIONS-1:0] duplicate;
  } tcprx_rxbuf_t;

  // Held segment that rcv_nxt has reached
  typedef struct packed {
    logic                     valid;
    logic [GFT_SESSION_W-1:0] session;
    logic [31:0]              seq;
    logic [31:0]              seq_end;
  } rxp_release_t;

  typedef struct packed {
    logic                          room;
    logic                          segment_ok;
    logic                          ooo_ok;
    logic [GFT_SESSIONS-1:0]       held;
    rxp_release_t                  release_req;
    logic [GFT_SESSIONS-1:0][15:0] avail;
  } rxbuf_tcprx_t;

  // Header fields of a frame, taken when its eof beat has been parsed
  typedef struct packed {
    logic                 bad;
    logic                 has_payload;
    logic                 is_ipv4;
    logic                 is_arp;
    logic                 is_tcp;
    logic                 is_icmp;
    logic                 plain;
    logic [31:0]          seq;
    logic [31:0]          ack;
    logic [7:0]           flags;
    logic [15:0]          window;
    logic                 ts_present;
    logic [31:0]          tsval;
    logic [RXP_LEN_W-1:0] length;
  } rxp_record_t;

  // TCP flag bits
  localparam int unsigned RXP_FLAG_FIN = 0;
  localparam int unsigned RXP_FLAG_SYN = 1;
  localparam int unsigned RXP_FLAG_RST = 2;
  localparam int unsigned RXP_FLAG_ACK = 4;
  localparam int unsigned RXP_FLAG_URG = 5;

  // Delivery queue entry
  typedef struct packed {
    logic                     discard;
    logic [GFT_SESSION_W-1:0] session;
    logic [GFT_RX_CELL_W-1:0] head;
    logic [RXP_LEN_W-1:0]     trim;
    logic [RXP_LEN_W-1:0]     length;
  } rxp_desc_t;

  function automatic logic [GFT_SESSIONS-1:0] rxp_select(input logic [GFT_SESSION_W-1:0] session);
    rxp_select = '0;
    rxp_select[session] = 1'b1;
  endfunction

endpackage
