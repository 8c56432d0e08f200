// Pre-block, command and report assertions for gft_tx_frame
module gft_tx_frame_checker
  import gft_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    // Struct ports are taken whole; each property reads a few fields
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   gbx_frame_load,
    input logic                                   arb_frame_cmd_valid,
    input gft_frame_cmd_t                         arb_frame_cmd,
    input logic                                   frame_arb_ready,
    input logic                                   frame_mactx_valid,
    input gft_preblock_t                          frame_mactx_preblock,
    input logic                                   frame_mactx_start,
    input logic                                   frame_mactx_start_lane4,
    input logic             [                1:0] mactx_frame_start_ok,
    input logic                                   mactx_frame_end,
    input gft_frame_end_t                         frame_all_frame_end,
    input gft_order_event_t                       frame_tcptx_late_miss,
    input gft_order_event_t                       frame_tcptx_no_commit,
    input logic                                   head_comp,
    input logic                                   head_late,
    input logic             [GFT_LATE_FIELDS-1:0] late_missing,
    input logic             [                2:0] fifo_count,
    input logic             [                1:0] report_count,
    input logic                                   flush_valid,
    input logic                                   end_now,
    input logic                                   pending_order_valid,
    input logic                                   pending_order_dropped,
    input logic             [      GFT_TAG_W-1:0] pending_order_tag,
    input logic                                   pending_other_valid,
    input logic                                   pending_other_bounded,
    input logic                                   current_valid,
    input gft_frame_kind_e                        current_kind,
    input logic             [      GFT_TAG_W-1:0] current_tag,
    input logic                                   current_bank,
    input logic                                   current_primed,
    input logic                                   current_started,
    input logic                                   current_reported,
    input logic                                   current_popped_all,
    input logic                                   current_muted,
    input logic                                   current_overflow,
    input logic                                   current_dropped,
    input logic                                   start_now,
    input gft_frame_cmd_t                         start_cmd,
    input logic             [   GFT_SESSIONS-1:0] header_image_ready,
    input logic                                   block_push,
    input logic                                   block_push_second,
    input gft_session_op_t                        sess_frame_op,
    input logic                                   image_writing,
    input logic                                   pool_data_taken,
    input logic                                   fetching_pool,
    input gft_host_read_t                         frame_slow_host_read
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned FIFO_DEPTH = 4;

  logic current_order;
  logic frame_open;
  logic [2:0] pushes;

  assign current_order = current_valid && current_kind == GFT_FRAME_ORDER;
  assign frame_open    = current_valid && current_started && !current_reported
                         && !current_popped_all && !current_muted;
  assign pushes = 3'(block_push) + 3'(block_push_second);

  // Commands. An arm in the cycle of an abort brings its command in the cycle
  // the abort reaches us, so a waiting order dropped in that cycle gives up
  // its slot and bank to the new one, and an unstarted one its start too.
  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_frame_cmd_valid && arb_frame_cmd.kind == GFT_FRAME_ORDER
    |-> (!pending_order_valid || pending_order_dropped)
        && !(current_order && !current_started && !current_dropped))
  else $error("gft_tx_frame: order command while another order waits");

  a_order_after_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_frame_cmd_valid && arb_frame_cmd.kind == GFT_FRAME_ORDER
    && (pending_order_dropped || current_dropped)
    |=> (pending_order_valid && pending_order_tag == $past(
      arb_frame_cmd.tag
  )) || (current_valid && current_kind == GFT_FRAME_ORDER && current_tag == $past(
      arb_frame_cmd.tag
  )))
  else $error("gft_tx_frame: order command lost beside a dropped order");

  a_order_start_on_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_frame_cmd_valid && arb_frame_cmd.kind == GFT_FRAME_ORDER && current_dropped
    && !(pending_other_valid && pending_other_bounded) |-> start_now)
  else $error("gft_tx_frame: order command waits behind the unstarted order dropped beside it");

  c_order_on_drop :
  cover property (@(posedge clk) disable iff (!rst_n)
    arb_frame_cmd_valid && arb_frame_cmd.kind == GFT_FRAME_ORDER
    && (pending_order_dropped || current_dropped));

  a_other_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_frame_cmd_valid && arb_frame_cmd.kind != GFT_FRAME_ORDER |-> frame_arb_ready)
  else $error("gft_tx_frame: non-order command while not ready");

  a_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_frame_cmd_valid && arb_frame_cmd.kind == GFT_FRAME_ORDER
    && current_order && !current_popped_all && !current_dropped
    |-> arb_frame_cmd.bank != current_bank)
  else $error("gft_tx_frame: order reuses the bank of the order on the wire");

  // A frame that has shown it is primed keeps that until its start block is
  // loaded, whatever the block builder has already taken
  a_primed_until_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    current_valid && !current_started && current_primed && !start_now
    |=> !current_valid || current_started || current_primed)
  else $error("gft_tx_frame: frame lost its primed state before its start block was loaded");

  a_image_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_now && start_cmd.kind != GFT_FRAME_HOST |-> header_image_ready[start_cmd.session])
  else
    $error("gft_tx_frame: frame of session %0d before its activation finished", start_cmd.session);

  a_one_activation :
  assert property (@(posedge clk) disable iff (!rst_n)
    sess_frame_op.valid && sess_frame_op.cmd == GFT_CMD_ACTIVATE |-> !image_writing)
  else $error("gft_tx_frame: activation while the last header image is still being written");

  a_pool_data_owner :
  assert property (@(posedge clk) disable iff (!rst_n) pool_data_taken |-> fetching_pool)
  else $error("gft_tx_frame: pool read data kept for a frame that did not ask for it");

  a_host_read_or_rewind :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(frame_slow_host_read.read
      && (frame_slow_host_read.rewind || frame_slow_host_read.release_frame)))
  else $error("gft_tx_frame: host word read in the cycle of a rewind or release");

  // Pre-block FIFO
  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= 3'(FIFO_DEPTH))
  else $error("gft_tx_frame: pre-block FIFO over depth");

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    !start_now |-> fifo_count + pushes <= 3'(FIFO_DEPTH))
  else $error("gft_tx_frame: push into a full pre-block FIFO");

  // Pre-block contract with the MAC
  a_start_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_mactx_valid && frame_mactx_preblock.sof
    |-> (frame_mactx_preblock.start_lane4 ? mactx_frame_start_ok[1] : mactx_frame_start_ok[0]))
  else $error("gft_tx_frame: start block in a lane the gap does not allow");

  a_no_underrun :
  assert property (@(posedge clk) disable iff (!rst_n)
    gbx_frame_load && frame_open && !current_overflow |-> frame_mactx_valid)
  else $error("gft_tx_frame: no pre-block for a load inside a frame");

  // The MAC takes a bypass start without looking at the head, so the head
  // must have nothing to send then.
  a_bypass_alone :
  assert property (@(posedge clk) disable iff (!rst_n) frame_mactx_start |-> !frame_mactx_valid)
  else $error("gft_tx_frame: start bypass beside a valid FIFO head");

  a_bypass_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_mactx_start |-> (frame_mactx_start_lane4 ? mactx_frame_start_ok[1] : mactx_frame_start_ok[0]))
  else $error("gft_tx_frame: bypass start in a lane the gap does not allow");

  c_bypass_lane4 :
  cover property (@(posedge clk) disable iff (!rst_n)
    gbx_frame_load && frame_mactx_start && frame_mactx_start_lane4);

  a_no_start_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_open |-> !(frame_mactx_valid && frame_mactx_preblock.sof))
  else $error("gft_tx_frame: start block inside a frame");

  a_sof_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_mactx_valid && frame_mactx_preblock.sof
    |-> !frame_mactx_preblock.eof && frame_mactx_preblock.crc_mask == '0)
  else $error("gft_tx_frame: start block carries frame bytes");

  // Reports and decisions
  a_report_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    report_count == 2'd2 && flush_valid |-> !end_now)
  else $error("gft_tx_frame: frame-end report queue overflow");

  a_report_on_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    mactx_frame_end && current_valid && current_started && !current_reported
    |-> frame_all_frame_end.valid && !frame_all_frame_end.flushed)
  else $error("gft_tx_frame: frame end without its report");

  a_one_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(frame_tcptx_late_miss.valid && frame_tcptx_no_commit.valid))
  else $error("gft_tx_frame: late miss and missing commit in one load");

  a_cause_on_load :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_tcptx_late_miss.valid || frame_tcptx_no_commit.valid
    |-> gbx_frame_load && frame_mactx_valid && frame_mactx_preblock.error)
  else $error("gft_tx_frame: order cause reported without an error block");

  // The compensation value is complete only once every late word is in
  a_comp_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    gbx_frame_load && frame_mactx_valid && head_comp && !frame_mactx_preblock.error
    && !frame_mactx_preblock.mute |-> late_missing == '0)
  else $error("gft_tx_frame: compensation bytes sent before every late word arrived");

  c_miss_at_comp :
  cover property (@(posedge clk) disable iff (!rst_n)
    frame_tcptx_late_miss.valid && head_comp && !head_late);

  // Cover points
  c_lane4_order :
  cover property (@(posedge clk) disable iff (!rst_n)
    gbx_frame_load && frame_mactx_valid && frame_mactx_preblock.sof
    && frame_mactx_preblock.start_lane4);

  c_muted :
  cover property (@(posedge clk) disable iff (!rst_n)
    gbx_frame_load && frame_mactx_valid && frame_mactx_preblock.mute);

  c_tail_error :
  cover property (@(posedge clk) disable iff (!rst_n)
    gbx_frame_load && current_overflow && frame_mactx_valid && frame_mactx_preblock.error);

endmodule

bind gft_tx_frame gft_tx_frame_checker u_tx_frame_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gbx_frame_load(gbx_frame_load),
    .arb_frame_cmd_valid(arb_frame_cmd_valid),
    .arb_frame_cmd(arb_frame_cmd),
    .frame_arb_ready(frame_arb_ready),
    .frame_mactx_valid(frame_mactx_valid),
    .frame_mactx_preblock(frame_mactx_preblock),
    .frame_mactx_start(frame_mactx_start),
    .frame_mactx_start_lane4(frame_mactx_start_lane4),
    .mactx_frame_start_ok(mactx_frame_start_ok),
    .mactx_frame_end(mactx_frame_end),
    .frame_all_frame_end(frame_all_frame_end),
    .frame_tcptx_late_miss(frame_tcptx_late_miss),
    .frame_tcptx_no_commit(frame_tcptx_no_commit),
    .head_comp(!u_control.fifo_empty && u_control.order_on_wire && u_control.head.comp_lane != '0),
    .head_late(u_control.head.late_lane != '0),
    .late_missing(u_late.bank_params[u_control.current.cmd.bank].enable
                  & ~late_received[u_control.current.cmd.bank]),
    .fifo_count(u_control.fifo_count),
    .report_count(u_control.report_count),
    .flush_valid(u_control.flush_valid),
    .end_now(u_control.end_now),
    .pending_order_valid(u_control.pending_order.valid),
    .pending_order_dropped(u_control.order_abort_hit),
    .pending_order_tag(u_control.pending_order.cmd.tag),
    .pending_other_valid(u_control.pending_other_valid),
    .pending_other_bounded(u_control.pending_other.bounded),
    .current_valid(u_control.current.valid),
    .current_kind(u_control.current.cmd.kind),
    .current_tag(u_control.current.cmd.tag),
    .current_bank(u_control.current.cmd.bank),
    .current_primed(u_control.current_primed),
    .current_started(u_control.current_started),
    .current_reported(u_control.current_reported),
    .current_popped_all(u_control.current_popped_all),
    .current_muted(u_control.current_muted),
    .current_overflow(u_control.current_overflow),
    .current_dropped(u_control.drop_current),
    .start_now(u_control.start_now),
    .start_cmd(u_control.start_cmd),
    .header_image_ready(header_image_ready),
    .block_push(block_push),
    .block_push_second(block_push_second),
    .sess_frame_op(sess_frame_op),
    .image_writing(u_header.act_seen || u_header.act_captured || u_header.act_folding
                   || u_header.act_summed),
    .pool_data_taken(u_fetch.pool_return),
    .fetching_pool(u_fetch.source == 2'd2),
    .frame_slow_host_read(frame_slow_host_read)
);
