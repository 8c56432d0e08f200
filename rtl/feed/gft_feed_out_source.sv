// Output command queue and source mux.
// Commands run strictly in order. A CUT takes the next live packet of its line,
// a CHAIN asks the store for a cell chain and takes its packets with
// backpressure, and GAP and END pass straight on. Every command leaves one job
// for the splitter, and every word moved goes into the elastic FIFO.
module gft_feed_out_source
  import gft_feed_pkg::*;
  import gft_feed_out_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  gft_feed_out_cmd_t    decide_out_cmd,
    output logic                 out_decide_cmd_ready,
    output gft_feed_out_status_t out_decide_status,

    input logic           [GFT_FEED_LINES-1:0] parse_out_valid,
    input gft_feed_word_t [GFT_FEED_LINES-1:0] parse_out_word,

    output gft_feed_read_t out_store_read,
    input  logic           store_out_read_ready,
    input  logic           store_out_valid,
    input  gft_feed_word_t store_out_word,
    output logic           out_store_ready,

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

  typedef enum logic [1:0] {
    SOURCE_IDLE,
    SOURCE_LIVE,
    SOURCE_REQUEST,
    SOURCE_CHAIN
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
  assign execute = command_valid && state_q == SOURCE_IDLE && !job_full;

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

  assign job_push = execute;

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

  // Chain words. A packet of n words fills ceil(n / 16) cells, so the chain
  // ends at the eop word that uses up its cell count.
  logic store_push;
  logic cell_start;
  logic [GFT_FEED_COUNT_CELLS_W-1:0] cells_after;
  logic chain_end;

  assign out_store_read = read_q;
  assign out_store_ready = alive_q && state_q == SOURCE_CHAIN && !fifo_full;
  assign store_push = store_out_valid && out_store_ready;

  assign cell_start = cell_word_q == '0;
  assign cells_after = cells_left_q - GFT_FEED_COUNT_CELLS_W'(cell_start);
  assign chain_end = store_out_word.eop && cells_after == '0;

  // FIFO write
  always_comb begin
    fifo_push_entry = '0;
    if (live_push) begin
      fifo_push_entry.word = live_word;
      fifo_push_entry.job_last = live_word.eop;
    end else begin
      fifo_push_entry.word = store_out_word;
      fifo_push_entry.job_last = chain_end;
    end
  end

  assign fifo_push = live_push || store_push;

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
          state_d = SOURCE_CHAIN;
        end
      end
      SOURCE_CHAIN: begin
        if (store_push && chain_end) begin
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
