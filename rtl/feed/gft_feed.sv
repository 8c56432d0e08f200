// Market-data feed handler. Two receive lines carry the same MoldUDP64 feeds;
// each line is parsed on its own, and one decision unit routes every packet
// to the output (cut through), the store or nowhere, so the strategy gets the
// first good copy of every message once and in order. Messages lost on both
// lines are asked for again from the retransmission server.
module gft_feed
  import gft_pkg::*;
  import gft_feed_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cfg_speed_25g,

    // Gearbox, index 0 is line A and 1 is line B
    input  logic [GFT_FEED_LINES-1:0]                  gbx_feed_tx_request,
    output logic [GFT_FEED_LINES-1:0][GFT_BLOCK_W-1:0] feed_gbx_tx_block,
    input  logic [GFT_FEED_LINES-1:0]                  gbx_feed_rx_valid,
    input  logic [GFT_FEED_LINES-1:0][GFT_BLOCK_W-1:0] gbx_feed_rx_block,
    output logic [GFT_FEED_LINES-1:0]                  feed_gbx_rx_slip,

    // Message stream to the strategy
    output logic                                 feed_stg_tvalid,
    input  logic                                 stg_feed_tready,
    output logic           [   GFT_FEED_OUT_W-1:0] feed_stg_tdata,
    output logic           [GFT_FEED_OUT_BYTES-1:0] feed_stg_tkeep,
    output logic                                 feed_stg_tlast,
    output gft_feed_user_t                       feed_stg_tuser,

    // Received frames to the host, tuser is the line
    output logic        feed_host_rx_tvalid,
    input  logic        host_feed_rx_tready,
    output logic [63:0] feed_host_rx_tdata,
    output logic [ 7:0] feed_host_rx_tkeep,
    output logic        feed_host_rx_tlast,
    output logic        feed_host_rx_tuser,

    // Host frames to send, tuser is the line
    input  logic        host_feed_tx_tvalid,
    output logic        feed_host_tx_tready,
    input  logic [63:0] host_feed_tx_tdata,
    input  logic [ 7:0] host_feed_tx_tkeep,
    input  logic        host_feed_tx_tlast,
    input  logic        host_feed_tx_tuser,

    // Registers, AXI4-Lite
    input  logic        host_feed_awvalid,
    output logic        feed_host_awready,
    input  logic [15:0] host_feed_awaddr,
    input  logic        host_feed_wvalid,
    output logic        feed_host_wready,
    input  logic [31:0] host_feed_wdata,
    input  logic [ 3:0] host_feed_wstrb,
    output logic        feed_host_bvalid,
    input  logic        host_feed_bready,
    output logic [ 1:0] feed_host_bresp,
    input  logic        host_feed_arvalid,
    output logic        feed_host_arready,
    input  logic [15:0] host_feed_araddr,
    output logic        feed_host_rvalid,
    input  logic        host_feed_rready,
    output logic [31:0] feed_host_rdata,
    output logic [ 1:0] feed_host_rresp,

    // Interrupt
    output logic feed_host_irq
);

  // Reset
  logic rst_sync_n;

  gft_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(rst_sync_n)
  );

  // Configuration and status
  gft_feed_cfg_t                                           regs_all_cfg;
  gft_feed_feed_cfg_t    [GFT_FEED_FEEDS-1:0]              regs_all_feed_cfg;
  logic                                                    store_all_init_done;
  gft_link_t             [GFT_FEED_LINES-1:0]              pcsrx_all_link;

  // Receive lines
  logic                  [GFT_FEED_LINES-1:0]              pcsrx_macrx_valid;
  gft_xgmii_t            [GFT_FEED_LINES-1:0]              pcsrx_macrx_xgmii;
  gft_events_t           [GFT_FEED_LINES-1:0]              pcsrx_regs_events;
  logic                  [GFT_FEED_LINES-1:0]              macrx_parse_valid;
  gft_rx_beat_t          [GFT_FEED_LINES-1:0]              macrx_parse_beat;
  gft_events_t           [GFT_FEED_LINES-1:0]              macrx_regs_events;

  // Parse to decision, store, output and host
  gft_feed_route_req_t   [GFT_FEED_LINES-1:0]              parse_decide_route_req;
  gft_feed_route_t       [GFT_FEED_LINES-1:0]              decide_parse_route;
  gft_feed_verdict_t     [GFT_FEED_LINES-1:0]              parse_decide_verdict;
  logic                  [GFT_FEED_LINES-1:0]              parse_out_valid;
  gft_feed_word_t        [GFT_FEED_LINES-1:0]              parse_out_word;
  logic                  [GFT_FEED_LINES-1:0]              parse_store_valid;
  gft_feed_word_t        [GFT_FEED_LINES-1:0]              parse_store_word;
  logic                  [GFT_FEED_LINES-1:0]              parse_host_valid;
  logic                  [GFT_FEED_LINES-1:0]              parse_host_keep;

  // Decision to store, output, request and registers
  gft_feed_alloc_req_t                                     decide_store_alloc;
  gft_feed_alloc_t                                         store_decide_alloc;
  gft_feed_stored_t      [GFT_FEED_LINES-1:0]              store_decide_stored;
  gft_feed_chain_t                                         decide_store_chain;
  gft_feed_out_cmd_t                                       decide_out_cmd;
  logic                                                    out_decide_cmd_ready;
  gft_feed_out_status_t                                    out_decide_status;
  gft_feed_flush_t                                         decide_out_flush;
  logic                 [                GFT_FEED_FEEDS-1:0] out_decide_flush_done;
  gft_feed_resume_t                                        out_decide_resume;
  gft_feed_request_t                                       decide_request;
  logic                                                    request_decide_ready;
  gft_feed_host_cmd_t                                      regs_decide_cmd;
  logic                                                    decide_regs_cmd_ready;
  gft_feed_state_t       [GFT_FEED_FEEDS-1:0]              decide_regs_state;

  // Store to output
  gft_feed_read_t                                          out_store_read;
  logic                                                    store_out_read_ready;
  logic                                                    store_out_valid;
  gft_feed_word_t                                          store_out_word;
  logic                                                    out_store_ready;
  logic                                                    out_store_drop;
  logic                  [GFT_FEED_COUNT_CELLS_W-1:0]      store_regs_free_cells;
  logic                  [GFT_FEED_FEEDS-1:0][GFT_FEED_COUNT_CELLS_W-1:0] store_regs_feed_cells;

  // Transmit side
  logic                  [GFT_FEED_LINES-1:0]              request_tx_valid;
  gft_feed_frame_word_t  [GFT_FEED_LINES-1:0]              request_tx_word;
  logic                  [GFT_FEED_LINES-1:0]              tx_request_ready;
  logic                  [GFT_FEED_LINES-1:0]              host_tx_valid;
  gft_feed_frame_word_t  [GFT_FEED_LINES-1:0]              host_tx_word;
  logic                  [GFT_FEED_LINES-1:0]              tx_host_ready;

  // Events
  gft_feed_line_events_t [GFT_FEED_LINES-1:0]              parse_regs_line_events;
  gft_feed_line_events_t [GFT_FEED_LINES-1:0]              host_regs_line_events;
  gft_feed_line_events_t [GFT_FEED_LINES-1:0]              tx_regs_line_events;
  gft_feed_line_events_t [GFT_FEED_LINES-1:0]              all_regs_line_events;
  gft_feed_events_t                                        decide_regs_events;
  gft_feed_events_t                                        out_regs_events;
  gft_feed_events_t                                        host_regs_events;
  gft_feed_events_t                                        all_regs_events;

  // Per-line receive path and transmitter
  for (genvar line = 0; line < GFT_FEED_LINES; line++) begin : g_line
    gft_pcs_rx u_pcs_rx (
        .clk              (clk),
        .rst_n            (rst_sync_n),
        .cfg_speed_25g    (cfg_speed_25g),
        .gbx_pcsrx_valid  (gbx_feed_rx_valid[line]),
        .gbx_pcsrx_block  (gbx_feed_rx_block[line]),
        .pcsrx_gbx_slip   (feed_gbx_rx_slip[line]),
        .pcsrx_macrx_valid(pcsrx_macrx_valid[line]),
        .pcsrx_macrx_xgmii(pcsrx_macrx_xgmii[line]),
        .pcsrx_all_link   (pcsrx_all_link[line]),
        .pcsrx_regs_events(pcsrx_regs_events[line])
    );

    gft_mac_rx u_mac_rx (
        .clk              (clk),
        .rst_n            (rst_sync_n),
        .pcsrx_macrx_valid(pcsrx_macrx_valid[line]),
        .pcsrx_macrx_xgmii(pcsrx_macrx_xgmii[line]),
        .macrx_tcprx_valid(macrx_parse_valid[line]),
        .macrx_tcprx_beat (macrx_parse_beat[line]),
        .macrx_regs_events(macrx_regs_events[line])
    );

    gft_feed_parse #(
        .LINE(line)
    ) u_parse (
        .clk                   (clk),
        .rst_n                 (rst_sync_n),
        .regs_parse_cfg        (regs_all_cfg),
        .regs_parse_feed_cfg   (regs_all_feed_cfg),
        .macrx_parse_valid     (macrx_parse_valid[line]),
        .macrx_parse_beat      (macrx_parse_beat[line]),
        .parse_decide_route_req(parse_decide_route_req[line]),
        .decide_parse_route    (decide_parse_route[line]),
        .parse_decide_verdict  (parse_decide_verdict[line]),
        .parse_out_valid       (parse_out_valid[line]),
        .parse_out_word        (parse_out_word[line]),
        .parse_store_valid     (parse_store_valid[line]),
        .parse_store_word      (parse_store_word[line]),
        .parse_host_valid      (parse_host_valid[line]),
        .parse_host_keep       (parse_host_keep[line]),
        .parse_regs_events     (parse_regs_line_events[line])
    );

    gft_feed_tx u_tx (
        .clk                (clk),
        .rst_n              (rst_sync_n),
        .store_tx_init_done (store_all_init_done),
        .gbx_tx_request     (gbx_feed_tx_request[line]),
        .tx_gbx_block       (feed_gbx_tx_block[line]),
        .pcsrx_tx_link      (pcsrx_all_link[line]),
        .request_tx_valid   (request_tx_valid[line]),
        .request_tx_word    (request_tx_word[line]),
        .tx_request_ready   (tx_request_ready[line]),
        .host_tx_valid      (host_tx_valid[line]),
        .host_tx_word       (host_tx_word[line]),
        .tx_host_ready      (tx_host_ready[line]),
        .tx_regs_events     (tx_regs_line_events[line])
    );

    // Line events, every unit drives only its own fields
    always_comb begin
      all_regs_line_events[line] = parse_regs_line_events[line]
          | host_regs_line_events[line] | tx_regs_line_events[line];
      all_regs_line_events[line].pcs_lock_lost = pcsrx_regs_events[line].pcs_lock_lost;
      all_regs_line_events[line].pcs_hi_ber = pcsrx_regs_events[line].pcs_hi_ber;
      all_regs_line_events[line].pcs_errored_block = pcsrx_regs_events[line].pcs_errored_block;
      all_regs_line_events[line].pcs_rx_local_fault = pcsrx_regs_events[line].pcs_rx_local_fault;
      all_regs_line_events[line].mac_rx_good = macrx_regs_events[line].mac_rx_good;
      all_regs_line_events[line].mac_rx_crc_error = macrx_regs_events[line].mac_rx_crc_error;
      all_regs_line_events[line].mac_rx_runt = macrx_regs_events[line].mac_rx_runt;
      all_regs_line_events[line].mac_rx_oversize = macrx_regs_events[line].mac_rx_oversize;
      all_regs_line_events[line].mac_rx_code_error = macrx_regs_events[line].mac_rx_code_error;
    end
  end

  // Decision
  gft_feed_decide u_decide (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .regs_decide_cfg       (regs_all_cfg),
      .store_decide_init_done(store_all_init_done),
      .parse_decide_route_req(parse_decide_route_req),
      .decide_parse_route    (decide_parse_route),
      .parse_decide_verdict  (parse_decide_verdict),
      .decide_store_alloc    (decide_store_alloc),
      .store_decide_alloc    (store_decide_alloc),
      .store_decide_stored   (store_decide_stored),
      .decide_store_chain    (decide_store_chain),
      .decide_out_cmd        (decide_out_cmd),
      .out_decide_cmd_ready  (out_decide_cmd_ready),
      .out_decide_status     (out_decide_status),
      .decide_out_flush      (decide_out_flush),
      .out_decide_flush_done (out_decide_flush_done),
      .out_decide_resume     (out_decide_resume),
      .decide_request        (decide_request),
      .request_decide_ready  (request_decide_ready),
      .regs_decide_cmd       (regs_decide_cmd),
      .decide_regs_cmd_ready (decide_regs_cmd_ready),
      .decide_regs_state     (decide_regs_state),
      .decide_regs_events    (decide_regs_events)
  );

  // Packet store
  gft_feed_store u_store (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .regs_store_feed_cfg  (regs_all_feed_cfg),
      .store_all_init_done  (store_all_init_done),
      .parse_store_valid    (parse_store_valid),
      .parse_store_word     (parse_store_word),
      .decide_store_alloc   (decide_store_alloc),
      .store_decide_alloc   (store_decide_alloc),
      .store_decide_stored  (store_decide_stored),
      .decide_store_chain   (decide_store_chain),
      .out_store_read       (out_store_read),
      .store_out_read_ready (store_out_read_ready),
      .store_out_valid      (store_out_valid),
      .store_out_word       (store_out_word),
      .out_store_ready      (out_store_ready),
      .out_store_drop       (out_store_drop),
      .store_regs_free_cells(store_regs_free_cells),
      .store_regs_feed_cells(store_regs_feed_cells)
  );

  // Message output
  gft_feed_out u_out (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .decide_out_cmd       (decide_out_cmd),
      .out_decide_cmd_ready (out_decide_cmd_ready),
      .out_decide_status    (out_decide_status),
      .decide_out_flush     (decide_out_flush),
      .out_decide_flush_done(out_decide_flush_done),
      .out_decide_resume    (out_decide_resume),
      .parse_out_valid      (parse_out_valid),
      .parse_out_word       (parse_out_word),
      .out_store_read       (out_store_read),
      .store_out_read_ready (store_out_read_ready),
      .store_out_valid      (store_out_valid),
      .store_out_word       (store_out_word),
      .out_store_ready      (out_store_ready),
      .out_store_drop       (out_store_drop),
      .out_stg_tvalid       (feed_stg_tvalid),
      .stg_out_tready       (stg_feed_tready),
      .out_stg_tdata        (feed_stg_tdata),
      .out_stg_tkeep        (feed_stg_tkeep),
      .out_stg_tlast        (feed_stg_tlast),
      .out_stg_tuser        (feed_stg_tuser),
      .out_regs_events      (out_regs_events)
  );

  // Retransmission requests
  gft_feed_request u_request (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .regs_request_cfg    (regs_all_cfg),
      .regs_request_feed_cfg(regs_all_feed_cfg),
      .pcsrx_request_link  (pcsrx_all_link),
      .decide_request      (decide_request),
      .request_decide_ready(request_decide_ready),
      .request_tx_valid    (request_tx_valid),
      .request_tx_word     (request_tx_word),
      .tx_request_ready    (tx_request_ready)
  );

  // Host frames
  gft_feed_host u_host (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .store_host_init_done (store_all_init_done),
      .macrx_host_valid     (macrx_parse_valid),
      .macrx_host_beat      (macrx_parse_beat),
      .parse_host_valid     (parse_host_valid),
      .parse_host_keep      (parse_host_keep),
      .host_rx_tvalid       (feed_host_rx_tvalid),
      .host_rx_tready       (host_feed_rx_tready),
      .host_rx_tdata        (feed_host_rx_tdata),
      .host_rx_tkeep        (feed_host_rx_tkeep),
      .host_rx_tlast        (feed_host_rx_tlast),
      .host_rx_tuser        (feed_host_rx_tuser),
      .host_tx_tvalid       (host_feed_tx_tvalid),
      .host_tx_tready       (feed_host_tx_tready),
      .host_tx_tdata        (host_feed_tx_tdata),
      .host_tx_tkeep        (host_feed_tx_tkeep),
      .host_tx_tlast        (host_feed_tx_tlast),
      .host_tx_tuser        (host_feed_tx_tuser),
      .host_tx_valid        (host_tx_valid),
      .host_tx_word         (host_tx_word),
      .tx_host_ready        (tx_host_ready),
      .host_regs_line_events(host_regs_line_events),
      .host_regs_events     (host_regs_events)
  );

  assign all_regs_events = decide_regs_events | out_regs_events | host_regs_events;

  // Registers
  gft_feed_regs u_regs (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .cfg_speed_25g        (cfg_speed_25g),
      .host_regs_awvalid    (host_feed_awvalid),
      .regs_host_awready    (feed_host_awready),
      .host_regs_awaddr     (host_feed_awaddr),
      .host_regs_wvalid     (host_feed_wvalid),
      .regs_host_wready     (feed_host_wready),
      .host_regs_wdata      (host_feed_wdata),
      .host_regs_wstrb      (host_feed_wstrb),
      .regs_host_bvalid     (feed_host_bvalid),
      .host_regs_bready     (host_feed_bready),
      .regs_host_bresp      (feed_host_bresp),
      .host_regs_arvalid    (host_feed_arvalid),
      .regs_host_arready    (feed_host_arready),
      .host_regs_araddr     (host_feed_araddr),
      .regs_host_rvalid     (feed_host_rvalid),
      .host_regs_rready     (host_feed_rready),
      .regs_host_rdata      (feed_host_rdata),
      .regs_host_rresp      (feed_host_rresp),
      .regs_host_irq        (feed_host_irq),
      .regs_all_cfg         (regs_all_cfg),
      .regs_all_feed_cfg    (regs_all_feed_cfg),
      .store_regs_init_done (store_all_init_done),
      .pcsrx_regs_link      (pcsrx_all_link),
      .regs_decide_cmd      (regs_decide_cmd),
      .decide_regs_cmd_ready(decide_regs_cmd_ready),
      .decide_regs_state    (decide_regs_state),
      .store_regs_free_cells(store_regs_free_cells),
      .store_regs_feed_cells(store_regs_feed_cells),
      .all_regs_line_events (all_regs_line_events),
      .all_regs_events      (all_regs_events)
  );

endmodule
