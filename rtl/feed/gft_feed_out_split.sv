// Front half of the message splitter.
// The intake moves FIFO words into a small ring, reads each packet's MoldUDP64
// header on the way and works out how many leading messages fall below the
// delivery threshold. The block walker then follows the length fields through
// the ring, one message block per cycle, and hands the stream master one
// descriptor per message to deliver, one close per packet and the markers.
module gft_feed_out_split
  import gft_feed_pkg::*;
  import gft_feed_out_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic              job_empty,
    input  gft_feed_out_job_t job_head,
    output logic              job_pop,

    input  logic                fifo_empty,
    input  gft_feed_out_entry_t fifo_head,
    output logic                fifo_pop,

    output logic [OUT_RING_WORDS-1:0][63:0] ring_data,
    output logic [  OUT_STREAM_W-1:0]       ring_written,
    output logic                            ring_tail_eop,
    output logic [               2:0]       ring_tail_lane,
    input  logic [  OUT_STREAM_W-1:0]       ring_free_base,
    output logic [  OUT_STREAM_W-1:0]       walk_keep,

    output logic               desc_empty,
    output gft_feed_out_desc_t desc_head,
    input  logic               desc_pop
);

  localparam int unsigned SEQ_HIGH_W = GFT_FEED_SEQ_W - 16;
  localparam int unsigned WORD_INDEX_W = 8;
  localparam int unsigned DESC_LEVEL_W = $clog2(OUT_DESC_DEPTH) + 1;
  localparam int unsigned ITEM_LEVEL_W = $clog2(OUT_ITEM_DEPTH) + 1;

  function automatic logic [7:0] lane_byte(input logic [63:0] word, input int unsigned lane);
    return word[8*lane+:8];
  endfunction

  // Ring
  logic [OUT_RING_WORDS-1:0][63:0] ring_q;
  logic [  OUT_STREAM_W-1:0]       written_q;
  logic [  OUT_STREAM_W-1:0]       ring_count;

  assign ring_data = ring_q;
  assign ring_written = written_q;
  assign ring_count = written_q - ring_free_base;

  // Intake
  gft_feed_word_t                        word;
  logic                                  job_packet;
  logic                                  job_marker;
  logic                                  end_valid_q;
  logic               [   OUT_POS_W-1:0] end_length_q;
  logic                                  end_good_q;
  logic                                  end_pop;
  logic                                  take;
  logic                                  take_close;
  logic               [WORD_INDEX_W-1:0] word_index_q;
  logic               [WORD_INDEX_W-1:0] word_index;
  logic                                  item_full;
  logic                                  item_empty;
  logic               [ITEM_LEVEL_W-1:0] item_level;
  logic                                  item_push;
  logic                                  item_pop;
  gft_feed_out_item_t                    item_new;
  gft_feed_out_item_t                    item;

  assign word = fifo_head.word;
  assign job_packet = !job_empty
      && (job_head.op == GFT_FEED_OUT_CUT || job_head.op == GFT_FEED_OUT_CHAIN);
  assign job_marker = !job_empty
      && (job_head.op == GFT_FEED_OUT_GAP || job_head.op == GFT_FEED_OUT_END);

  // A new packet enters the ring only once the walker has closed the one
  // before, so that ring words past a packet's end never belong to the packet
  // the walker and the stream master are still finishing.
  assign take = job_packet && !fifo_empty && !fifo_head.job_close
      && ring_count < OUT_STREAM_W'(OUT_RING_WORDS) && !item_full && !(word.sop && end_valid_q);

  // A stopped chain ends on an entry that carries no word
  assign take_close = job_packet && !fifo_empty && fifo_head.job_close;
  assign fifo_pop = take || take_close;

  assign word_index = word.sop ? '0 : word_index_q;

  // Threshold, the command's for the first packet of a job
  logic                      job_started_q;
  logic [GFT_FEED_SEQ_W-1:0] threshold_q;
  logic [GFT_FEED_SEQ_W-1:0] threshold;

  assign threshold = job_started_q ? threshold_q : job_head.seq;

  // Header, word 1: the upper six bytes of the sequence number
  logic [SEQ_HIGH_W-1:0] seq_high;
  logic [SEQ_HIGH_W-1:0] seq_high_q;
  logic [SEQ_HIGH_W-1:0] seq_high_next_q;
  logic                  high_below_q;
  logic                  high_equal_q;
  logic                  high_one_above_q;

  always_comb begin
    for (int unsigned i = 0; i < 6; i++) begin
      seq_high[SEQ_HIGH_W-1-8*i-:8] = lane_byte(word.data, 2 + i);
    end
  end

  always_ff @(posedge clk) begin
    if (take && word_index == WORD_INDEX_W'(1)) begin
      seq_high_q <= seq_high;
      seq_high_next_q <= seq_high + 1'b1;
      high_below_q <= threshold[GFT_FEED_SEQ_W-1:16] < seq_high;
      high_equal_q <= threshold[GFT_FEED_SEQ_W-1:16] == seq_high;
      high_one_above_q <= threshold[GFT_FEED_SEQ_W-1:16] == seq_high + 1'b1;
    end
  end

  // Header, word 2: low sequence bytes and count, then the skip count and the
  // threshold for the next packet of a chain
  logic                        header_done;
  logic                        header_short;
  logic [                15:0] seq_low;
  logic [GFT_FEED_COUNT_W-1:0] count;
  logic [                16:0] low_difference;
  logic                        below;
  logic                        high_zero;
  logic                        all_skipped;
  logic [GFT_FEED_COUNT_W-1:0] skip;
  logic [                16:0] end_low;
  logic [  GFT_FEED_SEQ_W-1:0] packet_seq;
  logic [  GFT_FEED_SEQ_W-1:0] packet_end;
  logic [  GFT_FEED_SEQ_W-1:0] threshold_next;

  assign header_short = word.eop && word_index < WORD_INDEX_W'(2);
  assign header_done = take && (word_index == WORD_INDEX_W'(2) || header_short);

  assign seq_low = {lane_byte(word.data, 0), lane_byte(word.data, 1)};
  assign count = header_short ? '0 : {lane_byte(word.data, 2), lane_byte(word.data, 3)};
  assign packet_seq = {seq_high_q, seq_low};

  assign low_difference = {1'b0, threshold[15:0]} - {1'b0, seq_low};
  assign below = high_below_q || (high_equal_q && low_difference[16]);
  assign high_zero = (high_equal_q && !low_difference[16]) || (high_one_above_q && low_difference[16]);
  assign all_skipped = !below && (!high_zero || low_difference[15:0] >= count);

  always_comb begin
    skip = low_difference[15:0];
    if (below) begin
      skip = '0;
    end else if (all_skipped) begin
      skip = count;
    end
  end

  assign end_low = {1'b0, seq_low} + {1'b0, count};
  assign packet_end = {end_low[16] ? seq_high_next_q : seq_high_q, end_low[15:0]};
  assign threshold_next = all_skipped ? threshold : packet_end;

  always_comb begin
    item_new = '0;
    if (job_marker) begin
      item_new.kind  = job_head.op == GFT_FEED_OUT_GAP ? OUT_ITEM_GAP : OUT_ITEM_END;
      item_new.feed  = job_head.feed;
      item_new.seq   = job_head.seq;
      item_new.value = job_head.count;
    end else begin
      item_new.kind  = OUT_ITEM_PACKET;
      item_new.feed  = job_head.feed;
      item_new.seq   = packet_seq;
      item_new.value = below ? packet_seq : threshold;
      item_new.count = count;
      item_new.skip  = skip;
    end
  end

  assign item_push = header_done || (job_marker && !item_full);
  assign job_pop   = (take && fifo_head.job_last) || take_close || (job_marker && !item_full);

  gft_fifo #(
      .WIDTH($bits(gft_feed_out_item_t)),
      .DEPTH(OUT_ITEM_DEPTH)
  ) u_item_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (item_push),
      .push_data(item_new),
      .full     (item_full),
      .pop      (item_pop),
      .pop_data (item),
      .empty    (item_empty),
      .level    (item_level)
  );

  // Packet end as seen by the walker
  logic [OUT_POS_W:0] take_length;

  assign take_length = {1'b0, word_index, word.last_lane} + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
      word_index_q <= '0;
      job_started_q <= 1'b0;
      threshold_q <= '0;
      end_valid_q <= 1'b0;
      end_length_q <= '0;
      end_good_q <= 1'b0;
      ring_tail_eop <= 1'b0;
      ring_tail_lane <= '0;
    end else begin
      if (take) begin
        written_q <= written_q + 1'b1;
        ring_tail_eop <= word.eop;
        ring_tail_lane <= word.last_lane;
        word_index_q <= (word_index == '1) ? word_index : word_index + 1'b1;
      end

      if ((take && fifo_head.job_last) || take_close) begin
        job_started_q <= 1'b0;
      end else if (header_done && !header_short) begin
        job_started_q <= 1'b1;
        threshold_q   <= threshold_next;
      end

      if (take && word.eop) begin
        end_valid_q  <= 1'b1;
        end_length_q <= take_length[OUT_POS_W] ? OUT_POS_MAX : take_length[OUT_POS_W-1:0];
        end_good_q   <= word.good;
      end else if (end_pop) begin
        end_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      ring_q[written_q[OUT_RING_W-1:0]] <= word.data;
    end
  end

  // Block walker
  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_BLOCKS,
    WALK_END
  } walk_state_e;

  walk_state_e                               state_q;
  logic               [    OUT_STREAM_W-1:0] base_q;
  logic               [       OUT_POS_W-1:0] pos_q;
  logic               [  GFT_FEED_SEQ_W-1:0] seq_q;
  logic               [GFT_FEED_COUNT_W-1:0] left_q;
  logic               [GFT_FEED_COUNT_W-1:0] skip_q;
  logic               [GFT_FEED_COUNT_W-1:0] lost_q;
  logic               [  GFT_FEED_SEQ_W-1:0] first_lost_q;
  logic               [      GFT_FEED_W-1:0] feed_q;
  logic                                      delivered_q;

  logic                                      desc_full;
  logic                                      desc_push;
  logic               [    DESC_LEVEL_W-1:0] desc_level;
  gft_feed_out_desc_t                        desc_new;

  // The first block of a packet is walked in the cycle its header is taken
  logic                                      start;
  logic                                      active;
  logic               [       OUT_POS_W-1:0] pos;
  logic               [  GFT_FEED_SEQ_W-1:0] seq;
  logic               [GFT_FEED_COUNT_W-1:0] left;
  logic               [GFT_FEED_COUNT_W-1:0] skip_left;
  logic               [GFT_FEED_COUNT_W-1:0] lost;
  logic               [  GFT_FEED_SEQ_W-1:0] first_lost;
  logic               [      GFT_FEED_W-1:0] feed;
  logic                                      delivered;

  assign start  = state_q == WALK_IDLE && !item_empty && item.kind == OUT_ITEM_PACKET;
  assign active = start || state_q == WALK_BLOCKS;

  always_comb begin
    if (start) begin
      pos = OUT_FIRST_BLOCK;
      seq = item.seq;
      left = item.count;
      skip_left = item.skip;
      lost = item.count - item.skip;
      first_lost = item.value;
      feed = item.feed;
      delivered = 1'b0;
    end else begin
      pos = pos_q;
      seq = seq_q;
      left = left_q;
      skip_left = skip_q;
      lost = lost_q;
      first_lost = first_lost_q;
      feed = feed_q;
      delivered = delivered_q;
    end
  end

  // Length field at pos and pos + 1
  logic [    OUT_STREAM_W-1:0] arrived;
  logic [    OUT_STREAM_W-1:0] second_word;
  logic                        length_here;
  logic                        length_missing;
  logic [      OUT_RING_W-1:0] ring_low;
  logic [      OUT_RING_W-1:0] ring_high;
  logic [               127:0] pair;
  logic [GFT_FEED_COUNT_W-1:0] length;
  logic [         OUT_POS_W:0] first_byte_wide;
  logic [       OUT_POS_W-1:0] first_byte;
  logic [                16:0] next_wide;
  logic [       OUT_POS_W-1:0] next_pos;

  assign arrived = written_q - base_q;
  assign second_word = OUT_STREAM_W'(({1'b0, pos} + 12'd1) >> 3);
  assign length_here = second_word < arrived;
  assign length_missing = end_valid_q && {1'b0, pos} + 12'd2 > {1'b0, end_length_q};

  assign ring_low = base_q[OUT_RING_W-1:0] + pos[OUT_RING_W+2:3];
  assign ring_high = ring_low + 1'b1;
  assign pair = {ring_q[ring_high], ring_q[ring_low]};
  assign length = {pair[8*pos[2:0]+:8], pair[8*pos[2:0]+8+:8]};

  assign first_byte_wide = {1'b0, pos} + 12'd2;
  assign first_byte = first_byte_wide[OUT_POS_W] ? OUT_POS_MAX : first_byte_wide[OUT_POS_W-1:0];
  assign next_wide = 17'(first_byte_wide) + 17'(length);
  assign next_pos = next_wide > 17'(OUT_POS_MAX) ? OUT_POS_MAX : next_wide[OUT_POS_W-1:0];

  // Walker actions
  logic deliver;
  logic step;
  logic close_short;
  logic close_end;
  logic close;
  logic marker;
  logic well_formed;

  assign deliver = skip_left == '0;
  assign step = active && left != '0 && !length_missing && length_here && !(deliver && desc_full);
  assign close_short = active && left != '0 && length_missing && !desc_full;
  assign close_end = state_q == WALK_END && end_valid_q && !desc_full;
  assign close = close_short || close_end;
  assign marker = state_q == WALK_IDLE && !item_empty && item.kind != OUT_ITEM_PACKET && !desc_full;
  assign well_formed = close_end && pos_q == end_length_q;

  assign end_pop = close;
  assign item_pop = start || marker;
  assign desc_push = (step && deliver) || close || marker;

  always_comb begin
    desc_new = '0;
    desc_new.feed = feed;
    if (marker) begin
      desc_new.kind  = item.kind == OUT_ITEM_GAP ? OUT_DESC_GAP : OUT_DESC_END;
      desc_new.feed  = item.feed;
      desc_new.seq   = item.seq;
      desc_new.value = item.value;
    end else if (close) begin
      desc_new.kind = OUT_DESC_CLOSE;
      desc_new.seq = seq;
      desc_new.value = first_lost;
      desc_new.length = lost;
      desc_new.position = end_length_q;
      desc_new.word = base_q + OUT_STREAM_W'(({1'b0, end_length_q} + 12'd7) >> 3);
      desc_new.first = !delivered;
      desc_new.good = end_good_q && well_formed;
      desc_new.malformed = end_good_q && !well_formed;
    end else begin
      desc_new.kind = OUT_DESC_MESSAGE;
      desc_new.seq = seq;
      desc_new.length = length;
      desc_new.position = first_byte;
      desc_new.word = base_q + OUT_STREAM_W'(first_byte[OUT_POS_W-1:3]);
      desc_new.first = !delivered;
      desc_new.last = left == GFT_FEED_COUNT_W'(1);
    end
  end

  gft_fifo #(
      .WIDTH($bits(gft_feed_out_desc_t)),
      .DEPTH(OUT_DESC_DEPTH)
  ) u_desc_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (desc_push),
      .push_data(desc_new),
      .full     (desc_full),
      .pop      (desc_pop),
      .pop_data (desc_head),
      .empty    (desc_empty),
      .level    (desc_level)
  );

  // Walker state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= WALK_IDLE;
      base_q <= '0;
      pos_q <= '0;
      seq_q <= '0;
      left_q <= '0;
      skip_q <= '0;
      lost_q <= '0;
      first_lost_q <= '0;
      feed_q <= '0;
      delivered_q <= 1'b0;
    end else begin
      if (active) begin
        pos_q <= step ? next_pos : pos;
        seq_q <= step ? seq + 1'b1 : seq;
        left_q <= step ? left - 1'b1 : left;
        skip_q <= (step && !deliver) ? skip_left - 1'b1 : skip_left;
        lost_q <= lost;
        first_lost_q <= first_lost;
        feed_q <= feed;
        delivered_q <= delivered || (step && deliver);
      end

      if (close) begin
        base_q <= base_q + OUT_STREAM_W'(({1'b0, end_length_q} + 12'd7) >> 3);
      end

      case (state_q)
        WALK_IDLE: begin
          if (start) begin
            if (close) begin
              state_q <= WALK_IDLE;
            end else if (left == '0 || (step && left == GFT_FEED_COUNT_W'(1))) begin
              state_q <= WALK_END;
            end else begin
              state_q <= WALK_BLOCKS;
            end
          end
        end
        WALK_BLOCKS: begin
          if (close) begin
            state_q <= WALK_IDLE;
          end else if (step && left == GFT_FEED_COUNT_W'(1)) begin
            state_q <= WALK_END;
          end
        end
        WALK_END: begin
          if (close) begin
            state_q <= WALK_IDLE;
          end
        end
        default: state_q <= WALK_IDLE;
      endcase
    end
  end

  // Lowest ring word the walker still reads
  logic [OUT_STREAM_W-1:0] keep_blocks;
  logic [OUT_STREAM_W-1:0] keep_ahead;

  assign keep_blocks = base_q + OUT_STREAM_W'(pos_q[OUT_POS_W-1:3]);
  assign keep_ahead  = keep_blocks - written_q;

  always_comb begin
    case (state_q)
      WALK_IDLE: walk_keep = base_q;
      WALK_BLOCKS:
      walk_keep = (keep_ahead != '0 && !keep_ahead[OUT_STREAM_W-1]) ? written_q : keep_blocks;
      default: walk_keep = written_q;
    endcase
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_levels;
  assign unused_levels = ^{item_level, desc_level};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
