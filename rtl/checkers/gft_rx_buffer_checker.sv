// Free ring, delivery queue, stream and window assertions for gft_rx_buffer
module gft_rx_buffer_checker
  import gft_pkg::*;
  import gft_rxp_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the window size, the scales and the session of an op are read
    input gft_global_cfg_t                      regs_rxbuf_gcfg,
    input gft_session_cfg_t                     sess_rxbuf_cfg     [GFT_SESSIONS],
    input gft_session_op_t                      sess_rxbuf_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic             [             31:0] tcprx_rxbuf_rcv_nxt[GFT_SESSIONS],
    input logic             [             15:0] rxbuf_all_window   [GFT_SESSIONS],
    input logic             [ GFT_SESSIONS-1:0] window_hold,
    input logic             [  GFT_RX_CELL_W:0] ring_head_q,
    input logic             [  GFT_RX_CELL_W:0] ring_spec_q,
    input logic             [  GFT_RX_CELL_W:0] ring_tail_q,
    input logic                                 allocate,
    input logic                                 segment_start,
    input logic                                 open_q,
    input logic                                 queue_push,
    input logic                                 queue_full,
    input logic                                 deliver,
    input logic                                 release_done_valid,
    input logic                                 ooo_drop_take,
    input logic                                 release_grant,
    /* verilator lint_off UNUSEDSIGNAL */
    // The range end is not needed here
    input rxp_release_t                         ooo_release_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                 free_push,
    input logic                                 rxbuf_stg_tvalid,
    input logic                                 stg_rxbuf_tready,
    input logic             [             63:0] rxbuf_stg_tdata,
    input logic             [              7:0] rxbuf_stg_tkeep,
    input logic                                 rxbuf_stg_tlast,
    input logic             [GFT_SESSION_W-1:0] rxbuf_stg_tuser
);

  localparam int unsigned RING_W = GFT_RX_CELL_W + 1;

  logic [RING_W-1:0] held;
  logic [RING_W-1:0] speculative;

  assign held = ring_tail_q - ring_head_q;
  assign speculative = ring_spec_q - ring_head_q;

  // Free ring
  a_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ready |-> held <= RING_W'(GFT_RX_CELLS))
  else $error("gft_rx_buffer: free ring holds %0d cells", held);

  a_spec_inside :
  assert property (@(posedge clk) disable iff (!rst_n) speculative <= held)
  else $error("gft_rx_buffer: speculative head past the tail");

  a_allocate_ready :
  assert property (@(posedge clk) disable iff (!rst_n) allocate |-> ready)
  else $error("gft_rx_buffer: cell taken during the sweep");

  a_free_ready :
  assert property (@(posedge clk) disable iff (!rst_n) free_push |-> ready && held < RING_W'(GFT_RX_CELLS))
  else $error("gft_rx_buffer: cell freed into a full ring");

  // The rewind of a dropped segment is only correct if no later segment has
  // taken a cell before the verdict
  a_verdict_first :
  assert property (@(posedge clk) disable iff (!rst_n) allocate && segment_start |-> !open_q)
  else $error("gft_rx_buffer: new segment took a cell before the last verdict");

  // Delivery queue
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> !queue_full)
  else $error("gft_rx_buffer: delivery queue overflow");

  a_one_pusher :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {deliver, release_done_valid, ooo_drop_take}
  ))
  else $error("gft_rx_buffer: two pushes into the delivery queue");

  // Hand-back only of a held segment that rcv_nxt has reached
  logic [31:0] release_distance;

  assign release_distance = ooo_release_req.seq - tcprx_rxbuf_rcv_nxt[ooo_release_req.session];

  a_release_reached :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_grant |-> release_distance[31] || release_distance == '0)
  else $error("gft_rx_buffer: held segment handed back %0d bytes before rcv_nxt", release_distance);

  // Payload stream
  logic                     packet_open;
  logic [GFT_SESSION_W-1:0] packet_session;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_open <= 1'b0;
      packet_session <= '0;
    end else if (rxbuf_stg_tvalid && stg_rxbuf_tready) begin
      packet_open <= !rxbuf_stg_tlast;
      packet_session <= rxbuf_stg_tuser;
    end
  end

  a_stream_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rxbuf_stg_tvalid && !stg_rxbuf_tready |=> rxbuf_stg_tvalid
      && $stable(
      {rxbuf_stg_tdata, rxbuf_stg_tkeep, rxbuf_stg_tlast, rxbuf_stg_tuser}
  ))
  else $error("gft_rx_buffer: stream changed while waiting for tready");

  a_stream_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
    rxbuf_stg_tvalid |-> ((rxbuf_stg_tkeep + 8'd1) & rxbuf_stg_tkeep) == 8'd0
      && rxbuf_stg_tkeep != 8'd0 && (rxbuf_stg_tlast || rxbuf_stg_tkeep == 8'hff))
  else $error("gft_rx_buffer: stream keep %b", rxbuf_stg_tkeep);

  a_stream_no_interleave :
  assert property (@(posedge clk) disable iff (!rst_n)
    rxbuf_stg_tvalid && packet_open |-> rxbuf_stg_tuser == packet_session)
  else $error("gft_rx_buffer: packets of two sessions interleaved");

  // Right edge of every session. The window register follows a change of
  // scale or size one cycle late, so two cycles after one are not checked.
  // In a duplicate ACK hold the field is the one the last frame carried,
  // which can lie below a window that no frame has carried, so a held
  // session is checked only once the hold ends.
  for (genvar session = 0; session < GFT_SESSIONS; session++) begin : g_edge
    logic [31:0] edge_now;
    logic [31:0] edge_q;
    logic [31:0] unit;
    logic [31:0] moved;
    logic [ 3:0] scale;
    logic [ 3:0] scale_q;
    logic [15:0] size_q;
    logic        changed;
    logic        changed_q;

    assign scale = sess_rxbuf_cfg[session].rcv_scale;
    assign unit = 32'd1 << scale;
    assign edge_now = tcprx_rxbuf_rcv_nxt[session] + (32'(rxbuf_all_window[session]) << scale);
    assign moved = edge_now - edge_q;
    assign changed = scale != scale_q || regs_rxbuf_gcfg.rx_window != size_q
                   || (sess_rxbuf_op.valid && sess_rxbuf_op.session == GFT_SESSION_W'(session));

    always_ff @(posedge clk) begin
      edge_q <= edge_now;
      scale_q <= scale;
      size_q <= regs_rxbuf_gcfg.rx_window;
      changed_q <= changed;
    end

    a_edge_not_left :
    assert property (@(posedge clk) disable iff (!rst_n) ready && !changed && !changed_q && !$past(
        changed_q
    ) && !window_hold[session] |-> !moved[31] || (-moved) < unit)
    else
      $error(
          "gft_rx_buffer: right edge of session %0d moved from %h to %h", session, edge_q, edge_now
      );
  end

  c_stall :
  cover property (@(posedge clk) disable iff (!rst_n) rxbuf_stg_tvalid && !stg_rxbuf_tready);

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) ready && ring_spec_q == ring_tail_q);

endmodule

bind gft_rx_buffer gft_rx_buffer_checker u_rx_buffer_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .ready              (ready),
    .regs_rxbuf_gcfg    (regs_rxbuf_gcfg),
    .sess_rxbuf_cfg     (sess_rxbuf_cfg),
    .sess_rxbuf_op      (sess_rxbuf_op),
    .tcprx_rxbuf_rcv_nxt(tcprx_rxbuf_rcv_nxt),
    .rxbuf_all_window   (rxbuf_all_window),
    .window_hold        (window_hold),
    .ring_head_q        (ring_head_q),
    .ring_spec_q        (ring_spec_q),
    .ring_tail_q        (ring_tail_q),
    .allocate           (allocate),
    .segment_start      (segment_start),
    .open_q             (open_q),
    .queue_push         (queue_push),
    .queue_full         (queue_full),
    .deliver            (deliver),
    .release_done_valid (release_done.valid),
    .ooo_drop_take      (ooo_drop_take),
    .release_grant      (tcprx_rxbuf_req.release_grant),
    .ooo_release_req    (ooo_release_req),
    .free_push          (free_push),
    .rxbuf_stg_tvalid   (rxbuf_stg_tvalid),
    .stg_rxbuf_tready   (stg_rxbuf_tready),
    .rxbuf_stg_tdata    (rxbuf_stg_tdata),
    .rxbuf_stg_tkeep    (rxbuf_stg_tkeep),
    .rxbuf_stg_tlast    (rxbuf_stg_tlast),
    .rxbuf_stg_tuser    (rxbuf_stg_tuser)
);
