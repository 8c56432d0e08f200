// Output command queue and source mux.
// Commands run strictly in order. A CUT takes the next live packet of its line,
// a CHAIN asks the store for a cell chain and takes its packets with
// backpressure, and GAP and END pass straight on. Every command leaves one job
// for the splitter, and every word moved goes into the elastic FIFO. A flush
// from the decision unit stops its feed's chain at the next packet boundary,
// drops the feed's queued CHAIN and GAP commands (a stale CHAIN is freed
// unread) and answers with where the feed's stream stopped.
module gft_feed_out_source
  import gft_feed_pkg::*;
  import gft_feed_out_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  gft_feed_out_cmd_t    decide_out_cmd,
    output logic                 out_decide_cmd_ready,
    output gft_feed_out_status_t out_decide_status,

    input  gft_feed_flush_t                       decide_out_flush,
    output logic             [GFT_FEED_FEEDS-1:0] out_decide_flush_done,
    output gft_feed_resume_t                      out_decide_resume,

    input logic           [GFT_FEED_LINES-1:0] parse_out_valid,
    input gft_feed_word_t [GFT_FEED_LINES-1:0] parse_out_word,

    output gft_feed_read_t out_store_read,
    input  logic           store_out_read_ready,
    input  logic           store_out_valid,
    input  gft_feed_word_t store_out_word,
    output logic           out_store_ready,
    output logic           out_store_drop,

    output logic                                            fifo_push,
    output gft_feed_out_entry_t                             fifo_push_entry,
    input  logic                                            fifo_full,
    input  logic                                            fifo_pop,
    input  logic                [GFT_FEED_FIFO_LEVEL_W-1:0] fifo_level,

    output logic              job_empty,
    output gft_feed_out_job_t job_head,
    input  logic              job_pop
);

  localparam int unsigned CMD_LEVEL_W = $clog2(OUT_CMD_DEPTH) + 1;
  localparam int unsigned JOB_LEVEL_W = $clog2(OUT_JOB_DEPTH) + 1;
  localparam int unsigned CELL_WORDS_W = $clog2(GFT_FEED_CELL_BYTES / 8);
  localparam int unsigned STALE_W = CMD_LEVEL_W + 1;

  typedef enum logic [2:0] {
    SOURCE_IDLE,
    SOURCE_LIVE,
    SOURCE_REQUEST,
    SOURCE_CHAIN,
    SOURCE_CLOSE
  } source_state_e;

  source_state_e                                  state_q;
  source_state_e                                  state_d;
  logic                                           alive_q;
  logic                                           live_line_q;
  logic              [      GFT_FEED_WORDS_W-1:0] reserved_q;
  logic              [      GFT_FEED_WORDS_W-1:0] reserved_d;
  gft_feed_read_t                                 read_q;
  logic              [GFT_FEED_COUNT_CELLS_W-1:0] cells_left_q;
  logic              [          CELL_WORDS_W-1:0] cell_word_q;
  logic                                           packet_open_q;
  logic                                           stop_q;
  logic                                           flush_wait_q;
  logic                                           resume_pending_q;

  // Command queue, bypassed when empty so that a CUT starts at once
  logic                                           queue_push;
  logic                                           queue_pop;
  logic                                           queue_full;
  logic                                           queue_empty;
  logic              [           CMD_LEVEL_W-1:0] queue_level;
  gft_feed_out_cmd_t                              queue_head;
  logic                                           command_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // valid is carried by command_valid
  gft_feed_out_cmd_t                              command;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                           execute;

  logic                                           job_push;
  logic                                           job_full;
  logic              [           JOB_LEVEL_W-1:0] job_level;
  gft_feed_out_job_t                              job_new;

  assign out_decide_cmd_ready = alive_q && !queue_full;

  assign command_valid = !queue_empty || (decide_out_cmd.valid && out_decide_cmd_ready);
  assign command = queue_empty ? decide_out_cmd : queue_head;

  // Every command but a CUT waits out the cycle of a flush, so that the flush
  // counts it as queued, and the cycle in which a stopped chain's stream
  // position is answered. A CUT never waits, because its live packet may
  // start in the next cycle.
  logic hold;

  assign hold = decide_out_flush.valid || resume_pending_q;
  assign execute = command_valid && state_q == SOURCE_IDLE && !job_full
      && !(hold && command.op != GFT_FEED_OUT_CUT);

  assign queue_pop = !queue_empty && execute;
  assign queue_push = decide_out_cmd.valid && out_decide_cmd_ready && !(queue_empty && execute);

  gft_fifo #(
      .WIDTH($bits(gft_feed_out_cmd_t)),
      .DEPTH(OUT_CMD_DEPTH)
  ) u_cmd_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (queue_push),
      .push_data(decide_out_cmd),
      .full     (queue_full),
      .pop      (queue_pop),
      .pop_data (queue_head),
      .empty    (queue_empty),
      .level    (queue_level)
  );

  // Jobs for the splitter
  always_comb begin
    job_new = '0;
    job_new.op = command.op;
    job_new.feed = command.feed;
    job_new.seq = command.seq;
    job_new.count = command.count;
  end

  logic execute_stale;

  assign job_push = execute && !(execute_stale && command.op == GFT_FEED_OUT_GAP);

  gft_fifo #(
      .WIDTH($bits(gft_feed_out_job_t)),
      .DEPTH(OUT_JOB_DEPTH)
  ) u_job_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (job_push),
      .push_data(job_new),
      .full     (job_full),
      .pop      (job_pop),
      .pop_data (job_head),
      .empty    (job_empty),
      .level    (job_level)
  );

  // Live words
  logic           live_push;
  gft_feed_word_t live_word;

  assign live_word = parse_out_word[live_line_q];
  assign live_push = state_q == SOURCE_LIVE && parse_out_valid[live_line_q];

  // Flushes. The feed's CHAIN and GAP commands that wait here or in the
  // decision unit are stale. The flush is answered at once when no CHAIN of
  // the feed is being read and none of its commands are new since its last
  // flush. Otherwise the answer carries where the stream stopped: the reach of
  // the chain being read, or the sequence number of the first new command.
  logic [GFT_FEED_FEEDS-1:0]                  flush_here;
  logic [GFT_FEED_FEEDS-1:0][CMD_LEVEL_W-1:0] queued_q;
  logic [GFT_FEED_FEEDS-1:0][    STALE_W-1:0] stale_q;
  logic [GFT_FEED_FEEDS-1:0]                  resume_wait_q;
  logic [GFT_FEED_FEEDS-1:0][    STALE_W-1:0] resume_skip_q;
  logic [GFT_FEED_FEEDS-1:0]                  resume_fire;
  logic [GFT_FEED_FEEDS-1:0]                  flush_fresh;
  logic                                       take_stream;
  logic                                       execute_stream;
  logic                                       execute_chain;
  logic                                       reading;
  logic                                       flush_read;
  logic                                       stop_now;

  assign take_stream = decide_out_cmd.valid && out_decide_cmd_ready
      && (decide_out_cmd.op == GFT_FEED_OUT_CHAIN || decide_out_cmd.op == GFT_FEED_OUT_GAP);
  assign execute_stream = execute
      && (command.op == GFT_FEED_OUT_CHAIN || command.op == GFT_FEED_OUT_GAP);
  assign execute_stale = execute_stream && stale_q[command.feed] != '0;
  assign execute_chain = execute && command.op == GFT_FEED_OUT_CHAIN;
  assign reading = state_q == SOURCE_REQUEST || state_q == SOURCE_CHAIN;
  assign flush_read = reading && !stop_q && flush_here[read_q.feed];
  assign stop_now = stop_q || flush_read;

  for (genvar feed = 0; feed < GFT_FEED_FEEDS; feed++) begin : g_flush
    logic               take_here;
    logic               execute_here;
    logic [STALE_W-1:0] stale_new;

    assign flush_here[feed] = decide_out_flush.valid && decide_out_flush.feed == GFT_FEED_W'(feed);
    assign take_here = take_stream && decide_out_cmd.feed == GFT_FEED_W'(feed);
    assign execute_here = execute_stream && command.feed == GFT_FEED_W'(feed);
    assign stale_new = STALE_W'(queued_q[feed]) + STALE_W'(decide_out_flush.queued);
    assign flush_fresh[feed] = stale_new > stale_q[feed];
    assign resume_fire[feed] = execute_here && resume_wait_q[feed] && resume_skip_q[feed] == '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queued_q[feed]      <= '0;
        stale_q[feed]       <= '0;
        resume_wait_q[feed] <= 1'b0;
        resume_skip_q[feed] <= '0;
      end else begin
        queued_q[feed] <= queued_q[feed] + CMD_LEVEL_W'(take_here) - CMD_LEVEL_W'(execute_here);

        // No command of the feed runs in the cycle of its flush
        if (flush_here[feed]) begin
          stale_q[feed] <= stale_new;
        end else if (execute_here && stale_q[feed] != '0) begin
          stale_q[feed] <= stale_q[feed] - 1'b1;
        end

        if (flush_here[feed]) begin
          resume_wait_q[feed] <= !(reading && !stop_q && read_q.feed == GFT_FEED_W'(feed))
              && flush_fresh[feed];
          resume_skip_q[feed] <= stale_q[feed];
        end else if (execute_here && resume_wait_q[feed]) begin
          resume_wait_q[feed] <= resume_skip_q[feed] != '0;
          resume_skip_q[feed] <= resume_skip_q[feed] - 1'b1;
        end
      end
    end
  end

  // Chain words. A packet of n words fills ceil(n / 16) cells, so the chain
  // ends at the eop word that uses up its cell count, or at the first eop once
  // it is stopped.
  logic store_push;
  logic cell_start;
  logic [GFT_FEED_COUNT_CELLS_W-1:0] cells_after;
  logic chain_end;
  logic stop_at_boundary;
  logic close_push;

  assign out_store_read = read_q;
  assign stop_at_boundary = stop_now && !packet_open_q;
  assign out_store_ready = alive_q && state_q == SOURCE_CHAIN && !fifo_full && !stop_at_boundary;
  assign store_push = store_out_valid && out_store_ready;
  assign close_push = state_q == SOURCE_CLOSE && !fifo_full;

  assign cell_start = cell_word_q == '0;
  assign cells_after = cells_left_q - GFT_FEED_COUNT_CELLS_W'(cell_start);
  assign chain_end = store_out_word.eop && (cells_after == '0 || stop_now);

  // FIFO write
  always_comb begin
    fifo_push_entry = '0;
    if (live_push) begin
      fifo_push_entry.word = live_word;
      fifo_push_entry.job_last = live_word.eop;
    end else if (close_push) begin
      fifo_push_entry.job_close = 1'b1;
    end else begin
      fifo_push_entry.word = store_out_word;
      fifo_push_entry.job_last = chain_end;
    end
  end

  assign fifo_push = live_push || store_push || close_push;

  // Source state
  always_comb begin
    state_d = state_q;
    case (state_q)
      SOURCE_IDLE: begin
        if (execute && command.op == GFT_FEED_OUT_CUT) begin
          state_d = SOURCE_LIVE;
        end else if (execute && command.op == GFT_FEED_OUT_CHAIN) begin
          state_d = SOURCE_REQUEST;
        end
      end
      SOURCE_LIVE: begin
        if (live_push && live_word.eop) begin
          state_d = SOURCE_IDLE;
        end
      end
      SOURCE_REQUEST: begin
        if (store_out_read_ready) begin
          state_d = stop_now ? SOURCE_CLOSE : SOURCE_CHAIN;
        end
      end
      SOURCE_CHAIN: begin
        if (store_push && chain_end) begin
          state_d = SOURCE_IDLE;
        end else if (stop_at_boundary) begin
          state_d = SOURCE_CLOSE;
        end
      end
      SOURCE_CLOSE: begin
        if (close_push) begin
          state_d = SOURCE_IDLE;
        end
      end
      default: state_d = SOURCE_IDLE;
    endcase
  end

  // Words reserved for the live packet and not yet pushed
  always_comb begin
    reserved_d = reserved_q;
    if (execute && command.op == GFT_FEED_OUT_CUT) begin
      reserved_d = command.words;
    end else if (live_push && live_word.eop) begin
      reserved_d = '0;
    end else if (live_push && reserved_q != '0) begin
      reserved_d = reserved_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SOURCE_IDLE;
      alive_q <= 1'b0;
      live_line_q <= GFT_FEED_LINE_A;
      reserved_q <= '0;
      read_q <= '0;
      cells_left_q <= '0;
      cell_word_q <= '0;
    end else begin
      state_q <= state_d;
      alive_q <= 1'b1;
      reserved_q <= reserved_d;

      if (execute && command.op == GFT_FEED_OUT_CUT) begin
        live_line_q <= command.line;
      end

      if (execute && command.op == GFT_FEED_OUT_CHAIN) begin
        read_q.valid <= 1'b1;
        read_q.feed  <= command.feed;
        read_q.head  <= command.head;
        read_q.tail  <= command.tail;
        read_q.cells <= command.cells;
        cells_left_q <= command.cells;
        cell_word_q  <= '0;
      end else if (store_out_read_ready) begin
        read_q.valid <= 1'b0;
      end

      if (store_push) begin
        cells_left_q <= cells_after;
        cell_word_q  <= store_out_word.eop ? '0 : cell_word_q + 1'b1;
      end
    end
  end

  // Reach of the chain: the highest end of its packets taken so far, at
  // least the command's threshold. The end is formed from the header words as
  // the splitter does, with the 64-bit compare a cycle later.
  function automatic logic [7:0] lane_byte(input logic [63:0] word, input int unsigned lane);
    return word[8*lane+:8];
  endfunction

  logic [                1:0] header_index_q;
  logic [GFT_FEED_SEQ_W-17:0] end_high_q;
  logic [GFT_FEED_SEQ_W-17:0] end_high_next_q;
  logic [ GFT_FEED_SEQ_W-1:0] end_q;
  logic                       end_valid_q;
  logic [ GFT_FEED_SEQ_W-1:0] reach_q;
  logic [ GFT_FEED_SEQ_W-1:0] reach;
  logic [GFT_FEED_SEQ_W-17:0] seq_high;
  logic [               16:0] end_low;

  always_comb begin
    for (int unsigned i = 0; i < 6; i++) begin
      seq_high[GFT_FEED_SEQ_W-17-8*i-:8] = lane_byte(store_out_word.data, 2 + i);
    end
  end

  assign end_low = {1'b0, lane_byte(
      store_out_word.data, 0
  ), lane_byte(
      store_out_word.data, 1
  )} + {1'b0, lane_byte(
      store_out_word.data, 2
  ), lane_byte(
      store_out_word.data, 3
  )};
  assign reach = (end_valid_q && end_q > reach_q) ? end_q : reach_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_index_q <= '0;
      end_valid_q    <= 1'b0;
    end else begin
      if (execute_chain) begin
        header_index_q <= '0;
      end else if (store_push) begin
        header_index_q <= store_out_word.eop ? '0 : header_index_q + 2'(header_index_q != 2'd3);
      end
      end_valid_q <= store_push && header_index_q == 2'd2;
    end
  end

  always_ff @(posedge clk) begin
    if (store_push && header_index_q == 2'd1) begin
      end_high_q      <= seq_high;
      end_high_next_q <= seq_high + 1'b1;
    end
    if (store_push && header_index_q == 2'd2) begin
      end_q <= {end_low[16] ? end_high_next_q : end_high_q, end_low[15:0]};
    end
    if (execute_chain) begin
      reach_q <= command.seq;
    end else begin
      reach_q <= reach;
    end
  end

  // Stop of the chain being read. The store is told to drop the rest when the
  // chain stops before its tail. A flush of the chain being read is answered
  // in the cycle after the chain is over, once the reach holds the end of its
  // last packet.
  logic                                  stop_early;
  logic                                  wait_now;
  logic                                  chain_over;
  logic             [GFT_FEED_FEEDS-1:0] done_d;
  gft_feed_resume_t                      resume_d;

  assign stop_early = (state_q == SOURCE_REQUEST && store_out_read_ready && stop_now)
      || (state_q == SOURCE_CHAIN && stop_at_boundary)
      || (store_push && store_out_word.eop && stop_now && cells_after != '0);
  assign wait_now = flush_wait_q || flush_read;
  assign chain_over = (reading || state_q == SOURCE_CLOSE) && state_d == SOURCE_IDLE;

  always_comb begin
    done_d   = '0;
    resume_d = '0;
    if (decide_out_flush.valid && !flush_read && !flush_fresh[decide_out_flush.feed]) begin
      done_d[decide_out_flush.feed] = 1'b1;
    end
    if (resume_pending_q) begin
      done_d[read_q.feed] = 1'b1;
      resume_d.valid      = 1'b1;
      resume_d.feed       = read_q.feed;
      resume_d.seq        = reach;
    end else if (resume_fire != '0) begin
      done_d[command.feed] = 1'b1;
      resume_d.valid       = 1'b1;
      resume_d.feed        = command.feed;
      resume_d.seq         = command.seq;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_open_q         <= 1'b0;
      stop_q                <= 1'b0;
      flush_wait_q          <= 1'b0;
      resume_pending_q      <= 1'b0;
      out_store_drop        <= 1'b0;
      out_decide_flush_done <= '0;
      out_decide_resume     <= '0;
    end else begin
      if (execute_chain) begin
        packet_open_q <= 1'b0;
      end else if (store_push) begin
        packet_open_q <= !store_out_word.eop;
      end

      if (execute_chain) begin
        stop_q <= execute_stale;
      end else if (chain_over) begin
        stop_q <= 1'b0;
      end else if (stop_now) begin
        stop_q <= 1'b1;
      end

      flush_wait_q          <= wait_now && !chain_over;
      resume_pending_q      <= wait_now && chain_over;
      out_store_drop        <= stop_early;
      out_decide_flush_done <= done_d;
      out_decide_resume     <= resume_d;
    end
  end

  // Status, counting this cycle's commands and words
  logic                 [GFT_FEED_FIFO_LEVEL_W-1:0] level_d;
  logic                 [  GFT_FEED_FIFO_LEVEL_W:0] used_d;
  logic                 [          CMD_LEVEL_W-1:0] queue_level_d;
  logic                 [          JOB_LEVEL_W-1:0] job_level_d;
  gft_feed_out_status_t                             status_d;

  assign level_d = fifo_level + GFT_FEED_FIFO_LEVEL_W'(fifo_push) - GFT_FEED_FIFO_LEVEL_W'(fifo_pop);
  assign used_d = {1'b0, level_d} + (GFT_FEED_FIFO_LEVEL_W + 1)'(reserved_d);
  assign queue_level_d = queue_level + CMD_LEVEL_W'(queue_push) - CMD_LEVEL_W'(queue_pop);
  assign job_level_d = job_level + JOB_LEVEL_W'(job_push) - JOB_LEVEL_W'(job_pop);

  always_comb begin
    status_d = '0;
    status_d.cut_ready = state_d == SOURCE_IDLE && queue_level_d == '0
        && job_level_d != JOB_LEVEL_W'(OUT_JOB_DEPTH);
    if (used_d < (GFT_FEED_FIFO_LEVEL_W + 1)'(GFT_FEED_FIFO_WORDS)) begin
      status_d.fifo_free = GFT_FEED_FIFO_LEVEL_W'(GFT_FEED_FIFO_WORDS) - used_d[GFT_FEED_FIFO_LEVEL_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_decide_status <= '0;
    end else begin
      out_decide_status <= status_d;
    end
  end

endmodule
