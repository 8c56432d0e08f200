// Cell store of the retransmit pool: 128-byte cells in one single-port RAM, a
// free list with a prefetch queue that hands up to four cells to an accepted
// arm at once, the reservation of the undecided order and the cells each
// session holds. Cells of an aborted order go straight back into the prefetch
// queue. Cells that the session lists reclaim reach the free list one per
// cycle through a small return queue and count against their session until
// they get there.
module gft_tx_pool_cells
  import gft_pkg::*;
  import gft_txc_pkg::*;
#(
    parameter int unsigned NUM_CELLS = GFT_POOL_CELLS,
    localparam int unsigned CELL_INDEX_W = $clog2(NUM_CELLS)
) (
    input logic clk,
    input logic rst_n,

    output logic pool_all_ready,

    input  tcptx_pool_t tcptx_pool_req,
    output pool_tcptx_t pool_tcptx_status,

    input  gft_pool_write_t                  frame_pool_write,
    input  gft_pool_read_t                   frame_pool_read,
    output logic                             pool_frame_read_ready,
    output logic                             pool_frame_read_valid,
    output logic            [GFT_WORD_W-1:0] pool_frame_read_data,

    output logic [GFT_QUOTA_W-1:0] pool_all_cells     [GFT_SESSIONS],
    output logic [   GFT_CELL_W:0] pool_all_free_count,

    // Session lists
    output logic [ CELL_INDEX_W-1:0] reserve_cells  [GFT_MSG_CELLS],
    output logic                     written_valid,
    output logic [ CELL_INDEX_W-1:0] written_cell,
    output logic                     return_room,
    input  logic                     reclaim_push,
    input  logic [GFT_SESSION_W-1:0] reclaim_session,
    input  logic [  TXC_COUNT_W-1:0] reclaim_count,
    input  logic [ CELL_INDEX_W-1:0] reclaim_cell   [GFT_MSG_CELLS],
    input  logic [ GFT_SESSIONS-1:0] list_busy
);

  localparam int unsigned WORD_INDEX_W = $clog2(GFT_CELL_WORDS);
  localparam int unsigned RAM_DEPTH = NUM_CELLS * GFT_CELL_WORDS;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned PREFETCH_SLOTS = TXC_PREFETCH_SLOTS;
  localparam int unsigned PREFETCH_COUNT_W = $clog2(PREFETCH_SLOTS + 1);
  localparam int unsigned RETURN_DEPTH = 8;
  localparam int unsigned RETURN_COUNT_W = $clog2(RETURN_DEPTH + 1);
  localparam int unsigned FIFO_LEVEL_W = CELL_INDEX_W + 1;
  localparam int unsigned AVAIL_MAX = (1 << TXC_AVAIL_W) - 1;

  typedef logic [CELL_INDEX_W-1:0] cell_index_t;

  // Initialization sweep
  logic                  init_active;
  logic [CELL_INDEX_W:0] init_index;
  logic                  init_last;

  assign init_last = (init_index == (CELL_INDEX_W + 1)'(NUM_CELLS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active <= 1'b1;
      init_index  <= '0;
    end else if (init_active) begin
      init_index <= init_index + 1'b1;
      if (init_last) begin
        init_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_all_ready <= 1'b0;
    end else if (init_active && init_last) begin
      pool_all_ready <= 1'b1;
    end
  end

  // Prefetch queue
  cell_index_t                        prefetch           [PREFETCH_SLOTS];
  logic        [PREFETCH_COUNT_W-1:0] prefetch_count;
  logic        [PREFETCH_COUNT_W-1:0] prefetch_taken;
  logic        [PREFETCH_COUNT_W-1:0] prefetch_kept;
  logic        [PREFETCH_COUNT_W-1:0] prefetch_returned;
  logic        [     TXC_COUNT_W-1:0] take_count;
  logic                               take_head;
  logic                               prefetch_fill;
  cell_index_t                        prefetch_fill_cell;
  logic        [     TXC_COUNT_W-1:0] release_count;
  cell_index_t                        release_cell       [ GFT_MSG_CELLS];

  // Free list
  logic                               free_push;
  cell_index_t                        free_push_cell;
  logic                               free_pop;
  cell_index_t                        free_head;
  logic                               free_empty;
  // The free list holds every cell, so it cannot fill.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                               free_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [    FIFO_LEVEL_W-1:0] free_level;

  // A reservation one cell longer than the queue takes the free list head as
  // its last cell. That happens while the pool refills after running dry,
  // when the head is the cell the queue would have taken next anyway.
  assign take_count = tcptx_pool_req.reserve_valid ? tcptx_pool_req.reserve_count : '0;
  assign take_head = PREFETCH_COUNT_W'(take_count) > prefetch_count;
  assign prefetch_taken = take_head ? prefetch_count : PREFETCH_COUNT_W'(take_count);
  assign prefetch_kept = prefetch_count - prefetch_taken;
  assign prefetch_returned = prefetch_kept + PREFETCH_COUNT_W'(release_count);

  // The refill stops at TXC_PREFETCH, counting released cells, and the queue
  // has room for one message more, so released cells always fit behind the
  // cells kept.
  always_comb begin
    prefetch_fill = 1'b0;
    prefetch_fill_cell = free_head;
    free_pop = take_head;
    if (prefetch_returned < PREFETCH_COUNT_W'(TXC_PREFETCH)) begin
      if (init_active) begin
        prefetch_fill = 1'b1;
        prefetch_fill_cell = init_index[CELL_INDEX_W-1:0];
      end else if (!free_empty && !take_head) begin
        prefetch_fill = 1'b1;
        free_pop = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_count <= '0;
      for (int i = 0; i < PREFETCH_SLOTS; i++) begin
        prefetch[i] <= '0;
      end
    end else begin
      for (int i = 0; i < PREFETCH_SLOTS; i++) begin
        if (i + int'(prefetch_taken) < PREFETCH_SLOTS) begin
          prefetch[i] <= prefetch[i+int'(prefetch_taken)];
        end
        for (int j = 0; j < GFT_MSG_CELLS; j++) begin
          if ((j < int'(release_count)) && (i == int'(prefetch_kept) + j)) begin
            prefetch[i] <= release_cell[j];
          end
        end
        if (prefetch_fill && (i == int'(prefetch_returned))) begin
          prefetch[i] <= prefetch_fill_cell;
        end
      end
      prefetch_count <= prefetch_returned + PREFETCH_COUNT_W'(prefetch_fill);
    end
  end

  // Cells the next reservation takes
  cell_index_t prefetch_head[GFT_MSG_CELLS];

  always_comb begin
    for (int j = 0; j < GFT_MSG_CELLS; j++) begin
      if ((PREFETCH_COUNT_W'(j) < prefetch_count) || free_empty) begin
        prefetch_head[j] = prefetch[j];
      end else begin
        prefetch_head[j] = free_head;
      end
    end
  end

  // Return queue into the free list
  cell_index_t                      return_cell   [RETURN_DEPTH];
  logic        [ GFT_SESSION_W-1:0] return_session[RETURN_DEPTH];
  logic        [RETURN_COUNT_W-1:0] return_count;
  logic        [RETURN_COUNT_W-1:0] return_kept;
  logic                             return_pop;

  assign return_pop  = !init_active && (return_count != '0);
  assign return_kept = return_count - RETURN_COUNT_W'(return_pop);
  assign return_room = (32'(return_count) + GFT_MSG_CELLS) <= RETURN_DEPTH;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_count <= '0;
      for (int i = 0; i < RETURN_DEPTH; i++) begin
        return_cell[i] <= '0;
        return_session[i] <= '0;
      end
    end else begin
      for (int i = 0; i < RETURN_DEPTH; i++) begin
        if (return_pop && (i + 1 < RETURN_DEPTH)) begin
          return_cell[i] <= return_cell[i+1];
          return_session[i] <= return_session[i+1];
        end
        for (int j = 0; j < GFT_MSG_CELLS; j++) begin
          if (reclaim_push && (j < int'(reclaim_count)) && (i == int'(return_kept) + j)) begin
            return_cell[i] <= reclaim_cell[j];
            return_session[i] <= reclaim_session;
          end
        end
      end
      return_count <= return_kept + (reclaim_push ? RETURN_COUNT_W'(reclaim_count) : '0);
    end
  end

  assign free_push = init_active ? !prefetch_fill : return_pop;
  assign free_push_cell = init_active ? init_index[CELL_INDEX_W-1:0] : return_cell[0];

  gft_fifo #(
      .WIDTH(CELL_INDEX_W),
      .DEPTH(NUM_CELLS)
  ) u_free_list (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (free_push),
      .push_data(free_push_cell),
      .full     (free_full),
      .pop      (free_pop),
      .pop_data (free_head),
      .empty    (free_empty),
      .level    (free_level)
  );

  // Reservation of the undecided order
  logic                            reservation_valid;
  logic        [GFT_SESSION_W-1:0] reservation_session;
  logic        [  TXC_COUNT_W-1:0] reservation_count;
  cell_index_t                     reservation_cell    [GFT_MSG_CELLS];
  logic                            reservation_end;

  assign reservation_end = tcptx_pool_req.release_valid || tcptx_pool_req.commit.valid;
  assign release_count   = tcptx_pool_req.release_valid ? reservation_count : '0;

  always_comb begin
    for (int j = 0; j < GFT_MSG_CELLS; j++) begin
      release_cell[j] = reservation_cell[j];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reservation_valid   <= 1'b0;
      reservation_session <= '0;
      reservation_count   <= '0;
      for (int j = 0; j < GFT_MSG_CELLS; j++) begin
        reservation_cell[j] <= '0;
      end
    end else if (tcptx_pool_req.reserve_valid) begin
      reservation_valid   <= 1'b1;
      reservation_session <= tcptx_pool_req.reserve_session;
      reservation_count   <= tcptx_pool_req.reserve_count;
      for (int j = 0; j < GFT_MSG_CELLS; j++) begin
        reservation_cell[j] <= prefetch_head[j];
      end
    end else if (reservation_end) begin
      reservation_valid <= 1'b0;
    end
  end

  // Cells held per session, reserved, listed or on their way back
  logic [GFT_QUOTA_W-1:0] held[GFT_SESSIONS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < GFT_SESSIONS; s++) begin
        held[s] <= '0;
      end
    end else begin
      for (int s = 0; s < GFT_SESSIONS; s++) begin
        logic [GFT_QUOTA_W-1:0] count;
        count = held[s];
        if (tcptx_pool_req.reserve_valid && (tcptx_pool_req.reserve_session == GFT_SESSION_W'(s))) begin
          count = count + GFT_QUOTA_W'(tcptx_pool_req.reserve_count);
        end
        if (tcptx_pool_req.release_valid && (reservation_session == GFT_SESSION_W'(s))) begin
          count = count - GFT_QUOTA_W'(reservation_count);
        end
        if (return_pop && (return_session[0] == GFT_SESSION_W'(s))) begin
          count = count - 1'b1;
        end
        held[s] <= count;
      end
    end
  end

  // Write ownership
  //
  // Every reservation takes the next tag, and its cells keep that tag until
  // they are released or reclaimed. The order carries the tag to the pool
  // copy, which puts it on each of its writes. A write lands only in an owned
  // cell with its own tag, so a late word of an aborted order or of a removed
  // session's message goes nowhere, however late it comes.
  logic        [GFT_GENERATION_W-1:0] generation;
  logic        [       NUM_CELLS-1:0] cell_owned;
  logic        [GFT_GENERATION_W-1:0] cell_generation[NUM_CELLS];
  logic        [       NUM_CELLS-1:0] owner_start;
  logic        [       NUM_CELLS-1:0] owner_end;
  logic                               write_owned;
  cell_index_t                        write_cell;

  always_comb begin
    owner_start = '0;
    owner_end   = '0;
    for (int j = 0; j < GFT_MSG_CELLS; j++) begin
      if (tcptx_pool_req.reserve_valid && (j < int'(tcptx_pool_req.reserve_count))) begin
        owner_start[prefetch_head[j]] = 1'b1;
      end
      if (tcptx_pool_req.release_valid && (j < int'(reservation_count))) begin
        owner_end[reservation_cell[j]] = 1'b1;
      end
      if (reclaim_push && (j < int'(reclaim_count))) begin
        owner_end[reclaim_cell[j]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      generation <= '0;
    end else if (tcptx_pool_req.reserve_valid) begin
      generation <= generation + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_owned <= '0;
      for (int c = 0; c < NUM_CELLS; c++) begin
        cell_generation[c] <= '0;
      end
    end else begin
      cell_owned <= (cell_owned & ~owner_end) | owner_start;
      for (int c = 0; c < NUM_CELLS; c++) begin
        if (owner_start[c]) begin
          cell_generation[c] <= generation;
        end
      end
    end
  end

  // A cell released or reclaimed in the cycle of the write is no longer
  // owned when the write reaches the RAM.
  assign write_cell = frame_pool_write.cell_index[CELL_INDEX_W-1:0];
  assign write_owned = cell_owned[write_cell] && !owner_end[write_cell]
                       && (cell_generation[write_cell] == frame_pool_write.generation);

  // Cell data port
  // The tag stays with the buffered word for the checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  gft_pool_write_t                  write_buffer;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             write_now;
  logic                             read_now;
  logic            [RAM_ADDR_W-1:0] ram_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_buffer <= '0;
    end else begin
      write_buffer <= frame_pool_write;
      write_buffer.valid <= frame_pool_write.valid && write_owned;
    end
  end

  // A write always takes the port, so a read is taken only in a cycle
  // without one. Writes come at most two in a row, so a read waits two
  // cycles at most.
  assign write_now = write_buffer.valid;
  assign pool_frame_read_ready = !write_buffer.valid && pool_all_ready;
  assign read_now = frame_pool_read.valid && pool_frame_read_ready;

  always_comb begin
    if (write_now) begin
      ram_addr = {write_buffer.cell_index[CELL_INDEX_W-1:0], write_buffer.word[WORD_INDEX_W-1:0]};
    end else begin
      ram_addr = {
        frame_pool_read.cell_index[CELL_INDEX_W-1:0], frame_pool_read.word[WORD_INDEX_W-1:0]
      };
    end
  end

  gft_ram_sp #(
      .WIDTH(GFT_WORD_W),
      .DEPTH(RAM_DEPTH)
  ) u_ram (
      .clk  (clk),
      .en   (write_now || read_now),
      .we   (write_now),
      .addr (ram_addr),
      .wdata(write_buffer.data),
      .rdata(pool_frame_read_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_frame_read_valid <= 1'b0;
    end else begin
      pool_frame_read_valid <= read_now;
    end
  end

  // To the session lists
  assign written_valid = write_now && write_buffer.last;
  assign written_cell  = write_buffer.cell_index[CELL_INDEX_W-1:0];

  always_comb begin
    for (int j = 0; j < GFT_MSG_CELLS; j++) begin
      reserve_cells[j] = prefetch_head[j];
    end
  end

  // Status
  logic [ GFT_CELL_W:0] free_total;
  logic [TXC_AVAIL_W:0] ready_total;

  assign free_total  = (GFT_CELL_W + 1)'(free_level) + (GFT_CELL_W + 1)'(prefetch_count);
  assign ready_total = (TXC_AVAIL_W + 1)'(prefetch_count) + (TXC_AVAIL_W + 1)'(!free_empty);

  always_comb begin
    pool_tcptx_status = '0;
    pool_tcptx_status.generation = generation;
    pool_tcptx_status.avail = (free_total > (GFT_CELL_W + 1)'(AVAIL_MAX))
        ? TXC_AVAIL_W'(AVAIL_MAX) : TXC_AVAIL_W'(free_total);
    pool_tcptx_status.ready = (ready_total > (TXC_AVAIL_W + 1)'(AVAIL_MAX))
        ? TXC_AVAIL_W'(AVAIL_MAX) : TXC_AVAIL_W'(ready_total);
    for (int j = 0; j < GFT_MSG_CELLS; j++) begin
      pool_tcptx_status.prefetch[j] = GFT_CELL_W'(prefetch_head[j]);
    end
    for (int s = 0; s < GFT_SESSIONS; s++) begin
      pool_tcptx_status.cells[s] = held[s];
      pool_tcptx_status.busy[s] = list_busy[s]
          || (reservation_valid && (reservation_session == GFT_SESSION_W'(s)));
    end
  end

  always_comb begin
    for (int s = 0; s < GFT_SESSIONS; s++) begin
      pool_all_cells[s] = held[s];
    end
  end

  assign pool_all_free_count = free_total;

endmodule
