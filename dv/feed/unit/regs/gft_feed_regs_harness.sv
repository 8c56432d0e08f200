// Feed handler registers with their structured ports flattened for the testbench
module gft_feed_regs_harness
  import gft_pkg::*;
  import gft_feed_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cfg_speed_25g,

    input  logic        awvalid,
    output logic        awready,
    input  logic [15:0] awaddr,
    input  logic        wvalid,
    output logic        wready,
    input  logic [31:0] wdata,
    input  logic [ 3:0] wstrb,
    output logic        bvalid,
    input  logic        bready,
    output logic [ 1:0] bresp,
    input  logic        arvalid,
    output logic        arready,
    input  logic [15:0] araddr,
    output logic        rvalid,
    input  logic        rready,
    output logic [31:0] rdata,
    output logic [ 1:0] rresp,
    output logic        irq,

    output logic [$bits(gft_feed_cfg_t)-1:0] cfg,
    output logic [GFT_FEED_FEEDS*$bits(gft_feed_feed_cfg_t)-1:0] feed_cfg,

    input logic                                        init_done,
    input logic [GFT_FEED_LINES*$bits(gft_link_t)-1:0] link,

    output logic [            $bits(gft_feed_host_cmd_t)-1:0] cmd,
    input  logic                                              cmd_ready,
    input  logic [GFT_FEED_FEEDS*$bits(gft_feed_state_t)-1:0] state,
    input  logic [                GFT_FEED_COUNT_CELLS_W-1:0] free_cells,
    input  logic [ GFT_FEED_FEEDS*GFT_FEED_COUNT_CELLS_W-1:0] feed_cells,

    input logic [GFT_FEED_LINES*GFT_FEED_LINE_EVENTS-1:0] line_events,
    input logic [GFT_FEED_EVENTS-1:0] events
);

  gft_feed_cfg_t                           cfg_out;
  gft_feed_feed_cfg_t [GFT_FEED_FEEDS-1:0] feed_cfg_out;
  gft_feed_host_cmd_t                      cmd_out;

  assign cfg = cfg_out;
  assign feed_cfg = feed_cfg_out;
  assign cmd = cmd_out;

  gft_feed_regs u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_speed_25g        (cfg_speed_25g),
      .host_regs_awvalid    (awvalid),
      .regs_host_awready    (awready),
      .host_regs_awaddr     (awaddr),
      .host_regs_wvalid     (wvalid),
      .regs_host_wready     (wready),
      .host_regs_wdata      (wdata),
      .host_regs_wstrb      (wstrb),
      .regs_host_bvalid     (bvalid),
      .host_regs_bready     (bready),
      .regs_host_bresp      (bresp),
      .host_regs_arvalid    (arvalid),
      .regs_host_arready    (arready),
      .host_regs_araddr     (araddr),
      .regs_host_rvalid     (rvalid),
      .host_regs_rready     (rready),
      .regs_host_rdata      (rdata),
      .regs_host_rresp      (rresp),
      .regs_host_irq        (irq),
      .regs_all_cfg         (cfg_out),
      .regs_all_feed_cfg    (feed_cfg_out),
      .store_regs_init_done (init_done),
      .pcsrx_regs_link      (link),
      .regs_decide_cmd      (cmd_out),
      .decide_regs_cmd_ready(cmd_ready),
      .decide_regs_state    (state),
      .store_regs_free_cells(free_cells),
      .store_regs_feed_cells(feed_cells),
      .all_regs_line_events (line_events),
      .all_regs_events      (events)
  );

endmodule
