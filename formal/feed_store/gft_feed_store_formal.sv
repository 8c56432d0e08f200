// Cell ownership proof harness for gft_feed_store at a small cell count
module gft_feed_store_formal
  import gft_feed_pkg::*;
#(
    parameter int unsigned CELLS = 8,
    parameter int unsigned FEEDS = 2,
    parameter int unsigned PROPERTIES = 0
) (
    input logic clk,
    input logic rst_n,

    input gft_feed_feed_cfg_t  [GFT_FEED_FEEDS-1:0] regs_store_feed_cfg,
    input logic                [GFT_FEED_LINES-1:0] parse_store_valid,
    input gft_feed_word_t      [GFT_FEED_LINES-1:0] parse_store_word,
    input gft_feed_alloc_req_t                      decide_store_alloc,
    input gft_feed_chain_t                          decide_store_chain,
    input gft_feed_read_t                           out_store_read,
    input logic                                     out_store_ready,
    input logic                                     out_store_drop
);

  localparam int unsigned CELL_W = $clog2(CELLS);
  localparam int unsigned PLACE_W = CELL_W + 1;
  localparam int unsigned COUNT_W = GFT_FEED_COUNT_CELLS_W;
  localparam int unsigned LINES = GFT_FEED_LINES;
  localparam int unsigned GRANTS = 4;
  localparam int unsigned PENDING = 4;
  localparam int unsigned CLOSING = 2;
  localparam int unsigned BUFFER = 3;

  typedef logic [CELL_W-1:0] cell_t;
  typedef logic [PLACE_W-1:0] place_t;
  typedef logic [GFT_FEED_PACKET_CELLS_W-1:0] cells_t;
  typedef logic [GFT_FEED_W-1:0] feed_t;
  typedef logic [COUNT_W:0] total_t;

  // Queue entries of the writer and the reader, in their own field order
  typedef struct packed {
    logic [GFT_FEED_RAM_W-1:0] data;
    logic [CELL_W+1:0]         addr;
    logic                      write;
    logic                      last;
    logic                      good;
    feed_t                     feed;
    cell_t                     head;
    cell_t                     tail;
    cells_t                    used;
    cells_t                    granted;
    logic [GFT_FEED_LEN_W-1:0] length;
  } pending_t;

  typedef struct packed {
    feed_t  feed;
    cells_t cells;
  } grant_t;

  typedef struct packed {
    feed_t                             feed;
    logic [GFT_FEED_CELL_W-1:0]        head;
    logic [GFT_FEED_CELL_W-1:0]        tail;
    logic [GFT_FEED_COUNT_CELLS_W-1:0] cells;
  } closing_t;

  typedef struct packed {
    logic                      sop;
    logic                      eop;
    logic [1:0]                last_index;
    logic [2:0]                last_lane;
    logic                      chain_end;
    logic [GFT_FEED_RAM_W-1:0] data;
  } buffer_t;

  // A cell's place. A writer's packet holds its cells from the pop until its
  // last RAM word is written, and a good packet's cells then wait one cycle
  // for the stored pulse.
  typedef enum logic [2:0] {
    OWNER_UNSWEPT,
    OWNER_FREE,
    OWNER_WRITE_A,
    OWNER_WRITE_B,
    OWNER_STORED_A,
    OWNER_STORED_B,
    OWNER_HELD,
    OWNER_READ
  } owner_e;

  function automatic owner_e write_owner(input int line);
    return line == 0 ? OWNER_WRITE_A : OWNER_WRITE_B;
  endfunction

  function automatic owner_e stored_owner(input int line);
    return line == 0 ? OWNER_STORED_A : OWNER_STORED_B;
  endfunction

  function automatic logic owned(input owner_e owner);
    return (owner != OWNER_UNSWEPT) && (owner != OWNER_FREE);
  endfunction

  // Reset once at the start
  logic initialized = 1'b0;

  always_ff @(posedge clk) begin
    initialized <= 1'b1;
  end

  always_comb begin
    assume (rst_n == initialized);
  end

  // Unit under proof
  logic                                               store_all_init_done;
  gft_feed_alloc_t                                    store_decide_alloc;
  gft_feed_stored_t [GFT_FEED_LINES-1:0]              store_decide_stored;
  logic                                               store_out_read_ready;
  logic                                               store_out_valid;
  gft_feed_word_t                                     store_out_word;
  logic             [       COUNT_W-1:0]              store_regs_free_cells;
  logic             [GFT_FEED_FEEDS-1:0][COUNT_W-1:0] store_regs_feed_cells;

  gft_feed_store #(
      .CELLS(CELLS)
  ) u_store (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_store_feed_cfg  (regs_store_feed_cfg),
      .store_all_init_done  (store_all_init_done),
      .parse_store_valid    (parse_store_valid),
      .parse_store_word     (parse_store_word),
      .decide_store_alloc   (decide_store_alloc),
      .store_decide_alloc   (store_decide_alloc),
      .store_decide_stored  (store_decide_stored),
      .decide_store_chain   (decide_store_chain),
      .out_store_read       (out_store_read),
      .store_out_read_ready (store_out_read_ready),
      .store_out_valid      (store_out_valid),
      .store_out_word       (store_out_word),
      .out_store_ready      (out_store_ready),
      .out_store_drop       (out_store_drop),
      .store_regs_free_cells(store_regs_free_cells),
      .store_regs_feed_cells(store_regs_feed_cells)
  );

  // Store state read by the properties
  logic                init_done;
  cell_t               sweep_cell;
  cell_t               list_head;
  cell_t               list_tail;
  logic  [COUNT_W-1:0] free_count;
  cell_t               link       [CELLS];
  logic  [  LINES-1:0] pop;
  cell_t [  LINES-1:0] pop_cell;

  assign init_done  = u_store.u_list.init_done;
  assign sweep_cell = u_store.u_list.u_control.sweep_cell;
  assign list_head  = u_store.u_list.u_control.head;
  assign list_tail  = u_store.u_list.u_control.tail;
  assign free_count = u_store.u_list.u_control.free_count;
  assign pop        = u_store.writer_pop;
  assign pop_cell   = u_store.pop_cell;

  // The links sit in four banks of CELLS / 4 cells
  for (genvar c = 0; c < CELLS; c++) begin : g_link
    assign link[c] = u_store.u_list.g_bank[c/(CELLS/4)].u_bank.link[c%(CELLS/4)];
  end

  // Writers
  logic   [LINES-1:0]              writer_active;
  cell_t  [LINES-1:0]              writer_head;
  cell_t  [LINES-1:0]              writer_cell;
  cells_t [LINES-1:0]              writer_used;
  cells_t [LINES-1:0]              writer_granted;
  feed_t  [LINES-1:0]              writer_feed;
  logic   [LINES-1:0][COUNT_W-1:0] writer_reserved;
  logic   [LINES-1:0]              writer_finish;
  logic   [LINES-1:0]              writer_queue_push;
  logic   [LINES-1:0]              writer_queue_full;
  logic   [LINES-1:0][        2:0] grant_level;
  logic   [LINES-1:0][        2:0] pending_level;
  logic   [LINES-1:0][PENDING-1:0] pending_last;
  logic   [LINES-1:0][PENDING-1:0] pending_good;
  cell_t  [LINES-1:0][PENDING-1:0] pending_head;
  cell_t  [LINES-1:0][PENDING-1:0] pending_tail;
  cells_t [LINES-1:0][PENDING-1:0] pending_used;
  cells_t [LINES-1:0][PENDING-1:0] pending_granted;
  feed_t  [LINES-1:0][PENDING-1:0] pending_feed;
  feed_t  [LINES-1:0][ GRANTS-1:0] queued_feed;
  cells_t [LINES-1:0][ GRANTS-1:0] queued_cells;

  // Entries are listed from the queue head
  for (genvar line = 0; line < LINES; line++) begin : g_writer
    assign writer_active[line]     = u_store.g_writer[line].u_writer.packet_active;
    assign writer_head[line]       = u_store.g_writer[line].u_writer.packet_head;
    assign writer_cell[line]       = u_store.g_writer[line].u_writer.packet_cell;
    assign writer_used[line]       = u_store.g_writer[line].u_writer.packet_used;
    assign writer_granted[line]    = u_store.g_writer[line].u_writer.packet_granted;
    assign writer_feed[line]       = u_store.g_writer[line].u_writer.packet_feed;
    assign writer_reserved[line]   = u_store.g_writer[line].u_writer.reserved;
    assign writer_finish[line]     = u_store.g_writer[line].u_writer.finish;
    assign writer_queue_push[line] = u_store.g_writer[line].u_writer.pending_push;
    assign writer_queue_full[line] = u_store.g_writer[line].u_writer.u_pending.full;
    assign grant_level[line]       = u_store.g_writer[line].u_writer.u_grants.count;
    assign pending_level[line]     = u_store.g_writer[line].u_writer.u_pending.count;

    for (genvar i = 0; i < PENDING; i++) begin : g_pending
      logic [1:0] slot;
      pending_t entry;
      assign slot = u_store.g_writer[line].u_writer.u_pending.read_pointer + 2'(i);
      assign entry = u_store.g_writer[line].u_writer.u_pending.g_flops.memory[slot];
      assign pending_last[line][i] = entry.last;
      assign pending_good[line][i] = entry.good;
      assign pending_head[line][i] = entry.head;
      assign pending_tail[line][i] = entry.tail;
      assign pending_used[line][i] = entry.used;
      assign pending_granted[line][i] = entry.granted;
      assign pending_feed[line][i] = entry.feed;
    end

    for (genvar i = 0; i < GRANTS; i++) begin : g_grants
      logic   [1:0] slot;
      grant_t       entry;
      assign slot = u_store.g_writer[line].u_writer.u_grants.read_pointer + 2'(i);
      assign entry = u_store.g_writer[line].u_writer.u_grants.g_flops.memory[slot];
      assign queued_feed[line][i] = entry.feed;
      assign queued_cells[line][i] = entry.cells;
    end
  end

  // Reader
  logic                                 walking;
  logic            [               1:0] walk_state;
  gft_feed_read_t                       walk_chain;
  logic            [               1:0] closing_level;
  gft_feed_read_t  [       CLOSING-1:0] closing_chain;
  logic            [               2:0] buffer_level;
  logic            [        BUFFER-1:0] buffer_chain_end;
  logic                                 read_pending;
  logic                                 read_chain_end;
  gft_feed_chain_t                      read_free;
  gft_feed_chain_t [GFT_FEED_LINES-1:0] writer_free;

  assign walk_state = u_store.u_reader.walk_state;
  assign walking = walk_state != 2'd0;
  assign walk_chain.valid = walking;
  assign walk_chain.feed = u_store.u_reader.walk_chain.feed;
  assign walk_chain.head = u_store.u_reader.walk_chain.head;
  assign walk_chain.tail = u_store.u_reader.walk_chain.tail;
  assign walk_chain.cells = u_store.u_reader.walk_chain.cells;
  assign closing_level = u_store.u_reader.u_closing.count;
  assign buffer_level = u_store.u_reader.u_buffer.count;
  assign read_pending = u_store.u_reader.read_pending;
  assign read_chain_end = u_store.u_reader.read_info.chain_end;
  assign read_free = u_store.read_free;
  assign writer_free = u_store.writer_free;

  // A chain that a drop stops while it is walked waits in the closing queue
  // with no chain end buffered, until the drop is over
  logic dropped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_q <= 1'b0;
    end else if (out_store_drop && walking) begin
      dropped_q <= 1'b1;
    end else if (u_store.u_reader.drop_end) begin
      dropped_q <= 1'b0;
    end
  end

  for (genvar i = 0; i < CLOSING; i++) begin : g_closing
    logic     slot;
    closing_t entry;
    assign slot = u_store.u_reader.u_closing.read_pointer + 1'(i);
    assign entry = u_store.u_reader.u_closing.g_flops.memory[slot];
    assign closing_chain[i].valid = i < total_t'(closing_level);
    assign closing_chain[i].feed = entry.feed;
    assign closing_chain[i].head = entry.head;
    assign closing_chain[i].tail = entry.tail;
    assign closing_chain[i].cells = entry.cells;
  end

  // The buffer depth of three is not a power of two
  for (genvar i = 0; i < BUFFER; i++) begin : g_buffer
    logic    [2:0] place;
    logic    [1:0] slot;
    buffer_t       entry;
    assign place = 3'(u_store.u_reader.u_buffer.read_pointer) + 3'(i);
    assign slot = 2'((place >= 3'(BUFFER)) ? place - 3'(BUFFER) : place);
    assign entry = u_store.u_reader.u_buffer.g_flops.memory[slot];
    assign buffer_chain_end[i] = entry.chain_end;
  end

  // Queue pointers agree with their levels
  function automatic logic queue_ok(input total_t read_pointer, input total_t write_pointer,
                                    input total_t level, input total_t depth);
    total_t end_pointer;
    end_pointer = read_pointer + level;
    if (end_pointer >= depth) begin
      end_pointer -= depth;
    end
    return (read_pointer < depth) && (write_pointer < depth) && (level <= depth) && (write_pointer == end_pointer);
  endfunction

  logic queues_ok;

  always_comb begin
    queues_ok = queue_ok(
      total_t'(u_store.u_reader.u_closing.read_pointer),
      total_t'(u_store.u_reader.u_closing.write_pointer),
      total_t'(closing_level),
      CLOSING
    ) && queue_ok(
      total_t'(u_store.u_reader.u_buffer.read_pointer),
      total_t'(u_store.u_reader.u_buffer.write_pointer),
      total_t'(buffer_level),
      BUFFER
    ) && queue_ok(
      total_t'(u_store.g_writer[0].u_writer.u_pending.read_pointer),
      total_t'(u_store.g_writer[0].u_writer.u_pending.write_pointer),
      total_t'(pending_level[0]),
      PENDING
    ) && queue_ok(
      total_t'(u_store.g_writer[1].u_writer.u_pending.read_pointer),
      total_t'(u_store.g_writer[1].u_writer.u_pending.write_pointer),
      total_t'(pending_level[1]),
      PENDING
    ) && queue_ok(
      total_t'(u_store.g_writer[0].u_writer.u_grants.read_pointer),
      total_t'(u_store.g_writer[0].u_writer.u_grants.write_pointer),
      total_t'(grant_level[0]),
      GRANTS
    ) && queue_ok(
      total_t'(u_store.g_writer[1].u_writer.u_grants.read_pointer),
      total_t'(u_store.g_writer[1].u_writer.u_grants.write_pointer),
      total_t'(grant_level[1]),
      GRANTS
    );
  end

  // Shadow ownership
  owner_e                         owner           [CELLS];
  cell_t                          chain_head      [CELLS];
  place_t                         place           [CELLS];
  feed_t                          cell_feed       [CELLS];
  cell_t                          chain_tail      [CELLS];
  place_t                         chain_cells     [CELLS];

  // Shadow packets and grants per line
  logic   [LINES-1:0]             line_active;
  cell_t  [LINES-1:0]             line_head;
  cell_t  [LINES-1:0]             line_tail;
  cells_t [LINES-1:0]             line_used;
  cells_t [LINES-1:0]             line_granted;
  feed_t  [LINES-1:0]             line_feed;
  feed_t  [LINES-1:0][GRANTS-1:0] grant_feed;
  cells_t [LINES-1:0][GRANTS-1:0] grant_cells;
  logic   [LINES-1:0][       2:0] grant_count;

  // Request of the previous cycle, whose answer is out now
  logic                           request_line_q;
  feed_t                          request_feed_q;
  cells_t                         request_cells_q;
  logic   [LINES-1:0]             answer_grant;

  always_comb begin
    for (int line = 0; line < LINES; line++) begin
      answer_grant[line] = store_decide_alloc.grant && (request_line_q == line[0]);
    end
  end

  // Chain read request waiting for ready
  logic           read_waiting;
  gft_feed_read_t read_q;
  logic           read_accept;

  assign read_accept = out_store_read.valid && store_out_read_ready;

  // Events of this cycle
  logic  [LINES-1:0] start;
  logic  [LINES-1:0] good_finish;
  logic              chain_link;
  logic              chain_free;
  cell_t             link_from;
  cell_t             link_from_head;
  cell_t             link_to;
  cell_t             free_first;
  cell_t             read_head;

  always_comb begin
    for (int line = 0; line < LINES; line++) begin
      start[line] = parse_store_valid[line] && parse_store_word[line].sop;
      good_finish[line] = writer_finish[line] && pending_good[line][0];
    end
    chain_link = init_done && decide_store_chain.valid && (decide_store_chain.op == GFT_FEED_CHAIN_LINK);
    chain_free = init_done && decide_store_chain.valid && (decide_store_chain.op == GFT_FEED_CHAIN_FREE);
    link_from = decide_store_chain.first_cell[CELL_W-1:0];
    link_from_head = chain_head[link_from];
    link_to = decide_store_chain.last_cell[CELL_W-1:0];
    free_first = decide_store_chain.first_cell[CELL_W-1:0];
    read_head = out_store_read.head[CELL_W-1:0];
  end

  // Legal parser words: one packet at a time per line, sop to eop, and only
  // for a grant answered in an earlier cycle
  always_comb begin
    for (int line = 0; line < LINES; line++) begin
      if (parse_store_valid[line]) begin
        assume (parse_store_word[line].sop != line_active[line]);
      end
      if (start[line]) begin
        assume (grant_count[line] != '0);
      end
      // The parser contract sets no gap between packets, so a run of short
      // packets could fill the write queue of four RAM words. The proof
      // leaves that to the queue's own assertion in simulation.
      assume (!(writer_queue_push[line] && writer_queue_full[line]));
    end
  end

  // Legal grant requests
  always_comb begin
    assume (32'(decide_store_alloc.feed) < FEEDS);
    if (decide_store_alloc.valid) begin
      assume (decide_store_alloc.cells != '0);
      assume (32'(decide_store_alloc.cells) <= GFT_FEED_PACKET_CELLS_MAX);
    end
  end

  // Legal chain operations, on whole chains that the environment holds and
  // never on the chain whose read is being asked for
  function automatic logic reading(input cell_t head);
    return (read_waiting && (read_q.head[CELL_W-1:0] == head))
        || (out_store_read.valid && (read_head == head));
  endfunction

  always_comb begin
    if (decide_store_chain.valid) begin
      assume (init_done);
      assume (32'(decide_store_chain.first_cell) < CELLS);
      assume (32'(decide_store_chain.last_cell) < CELLS);
    end
    if (chain_link) begin
      assume (owner[link_from] == OWNER_HELD);
      assume (chain_tail[link_from_head] == link_from);
      assume (owner[link_to] == OWNER_HELD);
      assume (chain_head[link_to] == link_to);
      assume (link_from_head != link_to);
      assume (cell_feed[link_from_head] == cell_feed[link_to]);
      assume (!reading(link_from_head) && !reading(link_to));
    end
    if (chain_free) begin
      assume (owner[free_first] == OWNER_HELD);
      assume (chain_head[free_first] == free_first);
      assume (decide_store_chain.last_cell[CELL_W-1:0] == chain_tail[free_first]);
      assume (decide_store_chain.cells == COUNT_W'(chain_cells[free_first]));
      assume (decide_store_chain.feed == cell_feed[free_first]);
      assume (!reading(free_first));
    end
  end

  // Legal chain reads, held until taken
  always_comb begin
    if (read_waiting) begin
      assume (out_store_read == read_q);
    end
    if (out_store_read.valid) begin
      assume (32'(out_store_read.head) < CELLS);
      assume (32'(out_store_read.tail) < CELLS);
      assume (owner[read_head] == OWNER_HELD);
      assume (chain_head[read_head] == read_head);
      assume (out_store_read.tail[CELL_W-1:0] == chain_tail[read_head]);
      assume (out_store_read.cells == COUNT_W'(chain_cells[read_head]));
      assume (out_store_read.feed == cell_feed[read_head]);
    end
  end

  // Free list joins in the store's order, placed behind the cells that the
  // pops of this cycle leave
  logic   [3:0] join_valid;
  cell_t  [3:0] join_head;
  owner_e [3:0] join_owner;
  place_t [3:0] join_base;
  place_t       remaining;

  always_comb begin
    remaining = place_t'(free_count) - place_t'(pop[0]) - place_t'(pop[1]);

    join_valid[0] = !init_done || chain_free;
    join_head[0] = !init_done ? sweep_cell : free_first;
    join_owner[0] = !init_done ? OWNER_UNSWEPT : OWNER_HELD;
    join_valid[1] = read_free.valid;
    join_head[1] = read_free.first_cell[CELL_W-1:0];
    join_owner[1] = OWNER_READ;
    for (int line = 0; line < LINES; line++) begin
      join_valid[2+line] = writer_free[line].valid;
      join_head[2+line]  = writer_free[line].first_cell[CELL_W-1:0];
      join_owner[2+line] = write_owner(line);
    end

    join_base[0] = remaining;
    for (int k = 1; k < 4; k++) begin
      join_base[k] = join_base[k-1];
      if (join_valid[k-1]) begin
        join_base[k] = join_base[k-1] + (k == 1 && !init_done ? place_t'(1) : chain_cells[join_head[k-1]]);
      end
    end
  end

  // Shadow update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CELLS; c++) begin
        owner[c]       <= OWNER_UNSWEPT;
        chain_head[c]  <= cell_t'(c);
        place[c]       <= '0;
        cell_feed[c]   <= '0;
        chain_tail[c]  <= cell_t'(c);
        chain_cells[c] <= '0;
      end
      line_active     <= '0;
      line_head       <= '0;
      line_tail       <= '0;
      line_used       <= '0;
      line_granted    <= '0;
      line_feed       <= '0;
      grant_feed      <= '0;
      grant_cells     <= '0;
      grant_count     <= '0;
      request_line_q  <= 1'b0;
      request_feed_q  <= '0;
      request_cells_q <= '0;
      read_waiting    <= 1'b0;
      read_q          <= '0;
    end else begin
      // Grant requests and answers
      request_line_q  <= decide_store_alloc.line;
      request_feed_q  <= decide_store_alloc.feed;
      request_cells_q <= decide_store_alloc.cells;
      for (int line = 0; line < LINES; line++) begin
        logic [2:0] count;
        count = grant_count[line];
        if (start[line]) begin
          for (int i = 0; i < GRANTS - 1; i++) begin
            grant_feed[line][i]  <= grant_feed[line][i+1];
            grant_cells[line][i] <= grant_cells[line][i+1];
          end
          count = count - 1'b1;
        end
        if (answer_grant[line]) begin
          grant_feed[line][count[1:0]]  <= request_feed_q;
          grant_cells[line][count[1:0]] <= request_cells_q;
          count = count + 1'b1;
        end
        grant_count[line] <= count;
      end

      // Packets in progress
      for (int line = 0; line < LINES; line++) begin
        if (parse_store_valid[line]) begin
          line_active[line] <= !parse_store_word[line].eop;
          if (start[line]) begin
            line_granted[line] <= grant_cells[line][0];
            line_feed[line]    <= grant_feed[line][0];
            line_used[line]    <= cells_t'(pop[line]);
            line_head[line]    <= pop_cell[line];
            line_tail[line]    <= pop_cell[line];
          end else if (pop[line]) begin
            line_used[line] <= line_used[line] + 1'b1;
            line_tail[line] <= pop_cell[line];
          end
        end
      end

      // Chains that start or grow
      for (int line = 0; line < LINES; line++) begin
        if (pop[line]) begin
          if (start[line]) begin
            chain_tail[pop_cell[line]]  <= pop_cell[line];
            chain_cells[pop_cell[line]] <= place_t'(1);
          end else begin
            chain_tail[line_head[line]]  <= pop_cell[line];
            chain_cells[line_head[line]] <= place_t'(line_used[line]) + 1'b1;
          end
        end
      end
      if (chain_link) begin
        chain_tail[link_from_head]  <= chain_tail[link_to];
        chain_cells[link_from_head] <= chain_cells[link_from_head] + chain_cells[link_to];
      end

      // Cells
      for (int c = 0; c < CELLS; c++) begin
        if (owner[c] == OWNER_FREE) begin
          place[c] <= place[c] - place_t'(pop[0]) - place_t'(pop[1]);
        end

        for (int line = 0; line < LINES; line++) begin
          if (pop[line] && (pop_cell[line] == cell_t'(c))) begin
            owner[c] <= write_owner(line);
            if (start[line]) begin
              chain_head[c] <= cell_t'(c);
              place[c]      <= '0;
              cell_feed[c]  <= grant_feed[line][0];
            end else begin
              chain_head[c] <= line_head[line];
              place[c]      <= place_t'(line_used[line]);
              cell_feed[c]  <= line_feed[line];
            end
          end
        end

        if (chain_link && (owner[c] == OWNER_HELD) && (chain_head[c] == link_to)) begin
          chain_head[c] <= link_from_head;
          place[c]      <= place[c] + chain_cells[link_from_head];
        end

        for (int k = 0; k < 4; k++) begin
          if (join_valid[k] && (owner[c] == join_owner[k])
              && ((join_owner[k] == OWNER_UNSWEPT) ? (cell_t'(c) == join_head[k]) : (chain_head[c] == join_head[k]))) begin
            owner[c] <= OWNER_FREE;
            place[c] <= join_base[k] + (join_owner[k] == OWNER_UNSWEPT ? place_t'(0) : place[c]);
          end
        end

        for (int line = 0; line < LINES; line++) begin
          if (good_finish[line] && (owner[c] == write_owner(
                  line
              )) && (chain_head[c] == pending_head[line][0])) begin
            owner[c] <= stored_owner(line);
          end
          if (store_decide_stored[line].valid && store_decide_stored[line].good
              && (owner[c] == stored_owner(
                  line
              )) && (chain_head[c] == store_decide_stored[line].head[CELL_W-1:0])) begin
            owner[c] <= OWNER_HELD;
          end
        end

        if (read_accept && (owner[c] == OWNER_HELD) && (chain_head[c] == read_head)) begin
          owner[c] <= OWNER_READ;
        end
      end

      // Read request
      read_waiting <= out_store_read.valid && !store_out_read_ready;
      read_q       <= out_store_read;
    end
  end

  // Shadow queries
  function automatic logic whole_chain(input owner_e expected, input cell_t head, input cell_t tail,
                                       input total_t cells, input feed_t feed);
    return (owner[head] == expected) && (chain_head[head] == head) && (chain_tail[head] == tail)
        && (total_t'(chain_cells[head]) == cells) && (cell_feed[head] == feed);
  endfunction

  function automatic total_t owner_cells(input owner_e expected);
    total_t total;
    total = 0;
    for (int c = 0; c < CELLS; c++) begin
      total += total_t'(owner[c] == expected);
    end
    return total;
  endfunction

  function automatic total_t chain_size(input cell_t head);
    total_t total;
    total = 0;
    for (int c = 0; c < CELLS; c++) begin
      total += total_t'(owned(owner[c]) && (chain_head[c] == head) && (owner[c] == owner[head]));
    end
    return total;
  endfunction

  // Free list
  logic free_list_ok;

  always_comb begin
    free_list_ok = owner_cells(OWNER_FREE) == total_t'(free_count);
    if (free_count != '0) begin
      free_list_ok &= (owner[list_head] == OWNER_FREE) && (place[list_head] == '0);
      free_list_ok &= (owner[list_tail] == OWNER_FREE) && (place[list_tail] == place_t'(free_count - 1'b1));
    end
    for (int c = 0; c < CELLS; c++) begin
      if (owner[c] == OWNER_FREE) begin
        free_list_ok &= total_t'(place[c]) < total_t'(free_count);
        if (total_t'(place[c]) + 1 < total_t'(free_count)) begin
          free_list_ok &= (owner[link[c]] == OWNER_FREE) && (place[link[c]] == place[c] + 1'b1);
        end
        for (int d = 0; d < c; d++) begin
          if (owner[d] == OWNER_FREE) begin
            free_list_ok &= place[c] != place[d];
          end
        end
      end
    end
  end

  // Sweep
  logic sweep_ok;

  always_comb begin
    sweep_ok = init_done ? (sweep_cell == '0) : 1'b1;
    for (int c = 0; c < CELLS; c++) begin
      if (!init_done) begin
        sweep_ok &= owner[c] == ((c < total_t'(sweep_cell)) ? OWNER_FREE : OWNER_UNSWEPT);
        sweep_ok &= (c >= total_t'(sweep_cell)) || (place[c] == place_t'(c));
      end else begin
        sweep_ok &= owner[c] != OWNER_UNSWEPT;
      end
    end
    sweep_ok &= init_done || (total_t'(store_regs_free_cells) == CELLS);
  end

  // Chains outside the free list
  logic chains_ok;

  always_comb begin
    chains_ok = 1'b1;
    for (int c = 0; c < CELLS; c++) begin
      if (owned(owner[c])) begin
        cell_t head;
        head = chain_head[c];
        chains_ok &= (owner[head] == owner[c]) && (chain_head[head] == head) && (place[head] == '0);
        chains_ok &= (cell_feed[c] == cell_feed[head]) && (32'(cell_feed[c]) < FEEDS);
        chains_ok &= place[c] < chain_cells[head];
        if (place[c] + 1'b1 < chain_cells[head]) begin
          chains_ok &= (owner[link[c]] == owner[c]) && (chain_head[link[c]] == head)
              && (place[link[c]] == place[c] + 1'b1);
        end else begin
          chains_ok &= chain_tail[head] == cell_t'(c);
        end
        if (head == cell_t'(c)) begin
          chains_ok &= chain_size(head) == total_t'(chain_cells[head]);
        end
        for (int d = 0; d < c; d++) begin
          if ((owner[d] == owner[c]) && (chain_head[d] == head)) begin
            chains_ok &= place[c] != place[d];
          end
        end
      end
    end
  end

  // Writers: the packet in progress and the packets whose last RAM word waits
  // in the queue hold every cell of their line
  logic [LINES-1:0] writer_ok;
  logic [LINES-1:0] grants_ok;
  logic [LINES-1:0] reserved_ok;
  logic [LINES-1:0] pop_ok;

  always_comb begin
    for (int line = 0; line < LINES; line++) begin
      total_t held;
      total_t reserved;
      logic [2:0] expected_level;

      writer_ok[line] = writer_active[line] == line_active[line];
      held = 0;
      if (line_active[line]) begin
        writer_ok[line] &= (writer_head[line] == line_head[line]) && (writer_cell[line] == line_tail[line])
            && (writer_used[line] == line_used[line]) && (writer_granted[line] == line_granted[line])
            && (writer_feed[line] == line_feed[line]);
        writer_ok[line] &= (line_used[line] != '0) && (line_used[line] <= line_granted[line])
            && (32'(line_feed[line]) < FEEDS);
        writer_ok[line] &= whole_chain(
            write_owner(
                line
            ),
            line_head[line],
            line_tail[line],
            total_t'(line_used[line]),
            line_feed[line]
        );
        held += total_t'(line_used[line]);
      end
      for (int i = 0; i < PENDING; i++) begin
        if ((i < total_t'(pending_level[line])) && pending_last[line][i]) begin
          writer_ok[line] &= (pending_used[line][i] != '0) && (pending_used[line][i] <= pending_granted[line][i])
              && (32'(pending_feed[line][i]) < FEEDS);
          writer_ok[line] &= whole_chain(
              write_owner(
                  line
              ),
              pending_head[line][i],
              pending_tail[line][i],
              total_t'(pending_used[line][i]),
              pending_feed[line][i]
          );
          writer_ok[line] &= !line_active[line] || (pending_head[line][i] != line_head[line]);
          for (int j = 0; j < i; j++) begin
            if (pending_last[line][j]) begin
              writer_ok[line] &= pending_head[line][i] != pending_head[line][j];
            end
          end
          held += total_t'(pending_used[line][i]);
        end
      end
      writer_ok[line] &= owner_cells(write_owner(line)) == held;

      // Grant queue
      expected_level  = grant_count[line] + 3'(answer_grant[line]);
      grants_ok[line] = (grant_level[line] == expected_level) && (grant_count[line] <= 3'(GRANTS));
      for (int i = 0; i < GRANTS; i++) begin
        if (i < total_t'(grant_count[line])) begin
          grants_ok[line] &= (queued_feed[line][i] == grant_feed[line][i])
              && (queued_cells[line][i] == grant_cells[line][i]) && (grant_cells[line][i] != '0)
              && (32'(grant_feed[line][i]) < FEEDS);
        end else if ((i == total_t'(grant_count[line])) && answer_grant[line]) begin
          grants_ok[line] &= (queued_feed[line][i] == request_feed_q) && (queued_cells[line][i] == request_cells_q)
              && (request_cells_q != '0) && (32'(request_feed_q) < FEEDS);
        end
      end

      // Cells granted and not taken yet
      reserved = answer_grant[line] ? total_t'(request_cells_q) : 0;
      for (int i = 0; i < GRANTS; i++) begin
        if (i < total_t'(grant_count[line])) begin
          reserved += total_t'(grant_cells[line][i]);
        end
      end
      if (line_active[line]) begin
        reserved += total_t'(line_granted[line]) - total_t'(line_used[line]);
      end
      for (int i = 0; i < PENDING; i++) begin
        if ((i < total_t'(pending_level[line])) && pending_last[line][i]) begin
          reserved += total_t'(pending_granted[line][i]) - total_t'(pending_used[line][i]);
        end
      end
      reserved_ok[line] = total_t'(writer_reserved[line]) == reserved;

      // A pop takes the list head, or the cell after it for line B when
      // both lines pop
      pop_ok[line] = 1'b1;
      if (pop[line]) begin
        pop_ok[line] = parse_store_valid[line] && (start[line] || line_active[line]);
        pop_ok[line] &= start[line] ? (grant_cells[line][0] != '0) : (line_used[line] < line_granted[line]);
        pop_ok[line] &= owner[pop_cell[line]] == OWNER_FREE;
        pop_ok[line] &= place[pop_cell[line]] == ((line == 1) && pop[0] ? place_t'(1) : place_t'(0));
      end
    end
  end

  // Stored pulses name the good packet that finished in the cycle before
  logic [LINES-1:0] stored_ok;

  always_comb begin
    for (int line = 0; line < LINES; line++) begin
      stored_ok[line] = 1'b1;
      if (store_decide_stored[line].valid && store_decide_stored[line].good) begin
        stored_ok[line] = (32'(store_decide_stored[line].head) < CELLS) && (32'(store_decide_stored[line].tail) < CELLS)
            && whole_chain(
          stored_owner(
            line
          ),
          store_decide_stored[line].head[CELL_W-1:0],
          store_decide_stored[line].tail[CELL_W-1:0],
          total_t'(store_decide_stored[line].cells),
          cell_feed[store_decide_stored[line].head[CELL_W-1:0]]
        );
        stored_ok[line] &= owner_cells(
            stored_owner(line)
        ) == total_t'(store_decide_stored[line].cells);
      end else begin
        stored_ok[line] = owner_cells(stored_owner(line)) == 0;
      end
    end
  end

  // Reader: the chain being walked and the chains whose last words are
  // still buffered hold every cell being read
  logic reader_ok;
  logic read_free_ok;
  logic joins_ok;

  function automatic logic read_chain(input gft_feed_read_t chain);
    return (32'(chain.head) < CELLS) && (32'(chain.tail) < CELLS) && whole_chain(
        OWNER_READ,
        chain.head[CELL_W-1:0],
        chain.tail[CELL_W-1:0],
        total_t'(chain.cells),
        chain.feed
    );
  endfunction

  always_comb begin
    total_t held;
    total_t ends;

    reader_ok = (walk_state != 2'd3) && (!walking || (closing_level <= 2'd1)) && (closing_level <= 2'(CLOSING));
    reader_ok &= (total_t'(buffer_level) + total_t'(read_pending)) <= BUFFER;
    held = 0;
    if (walking) begin
      reader_ok &= read_chain(walk_chain);
      held += total_t'(walk_chain.cells);
    end
    for (int i = 0; i < CLOSING; i++) begin
      if (closing_chain[i].valid) begin
        reader_ok &= read_chain(closing_chain[i]);
        reader_ok &= !walking || (closing_chain[i].head != walk_chain.head);
        held += total_t'(closing_chain[i].cells);
      end
    end
    if (closing_chain[1].valid) begin
      reader_ok &= closing_chain[0].head != closing_chain[1].head;
    end
    reader_ok &= owner_cells(OWNER_READ) == held;

    // Every buffered chain end, and a chain stopped by a drop, has its chain
    // in the closing queue
    ends = total_t'(read_pending && read_chain_end) + total_t'(dropped_q);
    for (int i = 0; i < BUFFER; i++) begin
      if (i < total_t'(buffer_level)) begin
        ends += total_t'(buffer_chain_end[i]);
      end
    end
    reader_ok &= ends == total_t'(closing_level);

    // Chains joining the free list are whole chains of their source
    read_free_ok = !read_free.valid || (closing_chain[0].valid && (read_free.first_cell == closing_chain[0].head)
        && (read_free.last_cell == closing_chain[0].tail) && (read_free.cells == closing_chain[0].cells)
        && (read_free.feed == closing_chain[0].feed));
    joins_ok = read_free_ok;
    for (int line = 0; line < LINES; line++) begin
      if (writer_free[line].valid) begin
        joins_ok &= (32'(writer_free[line].first_cell) < CELLS) && (32'(writer_free[line].last_cell) < CELLS)
            && whole_chain(
            write_owner(
                line
            ),
            writer_free[line].first_cell[CELL_W-1:0],
            writer_free[line].last_cell[CELL_W-1:0],
            total_t'(writer_free[line].cells),
            writer_free[line].feed
        );
      end
    end
  end

  // Counts: each feed's count is its cells outside the free list and its
  // cells granted and not yet taken
  logic counts_ok;
  logic totals_ok;

  always_comb begin
    total_t total;
    counts_ok = 1'b1;
    totals_ok = 1'b1;
    total = total_t'(store_regs_free_cells);
    for (int f = FEEDS; f < GFT_FEED_FEEDS; f++) begin
      totals_ok &= store_regs_feed_cells[f] == '0;
    end
    for (int f = 0; f < FEEDS; f++) begin
      total_t expected;
      expected = 0;
      for (int c = 0; c < CELLS; c++) begin
        expected += total_t'(owned(owner[c]) && (cell_feed[c] == feed_t'(f)));
      end
      for (int line = 0; line < LINES; line++) begin
        if (answer_grant[line] && (request_feed_q == feed_t'(f))) begin
          expected += total_t'(request_cells_q);
        end
        for (int i = 0; i < GRANTS; i++) begin
          if ((i < total_t'(grant_count[line])) && (grant_feed[line][i] == feed_t'(f))) begin
            expected += total_t'(grant_cells[line][i]);
          end
        end
        if (line_active[line] && (line_feed[line] == feed_t'(f))) begin
          expected += total_t'(line_granted[line]) - total_t'(line_used[line]);
        end
        for (int i = 0; i < PENDING; i++) begin
          if ((i < total_t'(pending_level[line])) && pending_last[line][i] && (pending_feed[line][i] == feed_t'(f))) begin
            expected += total_t'(pending_granted[line][i]) - total_t'(pending_used[line][i]);
          end
        end
      end
      counts_ok &= total_t'(store_regs_feed_cells[f]) == expected;
      total += total_t'(store_regs_feed_cells[f]);
    end
    totals_ok &= total == CELLS;
    totals_ok &= !init_done
        || (total_t'(free_count) == total_t'(store_regs_free_cells) + total_t'(writer_reserved[0]) + total_t'(writer_reserved[1]));
  end

  // Properties. PROPERTIES selects one group for a bounded run: 1 the free
  // list and totals, 2 the cells outside the free list, 3 the feed counts, 4
  // the reader and the chains it frees alone, which is cheap enough to run
  // deeper.
  a_queues :
  assert property (@(posedge clk) disable iff (!rst_n) (PROPERTIES != 0 && PROPERTIES != 1) || queues_ok);
  a_free_list :
  assert property (@(posedge clk) disable iff (!rst_n) (PROPERTIES != 0 && PROPERTIES != 1) || free_list_ok);
  a_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) (PROPERTIES != 0 && PROPERTIES != 1) || sweep_ok);
  a_chains :
  assert property (@(posedge clk) disable iff (!rst_n) (PROPERTIES != 0 && PROPERTIES != 2) || chains_ok);
  a_writer :
  assert property (@(posedge clk) disable iff (!rst_n) (PROPERTIES != 0 && PROPERTIES != 2) || &writer_ok);
  a_grants :
  assert property (@(posedge clk) disable iff (!rst_n) (PROPERTIES != 0 && PROPERTIES != 2) || &grants_ok);
  a_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) (PROPERTIES != 0 && PROPERTIES != 2) || &reserved_ok);
  a_pop_free :
  assert property (@(posedge clk) disable iff (!rst_n) (PROPERTIES != 0 && PROPERTIES != 2) || &pop_ok);
  a_stored :
  assert property (@(posedge clk) disable iff (!rst_n) (PROPERTIES != 0 && PROPERTIES != 2) || &stored_ok);
  a_reader :
  assert property (@(posedge clk) disable iff (!rst_n) (PROPERTIES != 0 && PROPERTIES != 2 && PROPERTIES != 4) || reader_ok);
  a_join_whole :
  assert property (@(posedge clk) disable iff (!rst_n) (PROPERTIES != 0 && PROPERTIES != 2 && PROPERTIES != 4) || joins_ok);
  a_feed_counts :
  assert property (@(posedge clk) disable iff (!rst_n) (PROPERTIES != 0 && PROPERTIES != 3) || counts_ok);
  a_totals :
  assert property (@(posedge clk) disable iff (!rst_n) (PROPERTIES != 0 && PROPERTIES != 1) || totals_ok);

  // Reachability
  c_read_done :
  cover property (@(posedge clk) disable iff (!rst_n) read_free.valid);
  c_both_pop :
  cover property (@(posedge clk) disable iff (!rst_n) pop == '1);
  c_link :
  cover property (@(posedge clk) disable iff (!rst_n) chain_link);
  c_store_full :
  cover property (@(posedge clk) disable iff (!rst_n) init_done && (free_count == '0));
  c_bad_free :
  cover property (@(posedge clk) disable iff (!rst_n) writer_free[0].valid || writer_free[1].valid);
  c_drop_walk :
  cover property (@(posedge clk) disable iff (!rst_n) out_store_drop && walking);
  c_drop_freed :
  cover property (@(posedge clk) disable iff (!rst_n) dropped_q && read_free.valid);

endmodule
