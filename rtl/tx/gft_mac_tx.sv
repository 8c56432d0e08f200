// Transmit MAC: turns the frame builder's pre-blocks into XGMII-like words for
// the PCS in the same cycle. It adds the start character, the FCS and the
// terminate, holds the inter-frame gap and cuts a frame with an error block on
// an abort, a link fault, an empty FIFO or a frame that runs past MAX_BLOCKS
// blocks. State moves only on a gearbox load.
// A start block requested on the start bypass carries no frame bytes, so it is
// only passed on to the PCS, which keeps it encoded and scrambled in advance.
module gft_mac_tx
  import gft_pkg::*;
  import gft_crc32_pkg::*;
#(
    // Pre-blocks of the longest frame, its start block included (1522 bytes
    // with FCS after a lane 4 start)
    parameter int unsigned MAX_BLOCKS = 192
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                gbx_mactx_load,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the two fault bits matter here
    input  gft_link_t           pcsrx_mactx_link,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                frame_mactx_valid,
    input  gft_preblock_t       frame_mactx_preblock,
    input  logic                frame_mactx_start,
    input  logic                frame_mactx_start_lane4,
    output logic                mactx_frame_pop,
    output logic          [1:0] mactx_frame_start_ok,
    output logic                mactx_frame_end,
    output gft_xgmii_t          mactx_pcstx_xgmii,
    output logic                mactx_pcstx_start,
    output logic                mactx_pcstx_start_lane4,
    output gft_events_t         mactx_regs_events
);

  localparam int unsigned LANES = 8;
  localparam int unsigned FCS_BYTES = 4;
  localparam int unsigned GAP_W = 4;
  localparam logic [GAP_W-1:0] GAP_FULL = 4'd12;
  localparam logic [GAP_W-1:0] GAP_LANE4 = 4'd8;
  localparam logic [2:0] LAST_LANE_FITS = 3'd2;
  localparam int unsigned BLOCKS_W = $clog2(MAX_BLOCKS + 1);
  localparam logic [BLOCKS_W-1:0] LAST_BLOCK = BLOCKS_W'(MAX_BLOCKS - 1);

  localparam gft_xgmii_t XGMII_ERROR = '{ctrl: 8'hff, data: {LANES{GFT_CHAR_ERROR}}};
  localparam gft_xgmii_t XGMII_REMOTE_FAULT = '{
      ctrl: 8'hf1,
      data: {{4{GFT_CHAR_IDLE}}, 8'h02, 8'h00, 8'h00, GFT_CHAR_SEQ}
  };

  typedef enum logic [2:0] {
    SEND_IDLE,
    SEND_START,
    SEND_DATA,
    SEND_LAST,
    SEND_TAIL,
    SEND_ERROR,
    SEND_DROP
  } action_e;

  gft_preblock_t preblock;
  logic          fault;

  assign preblock = frame_mactx_preblock;
  assign fault    = pcsrx_mactx_link.local_fault || pcsrx_mactx_link.remote_fault;

  // State
  logic                in_frame;
  logic                tail_pending;
  logic [         2:0] tail_lanes;
  logic [        31:0] tail_fcs;
  logic [        31:0] crc;
  logic [   GAP_W-1:0] gap_bytes;
  logic [         1:0] start_ok;
  logic [BLOCKS_W-1:0] frame_blocks;
  logic                too_long;
  logic                oversize;

  // Pre-block MAX_BLOCKS - 1 of a frame must be its last. Otherwise it goes
  // out as an error block, so no fault of the frame builder can hold a frame
  // open on the wire.
  assign too_long = in_frame && (frame_blocks == LAST_BLOCK) && !preblock.eof;
  assign oversize = too_long && frame_mactx_valid && !fault
                    && !preblock.error && !preblock.mute && !preblock.sof;

  // CRC terms. The register part of every byte count depends only on flops, so
  // it settles early and only the data part is on the late pre-block path.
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

  logic [   63:0]       crc_data;
  logic [LANES:1][31:0] crc_by_bytes;
  logic [   31:0]       fcs;

  always_comb begin
    for (int unsigned i = 0; i < LANES; i++) begin
      crc_data[8*i+:8] = preblock.crc_mask[i] ? preblock.data[8*i+:8] : 8'h00;
    end
    for (int unsigned n = 1; n <= LANES; n++) begin
      for (int unsigned j = 0; j < 32; j++) begin
        crc_by_bytes[n][j] = ^(crc & STATE_MASKS[n][j]) ^ ^(crc_data & DATA_MASKS[n][j]);
      end
    end
    fcs = ~crc_by_bytes[{1'b0, preblock.last_lane}+4'd1];
  end

  // Next block decision
  logic    start_allowed;
  logic    pop_allowed;
  logic    tail_abort;
  action_e action;

  always_comb begin
    start_allowed = preblock.start_lane4 ? start_ok[1] : start_ok[0];
    tail_abort = 1'b0;
    pop_allowed   = !tail_pending
                    && (in_frame || fault || preblock.mute || !preblock.sof || start_allowed);

    // An abort can still reach a frame whose FCS spilled: an error pre-block
    // presented with the tail replaces it and is not popped.
    if (tail_pending) begin
      tail_abort = frame_mactx_valid && preblock.error && !preblock.sof;
      action = fault || tail_abort ? SEND_ERROR : SEND_TAIL;
    end else if (in_frame) begin
      if (fault || too_long || !frame_mactx_valid || preblock.error || preblock.mute || preblock.sof) begin
        action = SEND_ERROR;
      end else if (preblock.eof) begin
        action = SEND_LAST;
      end else begin
        action = SEND_DATA;
      end
    end else if (frame_mactx_valid && preblock.sof && !preblock.mute && !fault && start_allowed) begin
      // A frame aborted before its start block ends without wire activity. An
      // error block here could follow a terminate block, and a Clause 49
      // receiver would then discard the frame that terminate closed.
      action = preblock.error ? SEND_DROP : SEND_START;
    end else begin
      action = SEND_IDLE;
    end
  end

  // Start bypass. The pre-block path shows nothing to send whenever the
  // bypass asks for a start (the checker holds the frame builder to that), so
  // the late start request only picks the next state and the PCS block.
  logic start_take;

  assign start_take = frame_mactx_start && !in_frame && !tail_pending && !fault
                      && (frame_mactx_start_lane4 ? start_ok[1] : start_ok[0]);
  assign mactx_pcstx_start = start_take;
  assign mactx_pcstx_start_lane4 = frame_mactx_start_lane4;

  assign mactx_frame_pop = gbx_mactx_load && (start_take || (frame_mactx_valid && pop_allowed));

  // Block assembly
  logic              last_fits;
  gft_xgmii_t        last_word;
  gft_xgmii_t        tail_word;
  gft_xgmii_t        start_word;
  gft_xgmii_t        idle_word;
  gft_xgmii_t        word;
  logic       [63:0] control_chars;

  always_comb begin
    last_fits = preblock.last_lane <= LAST_LANE_FITS;

    // Frame bytes, then the FCS, then terminate and idles
    for (int unsigned i = 0; i < LANES; i++) begin
      if (i <= 32'(preblock.last_lane)) begin
        last_word.ctrl[i]      = 1'b0;
        last_word.data[8*i+:8] = preblock.data[8*i+:8];
      end else if (i <= 32'(preblock.last_lane) + FCS_BYTES) begin
        last_word.ctrl[i]      = 1'b0;
        last_word.data[8*i+:8] = fcs[8*2'(i-32'(preblock.last_lane)-1)+:8];
      end else if (i == 32'(preblock.last_lane) + FCS_BYTES + 1) begin
        last_word.ctrl[i]      = 1'b1;
        last_word.data[8*i+:8] = GFT_CHAR_TERM;
      end else begin
        last_word.ctrl[i]      = 1'b1;
        last_word.data[8*i+:8] = GFT_CHAR_IDLE;
      end
    end

    // FCS bytes that spilled past the last block, then terminate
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

    if (preblock.start_lane4) begin
      start_word.ctrl = 8'h1f;
      start_word.data = {preblock.data[63:40], GFT_CHAR_START, {4{GFT_CHAR_IDLE}}};
    end else begin
      start_word.ctrl = 8'h01;
      start_word.data = {preblock.data[63:8], GFT_CHAR_START};
    end

    idle_word = pcsrx_mactx_link.local_fault ? XGMII_REMOTE_FAULT : GFT_XGMII_IDLE;

    case (action)
      SEND_START: word = start_word;
      SEND_DATA:  word = '{ctrl: 8'h00, data: preblock.data};
      SEND_LAST:  word = last_word;
      SEND_TAIL:  word = tail_word;
      SEND_ERROR: word = XGMII_ERROR;
      default:    word = idle_word;
    endcase

    // Control characters again, from constants only. Control lanes take them
    // from here, so the PCS block-type decision has no path from the late
    // pre-block data or the FCS.
    for (int unsigned i = 0; i < LANES; i++) begin
      case (action)
        SEND_START: begin
          control_chars[8*i+:8] = i == 4 * 32'(preblock.start_lane4) ? GFT_CHAR_START : GFT_CHAR_IDLE;
        end
        SEND_LAST: begin
          control_chars[8*i+:8] = i == 32'(preblock.last_lane) + FCS_BYTES + 1 ? GFT_CHAR_TERM
                                                                                 : GFT_CHAR_IDLE;
        end
        SEND_TAIL: begin
          control_chars[8*i+:8] = i == 32'(tail_lanes) ? GFT_CHAR_TERM : GFT_CHAR_IDLE;
        end
        SEND_ERROR: begin
          control_chars[8*i+:8] = GFT_CHAR_ERROR;
        end
        default: begin
          control_chars[8*i+:8] = idle_word.data[8*i+:8];
        end
      endcase
    end

    mactx_pcstx_xgmii.ctrl = word.ctrl;
    for (int unsigned i = 0; i < LANES; i++) begin
      mactx_pcstx_xgmii.data[8*i+:8] = word.ctrl[i] ? control_chars[8*i+:8] : word.data[8*i+:8];
    end
  end

  // Frame ends
  logic term_sent;

  assign term_sent = action == SEND_TAIL || (action == SEND_LAST && last_fits);
  assign mactx_frame_end = gbx_mactx_load && (term_sent || action == SEND_ERROR || action == SEND_DROP);

  // State update
  logic             in_frame_next;
  logic             tail_pending_next;
  logic [GAP_W-1:0] gap_next;

  always_comb begin
    in_frame_next     = in_frame;
    tail_pending_next = tail_pending;
    gap_next          = gap_bytes;
    case (action)
      SEND_START: begin
        in_frame_next = 1'b1;
        gap_next      = '0;
      end
      SEND_LAST: begin
        in_frame_next     = 1'b0;
        tail_pending_next = !last_fits;
        gap_next          = last_fits ? GAP_W'(LAST_LANE_FITS + 3'd1 - preblock.last_lane) : '0;
      end
      SEND_TAIL: begin
        tail_pending_next = 1'b0;
        gap_next          = GAP_W'(LANES) - GAP_W'(tail_lanes);
      end
      // An error block counts as a terminate in lane 7, so one idle block
      // always separates it from the next start, as a Clause 49 receiver needs.
      SEND_ERROR: begin
        in_frame_next     = 1'b0;
        tail_pending_next = 1'b0;
        gap_next          = '0;
      end
      SEND_IDLE, SEND_DROP: begin
        gap_next = gap_bytes >= GAP_FULL - GAP_W'(LANES) ? GAP_FULL : gap_bytes + GAP_W'(LANES);
      end
      default: ;
    endcase
  end

  // A reset can cut a frame, and a Clause 49 receiver then needs two idle
  // blocks before the next start. The MAC still leaves reset ready to start,
  // because no frame can be requested before the initialization sweep that
  // follows every reset has ended.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame     <= 1'b0;
      tail_pending <= 1'b0;
      gap_bytes    <= GAP_FULL;
      start_ok     <= 2'b11;
    end else if (gbx_mactx_load && start_take) begin
      in_frame     <= 1'b1;
      tail_pending <= 1'b0;
      gap_bytes    <= '0;
      start_ok     <= 2'b00;
    end else if (gbx_mactx_load) begin
      in_frame     <= in_frame_next;
      tail_pending <= tail_pending_next;
      gap_bytes    <= gap_next;
      start_ok[0]  <= !in_frame_next && !tail_pending_next && gap_next >= GAP_FULL;
      start_ok[1]  <= !in_frame_next && !tail_pending_next && gap_next >= GAP_LANE4;
    end
  end

  // Blocks of the frame on the wire, its start block included
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_blocks <= '0;
    end else if (gbx_mactx_load && (start_take || action == SEND_START)) begin
      frame_blocks <= BLOCKS_W'(1);
    end else if (gbx_mactx_load && in_frame) begin
      frame_blocks <= frame_blocks + 1'b1;
    end
  end

  // CRC and the spilled FCS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc        <= GFT_CRC_INIT;
      tail_lanes <= '0;
      tail_fcs   <= '0;
    end else if (gbx_mactx_load && start_take) begin
      crc <= frame_mactx_start_lane4 ? GFT_CRC_INIT_LANE4 : GFT_CRC_INIT;
    end else if (gbx_mactx_load) begin
      if (action == SEND_START) begin
        crc <= preblock.start_lane4 ? GFT_CRC_INIT_LANE4 : GFT_CRC_INIT;
      end else if (action == SEND_DATA) begin
        crc <= crc_by_bytes[LANES];
      end
      if (action == SEND_LAST) begin
        tail_lanes <= preblock.last_lane - 3'd3;
        tail_fcs   <= fcs;
      end
    end
  end

  assign mactx_frame_start_ok = start_ok;

  // Events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mactx_regs_events <= '0;
    end else begin
      mactx_regs_events                    <= '0;
      mactx_regs_events.mac_tx_frame       <= gbx_mactx_load && term_sent;
      mactx_regs_events.mac_tx_error_block <= gbx_mactx_load && action == SEND_ERROR;
      mactx_regs_events.mac_tx_oversize    <= gbx_mactx_load && oversize;
    end
  end

endmodule
