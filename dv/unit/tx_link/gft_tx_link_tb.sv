// Transmit MAC and PCS joined as in the top level, with flat ports for cocotb
module gft_tx_link_tb
  import gft_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   request,
    input  logic                   local_fault,
    input  logic                   remote_fault,
    input  logic                   pre_valid,
    input  logic                   pre_sof,
    input  logic                   pre_start_lane4,
    input  logic                   pre_eof,
    input  logic [            2:0] pre_last_lane,
    input  logic [            7:0] pre_crc_mask,
    input  logic                   pre_error,
    input  logic                   pre_mute,
    input  logic [           63:0] pre_data,
    input  logic                   start,
    input  logic                   start_lane4,
    output logic                   pop,
    output logic [            1:0] start_ok,
    output logic                   frame_end,
    output logic                   event_frame,
    output logic                   event_error_block,
    output logic                   event_oversize,
    output logic [GFT_BLOCK_W-1:0] block
);

  gft_link_t     link;
  gft_preblock_t preblock;
  gft_xgmii_t    xgmii;
  logic          pcs_start;
  logic          pcs_start_lane4;
  gft_events_t   events;

  always_comb begin
    link                 = '0;
    link.block_lock      = !local_fault;
    link.local_fault     = local_fault;
    link.remote_fault    = remote_fault;

    preblock.sof         = pre_sof;
    preblock.start_lane4 = pre_start_lane4;
    preblock.eof         = pre_eof;
    preblock.last_lane   = pre_last_lane;
    preblock.crc_mask    = pre_crc_mask;
    preblock.error       = pre_error;
    preblock.mute        = pre_mute;
    preblock.data        = pre_data;
  end

  gft_mac_tx u_mac_tx (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .gbx_mactx_load         (request),
      .pcsrx_mactx_link       (link),
      .frame_mactx_valid      (pre_valid),
      .frame_mactx_preblock   (preblock),
      .frame_mactx_start      (start),
      .frame_mactx_start_lane4(start_lane4),
      .mactx_frame_pop        (pop),
      .mactx_frame_start_ok   (start_ok),
      .mactx_frame_end        (frame_end),
      .mactx_pcstx_xgmii      (xgmii),
      .mactx_pcstx_start      (pcs_start),
      .mactx_pcstx_start_lane4(pcs_start_lane4),
      .mactx_regs_events      (events)
  );

  gft_pcs_tx u_pcs_tx (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .gbx_pcstx_request      (request),
      .mactx_pcstx_xgmii      (xgmii),
      .mactx_pcstx_start      (pcs_start),
      .mactx_pcstx_start_lane4(pcs_start_lane4),
      .pcstx_gbx_block        (block)
  );

  assign event_frame       = events.mac_tx_frame;
  assign event_error_block = events.mac_tx_error_block;
  assign event_oversize    = events.mac_tx_oversize;

endmodule
