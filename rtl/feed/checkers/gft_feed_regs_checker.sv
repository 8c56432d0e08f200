// AXI4-Lite handshake and command assertions for gft_feed_regs
module gft_feed_regs_checker
  import gft_feed_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        host_regs_awvalid,
    input logic        regs_host_awready,
    input logic [15:0] host_regs_awaddr,
    input logic        host_regs_wvalid,
    input logic        regs_host_wready,
    input logic [31:0] host_regs_wdata,
    input logic        regs_host_bvalid,
    input logic        host_regs_bready,
    input logic [ 1:0] regs_host_bresp,
    input logic        host_regs_arvalid,
    input logic        regs_host_arready,
    input logic [15:0] host_regs_araddr,
    input logic        regs_host_rvalid,
    input logic        host_regs_rready,
    input logic [31:0] regs_host_rdata,
    input logic [ 1:0] regs_host_rresp,

    input gft_feed_host_cmd_t regs_decide_cmd,
    input logic               decide_regs_cmd_ready
);

  localparam int unsigned READ_LATENCY_MAX = 4;

  // Host side
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_regs_awvalid && !regs_host_awready |=> host_regs_awvalid && $stable(
      host_regs_awaddr
  ))
  else $error("write address dropped or changed before awready");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_regs_wvalid && !regs_host_wready |=> host_regs_wvalid && $stable(
      host_regs_wdata
  ))
  else $error("write data dropped or changed before wready");

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_regs_arvalid && !regs_host_arready |=> host_regs_arvalid && $stable(
      host_regs_araddr
  ))
  else $error("read address dropped or changed before arready");

  // Register side. Readies are low in reset, when no disable applies.
  a_closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !regs_host_awready && !regs_host_wready
                                             && !regs_host_arready && !regs_host_bvalid
                                             && !regs_host_rvalid)
  else $error("register port open in reset");

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_host_bvalid && !host_regs_bready |=> regs_host_bvalid && $stable(
      regs_host_bresp
  ))
  else $error("write response dropped before bready");

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_host_rvalid && !host_regs_rready |=> regs_host_rvalid && $stable(
      regs_host_rdata
  ))
  else $error("read data dropped or changed before rready");

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_host_bvalid |-> !regs_host_awready && !regs_host_wready)
  else $error("second write taken while a response is pending");

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) regs_host_rvalid |-> !regs_host_arready)
  else $error("second read taken while read data is pending");

  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_regs_arvalid && regs_host_arready |-> ##[1:READ_LATENCY_MAX] regs_host_rvalid)
  else $error("read data later than %0d cycles", READ_LATENCY_MAX);

  a_okay :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!regs_host_bvalid || regs_host_bresp == 2'b00)
      && (!regs_host_rvalid || regs_host_rresp == 2'b00))
  else $error("response other than OKAY");

  // Feed command held until the decision unit takes it
  a_command_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_decide_cmd.valid && !decide_regs_cmd_ready |=> regs_decide_cmd.valid
      && $stable(
      regs_decide_cmd
  ))
  else $error("feed command changed before it was taken");

  a_command_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_decide_cmd.valid |-> regs_decide_cmd.cmd inside {GFT_FEED_CMD_ENABLE,
                                                              GFT_FEED_CMD_DISABLE,
                                                              GFT_FEED_CMD_SET_EXPECTED,
                                                              GFT_FEED_CMD_LEARN})
  else $error("feed command with code %0d", regs_decide_cmd.cmd);

endmodule

bind gft_feed_regs gft_feed_regs_checker u_regs_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .host_regs_awvalid    (host_regs_awvalid),
    .regs_host_awready    (regs_host_awready),
    .host_regs_awaddr     (host_regs_awaddr),
    .host_regs_wvalid     (host_regs_wvalid),
    .regs_host_wready     (regs_host_wready),
    .host_regs_wdata      (host_regs_wdata),
    .regs_host_bvalid     (regs_host_bvalid),
    .host_regs_bready     (host_regs_bready),
    .regs_host_bresp      (regs_host_bresp),
    .host_regs_arvalid    (host_regs_arvalid),
    .regs_host_arready    (regs_host_arready),
    .host_regs_araddr     (host_regs_araddr),
    .regs_host_rvalid     (regs_host_rvalid),
    .host_regs_rready     (host_regs_rready),
    .regs_host_rdata      (regs_host_rdata),
    .regs_host_rresp      (regs_host_rresp),
    .regs_decide_cmd      (regs_decide_cmd),
    .decide_regs_cmd_ready(decide_regs_cmd_ready)
);
