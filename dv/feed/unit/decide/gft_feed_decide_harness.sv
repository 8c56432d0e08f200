// Flat ports around gft_feed_decide for the testbench
module gft_feed_decide_harness
  import gft_feed_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [$bits(gft_feed_cfg_t)-1:0] cfg,
    input logic                             init_done,

    input  logic [GFT_FEED_LINES*$bits(gft_feed_route_req_t)-1:0] route_req,
    output logic [    GFT_FEED_LINES*$bits(gft_feed_route_t)-1:0] route,
    input  logic [  GFT_FEED_LINES*$bits(gft_feed_verdict_t)-1:0] verdict,

    output logic [            $bits(gft_feed_alloc_req_t)-1:0] alloc_req,
    input  logic [                $bits(gft_feed_alloc_t)-1:0] alloc,
    input  logic [GFT_FEED_LINES*$bits(gft_feed_stored_t)-1:0] stored,
    output logic [                $bits(gft_feed_chain_t)-1:0] chain,

    output logic [   $bits(gft_feed_out_cmd_t)-1:0] out_cmd,
    input  logic                                    out_ready,
    input  logic [$bits(gft_feed_out_status_t)-1:0] out_status,
    output logic [     $bits(gft_feed_flush_t)-1:0] out_flush,
    input  logic [              GFT_FEED_FEEDS-1:0] out_flush_done,
    input  logic [    $bits(gft_feed_resume_t)-1:0] out_resume,

    output logic [$bits(gft_feed_request_t)-1:0] request,
    input  logic                                 request_ready,

    input  logic [            $bits(gft_feed_host_cmd_t)-1:0] host_cmd,
    output logic                                              host_cmd_ready,
    output logic [GFT_FEED_FEEDS*$bits(gft_feed_state_t)-1:0] state,
    output logic [              $bits(gft_feed_events_t)-1:0] events
);

  gft_feed_route_t     [GFT_FEED_LINES-1:0] route_s;
  gft_feed_state_t     [GFT_FEED_FEEDS-1:0] state_s;
  gft_feed_events_t                         events_s;
  gft_feed_alloc_req_t                      alloc_req_s;
  gft_feed_chain_t                          chain_s;
  gft_feed_out_cmd_t                        out_cmd_s;
  gft_feed_flush_t                          out_flush_s;
  gft_feed_request_t                        request_s;

  gft_feed_decide u_decide (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_decide_cfg       (gft_feed_cfg_t'(cfg)),
      .store_decide_init_done(init_done),
      .parse_decide_route_req(route_req),
      .decide_parse_route    (route_s),
      .parse_decide_verdict  (verdict),
      .decide_store_alloc    (alloc_req_s),
      .store_decide_alloc    (gft_feed_alloc_t'(alloc)),
      .store_decide_stored   (stored),
      .decide_store_chain    (chain_s),
      .decide_out_cmd        (out_cmd_s),
      .out_decide_cmd_ready  (out_ready),
      .out_decide_status     (gft_feed_out_status_t'(out_status)),
      .decide_out_flush      (out_flush_s),
      .out_decide_flush_done (out_flush_done),
      .out_decide_resume     (gft_feed_resume_t'(out_resume)),
      .decide_request        (request_s),
      .request_decide_ready  (request_ready),
      .regs_decide_cmd       (gft_feed_host_cmd_t'(host_cmd)),
      .decide_regs_cmd_ready (host_cmd_ready),
      .decide_regs_state     (state_s),
      .decide_regs_events    (events_s)
  );

  assign route     = route_s;
  assign state     = state_s;
  assign events    = events_s;
  assign alloc_req = alloc_req_s;
  assign chain     = chain_s;
  assign out_cmd   = out_cmd_s;
  assign out_flush = out_flush_s;
  assign request   = request_s;

endmodule
