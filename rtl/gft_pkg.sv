// Shared types and constants of the order-entry TCP engine
package gft_pkg;

  // Sizes
  localparam int unsigned GFT_SESSIONS = 32;
  localparam int unsigned GFT_SESSION_W = $clog2(GFT_SESSIONS);
  localparam int unsigned GFT_TEMPLATES = 16;
  localparam int unsigned GFT_TEMPLATE_W = $clog2(GFT_TEMPLATES);
  localparam int unsigned GFT_LATE_FIELDS = 4;
  localparam int unsigned GFT_LATE_W = $clog2(GFT_LATE_FIELDS);
  localparam int unsigned GFT_TAG_W = 8;

  localparam int unsigned GFT_POOL_CELLS = 512;
  localparam int unsigned GFT_CELL_W = $clog2(GFT_POOL_CELLS);
  localparam int unsigned GFT_CELL_BYTES = 128;
  localparam int unsigned GFT_MSG_CELLS = 4;
  localparam int unsigned GFT_WORD_W = 256;
  localparam int unsigned GFT_WORD_BYTES = GFT_WORD_W / 8;
  localparam int unsigned GFT_CELL_WORDS = GFT_CELL_BYTES / GFT_WORD_BYTES;
  localparam int unsigned GFT_GENERATION_W = 4;

  localparam int unsigned GFT_RX_CELLS = 128;
  localparam int unsigned GFT_RX_CELL_W = $clog2(GFT_RX_CELLS);
  localparam int unsigned GFT_OOO_ENTRIES = 8;

  localparam int unsigned GFT_MSG_MIN = 32;
  localparam int unsigned GFT_MSG_MAX = 512;
  localparam int unsigned GFT_MSG_LEN_W = 10;
  localparam int unsigned GFT_MSS_MIN = 64;
  localparam int unsigned GFT_MSS_MAX = 1460;
  localparam int unsigned GFT_MSS_W = 11;
  localparam int unsigned GFT_SCALE_MAX = 14;
  localparam int unsigned GFT_RTO_W = 21;
  localparam int unsigned GFT_FRAME_MAX = 1522;

  // Sized counts for the arm decision
  localparam int unsigned GFT_ROOM_W = 10;
  localparam int unsigned GFT_QUOTA_W = GFT_CELL_W + 1;

  // Gearbox block
  localparam int unsigned GFT_BLOCK_W = 66;
  localparam logic [1:0] GFT_SYNC_DATA = 2'b10;
  localparam logic [1:0] GFT_SYNC_CTRL = 2'b01;

  // Internal control characters
  localparam logic [7:0] GFT_CHAR_IDLE = 8'h07;
  localparam logic [7:0] GFT_CHAR_START = 8'hfb;
  localparam logic [7:0] GFT_CHAR_TERM = 8'hfd;
  localparam logic [7:0] GFT_CHAR_ERROR = 8'hfe;
  localparam logic [7:0] GFT_CHAR_SEQ = 8'h9c;
  localparam logic [7:0] GFT_PREAMBLE = 8'h55;
  localparam logic [7:0] GFT_SFD = 8'hd5;

  // 64-bit data plus 8-bit control, lane 0 in bits 7:0
  typedef struct packed {
    logic [7:0]  ctrl;
    logic [63:0] data;
  } gft_xgmii_t;

  localparam gft_xgmii_t GFT_XGMII_IDLE = '{ctrl: 8'hff, data: {8{GFT_CHAR_IDLE}}};

  // Link status from the receive PCS. local_fault is loss of lock, high BER or
  // a received local fault.
  typedef struct packed {
    logic rx_local_fault;
    logic block_lock;
    logic hi_ber;
    logic local_fault;
    logic remote_fault;
  } gft_link_t;

  // Transmit pre-block, one per 64-bit block slot, lane 0 in bits 7:0
  typedef struct packed {
    logic        sof;          // start block of a frame
    logic        start_lane4;  // start character in lane 4, else lane 0
    logic        eof;          // holds the last frame byte ahead of the FCS
    logic [2:0]  last_lane;    // lane of that byte
    logic [7:0]  crc_mask;     // lanes whose bytes the CRC covers
    logic        error;        // send an error block and end the frame
    logic        mute;         // frame runs on with its output muted
    logic [63:0] data;
  } gft_preblock_t;

  // Strategy reply codes, in the order the arm checks run
  typedef enum logic [3:0] {
    GFT_REPLY_ACCEPT = 4'd0,
    GFT_REPLY_BUSY = 4'd1,
    GFT_REPLY_NOT_READY = 4'd2,
    GFT_REPLY_LINK_FAULT = 4'd3,
    GFT_REPLY_SESSION = 4'd4,
    GFT_REPLY_TEMPLATE = 4'd5,
    GFT_REPLY_MSS = 4'd6,
    GFT_REPLY_WINDOW = 4'd7,
    GFT_REPLY_POOL = 4'd8,
    GFT_REPLY_QUOTA = 4'd9
  } gft_reply_e;

  // Done outcomes
  typedef enum logic [2:0] {
    GFT_DONE_COMMITTED = 3'd0,
    GFT_DONE_ABORTED = 3'd1,
    GFT_DONE_LATE_MISS = 3'd2,
    GFT_DONE_NO_COMMIT = 3'd3,
    GFT_DONE_LINK_FAULT = 3'd4,
    GFT_DONE_SESSION = 3'd5
  } gft_done_e;

  // Session states
  typedef enum logic [2:0] {
    GFT_SESSION_FREE = 3'd0,
    GFT_SESSION_ACTIVE = 3'd1,
    GFT_SESSION_DRAINING = 3'd2,
    GFT_SESSION_DRAINED = 3'd3,
    GFT_SESSION_FROZEN = 3'd4
  } gft_session_state_e;

  // Session commands from the registers
  typedef enum logic [2:0] {
    GFT_CMD_NONE = 3'd0,
    GFT_CMD_ACTIVATE = 3'd1,
    GFT_CMD_DRAIN = 3'd2,
    GFT_CMD_FREEZE = 3'd3,
    GFT_CMD_REMOVE = 3'd4,
    GFT_CMD_SNAPSHOT = 3'd5
  } gft_session_cmd_e;

  // Frame kinds on the transmit path
  typedef enum logic [1:0] {
    GFT_FRAME_ORDER = 2'd0,
    GFT_FRAME_RETRANS = 2'd1,
    GFT_FRAME_ACK = 2'd2,
    GFT_FRAME_HOST = 2'd3
  } gft_frame_kind_e;

  // Slow-path reasons, carried in the host stream's tuser
  typedef enum logic [2:0] {
    GFT_SLOW_OTHER = 3'd0,
    GFT_SLOW_ARP = 3'd1,
    GFT_SLOW_ICMP = 3'd2,
    GFT_SLOW_UNKNOWN_TUPLE = 3'd3,
    GFT_SLOW_CONTROL = 3'd4,
    GFT_SLOW_FROZEN = 3'd5,
    GFT_SLOW_UNEXPECTED = 3'd6
  } gft_slow_reason_e;

  // Per-session configuration, written by the session table at activation
  typedef struct packed {
    logic [47:0] peer_mac;
    logic [31:0] peer_ip;
    logic [15:0] local_port;
    logic [15:0] peer_port;
    logic        vlan_en;
    logic [15:0] vlan_tci;
    logic        ts_en;
    logic [GFT_MSS_W-1:0] mss;
    logic [3:0]  snd_scale;
    logic [3:0]  rcv_scale;
    logic [GFT_RTO_W-1:0] rto_base;
    logic [GFT_QUOTA_W-1:0] quota;
  } gft_session_cfg_t;

  // Initial sequence state, loaded by its owners at activation
  typedef struct packed {
    logic [31:0] snd_iss;
    logic [31:0] rcv_irs;
    logic [31:0] snd_wnd;
    logic [31:0] ts_recent;
  } gft_session_init_t;

  // Activation, teardown and snapshot strobe to the per-session state owners
  typedef struct packed {
    logic                   valid;
    gft_session_cmd_e       cmd;
    logic [GFT_SESSION_W-1:0] session;
  } gft_session_op_t;

  // Global configuration from the registers
  typedef struct packed {
    logic [47:0] local_mac;
    logic [31:0] local_ip;
    logic [7:0]  ip_ttl;
    logic [15:0] rx_window;
    logic [15:0] ack_delay_us;
    logic [15:0] ack_bound;
    logic [15:0] retrans_bound;
    logic [15:0] host_bound;
    logic [3:0]  expiry_limit;
    logic [3:0]  probe_limit;
    logic [GFT_RTO_W-1:0] rto_max;
  } gft_global_cfg_t;

  // Template descriptor as written through the registers
  typedef struct packed {
    logic [GFT_MSG_LEN_W-1:0] length;
    logic [GFT_LATE_FIELDS-1:0] late_en;
    logic [GFT_LATE_FIELDS-1:0][8:0] late_offset;
    logic [GFT_LATE_FIELDS-1:0][3:0] late_size;
    logic [8:0]  comp_offset;
    logic [15:0] declared_sum;
  } gft_template_desc_t;

  // Template summary for the arm decision, one per template
  typedef struct packed {
    logic       valid;
    logic [GFT_MSG_LEN_W-1:0] length;
    logic [GFT_LATE_FIELDS-1:0] late_en;
    logic [3:0] lane4;       // start lane per layout {ts, vlan}
    logic [15:0] payload_sum; // template sum plus declared late sum
  } gft_template_info_t;

  // Per-session summary selected with the arm, registered into the decision stage
  typedef struct packed {
    logic       active;
    logic       busy_teardown;
    logic [GFT_MSS_W-1:0] mss;
    logic [GFT_ROOM_W-1:0] window_room;
    logic [GFT_QUOTA_W-1:0] quota_room;
    logic       vlan_en;
    logic       ts_en;
  } gft_session_summary_t;

  // Frame command from the arbiter to the frame builder
  typedef struct packed {
    logic [GFT_GENERATION_W-1:0] generation;  // pool reservation of an order
    gft_frame_kind_e kind;
    logic [GFT_SESSION_W-1:0] session;
    logic [GFT_TEMPLATE_W-1:0] template_id;
    logic [GFT_TAG_W-1:0] tag;
    logic        start_lane4;
    logic        bank;
    logic [31:0] seq;
    logic [GFT_MSG_LEN_W-1:0] length;
    logic [15:0] payload_sum;
    logic [GFT_MSG_CELLS-1:0][GFT_CELL_W-1:0] cells;
    logic        probe;
    logic        bounded;   // granted past its wait bound, never yields
  } gft_frame_cmd_t;

  // Frame end report from the frame builder, on the load of its last block
  typedef struct packed {
    logic        valid;
    gft_frame_kind_e kind;
    logic [GFT_SESSION_W-1:0] session;
    logic        errored;   // ended in an error block or muted
    logic        flushed;   // dropped before its start block was loaded
    logic        committed; // order past its commit point
    logic [GFT_CELL_W-1:0] first_cell; // first pool cell of an order's message
    logic [31:0] ack;       // ACK number carried
    logic [31:0] right_edge; // advertised right edge carried
  } gft_frame_end_t;

  // Pool write from the last stage, one gathered 256-bit word
  typedef struct packed {
    logic [GFT_GENERATION_W-1:0] generation;  // reservation of the writing order
    logic        valid;
    logic [GFT_CELL_W-1:0] cell_index;
    logic [$clog2(GFT_CELL_WORDS)-1:0] word;
    logic        last;      // last word of the message
    logic [GFT_WORD_W-1:0] data;
  } gft_pool_write_t;

  // Pool read request for a retransmission
  typedef struct packed {
    logic        valid;
    logic [GFT_CELL_W-1:0] cell_index;
    logic [$clog2(GFT_CELL_WORDS)-1:0] word;
  } gft_pool_read_t;

  // Commit point: the message joins its session list
  typedef struct packed {
    logic        valid;
    logic [GFT_SESSION_W-1:0] session;
    logic [31:0] seq;
    logic [GFT_MSG_LEN_W-1:0] length;
    logic [15:0] payload_sum;
    logic        start_lane4;
    logic [GFT_MSG_CELLS-1:0][GFT_CELL_W-1:0] cells;
  } gft_commit_t;

  // Receive beat from the MAC, frame bytes realigned to lane 0, FCS removed
  typedef struct packed {
    logic        sof;
    logic        eof;
    logic [7:0]  keep;
    logic [63:0] data;
    logic        err_crc;
    logic        err_runt;
    logic        err_oversize;
    logic        err_code;
  } gft_rx_beat_t;

  // ACK processing result for the transmit side
  typedef struct packed {
    logic        valid;
    logic [GFT_SESSION_W-1:0] session;
    logic        new_data;     // snd_una advanced
    logic        dup;          // duplicate ACK
    logic        window_open;  // usable window grew
  } gft_ack_event_t;

  // Request for an ACK after a received segment
  typedef struct packed {
    logic        valid;
    logic [GFT_SESSION_W-1:0] session;
    logic        immediate;
    logic        data;         // in-order data arrived
    logic        duplicate;    // out-of-order data, one duplicate ACK each
  } gft_ack_request_t;

  // Frame to the slow path: beats and a decision at the frame end
  typedef struct packed {
    logic        valid;
    logic        keep_frame;
    gft_slow_reason_e reason;
    logic [GFT_SESSION_W-1:0] session;
  } gft_slow_decision_t;



  // Order decision events between the strategy port and the frame builder
  typedef struct packed {
    logic valid;
    logic bank;
  } gft_order_event_t;

  // Template access from the registers
  typedef enum logic [1:0] {
    GFT_TMPL_WRITE_LINE = 2'd0,
    GFT_TMPL_WRITE_DESC = 2'd1,
    GFT_TMPL_COMMIT = 2'd2,
    GFT_TMPL_INVALIDATE = 2'd3
  } gft_template_op_e;

  typedef struct packed {
    logic        valid;
    gft_template_op_e op;
    logic [GFT_TEMPLATE_W-1:0] template_id;
    logic [3:0]  word;
    logic [GFT_WORD_W-1:0] line;
    gft_template_desc_t desc;
  } gft_template_req_t;

  typedef struct packed {
    logic        ready;     // request taken this cycle
    logic        error;     // descriptor refused at commit
    logic [15:0] sum;       // template sum of the last commit
  } gft_template_status_t;

  // Host frame read port of the slow path, one 64-bit word per read
  typedef struct packed {
    logic        valid;
    logic        last;
    logic [7:0]  keep;
    logic [63:0] data;
  } gft_host_word_t;

  typedef struct packed {
    logic read;      // take the presented word
    logic rewind;    // frame flushed: return to its first word
    logic release_frame; // frame sent: free its words
  } gft_host_read_t;

  // Countable events, one bit each; every unit drives only its own fields.
  // The first field is the highest counter index.
  typedef struct packed {
    logic mac_tx_oversize;
    logic pcs_rx_local_fault;
    logic pcs_hi_ber;
    logic pcs_illegal_sequence;
    logic pcs_errored_block;
    logic pcs_lock_lost;
    logic mac_rx_good;
    logic mac_rx_crc_error;
    logic mac_rx_runt;
    logic mac_rx_oversize;
    logic mac_rx_code_error;
    logic mac_tx_frame;
    logic mac_tx_error_block;
    logic tcp_rx_checksum_error;
    logic tcp_rx_slow_frame;
    logic tcp_rx_ooo_drop;
    logic tcp_rx_no_cell_drop;
    logic tcp_rx_old_drop;
    logic tcp_rx_freeze;
    logic rx_delivered_segment;
    logic host_rx_rollback;
    logic host_tx_frame;
    logic arm_accept;
    logic arm_refuse;
    logic order_commit;
    logic order_abort;
    logic order_late_miss;
    logic stray_command;
    logic late_duplicate;
    logic rto_expiry;
    logic fast_retransmit;
    logic window_probe;
    logic retransmit_frame;
    logic pure_ack_frame;
    logic tcp_tx_freeze;
    logic host_tx_drop;
  } gft_events_t;

  localparam int unsigned GFT_EVENTS = $bits(gft_events_t);

  // One's complement add
  function automatic logic [15:0] gft_ones_add(input logic [15:0] a, input logic [15:0] b);
    logic [16:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[15:0] + {15'd0, sum[16]};
  endfunction

endpackage
