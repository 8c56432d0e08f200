// Output register and block sequence assertions for gft_pcs_tx
module gft_pcs_tx_checker
  import gft_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   gbx_pcstx_request,
    input logic [GFT_BLOCK_W-1:0] pcstx_gbx_block,
    input logic                   frame_open,
    input logic [           63:0] coded_payload,
    input logic [            1:0] coded_sync,
    input logic [           57:0] scrambler,
    input logic                   start_sel
);

  logic [7:0] coded_type;
  logic       coded_term;
  logic       coded_start;
  logic       coded_error;
  logic       coded_data;

  assign coded_type = coded_payload[7:0];
  assign coded_data = coded_sync == GFT_SYNC_DATA;
  assign coded_term  = !coded_data && coded_type inside {8'h87, 8'h99, 8'haa, 8'hb4, 8'hcc,
                                                         8'hd2, 8'he1, 8'hff};
  assign coded_start = !coded_data && coded_type inside {8'h78, 8'h33, 8'h66};
  assign coded_error = !coded_data && coded_payload == {{8{7'h1e}}, 8'h1e};

  // Output register
  a_block_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !gbx_pcstx_request |=> $stable(
      pcstx_gbx_block
  ))
  else $error("gft_pcs_tx: block changed without a request");

  a_sync_header :
  assert property (@(posedge clk) disable iff (!rst_n)
    pcstx_gbx_block[1:0] == GFT_SYNC_DATA || pcstx_gbx_block[1:0] == GFT_SYNC_CTRL)
  else $error("gft_pcs_tx: invalid sync header %b", pcstx_gbx_block[1:0]);

  // Block order
  a_frame_content :
  assert property (@(posedge clk) disable iff (!rst_n)
    gbx_pcstx_request && frame_open |-> coded_data || coded_term || coded_error)
  else $error("gft_pcs_tx: block type %h inside a frame", coded_type);

  a_between_frames :
  assert property (@(posedge clk) disable iff (!rst_n)
    gbx_pcstx_request && !frame_open |-> !coded_data && !coded_term)
  else $error("gft_pcs_tx: block type %h outside a frame", coded_type);

  // A Clause 49 receiver drops a start block that follows an error block,
  // and a terminate block that an error block follows
  logic error_sent;
  logic term_sent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_sent <= 1'b0;
      term_sent  <= 1'b0;
    end else if (gbx_pcstx_request) begin
      error_sent <= !start_sel && coded_error;
      term_sent  <= !start_sel && coded_term;
    end
  end

  a_no_start_after_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    gbx_pcstx_request && error_sent |-> !start_sel && !coded_start)
  else $error("gft_pcs_tx: start block right after an error block");

  a_no_error_after_term :
  assert property (@(posedge clk) disable iff (!rst_n)
    gbx_pcstx_request && term_sent |-> start_sel || !coded_error)
  else $error("gft_pcs_tx: error block right after a terminate block");

  c_error_in_frame :
  cover property (@(posedge clk) disable iff (!rst_n)
    gbx_pcstx_request && frame_open && coded_error);

  c_start :
  cover property (@(posedge clk) disable iff (!rst_n) gbx_pcstx_request && coded_start);

  // Longest frame: lane 4 start, 8 preamble bytes, GFT_FRAME_MAX bytes, terminate
  localparam int unsigned FRAME_BLOCKS_MAX = (4 + 8 + GFT_FRAME_MAX + 1 + 7) / 8;

  logic [7:0] frame_blocks;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_blocks <= '0;
    end else if (gbx_pcstx_request) begin
      frame_blocks <= frame_open ? frame_blocks + 1'b1 : '0;
    end
  end

  a_frame_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_open |-> 32'(frame_blocks) < FRAME_BLOCKS_MAX - 1)
  else $error("gft_pcs_tx: frame open for %0d blocks", frame_blocks);

  a_scrambler_state :
  assert property (@(posedge clk) disable iff (!rst_n) scrambler == pcstx_gbx_block[65:8])
  else $error("gft_pcs_tx: scrambler state differs from the last block sent");

endmodule

bind gft_pcs_tx gft_pcs_tx_checker u_pcs_tx_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .gbx_pcstx_request(gbx_pcstx_request),
    .pcstx_gbx_block  (pcstx_gbx_block),
    .frame_open       (frame_open),
    .coded_payload    (coded_payload),
    .coded_sync       (coded_sync),
    .scrambler        (scrambler),
    .start_sel        (start_sel)
);
