// Feed handler registers: AXI4-Lite slave, register map, counters, interrupt
module gft_feed_regs
  import gft_pkg::*;
  import gft_feed_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cfg_speed_25g,

    // AXI4-Lite
    input  logic        host_regs_awvalid,
    output logic        regs_host_awready,
    input  logic [15:0] host_regs_awaddr,
    input  logic        host_regs_wvalid,
    output logic        regs_host_wready,
    input  logic [31:0] host_regs_wdata,
    /* verilator lint_off UNUSEDSIGNAL */
    // Every write is a full word
    input  logic [ 3:0] host_regs_wstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        regs_host_bvalid,
    input  logic        host_regs_bready,
    output logic [ 1:0] regs_host_bresp,
    input  logic        host_regs_arvalid,
    output logic        regs_host_arready,
    input  logic [15:0] host_regs_araddr,
    output logic        regs_host_rvalid,
    input  logic        host_regs_rready,
    output logic [31:0] regs_host_rdata,
    output logic [ 1:0] regs_host_rresp,

    output logic regs_host_irq,

    // Configuration
    output gft_feed_cfg_t                           regs_all_cfg,
    output gft_feed_feed_cfg_t [GFT_FEED_FEEDS-1:0] regs_all_feed_cfg,

    // Status
    input logic                           store_regs_init_done,
    input gft_link_t [GFT_FEED_LINES-1:0] pcsrx_regs_link,

    // Feed commands and state
    output gft_feed_host_cmd_t regs_decide_cmd,
    input logic decide_regs_cmd_ready,
    input gft_feed_state_t [GFT_FEED_FEEDS-1:0] decide_regs_state,
    input logic [GFT_FEED_COUNT_CELLS_W-1:0] store_regs_free_cells,
    input logic [GFT_FEED_FEEDS-1:0][GFT_FEED_COUNT_CELLS_W-1:0] store_regs_feed_cells,

    // Events
    input gft_feed_line_events_t [GFT_FEED_LINES-1:0] all_regs_line_events,
    input gft_feed_events_t                           all_regs_events
);

  // The port opens on the first edge after reset, so no transfer is taken in
  // reset, and does not wait for the store's sweep.
  logic out_of_reset;
  logic init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
    end
  end

  assign init_done = out_of_reset && store_regs_init_done;

  // Events are registered once for the counters and the interrupt, which keeps
  // every unit's OR tree off the counter adders.
  gft_feed_line_events_t [GFT_FEED_LINES-1:0] line_events_q;
  gft_feed_events_t                           events_q;
  logic                  [GFT_FEED_FEEDS-1:0] mismatch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_events_q <= '0;
      events_q <= '0;
      mismatch_q <= '0;
    end else begin
      line_events_q <= all_regs_line_events;
      events_q <= all_regs_events;
      for (int f = 0; f < GFT_FEED_FEEDS; f++) begin
        mismatch_q[f] <= decide_regs_state[f].mismatch;
      end
    end
  end

  logic        write_valid;
  logic [13:0] write_word;
  logic [31:0] write_data;
  logic        read_valid;
  logic [13:0] read_word;
  logic [31:0] file_value;
  logic [31:0] count_value;
  logic [31:0] us_count;
  logic        host_rx_drop;

  gft_feed_regs_axil u_axil (
      .clk              (clk),
      .rst_n            (rst_n),
      .port_open        (out_of_reset),
      .host_regs_awvalid(host_regs_awvalid),
      .regs_host_awready(regs_host_awready),
      .host_regs_awaddr (host_regs_awaddr),
      .host_regs_wvalid (host_regs_wvalid),
      .regs_host_wready (regs_host_wready),
      .host_regs_wdata  (host_regs_wdata),
      .regs_host_bvalid (regs_host_bvalid),
      .host_regs_bready (host_regs_bready),
      .regs_host_bresp  (regs_host_bresp),
      .host_regs_arvalid(host_regs_arvalid),
      .regs_host_arready(regs_host_arready),
      .host_regs_araddr (host_regs_araddr),
      .regs_host_rvalid (regs_host_rvalid),
      .host_regs_rready (host_regs_rready),
      .regs_host_rdata  (regs_host_rdata),
      .regs_host_rresp  (regs_host_rresp),
      .write_valid      (write_valid),
      .write_word       (write_word),
      .write_data       (write_data),
      .read_valid       (read_valid),
      .read_word        (read_word),
      .read_data        (file_value | count_value)
  );

  always_comb begin
    host_rx_drop = 1'b0;
    for (int line = 0; line < GFT_FEED_LINES; line++) begin
      host_rx_drop = host_rx_drop || line_events_q[line].host_rx_drop;
    end
  end

  gft_feed_regs_file u_file (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_speed_25g        (cfg_speed_25g),
      .init_done            (init_done),
      .write_valid          (write_valid),
      .write_word           (write_word),
      .write_data           (write_data),
      .read_valid           (read_valid),
      .read_word            (read_word),
      .file_value           (file_value),
      .regs_host_irq        (regs_host_irq),
      .regs_all_cfg         (regs_all_cfg),
      .regs_all_feed_cfg    (regs_all_feed_cfg),
      .pcsrx_regs_link      (pcsrx_regs_link),
      .mismatch             (mismatch_q),
      .irq_gap_lost         (events_q.decide_gap_lost),
      .irq_session_end      (events_q.decide_session_end),
      .irq_host_rx_drop     (host_rx_drop),
      .irq_store_full       (events_q.decide_no_cells),
      .irq_malformed        (events_q.out_malformed),
      .us_count             (us_count),
      .regs_decide_cmd      (regs_decide_cmd),
      .decide_regs_cmd_ready(decide_regs_cmd_ready),
      .decide_regs_state    (decide_regs_state),
      .store_regs_free_cells(store_regs_free_cells),
      .store_regs_feed_cells(store_regs_feed_cells)
  );

  gft_feed_regs_counters u_counters (
      .clk        (clk),
      .rst_n      (rst_n),
      .line_events(line_events_q),
      .events     (events_q),
      .tick_period(regs_all_cfg.tick_period),
      .us_count   (us_count),
      .read_word  (read_word),
      .count_value(count_value)
  );

endmodule
