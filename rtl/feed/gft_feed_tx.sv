// Transmitter of one line. It takes whole frames from the request unit or the
// host unit, picked at frame boundaries, and adds the preamble, padding, FCS
// and the minimum gap before the engine's Clause 49 transmit PCS. While the
// line's receive side sees a fault, frames offered to it are taken and
// discarded, and the line sends remote fault or idle as Clause 46 asks.
module gft_feed_tx
  import gft_pkg::*;
  import gft_crc32_pkg::*;
  import gft_feed_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    store_tx_init_done,
    input  logic                                    gbx_tx_request,
    output logic                  [GFT_BLOCK_W-1:0] tx_gbx_block,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the two fault bits matter here
    input  gft_link_t                               pcsrx_tx_link,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                    request_tx_valid,
    input  gft_feed_frame_word_t                    request_tx_word,
    output logic                                    tx_request_ready,
    input  logic                                    host_tx_valid,
    input  gft_feed_frame_word_t                    host_tx_word,
    output logic                                    tx_host_ready,
    output gft_feed_line_events_t                   tx_regs_events
);

  localparam int unsigned LANES = 8;
  localparam int unsigned FCS_BYTES = 4;
  localparam int unsigned WORD_W = $bits(gft_feed_frame_word_t);
  localparam int unsigned FETCH_DEPTH = 2;
  localparam int unsigned INDEX_W = 4;

  // Frames shorter than 60 bytes are padded up to word 7, lane 3
  localparam logic [INDEX_W-1:0] PAD_LAST_INDEX = 4'd7;
  localparam logic [2:0] PAD_LAST_LANE = 3'd3;

  // The last frame byte in lane 2 or below leaves room for the FCS and the
  // terminate in the same block
  localparam logic [2:0] LAST_LANE_FITS = 3'd2;

  // Idle blocks owed after a terminate. Every start is in lane 0, so a
  // terminate in lane 5 to 7 needs two idle blocks for a 12-byte gap and one
  // in lane 0 to 4 needs one. Reset owes two, since it may have cut a frame.
  localparam int unsigned OWED_W = 2;
  localparam logic [OWED_W-1:0] OWED_AFTER_RESET = 2'd2;
  localparam logic [OWED_W-1:0] OWED_TERM_HIGH = 2'd2;
  localparam logic [OWED_W-1:0] OWED_TERM_LOW = 2'd1;

  localparam logic SOURCE_REQUEST = 1'b0;
  localparam logic SOURCE_HOST = 1'b1;

  localparam gft_xgmii_t XGMII_START = '{
      ctrl: 8'h01,
      data: {GFT_SFD, {6{GFT_PREAMBLE}}, GFT_CHAR_START}
  };
  localparam gft_xgmii_t XGMII_REMOTE_FAULT = '{
      ctrl: 8'hf1,
      data: {{4{GFT_CHAR_IDLE}}, 8'h02, 8'h00, 8'h00, GFT_CHAR_SEQ}
  };

  typedef enum logic [1:0] {
    FRAME_NONE,
    FRAME_FETCH,
    FRAME_SEND,
    FRAME_FLUSH
  } frame_state_e;

  typedef enum logic [2:0] {
    SEND_IDLE,
    SEND_START,
    SEND_DATA,
    SEND_LAST,
    SEND_TAIL
  } action_e;

  logic load;
  logic fault;

  assign load  = gbx_tx_request;
  assign fault = pcsrx_tx_link.local_fault || pcsrx_tx_link.remote_fault;

  // State
  frame_state_e                       frame_state;
  frame_state_e                       frame_state_next;
  logic                               source;
  logic                               last_source;
  logic                               fetched_last;
  logic                               padding;
  logic                 [INDEX_W-1:0] word_index;
  logic                 [ OWED_W-1:0] idles_owed;
  logic                 [       31:0] crc;
  logic                               tail_pending;
  logic                               tail_source;
  logic                 [       31:0] tail_fcs;
  logic                 [        2:0] tail_lanes;

  // Source pick
  logic                               pick;
  logic                               pick_source;
  logic                               source_valid;
  gft_feed_frame_word_t               source_word;
  logic                               source_ready;
  logic                               source_take;

  always_comb begin
    pick = frame_state == FRAME_NONE && store_tx_init_done && (request_tx_valid || host_tx_valid);
    if (request_tx_valid && host_tx_valid) begin
      pick_source = !last_source;
    end else begin
      pick_source = host_tx_valid ? SOURCE_HOST : SOURCE_REQUEST;
    end
  end

  assign source_valid = source == SOURCE_HOST ? host_tx_valid : request_tx_valid;
  assign source_word  = source == SOURCE_HOST ? host_tx_word : request_tx_word;

  // Fetch buffer
  logic                                         fetch_full;
  logic                                         fetch_empty;
  logic                                         fetch_push;
  logic                                         fetch_pop;
  logic                                         fetch_pop_send;
  gft_feed_frame_word_t                         fetch_head;
  logic                 [           WORD_W-1:0] fetch_head_bits;
  logic                 [$clog2(FETCH_DEPTH):0] fetch_level;

  always_comb begin
    case (frame_state)
      FRAME_FETCH, FRAME_SEND: source_ready = !fetched_last && !fetch_full;
      FRAME_FLUSH:             source_ready = !fetched_last;
      default:                 source_ready = 1'b0;
    endcase
  end

  assign source_take      = source_valid && source_ready;
  assign fetch_push       = source_take && frame_state != FRAME_FLUSH;
  assign tx_request_ready = source_ready && source == SOURCE_REQUEST;
  assign tx_host_ready    = source_ready && source == SOURCE_HOST;
  assign fetch_head       = gft_feed_frame_word_t'(fetch_head_bits);

  gft_fifo #(
      .WIDTH(WORD_W),
      .DEPTH(FETCH_DEPTH)
  ) u_fetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fetch_push),
      .push_data(source_word),
      .full     (fetch_full),
      .pop      (fetch_pop),
      .pop_data (fetch_head_bits),
      .empty    (fetch_empty),
      .level    (fetch_level)
  );

  // Current word, padded with zeros up to 60 bytes
  logic [63:0] word_data;
  logic        word_last;
  logic [ 2:0] word_last_lane;
  logic [ 2:0] head_last_lane;
  logic        head_short;

  always_comb begin
    head_last_lane = '0;
    for (int unsigned i = 1; i < LANES; i++) begin
      if (fetch_head.keep[i]) head_last_lane = 3'(i);
    end
    head_short = word_index < PAD_LAST_INDEX;

    for (int unsigned i = 0; i < LANES; i++) begin
      word_data[8*i+:8] = fetch_head.keep[i] && !padding ? fetch_head.data[8*i+:8] : 8'h00;
    end

    if (padding) begin
      word_last      = word_index == PAD_LAST_INDEX;
      word_last_lane = PAD_LAST_LANE;
    end else begin
      word_last = fetch_head.last && !head_short;
      if (word_index == PAD_LAST_INDEX && head_last_lane < PAD_LAST_LANE) begin
        word_last_lane = PAD_LAST_LANE;
      end else begin
        word_last_lane = head_last_lane;
      end
    end
  end

  // CRC over 1 to 8 bytes of the current word
  typedef gft_crc32_data_mask_t [LANES:1] data_masks_t;
  typedef gft_crc32_state_mask_t [LANES:1] state_masks_t;

  function automatic data_masks_t data_masks();
    data_masks_t masks;
    for (int unsigned n = 1; n <= LANES; n++) begin
      masks[n] = gft_crc32_data_mask(n);
    end
    return masks;
  endfunction

  function automatic state_masks_t state_masks();
    state_masks_t masks;
    for (int unsigned n = 1; n <= LANES; n++) begin
      masks[n] = gft_crc32_state_mask(n);
    end
    return masks;
  endfunction

  localparam data_masks_t DATA_MASKS = data_masks();
  localparam state_masks_t STATE_MASKS = state_masks();

  logic [LANES:1][31:0] crc_by_bytes;
  logic [   31:0]       fcs;

  always_comb begin
    for (int unsigned n = 1; n <= LANES; n++) begin
      for (int unsigned j = 0; j < 32; j++) begin
        crc_by_bytes[n][j] = ^(crc & STATE_MASKS[n][j]) ^ ^(word_data & DATA_MASKS[n][j]);
      end
    end
    fcs = ~crc_by_bytes[{1'b0, word_last_lane}+4'd1];
  end

  // Block decision
  logic    start;
  action_e action;

  // A spilled FCS goes out while the next frame is already being fetched
  assign start = frame_state == FRAME_FETCH && !fetch_empty && !tail_pending && idles_owed == '0
                 && !fault;

  always_comb begin
    if (tail_pending) begin
      action = SEND_TAIL;
    end else begin
      case (frame_state)
        FRAME_FETCH: action = start ? SEND_START : SEND_IDLE;
        FRAME_SEND:  action = word_last ? SEND_LAST : SEND_DATA;
        default:     action = SEND_IDLE;
      endcase
    end
  end

  assign fetch_pop_send = load && action inside {SEND_DATA, SEND_LAST} && !padding;
  assign fetch_pop      = fetch_pop_send || (frame_state == FRAME_FLUSH && !fetch_empty);

  // Word to the PCS
  gft_xgmii_t idle_word;
  gft_xgmii_t last_word;
  gft_xgmii_t tail_word;
  gft_xgmii_t xgmii;

  always_comb begin
    idle_word = pcsrx_tx_link.local_fault ? XGMII_REMOTE_FAULT : GFT_XGMII_IDLE;

    // Frame bytes, FCS, then the terminate if it fits
    for (int unsigned i = 0; i < LANES; i++) begin
      if (i <= 32'(word_last_lane)) begin
        last_word.ctrl[i]      = 1'b0;
        last_word.data[8*i+:8] = word_data[8*i+:8];
      end else if (i <= 32'(word_last_lane) + FCS_BYTES) begin
        last_word.ctrl[i]      = 1'b0;
        last_word.data[8*i+:8] = fcs[8*2'(i-32'(word_last_lane)-1)+:8];
      end else if (i == 32'(word_last_lane) + FCS_BYTES + 1) begin
        last_word.ctrl[i]      = 1'b1;
        last_word.data[8*i+:8] = GFT_CHAR_TERM;
      end else begin
        last_word.ctrl[i]      = 1'b1;
        last_word.data[8*i+:8] = GFT_CHAR_IDLE;
      end
    end

    // FCS bytes that spilled into the next block
    for (int unsigned i = 0; i < LANES; i++) begin
      if (i < 32'(tail_lanes)) begin
        tail_word.ctrl[i]      = 1'b0;
        tail_word.data[8*i+:8] = tail_fcs[8*2'(FCS_BYTES-32'(tail_lanes)+i)+:8];
      end else if (i == 32'(tail_lanes)) begin
        tail_word.ctrl[i]      = 1'b1;
        tail_word.data[8*i+:8] = GFT_CHAR_TERM;
      end else begin
        tail_word.ctrl[i]      = 1'b1;
        tail_word.data[8*i+:8] = GFT_CHAR_IDLE;
      end
    end

    case (action)
      SEND_START: xgmii = XGMII_START;
      SEND_DATA:  xgmii = '{ctrl: 8'h00, data: word_data};
      SEND_LAST:  xgmii = last_word;
      SEND_TAIL:  xgmii = tail_word;
      default:    xgmii = idle_word;
    endcase
  end

  gft_pcs_tx u_pcs_tx (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .gbx_pcstx_request      (load),
      .mactx_pcstx_xgmii      (xgmii),
      .mactx_pcstx_start      (1'b0),
      .mactx_pcstx_start_lane4(1'b0),
      .pcstx_gbx_block        (tx_gbx_block)
  );

  // Frame sequence
  logic last_fits;
  logic term_sent;
  logic term_source;
  logic flush_start;
  logic flush_done;

  assign last_fits   = word_last_lane <= LAST_LANE_FITS;
  assign term_sent   = load && (action == SEND_TAIL || (action == SEND_LAST && last_fits));
  assign term_source = action == SEND_TAIL ? tail_source : source;
  assign flush_start = fault && (frame_state == FRAME_FETCH || pick);
  assign flush_done  = frame_state == FRAME_FLUSH && fetched_last && fetch_level <= 1;

  always_comb begin
    frame_state_next = frame_state;
    case (frame_state)
      FRAME_NONE: begin
        if (pick) frame_state_next = fault ? FRAME_FLUSH : FRAME_FETCH;
      end
      FRAME_FETCH: begin
        if (fault) begin
          frame_state_next = FRAME_FLUSH;
        end else if (load && start) begin
          frame_state_next = FRAME_SEND;
        end
      end
      FRAME_SEND: begin
        if (load && action == SEND_LAST) frame_state_next = FRAME_NONE;
      end
      FRAME_FLUSH: begin
        if (flush_done) frame_state_next = FRAME_NONE;
      end
      default: frame_state_next = FRAME_NONE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_state  <= FRAME_NONE;
      source       <= SOURCE_REQUEST;
      last_source  <= SOURCE_HOST;
      fetched_last <= 1'b0;
    end else begin
      frame_state <= frame_state_next;
      if (pick) begin
        source       <= pick_source;
        last_source  <= pick_source;
        fetched_last <= 1'b0;
      end else if (source_take && source_word.last) begin
        fetched_last <= 1'b1;
      end
    end
  end

  // Word count and padding, moved by loads of frame words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_index <= '0;
      padding    <= 1'b0;
    end else if (load && action == SEND_START) begin
      word_index <= '0;
      padding    <= 1'b0;
    end else if (load && action == SEND_DATA) begin
      if (word_index != '1) word_index <= word_index + 1'b1;
      if (!padding && fetch_head.last) padding <= 1'b1;
    end
  end

  // CRC, spilled FCS and gap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc          <= GFT_CRC_INIT;
      tail_pending <= 1'b0;
      tail_source  <= SOURCE_REQUEST;
      tail_fcs     <= '0;
      tail_lanes   <= '0;
      idles_owed   <= OWED_AFTER_RESET;
    end else if (load) begin
      case (action)
        SEND_START: crc <= GFT_CRC_INIT;
        SEND_DATA:  crc <= crc_by_bytes[LANES];
        SEND_LAST: begin
          tail_pending <= !last_fits;
          tail_source  <= source;
          tail_fcs     <= fcs;
          tail_lanes   <= word_last_lane - 3'd3;
          idles_owed   <= last_fits ? OWED_TERM_HIGH : OWED_TERM_LOW;
        end
        SEND_TAIL: begin
          tail_pending <= 1'b0;
          idles_owed   <= OWED_TERM_LOW;
        end
        default: begin
          if (idles_owed != '0) idles_owed <= idles_owed - 1'b1;
        end
      endcase
    end
  end

  // Events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_regs_events <= '0;
    end else begin
      tx_regs_events                  <= '0;
      tx_regs_events.tx_request_frame <= term_sent && term_source == SOURCE_REQUEST;
      tx_regs_events.tx_host_frame    <= term_sent && term_source == SOURCE_HOST;
      tx_regs_events.tx_fault_flush   <= flush_start;
    end
  end

endmodule
