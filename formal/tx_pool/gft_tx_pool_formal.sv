// Cell ownership proof harness for gft_tx_pool at a small cell count
module gft_tx_pool_formal
  import gft_pkg::*;
  import gft_txc_pkg::*;
#(
    parameter int unsigned NUM_CELLS = 8,
    parameter int unsigned NUM_SESSIONS = 2,
    parameter bit RECLAIM_ASSUMED = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input gft_session_op_t                          sess_pool_op,
    input logic            [GFT_SESSIONS-1:0][31:0] snd_una,

    input logic                                     reserve_valid,
    input logic [GFT_SESSION_W-1:0]                 reserve_session,
    input logic [  TXC_COUNT_W-1:0]                 reserve_count,
    input logic                                     release_valid,
    input logic                                     commit_valid,
    input logic [             31:0]                 commit_seq,
    input logic [GFT_MSG_LEN_W-1:0]                 commit_length,
    input logic [             15:0]                 commit_payload_sum,
    input logic                                     commit_start_lane4,
    input logic [GFT_MSG_CELLS-1:0][GFT_CELL_W-1:0] commit_spare_cells,

    input arb_pool_t       arb_pool_req,
    input gft_pool_write_t frame_pool_write,
    input gft_pool_read_t  frame_pool_read,
    input gft_frame_end_t  frame_pool_frame_end
);

  localparam int unsigned CELL_INDEX_W = $clog2(NUM_CELLS);
  localparam int unsigned RETURN_DEPTH = 8;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned SESSION_INDEX_W = $clog2(NUM_SESSIONS);

  typedef logic [CELL_INDEX_W-1:0] cell_index_t;

  typedef enum logic [1:0] {
    CELL_FREE,
    CELL_RESERVED,
    CELL_LISTED,
    CELL_RETURNING
  } cell_state_e;

  // Reset once at the start
  logic initialized = 1'b0;

  always_ff @(posedge clk) begin
    initialized <= 1'b1;
  end

  always_comb begin
    assume (rst_n == initialized);
  end

  // Unit under proof
  tcptx_pool_t                   tcptx_pool_req;
  pool_tcptx_t                   pool_tcptx_status;
  pool_arb_t                     pool_arb_message;
  logic                          pool_all_ready;
  logic                          pool_frame_read_ready;
  logic                          pool_frame_read_valid;
  logic        [ GFT_WORD_W-1:0] pool_frame_read_data;
  logic        [GFT_QUOTA_W-1:0] pool_all_cells        [GFT_SESSIONS];
  logic        [   GFT_CELL_W:0] pool_all_free_count;
  logic        [           31:0] snd_una_array         [GFT_SESSIONS];

  always_comb begin
    for (int s = 0; s < GFT_SESSIONS; s++) begin
      snd_una_array[s] = snd_una[s];
    end
  end

  gft_tx_pool #(
      .NUM_CELLS(NUM_CELLS)
  ) u_pool (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pool_all_ready       (pool_all_ready),
      .sess_pool_op         (sess_pool_op),
      .tcprx_pool_snd_una   (snd_una_array),
      .tcptx_pool_req       (tcptx_pool_req),
      .pool_tcptx_status    (pool_tcptx_status),
      .arb_pool_req         (arb_pool_req),
      .pool_arb_message     (pool_arb_message),
      .frame_pool_write     (frame_pool_write),
      .frame_pool_read      (frame_pool_read),
      .pool_frame_read_ready(pool_frame_read_ready),
      .pool_frame_read_valid(pool_frame_read_valid),
      .pool_frame_read_data (pool_frame_read_data),
      .frame_pool_frame_end (frame_pool_frame_end),
      .pool_all_cells       (pool_all_cells),
      .pool_all_free_count  (pool_all_free_count)
  );

  // Reference ownership of every cell
  cell_state_e                        cell_state          [    NUM_CELLS];
  logic        [   GFT_SESSION_W-1:0] cell_session        [    NUM_CELLS];
  logic        [GFT_GENERATION_W-1:0] cell_tag            [    NUM_CELLS];
  logic                            reservation_open;
  logic        [GFT_SESSION_W-1:0] reservation_session;
  logic        [  TXC_COUNT_W-1:0] reservation_count;
  cell_index_t                     reservation_cell    [GFT_MSG_CELLS];
  cell_index_t                     handed_cell         [GFT_MSG_CELLS];
  logic                            lookup_open;
  logic                            write_previous;
  logic        [ GFT_SESSIONS-1:0] removing;
  logic                            remove_valid;

  always_comb begin
    for (int j = 0; j < GFT_MSG_CELLS; j++) begin
      handed_cell[j] = pool_tcptx_status.prefetch[j][CELL_INDEX_W-1:0];
    end
  end

  assign remove_valid = sess_pool_op.valid && (sess_pool_op.cmd == GFT_CMD_REMOVE);

  // Requests to the pool
  always_comb begin
    tcptx_pool_req                    = '0;
    tcptx_pool_req.reserve_valid      = reserve_valid;
    tcptx_pool_req.reserve_session    = reserve_session;
    tcptx_pool_req.reserve_count      = reserve_count;
    tcptx_pool_req.release_valid      = release_valid;
    tcptx_pool_req.commit.valid       = commit_valid;
    tcptx_pool_req.commit.session     = reservation_session;
    tcptx_pool_req.commit.seq         = commit_seq;
    tcptx_pool_req.commit.length      = commit_length;
    tcptx_pool_req.commit.payload_sum = commit_payload_sum;
    tcptx_pool_req.commit.start_lane4 = commit_start_lane4;
    for (int j = 0; j < GFT_MSG_CELLS; j++) begin
      if (j < int'(reservation_count)) begin
        tcptx_pool_req.commit.cells[j] = GFT_CELL_W'(reservation_cell[j]);
      end else begin
        tcptx_pool_req.commit.cells[j] = commit_spare_cells[j];
      end
    end
  end

  // Legal strategy port traffic
  always_comb begin
    if (reserve_valid) begin
      assume (pool_all_ready);
      assume (reserve_count != '0);
      assume (32'(reserve_count) <= GFT_MSG_CELLS);
      assume (32'(reserve_count) <= 32'(pool_tcptx_status.ready));
      assume (!reservation_open || release_valid || commit_valid);
      assume (!removing[reserve_session]);
    end
    if (release_valid || commit_valid) begin
      assume (reservation_open);
      assume (!(release_valid && commit_valid));
    end
    if (commit_valid) begin
      assume (commit_length >= GFT_MSG_LEN_W'(GFT_MSG_MIN));
      assume (commit_length <= GFT_MSG_LEN_W'(GFT_MSG_MAX));
      assume (32'((commit_length - 1'b1) >> 7) + 1 == 32'(reservation_count));
    end
  end

  // Legal session removal, write, read and lookup traffic
  always_comb begin
    assume (32'(reserve_session) < NUM_SESSIONS);
    assume (32'(sess_pool_op.session) < NUM_SESSIONS);
    assume (32'(arb_pool_req.session) < NUM_SESSIONS);
    assume (32'(frame_pool_frame_end.session) < NUM_SESSIONS);
    if (remove_valid) begin
      assume (!pool_tcptx_status.busy[sess_pool_op.session]);
      assume (!(reservation_open && (reservation_session == sess_pool_op.session)));
      assume (!(reserve_valid && (reserve_session == sess_pool_op.session)));
    end
    if (frame_pool_write.valid) begin
      assume (pool_all_ready);
      assume (!write_previous);
      assume (frame_pool_write.cell_index < GFT_CELL_W'(NUM_CELLS));
    end
    if (frame_pool_read.valid) begin
      assume (frame_pool_read.cell_index < GFT_CELL_W'(NUM_CELLS));
    end
    if (arb_pool_req.valid) begin
      assume (!lookup_open || pool_arb_message.valid);
    end
  end

  // Reference counts, moved by the same events as the cell states
  logic [COUNT_W-1:0] free_cells;
  logic [COUNT_W-1:0] listed_cells[NUM_SESSIONS];
  logic [COUNT_W-1:0] session_cells[NUM_SESSIONS];
  logic [COUNT_W-1:0] returning_queue[NUM_SESSIONS];
  logic [COUNT_W-1:0] held_total;

  // Reference model update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reservation_open    <= 1'b0;
      reservation_session <= '0;
      reservation_count   <= '0;
      lookup_open         <= 1'b0;
      write_previous      <= 1'b0;
      removing            <= '0;
      for (int j = 0; j < GFT_MSG_CELLS; j++) begin
        reservation_cell[j] <= '0;
      end
      free_cells <= COUNT_W'(NUM_CELLS);
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        listed_cells[s] <= '0;
      end
      for (int c = 0; c < NUM_CELLS; c++) begin
        cell_state[c]   <= CELL_FREE;
        cell_session[c] <= '0;
        cell_tag[c]     <= '0;
      end
    end else begin
      write_previous <= frame_pool_write.valid;

      if (arb_pool_req.valid) begin
        lookup_open <= 1'b1;
      end else if (pool_arb_message.valid) begin
        lookup_open <= 1'b0;
      end

      for (int s = 0; s < NUM_SESSIONS; s++) begin
        if (remove_valid && (sess_pool_op.session == GFT_SESSION_W'(s))) begin
          removing[s] <= 1'b1;
        end else if (session_cells[s] == '0) begin
          removing[s] <= 1'b0;
        end
      end

      if (reserve_valid) begin
        reservation_open    <= 1'b1;
        reservation_session <= reserve_session;
        reservation_count   <= reserve_count;
        for (int j = 0; j < GFT_MSG_CELLS; j++) begin
          reservation_cell[j] <= handed_cell[j];
        end
      end else if (release_valid || commit_valid) begin
        reservation_open <= 1'b0;
      end

      free_cells <= free_cells - (reserve_valid ? COUNT_W'(reserve_count) : '0)
          + (release_valid ? COUNT_W'(reservation_count) : '0) + COUNT_W'(u_pool.u_cells.return_pop);
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        listed_cells[s] <= listed_cells[s]
            + (commit_valid && (reservation_session == GFT_SESSION_W'(s)) ? COUNT_W'(reservation_count) : '0)
            - (u_pool.reclaim_push && (u_pool.reclaim_session == GFT_SESSION_W'(s))
               ? COUNT_W'(u_pool.reclaim_count) : '0);
      end

      for (int c = 0; c < NUM_CELLS; c++) begin
        if (u_pool.u_cells.return_pop && (u_pool.u_cells.return_cell[0] == cell_index_t'(c))) begin
          cell_state[c] <= CELL_FREE;
        end
        for (int j = 0; j < GFT_MSG_CELLS; j++) begin
          if ((release_valid || commit_valid) && (j < int'(reservation_count))
              && (reservation_cell[j] == cell_index_t'(c))) begin
            cell_state[c] <= release_valid ? CELL_FREE : CELL_LISTED;
          end
          if (u_pool.reclaim_push && (j < int'(u_pool.reclaim_count))
              && (u_pool.reclaim_cell[j] == cell_index_t'(c))) begin
            cell_state[c] <= CELL_RETURNING;
          end
          if (reserve_valid && (j < int'(reserve_count)) && (handed_cell[j] == cell_index_t'(c))) begin
            cell_state[c]   <= CELL_RESERVED;
            cell_session[c] <= reserve_session;
            cell_tag[c]     <= pool_tcptx_status.generation;
          end
        end
      end
    end
  end

  // Reference session lists: every listed message is named by its first
  // cell, which keeps its cell count and the next message of its session.
  logic        [   NUM_CELLS-1:0] message_first;
  logic        [TXC_COUNT_W-1:0]  message_count [NUM_CELLS];
  cell_index_t                    message_next  [NUM_CELLS];
  cell_index_t                    message_rank  [NUM_CELLS];
  logic        [COUNT_W-1:0]      list_length   [NUM_SESSIONS];
  cell_index_t                    cell_message  [NUM_CELLS];
  logic        [NUM_SESSIONS-1:0] list_nonempty;
  cell_index_t                    list_head     [NUM_SESSIONS];
  cell_index_t                    list_tail     [NUM_SESSIONS];
  cell_index_t                    popped;
  logic        [GFT_SESSION_W-1:0] popped_session;

  assign popped = list_head[u_pool.reclaim_session[SESSION_INDEX_W-1:0]];
  assign popped_session = u_pool.reclaim_session;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      message_first <= '0;
      list_nonempty <= '0;
      for (int c = 0; c < NUM_CELLS; c++) begin
        message_count[c] <= '0;
        message_next[c]  <= '0;
        message_rank[c]  <= '0;
        cell_message[c]  <= '0;
      end
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        list_head[s] <= '0;
        list_tail[s] <= '0;
      end
    end else begin
      // A message's rank is its place in its list, counted from the head
      for (int c = 0; c < NUM_CELLS; c++) begin
        if (u_pool.reclaim_push && (cell_session[c] == popped_session)) begin
          message_rank[c] <= message_rank[c] - 1'b1;
        end
      end
      if (commit_valid) begin
        message_rank[reservation_cell[0]] <= cell_index_t'(list_length[reservation_session[SESSION_INDEX_W-1:0]]
            - COUNT_W'(u_pool.reclaim_push && (popped_session == reservation_session)));
      end

      for (int s = 0; s < NUM_SESSIONS; s++) begin
        logic pop_here;
        logic commit_here;
        logic pop_last;
        pop_here = u_pool.reclaim_push && (popped_session == GFT_SESSION_W'(s));
        commit_here = commit_valid && (reservation_session == GFT_SESSION_W'(s));
        pop_last = pop_here && (list_head[s] == list_tail[s]);
        if (pop_here && !pop_last) begin
          list_head[s] <= message_next[list_head[s]];
        end
        if (commit_here) begin
          list_tail[s] <= reservation_cell[0];
          list_nonempty[s] <= 1'b1;
          if (list_nonempty[s]) begin
            message_next[list_tail[s]] <= reservation_cell[0];
          end
          if (!list_nonempty[s] || pop_last) begin
            list_head[s] <= reservation_cell[0];
          end
        end else if (pop_last) begin
          list_nonempty[s] <= 1'b0;
        end
      end
      if (u_pool.reclaim_push) begin
        message_first[popped] <= 1'b0;
      end
      if (commit_valid) begin
        message_first[reservation_cell[0]] <= 1'b1;
        message_count[reservation_cell[0]] <= reservation_count;
        for (int j = 0; j < GFT_MSG_CELLS; j++) begin
          if (j < int'(reservation_count)) begin
            cell_message[reservation_cell[j]] <= reservation_cell[0];
          end
        end
      end
    end
  end

  // Sessions past NUM_SESSIONS are never used, and a_held_count keeps their
  // counts at zero, so the total leaves them out.
  always_comb begin
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      session_cells[s] = listed_cells[s] + returning_queue[s]
          + (reservation_open && (reservation_session == GFT_SESSION_W'(s)) ? COUNT_W'(reservation_count) : '0);
    end
    held_total = '0;
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      held_total = held_total + COUNT_W'(u_pool.u_cells.held[s]);
    end
  end

  // Cells held in the free list, prefetch queue and return queue
  localparam int unsigned FREE_ENTRIES = NUM_CELLS + TXC_PREFETCH_SLOTS;
  localparam int unsigned ENTRIES = FREE_ENTRIES + RETURN_DEPTH;

  logic        [  ENTRIES-1:0] entry_valid;
  cell_index_t                 entry_cell        [ENTRIES];
  cell_index_t                 read_slot;
  logic        [NUM_CELLS-1:0] in_free_side;
  logic        [NUM_CELLS-1:0] in_return;
  logic                        return_session_ok;
  logic                        free_duplicate;

  always_comb begin
    for (int i = 0; i < NUM_CELLS; i++) begin
      read_slot      = u_pool.u_cells.u_free_list.read_pointer + cell_index_t'(i);
      entry_valid[i] = i < int'(u_pool.u_cells.free_level);
      entry_cell[i]  = u_pool.u_cells.u_free_list.g_flops.memory[read_slot];
    end
    for (int i = 0; i < TXC_PREFETCH_SLOTS; i++) begin
      entry_valid[NUM_CELLS+i] = i < int'(u_pool.u_cells.prefetch_count);
      entry_cell[NUM_CELLS+i]  = u_pool.u_cells.prefetch[i];
    end
    for (int i = 0; i < RETURN_DEPTH; i++) begin
      entry_valid[FREE_ENTRIES+i] = i < int'(u_pool.u_cells.return_count);
      entry_cell[FREE_ENTRIES+i]  = u_pool.u_cells.return_cell[i];
    end

    free_duplicate = 1'b0;
    for (int a = 0; a < ENTRIES; a++) begin
      for (int b = 0; b < a; b++) begin
        if (entry_valid[a] && entry_valid[b] && (entry_cell[a] == entry_cell[b])) begin
          free_duplicate = 1'b1;
        end
      end
    end

    for (int c = 0; c < NUM_CELLS; c++) begin
      in_free_side[c] = 1'b0;
      in_return[c] = 1'b0;
      for (int a = 0; a < ENTRIES; a++) begin
        if (entry_valid[a] && (entry_cell[a] == cell_index_t'(c))) begin
          if (a < FREE_ENTRIES) begin
            in_free_side[c] = 1'b1;
          end else begin
            in_return[c] = 1'b1;
          end
        end
      end
    end

    // Reclaimed cells still count against the session they came from
    return_session_ok = 1'b1;
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      returning_queue[s] = '0;
    end
    for (int i = 0; i < RETURN_DEPTH; i++) begin
      if (i < int'(u_pool.u_cells.return_count)) begin
        if ((u_pool.u_cells.return_session[i] != cell_session[u_pool.u_cells.return_cell[i]])
            || (32'(cell_session[u_pool.u_cells.return_cell[i]]) >= NUM_SESSIONS)) begin
          return_session_ok = 1'b0;
        end
        for (int s = 0; s < NUM_SESSIONS; s++) begin
          if (cell_session[u_pool.u_cells.return_cell[i]] == GFT_SESSION_W'(s)) begin
            returning_queue[s] = returning_queue[s] + 1'b1;
          end
        end
      end
    end
  end

  // Ownership properties
  logic count_ok;
  logic free_count_ok;
  logic held_ok;
  logic free_unique_ok;
  logic reserve_ok;
  logic reclaim_ok;

  always_comb begin
    count_ok = (COUNT_W'(u_pool.u_cells.free_level) + COUNT_W'(u_pool.u_cells.prefetch_count)
        + held_total) == COUNT_W'(NUM_CELLS);
    free_count_ok = COUNT_W'(pool_all_free_count) == free_cells;

    held_ok = 1'b1;
    for (int s = 0; s < GFT_SESSIONS; s++) begin
      if ((s >= NUM_SESSIONS) && (u_pool.u_cells.held[s] != '0)) begin
        held_ok = 1'b0;
      end
    end
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      if (u_pool.u_cells.held[s] != GFT_QUOTA_W'(session_cells[s])) begin
        held_ok = 1'b0;
      end
    end

    free_unique_ok = !free_duplicate;
    for (int c = 0; c < NUM_CELLS; c++) begin
      if ((in_free_side[c] != (cell_state[c] == CELL_FREE))
          || (in_return[c] != (cell_state[c] == CELL_RETURNING))) begin
        free_unique_ok = 1'b0;
      end
    end

    // Cells handed to an arm must be free and distinct
    reserve_ok = 1'b1;
    for (int j = 0; j < GFT_MSG_CELLS; j++) begin
      if (reserve_valid && (j < int'(reserve_count))) begin
        if (cell_state[handed_cell[j]] != CELL_FREE) begin
          reserve_ok = 1'b0;
        end
        for (int k = 0; k < j; k++) begin
          if (handed_cell[k] == handed_cell[j]) begin
            reserve_ok = 1'b0;
          end
        end
      end
    end

    // Reclaimed cells must sit in the list of the reclaimed session
    reclaim_ok = 1'b1;
    if (u_pool.reclaim_push && (32'(u_pool.reclaim_session) >= NUM_SESSIONS)) begin
      reclaim_ok = 1'b0;
    end
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      if (u_pool.reclaim_push && (u_pool.reclaim_session == GFT_SESSION_W'(s))
          && (COUNT_W'(u_pool.reclaim_count) > listed_cells[s])) begin
        reclaim_ok = 1'b0;
      end
    end
    // and be exactly the cells of the session's oldest message
    if (u_pool.reclaim_push) begin
      if (!list_nonempty[popped_session[SESSION_INDEX_W-1:0]] || (u_pool.reclaim_cell[0] != popped)
          || (u_pool.reclaim_count != message_count[popped])) begin
        reclaim_ok = 1'b0;
      end
    end
    for (int j = 0; j < GFT_MSG_CELLS; j++) begin
      if (u_pool.reclaim_push && (j < int'(u_pool.reclaim_count))) begin
        if (cell_message[u_pool.reclaim_cell[j]] != popped) begin
          reclaim_ok = 1'b0;
        end
        if ((cell_state[u_pool.reclaim_cell[j]] != CELL_LISTED)
            || (cell_session[u_pool.reclaim_cell[j]] != u_pool.reclaim_session)) begin
          reclaim_ok = 1'b0;
        end
        for (int k = 0; k < j; k++) begin
          if (u_pool.reclaim_cell[k] == u_pool.reclaim_cell[j]) begin
            reclaim_ok = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      a_cell_count : assert (!pool_all_ready || count_ok);
    end
  end

  always_comb begin
    if (rst_n) begin
      a_free_count : assert (!pool_all_ready || free_count_ok);
    end
  end

  always_comb begin
    if (rst_n) begin
      a_held_count : assert (held_ok);
    end
  end

  always_comb begin
    if (rst_n) begin
      a_free_unique : assert (!pool_all_ready || free_unique_ok);
    end
  end

  always_comb begin
    if (rst_n) begin
      a_reserve_free : assert (reserve_ok);
    end
  end

  // Writes carry any tag to any cell, and only those of the cell's owner
  // reach the RAM.
  cell_index_t written_cell;
  logic        write_ok;
  logic        owned_ok;

  assign written_cell = u_pool.u_cells.write_buffer.cell_index[CELL_INDEX_W-1:0];

  always_comb begin
    write_ok = !u_pool.u_cells.write_buffer.valid
        || (((cell_state[written_cell] == CELL_RESERVED) || (cell_state[written_cell] == CELL_LISTED))
            && (cell_tag[written_cell] == u_pool.u_cells.write_buffer.generation));
    owned_ok = 1'b1;
    for (int c = 0; c < NUM_CELLS; c++) begin
      if (u_pool.u_cells.cell_owned[c] != ((cell_state[c] == CELL_RESERVED) || (cell_state[c] == CELL_LISTED))) begin
        owned_ok = 1'b0;
      end
      if (u_pool.u_cells.cell_owned[c] && (u_pool.u_cells.cell_generation[c] != cell_tag[c])) begin
        owned_ok = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      a_write_owner : assert (write_ok);
    end
  end

  always_comb begin
    if (rst_n) begin
      a_owned : assert (owned_ok);
    end
  end

  // Reachability of a reclaim and of a release
  c_reclaim :
  cover property (@(posedge clk) rst_n && u_pool.reclaim_push);

  c_release :
  cover property (@(posedge clk) rst_n && release_valid && (reservation_count == TXC_COUNT_W'(GFT_MSG_CELLS)));

  // A cell that went through a reclaim is handed to a new reservation
  logic [NUM_CELLS-1:0] reclaimed_once;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reclaimed_once <= '0;
    end else begin
      for (int c = 0; c < NUM_CELLS; c++) begin
        if (cell_state[c] == CELL_RETURNING) begin
          reclaimed_once[c] <= 1'b1;
        end
      end
    end
  end

  c_reuse :
  cover property (@(posedge clk) rst_n && reserve_valid && reclaimed_once[handed_cell[0]]);

  // With the reclaimer outputs cut free, its guarantee becomes the assumption
  // of the free-side proof. The full proof checks that guarantee instead.
  if (RECLAIM_ASSUMED) begin : g_reclaim_assumed
    always_comb begin
      assume (reclaim_ok);
      if (u_pool.reclaim_push) begin
        assume (u_pool.return_room);
        assume (u_pool.reclaim_count != '0);
        assume (32'(u_pool.reclaim_count) <= GFT_MSG_CELLS);
      end
    end
  end else begin : g_reclaim_checked
    always_comb begin
      if (rst_n) begin
        a_reclaim_listed : assert (reclaim_ok);
      end
    end
  end

  // Helper invariants that make the free-side proof inductive
  logic ready_ok;
  logic init_ok;
  logic pointers_ok;
  logic reservation_ok;

  always_comb begin
    ready_ok = pool_all_ready == !u_pool.u_cells.init_active;

    init_ok  = 1'b1;
    if (u_pool.u_cells.init_active) begin
      init_ok = !reservation_open && !free_duplicate && (u_pool.u_cells.return_count == '0)
          && (free_cells == COUNT_W'(NUM_CELLS))
          && (32'(u_pool.u_cells.init_index) < NUM_CELLS)
          && (32'(u_pool.u_cells.free_level) + 32'(u_pool.u_cells.prefetch_count) == 32'(u_pool.u_cells.init_index));
      for (int c = 0; c < NUM_CELLS; c++) begin
        if ((cell_state[c] != CELL_FREE) || (in_free_side[c] != (c < int'(u_pool.u_cells.init_index)))) begin
          init_ok = 1'b0;
        end
      end
    end

    pointers_ok = u_pool.u_cells.u_free_list.write_pointer
        == u_pool.u_cells.u_free_list.read_pointer + cell_index_t'(u_pool.u_cells.free_level)
        && (32'(u_pool.u_cells.free_level) <= NUM_CELLS)
        && (32'(u_pool.u_cells.prefetch_count) <= TXC_PREFETCH_SLOTS)
        && (32'(u_pool.u_cells.return_count) <= RETURN_DEPTH);

    reservation_ok = u_pool.u_cells.reservation_valid == reservation_open;
    if (reservation_open) begin
      reservation_ok = reservation_ok && (u_pool.u_cells.reservation_count == reservation_count)
          && (u_pool.u_cells.reservation_session == reservation_session)
          && (reservation_count != '0) && (32'(reservation_count) <= GFT_MSG_CELLS)
          && (32'(reservation_session) < NUM_SESSIONS);
    end
    for (int c = 0; c < NUM_CELLS; c++) begin
      logic in_reservation;
      in_reservation = 1'b0;
      for (int j = 0; j < GFT_MSG_CELLS; j++) begin
        if (reservation_open && (j < int'(reservation_count))
            && (reservation_cell[j] == cell_index_t'(c))) begin
          in_reservation = 1'b1;
        end
      end
      if (in_reservation != (cell_state[c] == CELL_RESERVED)) begin
        reservation_ok = 1'b0;
      end
      if ((cell_state[c] == CELL_RESERVED) && (cell_session[c] != reservation_session)) begin
        reservation_ok = 1'b0;
      end
    end
    for (int j = 0; j < GFT_MSG_CELLS; j++) begin
      if (reservation_open && (j < int'(reservation_count))) begin
        if (u_pool.u_cells.reservation_cell[j] != reservation_cell[j]) begin
          reservation_ok = 1'b0;
        end
        for (int k = 0; k < j; k++) begin
          if (reservation_cell[k] == reservation_cell[j]) begin
            reservation_ok = 1'b0;
          end
        end
      end
    end
  end

  // The reference counts are bounded and together cover every cell
  logic [COUNT_W-1:0] reference_total;
  logic               reference_ok;

  always_comb begin
    reference_ok = free_cells <= COUNT_W'(NUM_CELLS);
    reference_total = free_cells + (reservation_open ? COUNT_W'(reservation_count) : '0)
        + COUNT_W'(u_pool.u_cells.return_count);
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      reference_total = reference_total + listed_cells[s];
      if (listed_cells[s] > COUNT_W'(NUM_CELLS)) begin
        reference_ok = 1'b0;
      end
    end
    if ((reference_total != COUNT_W'(NUM_CELLS)) || !return_session_ok) begin
      reference_ok = 1'b0;
    end
  end

  always_comb begin
    if (rst_n) begin
      a_reference : assert (reference_ok);
    end
  end

  always_comb begin
    if (rst_n) begin
      a_ready : assert (ready_ok);
    end
  end

  always_comb begin
    if (rst_n) begin
      a_init : assert (init_ok);
    end
  end

  always_comb begin
    if (rst_n) begin
      a_free_list_pointers : assert (pointers_ok);
    end
  end

  always_comb begin
    if (rst_n) begin
      a_reservation : assert (reservation_ok);
    end
  end

  // Helper invariants that make the list side inductive: the list registers,
  // the message and link tables and the table read in flight agree with the
  // reference lists.
  // Only the length and the cells of a message record matter here.
  function automatic logic same_record(input txc_message_t a, input txc_message_t b);
    logic same;
    same = a.length == b.length;
    for (int j = 0; j < GFT_MSG_CELLS; j++) begin
      same = same && (a.cells[j][CELL_INDEX_W-1:0] == b.cells[j][CELL_INDEX_W-1:0]);
    end
    return same;
  endfunction

  txc_message_t table_message[NUM_CELLS];
  cell_index_t  table_link   [NUM_CELLS];
  logic         lists_ok;
  logic         messages_ok;
  logic         read_ok;

  always_comb begin
    for (int c = 0; c < NUM_CELLS; c++) begin
      table_message[c] = txc_message_t'(u_pool.u_lists.u_message_table.g_flops.memory[c]);
      table_link[c]    = u_pool.u_lists.u_link_table.g_flops.memory[c];
    end

    for (int s = 0; s < NUM_SESSIONS; s++) begin
      list_length[s] = '0;
      for (int c = 0; c < NUM_CELLS; c++) begin
        if (message_first[c] && (cell_session[c] == GFT_SESSION_W'(s))) begin
          list_length[s] = list_length[s] + 1'b1;
        end
      end
    end

    lists_ok = 1'b1;
    for (int s = 0; s < GFT_SESSIONS; s++) begin
      if (s < NUM_SESSIONS) begin
        if (u_pool.u_lists.nonempty[s] != list_nonempty[s]) begin
          lists_ok = 1'b0;
        end
        if (list_nonempty[s] != (list_length[s] != '0)) begin
          lists_ok = 1'b0;
        end
        if (list_nonempty[s] && ((message_rank[list_head[s]] != '0)
            || (COUNT_W'(message_rank[list_tail[s]]) != list_length[s] - 1'b1))) begin
          lists_ok = 1'b0;
        end
        if (list_nonempty[s] && ((u_pool.u_lists.head[s] != list_head[s])
            || (u_pool.u_lists.tail[s] != list_tail[s]) || !message_first[list_head[s]]
            || !message_first[list_tail[s]] || (cell_session[list_head[s]] != GFT_SESSION_W'(s))
            || (cell_session[list_tail[s]] != GFT_SESSION_W'(s)))) begin
          lists_ok = 1'b0;
        end
      end else if (u_pool.u_lists.nonempty[s] || u_pool.u_lists.lock[s]
          || u_pool.u_lists.remove_pending[s] || u_pool.u_lists.cut[s]) begin
        lists_ok = 1'b0;
      end
    end

    messages_ok = 1'b1;
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      logic [COUNT_W-1:0] listed;
      listed = '0;
      for (int c = 0; c < NUM_CELLS; c++) begin
        if ((cell_state[c] == CELL_LISTED) && (cell_session[c] == GFT_SESSION_W'(s))) begin
          listed = listed + 1'b1;
        end
      end
      if (listed != listed_cells[s]) begin
        messages_ok = 1'b0;
      end
    end
    for (int c = 0; c < NUM_CELLS; c++) begin
      logic [SESSION_INDEX_W-1:0] session;
      logic                       tail_here;
      logic [TXC_COUNT_W:0]       members;
      session = cell_session[c][SESSION_INDEX_W-1:0];
      tail_here = list_nonempty[session] && (list_tail[session] == cell_index_t'(c));
      if ((cell_state[c] == CELL_LISTED) && (!message_first[cell_message[c]]
          || (cell_session[cell_message[c]] != cell_session[c]))) begin
        messages_ok = 1'b0;
      end
      if (message_first[c]) begin
        members = '0;
        for (int d = 0; d < NUM_CELLS; d++) begin
          if ((cell_state[d] == CELL_LISTED) && (cell_message[d] == cell_index_t'(c))) begin
            members = members + 1'b1;
          end
        end
        if ((cell_state[c] != CELL_LISTED) || (cell_message[c] != cell_index_t'(c))
            || (32'(cell_session[c]) >= NUM_SESSIONS) || !list_nonempty[session]
            || (message_count[c] == '0) || (32'(message_count[c]) > GFT_MSG_CELLS)
            || (members != (TXC_COUNT_W + 1)'(message_count[c]))
            || (TXC_COUNT_W'(2'((table_message[c].length - 1'b1) >> 7)) + 1'b1 != message_count[c])
            || (table_message[c].cells[0][CELL_INDEX_W-1:0] != cell_index_t'(c))) begin
          messages_ok = 1'b0;
        end
        for (int j = 0; j < GFT_MSG_CELLS; j++) begin
          if (j < int'(message_count[c])) begin
            if ((cell_message[table_message[c].cells[j][CELL_INDEX_W-1:0]] != cell_index_t'(c))
                || (cell_state[table_message[c].cells[j][CELL_INDEX_W-1:0]] != CELL_LISTED)) begin
              messages_ok = 1'b0;
            end
            for (int k = 0; k < j; k++) begin
              if (table_message[c].cells[k][CELL_INDEX_W-1:0]
                  == table_message[c].cells[j][CELL_INDEX_W-1:0]) begin
                messages_ok = 1'b0;
              end
            end
          end
        end
        // Every message but the tail links to a later message of its session
        if (!tail_here) begin
          if ((message_rank[message_next[c]] != message_rank[c] + 1'b1)
              || (COUNT_W'(message_rank[c]) >= list_length[session] - 1'b1)) begin
            messages_ok = 1'b0;
          end
          if ((table_link[c] != message_next[c]) || !message_first[message_next[c]]
              || (cell_session[message_next[c]] != cell_session[c])
              || (message_next[c] == list_head[session])) begin
            messages_ok = 1'b0;
          end
          for (int d = 0; d < NUM_CELLS; d++) begin
            if ((d != c) && message_first[d]
                && !(list_nonempty[cell_session[d][SESSION_INDEX_W-1:0]]
                     && (list_tail[cell_session[d][SESSION_INDEX_W-1:0]] == cell_index_t'(d)))
                && (message_next[d] == message_next[c])) begin
              messages_ok = 1'b0;
            end
          end
        end
      end
    end

    // The read in flight is the head of its session, and the registered
    // table words are those of that cell. A lookup of a cut message reads
    // another cell, and its answer changes no list.
    read_ok = !(u_pool.u_lists.op_valid && u_pool.u_lists.decide_valid)
        && !(u_pool.u_lists.op_cut && !u_pool.u_lists.op_lookup)
        && !(u_pool.u_lists.decide_cut && !u_pool.u_lists.decide_lookup)
        && !(u_pool.u_lists.op_valid && (32'(u_pool.u_lists.op_session) >= NUM_SESSIONS))
        && !(u_pool.u_lists.decide_valid && (32'(u_pool.u_lists.decide_session) >= NUM_SESSIONS));
    if (u_pool.u_lists.op_valid && !u_pool.u_lists.op_cut) begin
      logic [SESSION_INDEX_W-1:0] session;
      cell_index_t                next;
      session = u_pool.u_lists.op_session[SESSION_INDEX_W-1:0];
      next = u_pool.u_lists.bypass_valid ? u_pool.u_lists.bypass_cell
          : u_pool.u_lists.link_read_data;
      if ((32'(u_pool.u_lists.op_session) >= NUM_SESSIONS) || !list_nonempty[session]
          || (u_pool.u_lists.op_cell != list_head[session])
          || !same_record(txc_message_t'(u_pool.u_lists.message_read_data),
                          table_message[u_pool.u_lists.op_cell])
          || ((list_tail[session] != u_pool.u_lists.op_cell) && (next != table_link[u_pool.u_lists.op_cell]))) begin
        read_ok = 1'b0;
      end
    end
    if (u_pool.u_lists.decide_valid && !u_pool.u_lists.decide_cut) begin
      logic [SESSION_INDEX_W-1:0] session;
      session = u_pool.u_lists.decide_session[SESSION_INDEX_W-1:0];
      if ((32'(u_pool.u_lists.decide_session) >= NUM_SESSIONS) || !list_nonempty[session]
          || (u_pool.u_lists.decide_cell != list_head[session])
          || !same_record(u_pool.u_lists.record, table_message[u_pool.u_lists.decide_cell])
          || ((list_tail[session] != u_pool.u_lists.decide_cell)
              && (u_pool.u_lists.next_cell != table_link[u_pool.u_lists.decide_cell]))) begin
        read_ok = 1'b0;
      end
    end
  end

  // Whole-pool invariants for the induction: every cell is in exactly one
  // place, each list holds as many cells as its count, a list ends at its
  // tail, and each message's cells are the chain its record names.
  logic partition_ok;
  logic lengths_ok;
  logic tails_ok;
  logic chains_ok;

  always_comb begin
    partition_ok = 1'b1;
    for (int c = 0; c < NUM_CELLS; c++) begin
      logic in_reservation;
      logic in_message;
      in_reservation = 1'b0;
      in_message = 1'b0;
      for (int j = 0; j < GFT_MSG_CELLS; j++) begin
        if (reservation_open && (j < int'(reservation_count)) && (reservation_cell[j] == cell_index_t'(c))) begin
          in_reservation = 1'b1;
        end
      end
      for (int m = 0; m < NUM_CELLS; m++) begin
        for (int j = 0; j < GFT_MSG_CELLS; j++) begin
          if (message_first[m] && (j < int'(message_count[m]))
              && (table_message[m].cells[j][CELL_INDEX_W-1:0] == cell_index_t'(c))) begin
            in_message = 1'b1;
          end
        end
      end
      if (2'(in_free_side[c]) + 2'(in_return[c]) + 2'(in_reservation) + 2'(in_message) != 2'd1) begin
        partition_ok = 1'b0;
      end
      if (in_message != (cell_state[c] == CELL_LISTED)) begin
        partition_ok = 1'b0;
      end
    end

    lengths_ok = 1'b1;
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      logic [COUNT_W-1:0] chained;
      chained = '0;
      for (int m = 0; m < NUM_CELLS; m++) begin
        if (message_first[m] && (cell_session[m] == GFT_SESSION_W'(s))) begin
          chained = chained + COUNT_W'(message_count[m]);
        end
      end
      if ((chained != listed_cells[s]) || (list_length[s] > listed_cells[s])) begin
        lengths_ok = 1'b0;
      end
    end

    tails_ok = 1'b1;
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      if (list_nonempty[s] && (u_pool.u_lists.tail_last[s]
          != table_message[list_tail[s]].cells[2'(message_count[list_tail[s]] - 1'b1)][CELL_INDEX_W-1:0])) begin
        tails_ok = 1'b0;
      end
    end
    for (int c = 0; c < NUM_CELLS; c++) begin
      for (int d = 0; d < c; d++) begin
        if (message_first[c] && message_first[d] && (cell_session[c] == cell_session[d])
            && (message_rank[c] == message_rank[d])) begin
          tails_ok = 1'b0;
        end
      end
    end

    chains_ok = 1'b1;
    for (int m = 0; m < NUM_CELLS; m++) begin
      if (message_first[m]) begin
        for (int j = 0; j < GFT_MSG_CELLS; j++) begin
          if ((j < int'(message_count[m]))
              && (cell_session[table_message[m].cells[j][CELL_INDEX_W-1:0]] != cell_session[m])) begin
            chains_ok = 1'b0;
          end
        end
        if (32'(message_count[m]) != 32'(2'((table_message[m].length - 1'b1) >> 7)) + 1) begin
          chains_ok = 1'b0;
        end
      end
    end
  end

  if (!RECLAIM_ASSUMED) begin : g_lists_helpers
    always_comb begin
      if (rst_n) begin
        a_lists : assert (lists_ok);
      end
    end

    always_comb begin
      if (rst_n) begin
        a_messages : assert (messages_ok);
      end
    end

    always_comb begin
      if (rst_n) begin
        a_table_read : assert (read_ok);
      end
    end

    always_comb begin
      if (rst_n) begin
        a_partition : assert (!pool_all_ready || partition_ok);
      end
    end

    always_comb begin
      if (rst_n) begin
        a_list_lengths : assert (lengths_ok);
      end
    end

    always_comb begin
      if (rst_n) begin
        a_list_tails : assert (tails_ok);
      end
    end

    always_comb begin
      if (rst_n) begin
        a_message_chains : assert (chains_ok);
      end
    end
  end

endmodule
