// Frame termination and block sequence proof harness for gft_mac_tx and gft_pcs_tx
module gft_frame_termination_formal
  import gft_pkg::*;
#(
    parameter int unsigned MAX_BLOCKS = 8
) (
    input logic          clk,
    input logic          rst_n,
    input logic          gbx_request,
    input gft_link_t     link,
    input logic          frame_valid,
    input gft_preblock_t preblock,
    input logic          bypass_start,
    input logic          bypass_lane4
);

  localparam int unsigned COUNT_W = $clog2(MAX_BLOCKS + 2);
  localparam int unsigned PAYLOAD_W = 64;
  localparam int unsigned HISTORY_W = 58;
  localparam int unsigned TAP = 39;

  localparam logic [7:0] TYPE_CTRL = 8'h1e;
  localparam logic [7:0] TYPE_ORDERED = 8'h4b;
  localparam logic [7:0] TYPE_START0 = 8'h78;
  localparam logic [7:0] TYPE_START4 = 8'h33;
  localparam logic [6:0] CODE_ERROR = 7'h1e;

  // Reset once at the start
  logic initialized = 1'b0;

  always_ff @(posedge clk) begin
    initialized <= 1'b1;
  end

  always_comb begin
    assume (rst_n == initialized);
  end

  // Units under proof
  gft_xgmii_t                    xgmii;
  logic        [GFT_BLOCK_W-1:0] block;
  logic                          mac_pop;
  logic                          mac_start;
  logic                          mac_start_lane4;
  logic        [            1:0] mac_start_ok;
  logic                          mac_frame_end;
  gft_events_t                   mac_events;

  gft_mac_tx #(
      .MAX_BLOCKS(MAX_BLOCKS)
  ) u_mac_tx (
      .clk                 (clk),
      .rst_n               (rst_n),
      .gbx_mactx_load      (gbx_request),
      .pcsrx_mactx_link    (link),
      .frame_mactx_valid   (frame_valid),
      .frame_mactx_preblock(preblock),
      .frame_mactx_start   (bypass_start),
      .frame_mactx_start_lane4(bypass_lane4),
      .mactx_frame_pop     (mac_pop),
      .mactx_frame_start_ok(mac_start_ok),
      .mactx_frame_end     (mac_frame_end),
      .mactx_pcstx_xgmii   (xgmii),
      .mactx_pcstx_start   (mac_start),
      .mactx_pcstx_start_lane4(mac_start_lane4),
      .mactx_regs_events   (mac_events)
  );

  gft_pcs_tx u_pcs_tx (
      .clk              (clk),
      .rst_n            (rst_n),
      .gbx_pcstx_request(gbx_request),
      .mactx_pcstx_xgmii(xgmii),
      .mactx_pcstx_start(mac_start),
      .mactx_pcstx_start_lane4(mac_start_lane4),
      .pcstx_gbx_block  (block)
  );

  // Frame builder. It may present any pre-block in any cycle, frames of any
  // length included. The one rule kept is the start bypass contract: the
  // bypass asks for a start only in a cycle that presents no pre-block.
  always_comb begin
    if (bypass_start) begin
      assume (!frame_valid);
    end
  end

  // Taken blocks. The block presented in the cycle after a request is taken,
  // and it is descrambled with the last 58 bits of the block taken before it.
  logic                           taken;
  logic                           history_valid;
  logic [          HISTORY_W-1:0] history;
  logic [        GFT_BLOCK_W-1:0] block_previous;
  logic [          PAYLOAD_W-1:0] scrambled;
  logic [HISTORY_W+PAYLOAD_W-1:0] stream;
  logic [          PAYLOAD_W-1:0] plain;
  logic [                    1:0] sync;

  assign scrambled = block[GFT_BLOCK_W-1:2];
  assign sync      = block[1:0];
  assign stream    = {scrambled, history};

  always_comb begin
    for (int i = 0; i < PAYLOAD_W; i++) begin
      plain[i] = stream[HISTORY_W+i] ^ stream[HISTORY_W+i-TAP] ^ stream[i];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken          <= 1'b0;
      history_valid  <= 1'b0;
      history        <= '0;
      block_previous <= '0;
    end else begin
      taken          <= gbx_request;
      block_previous <= block;
      if (!history_valid || taken) begin
        history_valid <= 1'b1;
        history       <= scrambled[PAYLOAD_W-1:PAYLOAD_W-HISTORY_W];
      end
    end
  end

  // Block classification
  logic is_data;
  logic is_control;
  logic is_start;
  logic is_term;
  logic is_error;
  logic is_idle_or_ordered;

  always_comb begin
    is_data = sync == GFT_SYNC_DATA;
    is_control = sync == GFT_SYNC_CTRL;
    is_start = is_control && (plain[7:0] == TYPE_START0 || plain[7:0] == TYPE_START4);
    is_term    = is_control && (plain[7:0] inside {8'h87, 8'h99, 8'haa, 8'hb4, 8'hcc, 8'hd2, 8'he1, 8'hff});
    is_error = is_control && plain == {{8{CODE_ERROR}}, TYPE_CTRL};
    is_idle_or_ordered = is_control && (plain[7:0] == TYPE_CTRL || plain[7:0] == TYPE_ORDERED);
  end

  // Frame on the wire
  logic               wire_open;
  logic [COUNT_W-1:0] wire_blocks;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wire_open   <= 1'b0;
      wire_blocks <= '0;
    end else if (taken && history_valid) begin
      if (wire_open) begin
        wire_open   <= is_data;
        wire_blocks <= wire_blocks + 1'b1;
      end else begin
        wire_open   <= is_start;
        wire_blocks <= '0;
      end
    end
  end

  // Properties
  logic sequence_ok;
  logic bound_ok;
  logic hold_ok;

  always_comb begin
    if (wire_open) begin
      sequence_ok = is_data || is_term || is_error;
    end else begin
      sequence_ok = is_start || is_idle_or_ordered;
    end
    bound_ok = !wire_open || (wire_blocks < COUNT_W'(MAX_BLOCKS));
    hold_ok  = taken || (block == block_previous);
  end

  a_block_sequence :
  assert property (@(posedge clk) !rst_n || !taken || !history_valid || sequence_ok);

  a_frame_bound :
  assert property (@(posedge clk) !rst_n || bound_ok);

  a_block_holds :
  assert property (@(posedge clk) !rst_n || !history_valid || hold_ok);

  // A Clause 49 receiver replaces a start that follows an error block with
  // errors, and discards the frame a terminate ended when an error follows.
  logic last_error;
  logic last_term;
  logic error_two_back;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_error     <= 1'b0;
      last_term      <= 1'b0;
      error_two_back <= 1'b0;
    end else if (taken && history_valid) begin
      last_error     <= is_error;
      last_term      <= is_term;
      error_two_back <= last_error;
    end
  end

  a_no_start_after_error :
  assert property (@(posedge clk) !rst_n || !taken || !history_valid || !last_error || !is_start);

  a_no_error_after_term :
  assert property (@(posedge clk) !rst_n || !taken || !history_valid || !last_term || !is_error);

  // Reachability of the longest frame, an abort and the earliest start after it
  c_longest_frame :
  cover property (@(posedge clk) rst_n && taken && wire_open && (wire_blocks == COUNT_W'(MAX_BLOCKS - 1))
                  && is_term);

  c_error_in_frame :
  cover property (@(posedge clk) rst_n && taken && wire_open && is_error);

  c_oversize_cut :
  cover property (@(posedge clk) rst_n && gbx_request && u_mac_tx.oversize);

  c_start_after_error_gap :
  cover property (@(posedge clk) rst_n && taken && history_valid && is_start && error_two_back);

  // Helper invariants that make the proof inductive. The wire view lags the
  // loaded block by one cycle after a request.
  logic [COUNT_W-1:0] loaded_blocks;
  logic [COUNT_W-1:0] loaded_previous;
  logic               pcs_open_previous;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_blocks     <= '0;
      loaded_previous   <= '0;
      pcs_open_previous <= 1'b0;
    end else begin
      loaded_previous   <= loaded_blocks;
      pcs_open_previous <= u_pcs_tx.frame_open;
      if (gbx_request) begin
        loaded_blocks <= u_pcs_tx.frame_open ? loaded_blocks + 1'b1 : '0;
      end
    end
  end

  logic [HISTORY_W-1:0] history_expected;
  logic                 scrambler_ok;
  logic                 history_ok;
  logic                 frame_state_ok;
  logic                 mac_state_ok;

  always_comb begin
    history_expected = taken ? block_previous[GFT_BLOCK_W-1-:HISTORY_W] : block[GFT_BLOCK_W-1-:HISTORY_W];
    scrambler_ok = u_pcs_tx.scrambler == block[GFT_BLOCK_W-1-:HISTORY_W];
    history_ok = !history_valid || (history == history_expected);

    frame_state_ok = !history_valid
        || (taken ? (wire_open == pcs_open_previous) && (!wire_open || wire_blocks == loaded_previous)
                  : (wire_open == u_pcs_tx.frame_open) && (!wire_open || wire_blocks == loaded_blocks));

    mac_state_ok = u_pcs_tx.frame_open == (u_mac_tx.in_frame || u_mac_tx.tail_pending);
    if (u_mac_tx.in_frame) begin
      mac_state_ok = mac_state_ok && (loaded_blocks + 1'b1 == COUNT_W'(u_mac_tx.frame_blocks))
          && (COUNT_W'(u_mac_tx.frame_blocks) < COUNT_W'(MAX_BLOCKS));
    end
    if (u_mac_tx.tail_pending) begin
      mac_state_ok = mac_state_ok && !u_mac_tx.in_frame
          && (loaded_blocks + 1'b1 == COUNT_W'(u_mac_tx.frame_blocks))
          && (COUNT_W'(u_mac_tx.frame_blocks) <= COUNT_W'(MAX_BLOCKS));
    end
  end

  // Type of the block in the PCS register, from the coded block at its
  // request, and of the one before it
  logic coded_control;
  logic coded_error;
  logic coded_term;
  logic held_error;
  logic held_term;
  logic held_error_before;
  logic held_term_before;

  always_comb begin
    coded_control = !u_pcs_tx.start_sel && (u_pcs_tx.coded_sync == GFT_SYNC_CTRL);
    coded_error = coded_control && (u_pcs_tx.coded_payload == {{8{CODE_ERROR}}, TYPE_CTRL});
    coded_term = coded_control
        && (u_pcs_tx.coded_payload[7:0] inside {8'h87, 8'h99, 8'haa, 8'hb4, 8'hcc, 8'hd2, 8'he1, 8'hff});
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_error        <= 1'b0;
      held_term         <= 1'b0;
      held_error_before <= 1'b0;
      held_term_before  <= 1'b0;
    end else if (gbx_request) begin
      held_error        <= coded_error;
      held_term         <= coded_term;
      held_error_before <= held_error;
      held_term_before  <= held_term;
    end
  end

  logic held_ok;

  always_comb begin
    held_ok = !history_valid || (taken ? (is_error == held_error) && (is_term == held_term)
                                         && (last_error == held_error_before) && (last_term == held_term_before)
                                       : (last_error == held_error) && (last_term == held_term));
    if (held_error) begin
      held_ok = held_ok && !u_mac_tx.in_frame && !u_mac_tx.tail_pending && (u_mac_tx.gap_bytes == '0)
          && (u_mac_tx.start_ok == '0);
    end
    if (held_term) begin
      held_ok = held_ok && !u_mac_tx.in_frame && !u_mac_tx.tail_pending;
    end
  end

  a_held_block :
  assert property (@(posedge clk) !rst_n || held_ok);

  a_scrambler_state :
  assert property (@(posedge clk) !rst_n || scrambler_ok);

  a_history :
  assert property (@(posedge clk) !rst_n || history_ok);

  a_frame_state :
  assert property (@(posedge clk) !rst_n || frame_state_ok);

  a_mac_state :
  assert property (@(posedge clk) !rst_n || mac_state_ok);

endmodule
