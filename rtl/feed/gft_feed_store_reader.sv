// Chain reader of the packet store. A walker follows the chain's links and
// each packet's descriptor length, reading one RAM word per granted slot into
// a short buffer, and the output side sends the buffered words on 64 bits at a
// time. The chain joins the free list when the last word of its tail packet
// is taken, or once the words still buffered are dropped when the output stops
// the chain early.
module gft_feed_store_reader
  import gft_feed_pkg::*;
#(
    parameter  int unsigned CELLS  = GFT_FEED_CELLS,
    parameter  int unsigned BANKS  = 4,
    localparam int unsigned CELL_W = $clog2(CELLS),
    localparam int unsigned ADDR_W = CELL_W + 2
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    input  gft_feed_read_t out_store_read,
    output logic           store_out_read_ready,
    output logic           store_out_valid,
    output gft_feed_word_t store_out_word,
    input  logic           out_store_ready,
    input  logic           out_store_drop,

    // The link of walk_cell, one answer per bank of the list
    output logic [CELL_W-1:0]             walk_cell,
    input  logic [ BANKS-1:0][CELL_W-1:0] walk_link,

    output logic                      descriptor_read,
    output logic [        CELL_W-1:0] descriptor_cell,
    input  logic [GFT_FEED_LEN_W-1:0] descriptor_length,

    output logic                      ram_request,
    input  logic                      ram_grant,
    output logic [        ADDR_W-1:0] ram_addr,
    input  logic [GFT_FEED_RAM_W-1:0] ram_data,

    output gft_feed_chain_t read_free
);

  localparam int unsigned BUFFER = 3;
  localparam int unsigned CLOSING = 2;
  localparam int unsigned RAM_WORDS_W = GFT_FEED_LEN_W - 5 + 1;
  localparam int unsigned LANES = GFT_FEED_RAM_W / 64;

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_LENGTH,
    WALK_WORDS
  } walk_state_e;

  typedef struct packed {
    logic       sop;
    logic       eop;
    logic [1:0] last_index;
    logic [2:0] last_lane;
    logic       chain_end;
  } word_info_t;

  typedef struct packed {
    word_info_t                info;
    logic [GFT_FEED_RAM_W-1:0] data;
  } buffer_t;

  typedef struct packed {
    logic [GFT_FEED_W-1:0]             feed;
    logic [GFT_FEED_CELL_W-1:0]        head;
    logic [GFT_FEED_CELL_W-1:0]        tail;
    logic [GFT_FEED_COUNT_CELLS_W-1:0] cells;
  } chain_t;

  // Walker
  walk_state_e                      walk_state;
  chain_t                           walk_chain;
  logic        [               1:0] walk_word;
  logic        [   RAM_WORDS_W-1:0] walk_left;
  logic                             walk_first;
  logic        [               1:0] walk_last_index;
  logic        [               2:0] walk_last_lane;
  logic                             closing_full;
  logic                             accept;
  logic                             issue;
  logic                             issue_eop;
  logic                             issue_chain_end;
  logic        [GFT_FEED_LEN_W-1:0] length_less_one;

  logic        [        CELL_W-1:0] walk_next;

  // Drop of a stopped chain
  logic                             drop_q;
  logic                             drop_end;

  always_comb begin
    walk_next = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      walk_next |= walk_link[bank];
    end
  end

  assign store_out_read_ready = init_done && (walk_state == WALK_IDLE) && !closing_full
      && !drop_q && !out_store_drop;
  assign accept = out_store_read.valid && store_out_read_ready;

  assign issue = ram_grant;
  assign issue_eop = walk_left == RAM_WORDS_W'(1);
  assign issue_chain_end = issue_eop && (walk_cell == walk_chain.tail[CELL_W-1:0]);
  assign ram_addr = {walk_cell, walk_word};
  assign length_less_one = descriptor_length - 1'b1;

  // A descriptor is read as the walker reaches a packet's first cell, and its
  // length is taken in the cycle after.
  assign descriptor_read = accept || (issue && issue_eop && !issue_chain_end);
  assign descriptor_cell = accept ? out_store_read.head[CELL_W-1:0] : walk_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state <= WALK_IDLE;
      walk_chain <= '0;
      walk_cell <= '0;
      walk_word <= '0;
      walk_left <= '0;
      walk_first <= 1'b0;
      walk_last_index <= '0;
      walk_last_lane <= '0;
    end else if (out_store_drop) begin
      walk_state <= WALK_IDLE;
    end else begin
      unique case (walk_state)
        WALK_IDLE: begin
          if (accept) begin
            walk_state <= WALK_LENGTH;
            walk_chain.feed <= out_store_read.feed;
            walk_chain.head <= out_store_read.head;
            walk_chain.tail <= out_store_read.tail;
            walk_chain.cells <= out_store_read.cells;
            walk_cell <= out_store_read.head[CELL_W-1:0];
          end
        end

        WALK_LENGTH: begin
          walk_state <= WALK_WORDS;
          walk_word <= '0;
          walk_first <= 1'b1;
          walk_left <= RAM_WORDS_W'(length_less_one >> 5) + 1'b1;
          walk_last_index <= length_less_one[4:3];
          walk_last_lane <= length_less_one[2:0];
        end

        WALK_WORDS: begin
          if (issue) begin
            walk_first <= 1'b0;
            walk_left  <= walk_left - 1'b1;
            walk_word  <= walk_word + 1'b1;
            if (issue_chain_end) begin
              walk_state <= WALK_IDLE;
            end else if (issue_eop) begin
              walk_state <= WALK_LENGTH;
              walk_cell  <= walk_next;
            end else if (walk_word == 2'(LANES - 1)) begin
              walk_cell <= walk_next;
            end
          end
        end

        default: walk_state <= WALK_IDLE;
      endcase
    end
  end

  // Chains whose last RAM word is read and whose words are not all out. A
  // chain dropped part way is put here at the drop.
  chain_t closing_head;
  logic   closing_push;
  logic   closing_pop;
  logic   closing_empty;

  assign closing_push = (issue && issue_chain_end) || (out_store_drop && walk_state != WALK_IDLE);

  gft_fifo #(
      .WIDTH($bits(chain_t)),
      .DEPTH(CLOSING)
  ) u_closing (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (closing_push),
      .push_data(walk_chain),
      .full     (closing_full),
      .pop      (closing_pop),
      .pop_data (closing_head),
      .empty    (closing_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      .level    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Read data comes in the cycle after the read
  logic                          read_pending;
  word_info_t                    read_info;
  logic       [$clog2(BUFFER):0] buffer_level;
  logic                          buffer_empty;
  buffer_t                       buffer_in;
  buffer_t                       buffer_head;
  logic                          buffer_pop;

  assign ram_request = (walk_state == WALK_WORDS) && !out_store_drop && ((buffer_level + ($clog2(
      BUFFER
  ) + 1)'(read_pending)) < ($clog2(
      BUFFER
  ) + 1)'(BUFFER));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
      read_info <= '0;
    end else begin
      read_pending <= issue;
      if (issue) begin
        read_info.sop <= walk_first;
        read_info.eop <= issue_eop;
        read_info.last_index <= issue_eop ? walk_last_index : 2'(LANES - 1);
        read_info.last_lane <= walk_last_lane;
        read_info.chain_end <= issue_chain_end;
      end
    end
  end

  assign buffer_in.info = read_info;
  assign buffer_in.data = ram_data;

  gft_fifo #(
      .WIDTH($bits(buffer_t)),
      .DEPTH(BUFFER)
  ) u_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (read_pending),
      .push_data(buffer_in),
      /* verilator lint_off PINCONNECTEMPTY */
      // Reads are issued against the level, so the buffer never overflows
      .full     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .pop      (buffer_pop),
      .pop_data (buffer_head),
      .empty    (buffer_empty),
      .level    (buffer_level)
  );

  // Output words
  logic [1:0] out_lane;
  logic       out_last;
  logic       out_take;

  assign store_out_valid = !buffer_empty && !drop_q && !out_store_drop;
  assign out_last = out_lane == buffer_head.info.last_index;
  assign out_take = store_out_valid && out_store_ready;
  assign buffer_pop = drop_q ? !buffer_empty : out_take && out_last;
  assign drop_end = drop_q && buffer_empty && !read_pending;
  assign closing_pop = (buffer_pop && buffer_head.info.chain_end) || (drop_end && !closing_empty);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q <= 1'b0;
    end else if (out_store_drop) begin
      drop_q <= 1'b1;
    end else if (drop_end) begin
      drop_q <= 1'b0;
    end
  end

  always_comb begin
    store_out_word = '0;
    store_out_word.sop = buffer_head.info.sop && (out_lane == '0);
    store_out_word.eop = buffer_head.info.eop && out_last;
    store_out_word.last_lane = store_out_word.eop ? buffer_head.info.last_lane : '0;
    store_out_word.good = 1'b1;
    store_out_word.data = buffer_head.data[out_lane*64+:64];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_lane <= '0;
    end else if (out_store_drop) begin
      out_lane <= '0;
    end else if (out_take) begin
      out_lane <= out_last ? '0 : out_lane + 1'b1;
    end
  end

  always_comb begin
    read_free = '0;
    read_free.valid = closing_pop;
    read_free.op = GFT_FEED_CHAIN_FREE;
    read_free.feed = closing_head.feed;
    read_free.first_cell = closing_head.head;
    read_free.last_cell = closing_head.tail;
    read_free.cells = closing_head.cells;
  end

endmodule
