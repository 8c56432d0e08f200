// Request unit with flat ports for cocotb
module gft_feed_request_tb
  import gft_pkg::*;
  import gft_feed_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic [GFT_FEED_LINES-1:0] local_fault,
    input logic [GFT_FEED_LINES-1:0] remote_fault,

    input  logic                        request_valid,
    input  logic [      GFT_FEED_W-1:0] request_feed,
    input  logic [  GFT_FEED_SEQ_W-1:0] request_seq,
    input  logic [GFT_FEED_COUNT_W-1:0] request_count,
    input  logic [GFT_FEED_TRIES_W-1:0] request_attempt,
    output logic                        request_ready,

    input logic [                                 47:0] local_mac,
    input logic [                                 31:0] local_ip,
    input logic [                                 15:0] local_port,
    input logic [                                 47:0] server_mac,
    input logic [                                 31:0] server_ip,
    input logic [                                 15:0] server_port,
    input logic                                         vlan_enable,
    input logic [                                 11:0] vlan_id,
    input logic                                         request_line,
    input logic [GFT_FEED_FEEDS*GFT_FEED_SESSION_W-1:0] sessions,

    // Frame words per line
    output logic [GFT_FEED_LINES-1:0] tx_valid,
    output logic [              63:0] tx_data_a,
    output logic [              63:0] tx_data_b,
    output logic [               7:0] tx_keep_a,
    output logic [               7:0] tx_keep_b,
    output logic [GFT_FEED_LINES-1:0] tx_last,
    input  logic [GFT_FEED_LINES-1:0] tx_ready
);

  gft_feed_cfg_t                             cfg;
  gft_feed_feed_cfg_t   [GFT_FEED_FEEDS-1:0] feed_cfg;
  gft_link_t            [GFT_FEED_LINES-1:0] link;
  gft_feed_request_t                         request;
  gft_feed_frame_word_t [GFT_FEED_LINES-1:0] word;

  always_comb begin
    cfg              = '0;
    cfg.local_mac    = local_mac;
    cfg.local_ip     = local_ip;
    cfg.local_port   = local_port;
    cfg.server_mac   = server_mac;
    cfg.server_ip    = server_ip;
    cfg.server_port  = server_port;
    cfg.vlan_enable  = vlan_enable;
    cfg.vlan_id      = vlan_id;
    cfg.request_line = request_line;
    for (int unsigned feed = 0; feed < GFT_FEED_FEEDS; feed++) begin
      feed_cfg[feed]         = '0;
      feed_cfg[feed].session = sessions[feed*GFT_FEED_SESSION_W+:GFT_FEED_SESSION_W];
    end
    for (int unsigned line = 0; line < GFT_FEED_LINES; line++) begin
      link[line]              = '0;
      link[line].block_lock   = !local_fault[line];
      link[line].local_fault  = local_fault[line];
      link[line].remote_fault = remote_fault[line];
      tx_last[line]           = word[line].last;
    end
    request.valid   = request_valid;
    request.feed    = request_feed;
    request.seq     = request_seq;
    request.count   = request_count;
    request.attempt = request_attempt;
  end

  assign tx_data_a = word[0].data;
  assign tx_data_b = word[1].data;
  assign tx_keep_a = word[0].keep;
  assign tx_keep_b = word[1].keep;

  gft_feed_request u_request (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_request_cfg     (cfg),
      .regs_request_feed_cfg(feed_cfg),
      .pcsrx_request_link   (link),
      .decide_request       (request),
      .request_decide_ready (request_ready),
      .request_tx_valid     (tx_valid),
      .request_tx_word      (word),
      .tx_request_ready     (tx_ready)
  );

endmodule
