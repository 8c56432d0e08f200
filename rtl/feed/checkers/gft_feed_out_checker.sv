// Command, live word, store read and stream assertions for gft_feed_out
module gft_feed_out_checker
  import gft_feed_pkg::*;
  import gft_feed_out_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // The checker looks at a few fields of each struct.
    /* verilator lint_off UNUSEDSIGNAL */
    input gft_feed_out_cmd_t                         decide_out_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                      out_decide_cmd_ready,
    input gft_feed_out_status_t                      out_decide_status,
    // The flush count and the resume point are checked by the tests
    /* verilator lint_off UNUSEDSIGNAL */
    input gft_feed_flush_t                           decide_out_flush,
    input logic                 [GFT_FEED_FEEDS-1:0] out_decide_flush_done,
    input gft_feed_resume_t                          out_decide_resume,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                 [GFT_FEED_LINES-1:0] parse_out_valid,
    // Only the eop flag of a live word matters here
    /* verilator lint_off UNUSEDSIGNAL */
    input gft_feed_word_t       [GFT_FEED_LINES-1:0] parse_out_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input gft_feed_read_t                            out_store_read,
    input logic                                      store_out_read_ready,
    input logic                                      store_out_valid,
    input logic                                      out_store_ready,

    input logic                                    out_stg_tvalid,
    input logic                                    stg_out_tready,
    input logic           [    GFT_FEED_OUT_W-1:0] out_stg_tdata,
    input logic           [GFT_FEED_OUT_BYTES-1:0] out_stg_tkeep,
    input logic                                    out_stg_tlast,
    input gft_feed_user_t                          out_stg_tuser,

    input logic                             fifo_push,
    input logic                             fifo_full,
    input logic [GFT_FEED_FIFO_LEVEL_W-1:0] fifo_level,
    input logic [         OUT_STREAM_W-1:0] ring_written,
    input logic [         OUT_STREAM_W-1:0] ring_free_base
);

  logic cmd_take;
  logic cut_take;
  logic accept;

  assign cmd_take = decide_out_cmd.valid && out_decide_cmd_ready;
  assign cut_take = cmd_take && decide_out_cmd.op == GFT_FEED_OUT_CUT;
  assign accept   = out_stg_tvalid && stg_out_tready;

  // Commands
  a_cut_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      cut_take |-> out_decide_status.cut_ready
          && out_decide_status.fifo_free >= GFT_FEED_FIFO_LEVEL_W'(decide_out_cmd.words))
  else
    $error(
        "gft_feed_out: CUT given without cut_ready or FIFO room for %0d words", decide_out_cmd.words
    );

  a_chain_cells :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_take && decide_out_cmd.op == GFT_FEED_OUT_CHAIN |-> decide_out_cmd.cells != '0)
  else $error("gft_feed_out: CHAIN of no cells");

  a_fifo_free_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_decide_status.fifo_free <= GFT_FEED_FIFO_LEVEL_W'(GFT_FEED_FIFO_WORDS))
  else $error("gft_feed_out: fifo_free %0d above the FIFO size", out_decide_status.fifo_free);

  // One flush per feed waits for its answer, and every answer has its flush
  logic [GFT_FEED_FEEDS-1:0] flush_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_open_q <= '0;
    end else begin
      for (int unsigned feed = 0; feed < GFT_FEED_FEEDS; feed++) begin
        if (decide_out_flush.valid && decide_out_flush.feed == GFT_FEED_W'(feed)) begin
          flush_open_q[feed] <= 1'b1;
        end else if (out_decide_flush_done[feed]) begin
          flush_open_q[feed] <= 1'b0;
        end
      end
    end
  end

  a_flush_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_out_flush.valid |-> !flush_open_q[decide_out_flush.feed])
  else $error("gft_feed_out: second flush of feed %0d before its answer", decide_out_flush.feed);

  a_flush_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_decide_flush_done & ~flush_open_q) == '0
          && (!out_decide_resume.valid || out_decide_flush_done[out_decide_resume.feed]))
  else $error("gft_feed_out: flush answer %b with no flush waiting", out_decide_flush_done);

  // Live words come only for a CUT taken in an earlier cycle, up to its eop
  logic [GFT_FEED_LINES-1:0] live_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_pending_q <= '0;
    end else begin
      for (int unsigned line = 0; line < GFT_FEED_LINES; line++) begin
        if (cut_take && decide_out_cmd.line == line[0]) begin
          live_pending_q[line] <= 1'b1;
        end else if (parse_out_valid[line] && parse_out_word[line].eop) begin
          live_pending_q[line] <= 1'b0;
        end
      end
    end
  end

  for (genvar line = 0; line < GFT_FEED_LINES; line++) begin : g_line
    a_live_expected :
    assert property (@(posedge clk) disable iff (!rst_n)
        parse_out_valid[line] |-> live_pending_q[line])
    else $error("gft_feed_out: live word on line %0d with no CUT of that line", line);
  end

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> !fifo_full)
  else $error("gft_feed_out: word for the elastic FIFO while it is full (level %0d)", fifo_level);

  // Store read
  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_store_read.valid && !store_out_read_ready |=> out_store_read.valid
          && $stable(
      out_store_read
  ))
  else $error("gft_feed_out: chain read dropped or changed before it was taken");

  a_no_words_before_read :
  assert property (@(posedge clk) disable iff (!rst_n) out_store_read.valid |-> !out_store_ready)
  else $error("gft_feed_out: store words taken before the read request");

  // Ring of the splitter
  a_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      OUT_STREAM_W'(ring_written - ring_free_base) <= OUT_STREAM_W'(OUT_RING_WORDS))
  else $error("gft_feed_out: ring holds %0d words", ring_written - ring_free_base);

  // Stream master
  a_stream_stall :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_stg_tvalid && !stg_out_tready |=> out_stg_tvalid && $stable(
      out_stg_tdata
  ) && $stable(
      out_stg_tkeep
  ) && $stable(
      out_stg_tlast
  ) && $stable(
      out_stg_tuser
  ))
  else $error("gft_feed_out: stream transfer changed while stalled");

  a_keep_from_lane_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_stg_tvalid |-> (out_stg_tkeep & (out_stg_tkeep + 1'b1)) == '0)
  else $error("gft_feed_out: tkeep %h not contiguous from lane 0", out_stg_tkeep);

  a_full_until_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_stg_tvalid && !out_stg_tlast |-> out_stg_tkeep == '1
          && out_stg_tuser.kind == GFT_FEED_KIND_MESSAGE)
  else $error("gft_feed_out: transfer before the last one of a message is not full");

  a_bad_with_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_stg_tvalid && out_stg_tuser.packet_bad |-> out_stg_tuser.packet_end)
  else $error("gft_feed_out: packet_bad without packet_end");

  a_end_on_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_stg_tvalid && out_stg_tuser.packet_end |-> out_stg_tlast)
  else $error("gft_feed_out: packet_end before a message's last transfer");

  a_marker_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_stg_tvalid && out_stg_tuser.kind != GFT_FEED_KIND_MESSAGE |-> out_stg_tlast
          && !out_stg_tuser.packet_start && !out_stg_tuser.packet_end
          && out_stg_tkeep == (out_stg_tuser.kind == GFT_FEED_KIND_GAP ? 16'h00ff : 16'h0000))
  else $error("gft_feed_out: marker transfer of kind %0d malformed", out_stg_tuser.kind);

  logic [GFT_FEED_OUT_W-1:0] keep_bits;

  always_comb begin
    for (int unsigned lane = 0; lane < GFT_FEED_OUT_BYTES; lane++) begin
      keep_bits[8*lane+:8] = {8{out_stg_tkeep[lane]}};
    end
  end

  a_null_bytes_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_stg_tvalid |-> (out_stg_tdata & ~keep_bits) == '0)
  else $error("gft_feed_out: data in lanes that tkeep leaves out");

  // Within a packet a message keeps its sequence number over its transfers,
  // and the next message, or an added cancel, has the next one.
  logic                      in_message_q;
  logic                      in_packet_q;
  logic [GFT_FEED_SEQ_W-1:0] last_seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_message_q <= 1'b0;
      in_packet_q  <= 1'b0;
      last_seq_q   <= '0;
    end else if (accept && out_stg_tuser.kind == GFT_FEED_KIND_MESSAGE) begin
      in_message_q <= !out_stg_tlast;
      in_packet_q  <= !out_stg_tuser.packet_end;
      last_seq_q   <= out_stg_tuser.seq;
    end
  end

  a_seq_within_message :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_stg_tvalid && in_message_q |-> out_stg_tuser.kind == GFT_FEED_KIND_MESSAGE
          && out_stg_tuser.seq == last_seq_q && !out_stg_tuser.packet_start)
  else $error("gft_feed_out: message interrupted or renumbered between transfers");

  a_seq_within_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_stg_tvalid && in_packet_q && !in_message_q |-> out_stg_tuser.kind == GFT_FEED_KIND_MESSAGE
          && out_stg_tuser.seq == last_seq_q + 1'b1 && !out_stg_tuser.packet_start)
  else $error("gft_feed_out: packet's next message is not %0d", last_seq_q + 1'b1);

  a_start_outside_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_stg_tvalid && !in_packet_q && out_stg_tuser.kind == GFT_FEED_KIND_MESSAGE
          |-> out_stg_tuser.packet_start)
  else $error("gft_feed_out: message outside a packet without packet_start");

  // Cover points
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      accept && out_stg_tlast && out_stg_tuser.kind == GFT_FEED_KIND_MESSAGE ##1
          accept && out_stg_tlast && out_stg_tuser.kind == GFT_FEED_KIND_MESSAGE
          && !out_stg_tuser.packet_start);

  c_cancel_with_data :
  cover property (@(posedge clk) disable iff (!rst_n)
      accept && out_stg_tuser.packet_bad && out_stg_tkeep != '0);

  c_cancel_alone :
  cover property (@(posedge clk) disable iff (!rst_n)
      accept && out_stg_tuser.packet_bad && out_stg_tuser.packet_start);

  c_gap_marker :
  cover property (@(posedge clk) disable iff (!rst_n)
      accept && out_stg_tuser.kind == GFT_FEED_KIND_GAP);

  c_end_marker :
  cover property (@(posedge clk) disable iff (!rst_n)
      accept && out_stg_tuser.kind == GFT_FEED_KIND_END);

  c_store_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) store_out_valid && !out_store_ready);

  c_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) fifo_full);

endmodule

bind gft_feed_out gft_feed_out_checker u_feed_out_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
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
    .out_store_ready      (out_store_ready),
    .out_stg_tvalid       (out_stg_tvalid),
    .stg_out_tready       (stg_out_tready),
    .out_stg_tdata        (out_stg_tdata),
    .out_stg_tkeep        (out_stg_tkeep),
    .out_stg_tlast        (out_stg_tlast),
    .out_stg_tuser        (out_stg_tuser),
    .fifo_push            (fifo_push),
    .fifo_full            (fifo_full),
    .fifo_level           (fifo_level),
    .ring_written         (ring_written),
    .ring_free_base       (ring_free_base)
);
