// One line's writer of the packet store. It gathers four payload words into a
// RAM word and queues it for the line's RAM slot, taking a cell off the free
// list whenever a word starts one. A packet's end is acted on when its last
// RAM word is written: the descriptor is written, a bad packet's cells go back
// to the free list and unused reserved cells are returned to the counts.
module gft_feed_store_writer
  import gft_feed_pkg::*;
#(
    parameter int unsigned CELLS = GFT_FEED_CELLS,
    parameter bit LINE = GFT_FEED_LINE_A,
    localparam int unsigned CELL_W = $clog2(CELLS),
    localparam int unsigned ADDR_W = CELL_W + 2,
    localparam int unsigned COUNT_W = GFT_FEED_COUNT_CELLS_W
) (
    input logic clk,
    input logic rst_n,

    input logic           parse_store_valid,
    input gft_feed_word_t parse_store_word,

    input  logic                               grant_push,
    input  logic [             GFT_FEED_W-1:0] grant_feed,
    input  logic [GFT_FEED_PACKET_CELLS_W-1:0] grant_cells,
    output logic                               grant_room,
    output logic [                COUNT_W-1:0] reserved,
    output logic                               packet_active,

    output logic              pop,
    input  logic [CELL_W-1:0] pop_cell,
    output logic              link_valid,
    output logic [CELL_W-1:0] link_cell,
    output logic [CELL_W-1:0] link_next,

    output logic                      ram_request,
    output logic                      ram_urgent,
    input  logic                      ram_grant,
    output logic                      ram_write,
    output logic [        ADDR_W-1:0] ram_addr,
    output logic [GFT_FEED_RAM_W-1:0] ram_data,

    output logic                      descriptor_write,
    output logic [        CELL_W-1:0] descriptor_cell,
    output logic [GFT_FEED_LEN_W-1:0] descriptor_length,

    output gft_feed_chain_t                                writer_free,
    output logic                                           release_valid,
    output logic             [             GFT_FEED_W-1:0] release_feed,
    output logic             [GFT_FEED_PACKET_CELLS_W-1:0] release_cells,
    output gft_feed_stored_t                               store_decide_stored
);

  localparam int unsigned GRANTS = 4;
  localparam int unsigned PENDING = 4;
  localparam int unsigned WORD_COUNT_W = GFT_FEED_LEN_W - 3;
  localparam int unsigned LANES = GFT_FEED_RAM_W / 64;

  typedef logic [GFT_FEED_PACKET_CELLS_W-1:0] cells_t;

  typedef struct packed {
    logic [GFT_FEED_W-1:0] feed;
    cells_t                cells;
  } grant_t;

  typedef struct packed {
    logic [GFT_FEED_RAM_W-1:0] data;
    logic [ADDR_W-1:0]         addr;
    logic                      write;
    logic                      last;
    logic                      good;
    logic [GFT_FEED_W-1:0]     feed;
    logic [CELL_W-1:0]         head;
    logic [CELL_W-1:0]         tail;
    cells_t                    used;
    cells_t                    granted;
    logic [GFT_FEED_LEN_W-1:0] length;
  } pending_t;

  // Grants waiting for their packets
  grant_t grant_in;
  grant_t grant_head;
  logic   grant_full;
  logic   grant_empty;
  logic   grant_pop;

  assign grant_in.feed  = grant_feed;
  assign grant_in.cells = grant_cells;
  assign grant_room     = !grant_full;

  gft_fifo #(
      .WIDTH($bits(grant_t)),
      .DEPTH(GRANTS)
  ) u_grants (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (grant_push),
      .push_data(grant_in),
      .full     (grant_full),
      .pop      (grant_pop),
      .pop_data (grant_head),
      .empty    (grant_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      // The count module asks for room only
      .level    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Packet in progress
  logic   [WORD_COUNT_W-1:0] packet_words;
  cells_t                    packet_used;
  cells_t                    packet_granted;
  logic   [  GFT_FEED_W-1:0] packet_feed;
  logic   [      CELL_W-1:0] packet_head;
  logic   [      CELL_W-1:0] packet_cell;
  logic                      packet_overflow;
  logic   [            63:0] gather          [LANES-1];

  // Word step
  logic                      start;
  logic   [WORD_COUNT_W-1:0] word_index;
  logic   [             1:0] lane;
  logic                      cell_start;
  cells_t                    granted_now;
  logic   [  GFT_FEED_W-1:0] feed_now;
  cells_t                    used_before;
  logic                      overflow_before;
  logic                      overflow_now;
  logic   [      CELL_W-1:0] cell_now;
  logic   [      CELL_W-1:0] head_now;
  cells_t                    used_now;

  assign start = parse_store_valid && parse_store_word.sop;
  assign grant_pop = start && !grant_empty;
  assign word_index = start ? '0 : packet_words;
  assign lane = word_index[1:0];
  assign cell_start = word_index[3:0] == '0;

  assign granted_now = start ? (grant_empty ? '0 : grant_head.cells) : packet_granted;
  assign feed_now = start ? grant_head.feed : packet_feed;
  assign used_before = start ? '0 : packet_used;
  assign overflow_before = start ? 1'b0 : packet_overflow;

  // A packet that needs more cells than it was granted keeps the ones it has
  // and ends bad, so a wrong length upstream never takes a cell it does not own.
  assign pop = parse_store_valid && cell_start && !overflow_before && (used_before < granted_now);
  assign overflow_now = overflow_before || (cell_start && !pop);
  assign cell_now = pop ? pop_cell : packet_cell;
  assign head_now = start ? pop_cell : packet_head;
  assign used_now = used_before + cells_t'(pop);

  assign link_valid = pop && (used_before != '0);
  assign link_cell = packet_cell;
  assign link_next = pop_cell;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_active <= 1'b0;
      packet_words <= '0;
      packet_used <= '0;
      packet_granted <= '0;
      packet_feed <= '0;
      packet_head <= '0;
      packet_cell <= '0;
      packet_overflow <= 1'b0;
    end else if (parse_store_valid) begin
      packet_active <= !parse_store_word.eop;
      packet_words <= word_index + 1'b1;
      packet_used <= used_now;
      packet_granted <= granted_now;
      packet_feed <= feed_now;
      packet_head <= head_now;
      packet_cell <= cell_now;
      packet_overflow <= overflow_now;
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES - 1; l++) begin
      if (parse_store_valid && (lane == 2'(l))) begin
        gather[l] <= parse_store_word.data;
      end
    end
  end

  // RAM words waiting for a slot
  pending_t                     pending_in;
  pending_t                     pending_head;
  logic                         pending_push;
  logic                         pending_empty;
  logic     [$clog2(PENDING):0] pending_level;
  logic                         finish;

  assign pending_push = parse_store_valid && ((lane == 2'(LANES - 1)) || parse_store_word.eop);

  always_comb begin
    pending_in = '0;
    for (int l = 0; l < LANES - 1; l++) begin
      pending_in.data[l*64+:64] = (lane == 2'(l)) ? parse_store_word.data : gather[l];
    end
    pending_in.data[(LANES-1)*64+:64] = parse_store_word.data;
    pending_in.addr = {cell_now, word_index[3:2]};
    pending_in.write = !overflow_now;
    pending_in.last = parse_store_word.eop;
    pending_in.good = parse_store_word.good && !overflow_now;
    pending_in.feed = feed_now;
    pending_in.head = head_now;
    pending_in.tail = cell_now;
    pending_in.used = used_now;
    pending_in.granted = granted_now;
    pending_in.length = {word_index, 3'b000} + GFT_FEED_LEN_W'(parse_store_word.last_lane) + 1'b1;
  end

  gft_fifo #(
      .WIDTH($bits(pending_t)),
      .DEPTH(PENDING)
  ) u_pending (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (pending_push),
      .push_data(pending_in),
      /* verilator lint_off PINCONNECTEMPTY */
      // The slots drain a writer faster than it fills, and the checker
      // watches the queue for a push when full
      .full     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .pop      (ram_grant),
      .pop_data (pending_head),
      .empty    (pending_empty),
      .level    (pending_level)
  );

  assign ram_request = !pending_empty;
  assign ram_urgent = pending_level > 1;
  assign ram_write = pending_head.write;
  assign ram_addr = pending_head.addr;
  assign ram_data = pending_head.data;

  // Packet end
  assign finish = ram_grant && pending_head.last;

  assign descriptor_write = finish && pending_head.good;
  assign descriptor_cell = pending_head.head;
  assign descriptor_length = pending_head.length;

  always_comb begin
    writer_free = '0;
    writer_free.valid = finish && !pending_head.good && (pending_head.used != '0);
    writer_free.op = GFT_FEED_CHAIN_FREE;
    writer_free.feed = pending_head.feed;
    writer_free.first_cell = GFT_FEED_CELL_W'(pending_head.head);
    writer_free.last_cell = GFT_FEED_CELL_W'(pending_head.tail);
    writer_free.cells = GFT_FEED_COUNT_CELLS_W'(pending_head.used);
  end

  assign release_valid = finish;
  assign release_feed = pending_head.feed;
  assign release_cells = pending_head.good ? pending_head.granted - pending_head.used : pending_head.granted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_decide_stored <= '0;
    end else begin
      store_decide_stored.valid <= finish;
      if (finish) begin
        store_decide_stored.line  <= LINE;
        store_decide_stored.good  <= pending_head.good;
        store_decide_stored.head  <= GFT_FEED_CELL_W'(pending_head.head);
        store_decide_stored.tail  <= GFT_FEED_CELL_W'(pending_head.tail);
        store_decide_stored.cells <= pending_head.used;
      end
    end
  end

  // Cells granted and not yet taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved <= '0;
    end else if (grant_push || pop || finish) begin
      reserved <= reserved + (grant_push ? COUNT_W'(grant_cells) : '0) - COUNT_W'(pop)
          - (finish ? COUNT_W'(pending_head.granted - pending_head.used) : '0);
    end
  end

endmodule
