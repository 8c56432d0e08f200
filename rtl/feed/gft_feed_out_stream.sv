// Back half of the message splitter and the AXI4-Stream master.
// Each message descriptor is cut into transfers of up to 16 bytes, read from
// three ring words and rotated so that the message starts in byte lane 0. The
// last transfer of a packet waits in the output register, not yet valid, until
// the walker's close brings the verdict. Closes also give the cancel transfer
// and the gap marker of a malformed packet, and the marker descriptors give
// the GAP and END transfers.
module gft_feed_out_stream
  import gft_feed_pkg::*;
  import gft_feed_out_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic               desc_empty,
    input  gft_feed_out_desc_t desc_head,
    output logic               desc_pop,

    input  logic [OUT_RING_WORDS-1:0][63:0] ring_data,
    input  logic [  OUT_STREAM_W-1:0]       ring_written,
    input  logic                            ring_tail_eop,
    input  logic [               2:0]       ring_tail_lane,
    input  logic [  OUT_STREAM_W-1:0]       walk_keep,
    output logic [  OUT_STREAM_W-1:0]       ring_free_base,

    output logic                                    out_stg_tvalid,
    input  logic                                    stg_out_tready,
    output logic           [    GFT_FEED_OUT_W-1:0] out_stg_tdata,
    output logic           [GFT_FEED_OUT_BYTES-1:0] out_stg_tkeep,
    output logic                                    out_stg_tlast,
    output gft_feed_user_t                          out_stg_tuser,

    output gft_feed_events_t out_regs_events
);

  localparam int unsigned SIZE_W = $clog2(GFT_FEED_OUT_BYTES) + 1;
  localparam logic [GFT_FEED_COUNT_W-1:0] TRANSFER_BYTES = GFT_FEED_COUNT_W'(GFT_FEED_OUT_BYTES);

  // Descriptor at the head
  logic head_message;
  logic head_close;
  logic head_marker;

  assign head_message = !desc_empty && desc_head.kind == OUT_DESC_MESSAGE;
  assign head_close = !desc_empty && desc_head.kind == OUT_DESC_CLOSE;
  assign head_marker = !desc_empty
      && (desc_head.kind == OUT_DESC_GAP || desc_head.kind == OUT_DESC_END);

  // Output register
  logic                                    out_valid_q;
  logic                                    out_wait_q;
  logic                                    out_extra_q;
  logic           [    GFT_FEED_OUT_W-1:0] out_data_q;
  logic           [GFT_FEED_OUT_BYTES-1:0] out_keep_q;
  logic                                    out_last_q;
  gft_feed_user_t                          out_user_q;
  logic                                    accept;
  logic                                    out_free;

  assign out_stg_tvalid = out_valid_q && !out_wait_q;
  assign out_stg_tdata = out_data_q;
  assign out_stg_tkeep = out_keep_q;
  assign out_stg_tlast = out_last_q;
  assign out_stg_tuser = out_user_q;

  assign accept = out_stg_tvalid && stg_out_tready;
  assign out_free = !out_valid_q || accept;

  // Message in progress
  logic                        cur_valid_q;
  logic [    OUT_STREAM_W-1:0] cur_word_q;
  logic [                 2:0] cur_lane_q;
  logic [GFT_FEED_COUNT_W-1:0] cur_left_q;
  logic [         OUT_POS_W:0] cur_pos_q;
  logic [  GFT_FEED_SEQ_W-1:0] cur_seq_q;
  logic [      GFT_FEED_W-1:0] cur_feed_q;
  logic                        cur_start_q;
  logic                        cur_packet_last_q;
  logic                        cancel_done_q;
  logic [    OUT_STREAM_W-1:0] free_base_q;

  // Next transfer of the message
  logic [          SIZE_W-1:0] size;
  logic                        final_transfer;
  logic [                 4:0] reach;
  logic [    OUT_STREAM_W-1:0] need;
  logic [    OUT_STREAM_W-1:0] need_distance;
  logic                        has_data;
  logic                        past_end;
  logic                        send;
  logic                        cut;
  logic                        packet_last;
  logic                        merge;
  logic                        hold;
  logic                        cur_done;
  logic                        load;

  assign final_transfer = cur_left_q <= TRANSFER_BYTES;
  assign size = final_transfer ? cur_left_q[SIZE_W-1:0] : SIZE_W'(GFT_FEED_OUT_BYTES);
  // The last byte of the transfer must be in the ring. Lanes past the eop
  // word's last lane hold no payload, and that word stays the newest one until
  // the close is at the head.
  assign reach = 5'(cur_lane_q) + 5'(size) - 5'd1;
  assign need = cur_word_q + OUT_STREAM_W'(reach[4:3]);
  assign need_distance = ring_written - need - 1'b1;
  assign has_data = size == '0 || (!need_distance[OUT_STREAM_W-1]
      && !(need_distance == '0 && ring_tail_eop && reach[2:0] > ring_tail_lane));

  // Once the packet's close is at the head, the ring may hold the next
  // packet's words, so the close's byte count decides what is missing.
  assign past_end = head_close
      && cur_pos_q + (OUT_POS_W + 1)'(size) > (OUT_POS_W + 1)'(desc_head.position);

  assign send = cur_valid_q && out_free && has_data && !past_end;
  assign cut = cur_valid_q && out_free && past_end;
  assign packet_last = send && final_transfer && cur_packet_last_q;
  assign merge = packet_last && head_close;
  assign hold = packet_last && !head_close;
  assign cur_done = (send && final_transfer) || cut;
  assign load = head_message && (!cur_valid_q || cur_done);

  // Close and markers, taken with no message in progress
  logic close_gap;
  logic close_idle;
  logic resolve;
  logic cancel_extra;
  logic gap_send;
  logic close_plain;
  logic close_pop;
  logic marker_send;

  assign close_gap = desc_head.malformed && desc_head.length != '0;
  assign close_idle = head_close && !cur_valid_q && !out_wait_q;
  assign resolve = head_close && !cur_valid_q && out_wait_q;
  assign cancel_extra = close_idle && !desc_head.good && !cancel_done_q && out_free;
  assign gap_send = close_idle && cancel_done_q && close_gap && out_free;
  assign close_plain = close_idle && (desc_head.good || cancel_done_q) && !close_gap;
  assign close_pop = ((merge || resolve || cancel_extra) && !close_gap) || gap_send || close_plain;
  assign marker_send = head_marker && !cur_valid_q && out_free;

  assign desc_pop = load || close_pop || marker_send;

  // Lane 0 alignment over three ring words
  logic [        OUT_RING_W-1:0] ring_index[3];
  logic [                 191:0] window;
  logic [    GFT_FEED_OUT_W-1:0] rotated;
  logic [GFT_FEED_OUT_BYTES-1:0] keep;
  logic [    GFT_FEED_OUT_W-1:0] kept;

  always_comb begin
    for (int unsigned i = 0; i < 3; i++) begin
      ring_index[i] = cur_word_q[OUT_RING_W-1:0] + OUT_RING_W'(i);
      window[64*i+:64] = ring_data[ring_index[i]];
    end
    for (int unsigned b = 0; b < GFT_FEED_OUT_BYTES; b++) begin
      rotated[8*b+:8] = window[8*(5'(cur_lane_q)+5'(b))+:8];
    end
    keep = GFT_FEED_OUT_BYTES'((17'd1 << size) - 1'b1);
    for (int unsigned b = 0; b < GFT_FEED_OUT_BYTES; b++) begin
      kept[8*b+:8] = keep[b] ? rotated[8*b+:8] : 8'h00;
    end
  end

  // Transfer to load
  logic                                    out_load;
  logic           [    GFT_FEED_OUT_W-1:0] load_data;
  logic           [GFT_FEED_OUT_BYTES-1:0] load_keep;
  logic                                    load_last;
  logic                                    load_extra;
  gft_feed_user_t                          load_user;

  assign out_load = send || cut || cancel_extra || gap_send || marker_send;

  always_comb begin
    load_data = '0;
    load_keep = '0;
    load_last = 1'b1;
    load_extra = 1'b0;
    load_user = '0;
    load_user.kind = GFT_FEED_KIND_MESSAGE;
    if (send) begin
      load_data = kept;
      load_keep = keep;
      load_last = final_transfer;
      load_user.feed = cur_feed_q;
      load_user.seq = cur_seq_q;
      load_user.packet_start = cur_start_q;
      load_user.packet_end = packet_last;
      load_user.packet_bad = merge && !desc_head.good;
    end else if (cut) begin
      load_user.feed = cur_feed_q;
      load_user.seq = cur_seq_q;
      load_user.packet_start = cur_start_q;
      load_user.packet_end = 1'b1;
      load_user.packet_bad = 1'b1;
    end else if (cancel_extra) begin
      load_extra = 1'b1;
      load_user.feed = desc_head.feed;
      load_user.seq = desc_head.seq;
      load_user.packet_start = desc_head.first;
      load_user.packet_end = 1'b1;
      load_user.packet_bad = 1'b1;
    end else if (gap_send) begin
      load_data[GFT_FEED_COUNT_W-1:0] = desc_head.length;
      load_keep = GFT_FEED_OUT_BYTES'(8'hff);
      load_user.kind = GFT_FEED_KIND_GAP;
      load_user.feed = desc_head.feed;
      load_user.seq = desc_head.value;
    end else if (desc_head.kind == OUT_DESC_GAP) begin
      load_data[GFT_FEED_SEQ_W-1:0] = desc_head.value;
      load_keep = GFT_FEED_OUT_BYTES'(8'hff);
      load_user.kind = GFT_FEED_KIND_GAP;
      load_user.feed = desc_head.feed;
      load_user.seq = desc_head.seq;
    end else begin
      load_user.kind = GFT_FEED_KIND_END;
      load_user.feed = desc_head.feed;
      load_user.seq  = desc_head.seq;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_wait_q  <= 1'b0;
      out_extra_q <= 1'b0;
      out_data_q  <= '0;
      out_keep_q  <= '0;
      out_last_q  <= 1'b0;
      out_user_q  <= '0;
    end else begin
      if (out_load) begin
        out_valid_q <= 1'b1;
        out_wait_q  <= hold;
        out_extra_q <= load_extra;
        out_data_q  <= load_data;
        out_keep_q  <= load_keep;
        out_last_q  <= load_last;
        out_user_q  <= load_user;
      end else if (resolve) begin
        out_wait_q <= 1'b0;
        out_user_q.packet_bad <= !desc_head.good;
      end else if (accept) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // Message progress and ring release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
      cur_word_q <= '0;
      cur_lane_q <= '0;
      cur_left_q <= '0;
      cur_pos_q <= '0;
      cur_seq_q <= '0;
      cur_feed_q <= '0;
      cur_start_q <= 1'b0;
      cur_packet_last_q <= 1'b0;
      cancel_done_q <= 1'b0;
      free_base_q <= '0;
    end else begin
      if (load) begin
        cur_valid_q <= 1'b1;
        cur_word_q <= desc_head.word;
        cur_lane_q <= desc_head.position[2:0];
        cur_left_q <= desc_head.length;
        cur_pos_q <= {1'b0, desc_head.position};
        cur_seq_q <= desc_head.seq;
        cur_feed_q <= desc_head.feed;
        cur_start_q <= desc_head.first;
        cur_packet_last_q <= desc_head.last;
      end else if (cur_done) begin
        cur_valid_q <= 1'b0;
      end else if (send) begin
        cur_word_q  <= cur_word_q + OUT_STREAM_W'(2);
        cur_left_q  <= cur_left_q - TRANSFER_BYTES;
        cur_pos_q   <= cur_pos_q + (OUT_POS_W + 1)'(GFT_FEED_OUT_BYTES);
        cur_start_q <= 1'b0;
      end

      if (close_pop) begin
        cancel_done_q <= 1'b0;
      end else if (merge || resolve || cancel_extra || cut) begin
        cancel_done_q <= 1'b1;
      end

      if (close_pop || load) begin
        free_base_q <= desc_head.word;
      end else if (send && !final_transfer) begin
        free_base_q <= cur_word_q + OUT_STREAM_W'(2);
      end else if (!cur_valid_q && desc_empty) begin
        free_base_q <= walk_keep;
      end
    end
  end

  assign ring_free_base = free_base_q;

  // Events
  gft_feed_events_t events_d;

  always_comb begin
    events_d = '0;
    events_d.out_message = accept && out_last_q && out_user_q.kind == GFT_FEED_KIND_MESSAGE
        && !out_extra_q;
    events_d.out_cancel = close_pop && !desc_head.good;
    events_d.out_malformed = close_pop && desc_head.malformed;
    events_d.out_gap_marker = accept && out_user_q.kind == GFT_FEED_KIND_GAP;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_regs_events <= '0;
    end else begin
      out_regs_events <= events_d;
    end
  end

endmodule
