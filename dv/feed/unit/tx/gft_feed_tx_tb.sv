// Request unit and both line transmitters as in the top level, with flat ports
module gft_feed_tx_tb
  import gft_pkg::*;
  import gft_feed_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      init_done,
    input  logic [GFT_FEED_LINES-1:0] gbx_request,
    output logic [   GFT_BLOCK_W-1:0] block_a,
    output logic [   GFT_BLOCK_W-1:0] block_b,
    input  logic [GFT_FEED_LINES-1:0] local_fault,
    input  logic [GFT_FEED_LINES-1:0] remote_fault,

    // Host frames
    input  logic [GFT_FEED_LINES-1:0] host_valid,
    input  logic [              63:0] host_data_a,
    input  logic [              63:0] host_data_b,
    input  logic [               7:0] host_keep_a,
    input  logic [               7:0] host_keep_b,
    input  logic [GFT_FEED_LINES-1:0] host_last,
    output logic [GFT_FEED_LINES-1:0] host_ready,

    // Requests
    input  logic                        request_valid,
    input  logic [      GFT_FEED_W-1:0] request_feed,
    input  logic [  GFT_FEED_SEQ_W-1:0] request_seq,
    input  logic [GFT_FEED_COUNT_W-1:0] request_count,
    input  logic [GFT_FEED_TRIES_W-1:0] request_attempt,
    output logic                        request_ready,

    // Request settings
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

    // Events
    output logic [GFT_FEED_LINES-1:0] event_request_frame,
    output logic [GFT_FEED_LINES-1:0] event_host_frame,
    output logic [GFT_FEED_LINES-1:0] event_fault_flush,

    // Request words taken by each line, for the monitor
    output logic [GFT_FEED_LINES-1:0] request_take,
    output logic [              63:0] request_data,
    output logic [               7:0] request_keep,
    output logic                      request_last
);

  gft_feed_cfg_t                                               cfg;
  gft_feed_feed_cfg_t    [GFT_FEED_FEEDS-1:0]                  feed_cfg;
  gft_link_t             [GFT_FEED_LINES-1:0]                  link;
  gft_feed_request_t                                           request;
  logic                  [GFT_FEED_LINES-1:0]                  request_tx_valid;
  gft_feed_frame_word_t  [GFT_FEED_LINES-1:0]                  request_tx_word;
  logic                  [GFT_FEED_LINES-1:0]                  tx_request_ready;
  gft_feed_frame_word_t  [GFT_FEED_LINES-1:0]                  host_word;
  gft_feed_line_events_t [GFT_FEED_LINES-1:0]                  events;
  logic                  [GFT_FEED_LINES-1:0][GFT_BLOCK_W-1:0] blocks;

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
      link[line]                = '0;
      link[line].block_lock     = !local_fault[line];
      link[line].local_fault    = local_fault[line];
      link[line].remote_fault   = remote_fault[line];
      event_request_frame[line] = events[line].tx_request_frame;
      event_host_frame[line]    = events[line].tx_host_frame;
      event_fault_flush[line]   = events[line].tx_fault_flush;
    end
    request.valid   = request_valid;
    request.feed    = request_feed;
    request.seq     = request_seq;
    request.count   = request_count;
    request.attempt = request_attempt;
    host_word[0]    = '{last: host_last[0], keep: host_keep_a, data: host_data_a};
    host_word[1]    = '{last: host_last[1], keep: host_keep_b, data: host_data_b};
  end

  assign request_take = request_tx_valid & tx_request_ready;
  assign request_data = request_tx_word[request_tx_valid[1]].data;
  assign request_keep = request_tx_word[request_tx_valid[1]].keep;
  assign request_last = request_tx_word[request_tx_valid[1]].last;

  assign block_a = blocks[0];
  assign block_b = blocks[1];

  gft_feed_request u_request (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_request_cfg     (cfg),
      .regs_request_feed_cfg(feed_cfg),
      .pcsrx_request_link   (link),
      .decide_request       (request),
      .request_decide_ready (request_ready),
      .request_tx_valid     (request_tx_valid),
      .request_tx_word      (request_tx_word),
      .tx_request_ready     (tx_request_ready)
  );

  for (genvar line = 0; line < GFT_FEED_LINES; line++) begin : g_line
    gft_feed_tx u_tx (
        .clk               (clk),
        .rst_n             (rst_n),
        .store_tx_init_done(init_done),
        .gbx_tx_request    (gbx_request[line]),
        .tx_gbx_block      (blocks[line]),
        .pcsrx_tx_link     (link[line]),
        .request_tx_valid  (request_tx_valid[line]),
        .request_tx_word   (request_tx_word[line]),
        .tx_request_ready  (tx_request_ready[line]),
        .host_tx_valid     (host_valid[line]),
        .host_tx_word      (host_word[line]),
        .tx_host_ready     (host_ready[line]),
        .tx_regs_events    (events[line])
    );
  end

endmodule
