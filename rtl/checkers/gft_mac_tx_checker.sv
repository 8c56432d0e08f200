// Pre-block handshake and gap assertions for gft_mac_tx
module gft_mac_tx_checker
  import gft_pkg::*;
#(
    parameter int unsigned MAX_BLOCKS = 192,
    localparam int unsigned BLOCKS_W = $clog2(MAX_BLOCKS + 1)
) (
    input logic                clk,
    input logic                rst_n,
    input logic                gbx_mactx_load,
    input logic                frame_mactx_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only some fields of these structs are checked
    input gft_link_t           pcsrx_mactx_link,
    input gft_preblock_t       frame_mactx_preblock,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                start_take,
    input logic                frame_mactx_start_lane4,
    input logic                mactx_frame_pop,
    input logic          [1:0] mactx_frame_start_ok,
    input logic                mactx_frame_end,
    input gft_xgmii_t          mactx_pcstx_xgmii,
    input logic                mactx_pcstx_start,
    input logic                in_frame,
    input logic                tail_pending,
    input logic          [3:0] gap_bytes,
    input logic [BLOCKS_W-1:0] frame_blocks,
    input logic                oversize
);

  logic fault;
  logic start_allowed;
  logic discarding;

  assign fault = pcsrx_mactx_link.local_fault || pcsrx_mactx_link.remote_fault;
  assign start_allowed = mactx_frame_start_ok[frame_mactx_preblock.start_lane4];

  // A frame cut by mac_tx runs on in the frame builder until its eof or error
  // pre-block. Its leftovers are legal outside a frame, so track them here.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discarding <= 1'b0;
    end else if (gbx_mactx_load) begin
      if (mactx_frame_pop && (frame_mactx_preblock.eof || frame_mactx_preblock.error)) begin
        discarding <= 1'b0;
      end else if (mactx_frame_end && in_frame) begin
        discarding <= 1'b1;
      end else if (mactx_frame_pop && frame_mactx_preblock.sof) begin
        discarding <= fault && !frame_mactx_preblock.mute;
      end
    end
  end

  // Load handshake
  a_pop_on_load :
  assert property (@(posedge clk) disable iff (!rst_n)
    mactx_frame_pop |-> gbx_mactx_load && (frame_mactx_valid || start_take))
  else $error("gft_mac_tx: pop outside a load of a valid pre-block");

  // The start bypass only ever meets an empty pre-block path
  a_start_alone :
  assert property (@(posedge clk) disable iff (!rst_n) start_take |-> !frame_mactx_valid)
  else $error("gft_mac_tx: start bypass beside a valid pre-block");

  a_end_on_load :
  assert property (@(posedge clk) disable iff (!rst_n) mactx_frame_end |-> gbx_mactx_load)
  else $error("gft_mac_tx: frame end outside a load");

  a_state_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !gbx_mactx_load |=> $stable(
      {in_frame, tail_pending, gap_bytes, mactx_frame_start_ok}
  ))
  else $error("gft_mac_tx: state moved without a load");

  // Gap rule
  a_start_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    mactx_frame_pop && !start_take && frame_mactx_preblock.sof && !frame_mactx_preblock.mute && !fault
    |-> start_allowed)
  else $error("gft_mac_tx: start popped against the gap rule");

  a_bypass_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_take |-> mactx_frame_start_ok[frame_mactx_start_lane4])
  else $error("gft_mac_tx: bypass start against the gap rule");

  a_start_ok_lane0 :
  assert property (@(posedge clk) disable iff (!rst_n)
    mactx_frame_start_ok[0] |-> !in_frame && !tail_pending && gap_bytes >= 4'd12)
  else $error("gft_mac_tx: lane 0 start offered with a gap of %0d", gap_bytes);

  a_start_ok_lane4 :
  assert property (@(posedge clk) disable iff (!rst_n)
    mactx_frame_start_ok[1] |-> !in_frame && !tail_pending && gap_bytes >= 4'd8)
  else $error("gft_mac_tx: lane 4 start offered with a gap of %0d", gap_bytes);

  // Block order that a Clause 49 receiver accepts. It turns a start block
  // straight after an error block into errors, and a terminate block that is
  // not followed by an idle or start block as well.
  logic word_error;
  logic word_term;
  logic word_start;
  logic error_loaded;
  logic error_before;
  logic term_loaded;

  always_comb begin
    word_error = mactx_pcstx_xgmii.ctrl == 8'hff;
    word_term  = 1'b0;
    for (int unsigned i = 0; i < 8; i++) begin
      word_error = word_error && mactx_pcstx_xgmii.data[8*i+:8] == GFT_CHAR_ERROR;
      word_term  = word_term || (mactx_pcstx_xgmii.ctrl[i]
                                 && mactx_pcstx_xgmii.data[8*i+:8] == GFT_CHAR_TERM);
    end
    word_start = mactx_pcstx_start
                 || (mactx_pcstx_xgmii.ctrl[0] && mactx_pcstx_xgmii.data[7:0] == GFT_CHAR_START)
                 || (mactx_pcstx_xgmii.ctrl[4] && mactx_pcstx_xgmii.data[39:32] == GFT_CHAR_START);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_loaded <= 1'b0;
      error_before <= 1'b0;
      term_loaded  <= 1'b0;
    end else if (gbx_mactx_load) begin
      error_loaded <= !mactx_pcstx_start && word_error;
      error_before <= error_loaded;
      term_loaded  <= !mactx_pcstx_start && word_term;
    end
  end

  a_no_start_after_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    gbx_mactx_load && error_loaded |-> !word_start)
  else $error("gft_mac_tx: start block right after an error block");

  a_no_error_after_term :
  assert property (@(posedge clk) disable iff (!rst_n)
    gbx_mactx_load && term_loaded |-> mactx_pcstx_start || !word_error)
  else $error("gft_mac_tx: error block right after a terminate block");

  a_tail_holds_preblock :
  assert property (@(posedge clk) disable iff (!rst_n) tail_pending |-> !mactx_frame_pop)
  else $error("gft_mac_tx: pre-block popped while the FCS tail is due");

  // Frame builder side of the contract
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    gbx_mactx_load && in_frame && !fault |-> frame_mactx_valid)
  else $error("gft_mac_tx: no pre-block in the middle of a frame");

  a_no_start_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    gbx_mactx_load && in_frame && frame_mactx_valid |-> !frame_mactx_preblock.sof)
  else $error("gft_mac_tx: start pre-block inside a frame");

  a_no_stray_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    gbx_mactx_load && frame_mactx_valid && !in_frame && !tail_pending && !fault && !discarding
    |-> frame_mactx_preblock.sof || frame_mactx_preblock.mute)
  else $error("gft_mac_tx: frame data outside a frame");

  a_last_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_mactx_valid && frame_mactx_preblock.eof && !frame_mactx_preblock.sof && !frame_mactx_preblock.mute && !frame_mactx_preblock.error
    |-> frame_mactx_preblock.crc_mask == 8'hff >> (3'd7 - frame_mactx_preblock.last_lane))
  else $error("gft_mac_tx: CRC mask of the last block does not end at its last lane");

  // Frame length guard. The frame-termination proof shows the same bound on
  // the wire whatever the frame builder presents.
  a_frame_blocks :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_frame |-> 32'(frame_blocks) < MAX_BLOCKS)
  else $error("gft_mac_tx: frame open after %0d blocks", frame_blocks);

  a_oversize_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
    gbx_mactx_load && oversize |-> mactx_frame_end && mactx_pcstx_xgmii.ctrl == 8'hff)
  else $error("gft_mac_tx: over-long frame not cut by an error block");

  // Coverage
  c_tail_block :
  cover property (@(posedge clk) disable iff (!rst_n) gbx_mactx_load && tail_pending);

  c_start_second_after_error :
  cover property (@(posedge clk) disable iff (!rst_n) gbx_mactx_load && error_before && word_start);

  c_start_held :
  cover property (@(posedge clk) disable iff (!rst_n)
    gbx_mactx_load && frame_mactx_valid && frame_mactx_preblock.sof && !mactx_frame_pop);

endmodule

bind gft_mac_tx gft_mac_tx_checker #(
    .MAX_BLOCKS(MAX_BLOCKS)
) u_mac_tx_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .gbx_mactx_load         (gbx_mactx_load),
    .pcsrx_mactx_link       (pcsrx_mactx_link),
    .frame_mactx_valid      (frame_mactx_valid),
    .frame_mactx_preblock   (frame_mactx_preblock),
    .start_take             (start_take),
    .frame_mactx_start_lane4(frame_mactx_start_lane4),
    .mactx_frame_pop        (mactx_frame_pop),
    .mactx_frame_start_ok   (mactx_frame_start_ok),
    .mactx_frame_end        (mactx_frame_end),
    .mactx_pcstx_xgmii      (mactx_pcstx_xgmii),
    .mactx_pcstx_start      (mactx_pcstx_start),
    .in_frame               (in_frame),
    .tail_pending           (tail_pending),
    .gap_bytes              (gap_bytes),
    .frame_blocks           (frame_blocks),
    .oversize               (oversize)
);
