// Cell ownership and handshake assertions for gft_tx_pool
module gft_tx_pool_checker
  import gft_pkg::*;
  import gft_txc_pkg::*;
#(
    parameter int unsigned NUM_CELLS = GFT_POOL_CELLS,
    localparam int unsigned CELL_INDEX_W = $clog2(NUM_CELLS),
    localparam int unsigned PREFETCH_COUNT_W = $clog2(TXC_PREFETCH_SLOTS + 1),
    localparam int unsigned RETURN_COUNT_W = $clog2(8 + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                                   pool_all_ready,
    input logic            [      GFT_CELL_W:0]   pool_all_free_count,
    input logic                                   init_active,
    // The checker looks at a few fields of each struct.
    /* verilator lint_off UNUSEDSIGNAL */
    input tcptx_pool_t                            tcptx_pool_req,
    input pool_tcptx_t                            pool_tcptx_status,
    input arb_pool_t                              arb_pool_req,
    input pool_arb_t                              pool_arb_message,
    input gft_pool_write_t                        frame_pool_write,
    input gft_pool_read_t                         frame_pool_read,
    input gft_pool_write_t                        write_buffer,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                   pool_frame_read_ready,
    input logic                                   pool_frame_read_valid,
    input logic                                   write_owned,
    input logic            [     GFT_QUOTA_W-1:0] held                 [ GFT_SESSIONS],
    input logic            [      CELL_INDEX_W:0] free_level,
    input logic            [PREFETCH_COUNT_W-1:0] prefetch_count,
    input logic                                   free_empty,
    input logic                                   take_head,
    input logic            [  RETURN_COUNT_W-1:0] return_count,
    input logic                                   reservation_valid,
    input logic                                   free_push,
    input logic            [    CELL_INDEX_W-1:0] free_push_cell,
    input logic                                   reclaim_push,
    input logic            [     TXC_COUNT_W-1:0] reclaim_count,
    input logic            [    CELL_INDEX_W-1:0] reclaim_cell         [GFT_MSG_CELLS],
    input logic            [    CELL_INDEX_W-1:0] reservation_cell     [GFT_MSG_CELLS],
    input logic            [     TXC_COUNT_W-1:0] reservation_count,
    input logic            [   GFT_SESSION_W-1:0] reservation_session,
    input logic            [   GFT_SESSION_W-1:0] reclaim_session,
    input logic                                   free_pop,
    input logic            [    CELL_INDEX_W-1:0] free_head,
    input logic            [    CELL_INDEX_W-1:0] prefetch             [TXC_PREFETCH_SLOTS],
    input logic            [    CELL_INDEX_W-1:0] return_cell          [8],
    input logic            [    GFT_SESSIONS-1:0] lists_nonempty,
    input logic            [    CELL_INDEX_W-1:0] lists_tail           [GFT_SESSIONS],
    input logic            [    CELL_INDEX_W-1:0] lists_tail_last      [GFT_SESSIONS]
);

  // Owner of every cell, followed from the pool's own transfers
  typedef enum logic [2:0] {
    OWNER_NONE,
    OWNER_FREE,
    OWNER_RESERVED,
    OWNER_LISTED,
    OWNER_RETURNING
  } owner_e;

  owner_e                              owner           [NUM_CELLS];
  logic        [GFT_GENERATION_W-1:0] owner_generation[NUM_CELLS];
  logic        [   GFT_SESSION_W-1:0] owner_session   [NUM_CELLS];
  int unsigned held_total;
  int unsigned owned_total;

  always_comb begin
    held_total = 0;
    for (int s = 0; s < GFT_SESSIONS; s++) begin
      held_total += int'(held[s]);
    end
    owned_total = held_total + int'(free_level) + int'(prefetch_count);
  end

  // Counts: free list, prefetch queue and the per-session counts together hold
  // every cell exactly once. A session count covers its reservation, its list
  // and its cells in the return queue.
  a_cell_count :
  assert property (@(posedge clk) disable iff (!rst_n) pool_all_ready |-> owned_total == NUM_CELLS)
  else $error("gft_tx_pool: %0d cells accounted for, expected %0d", owned_total, NUM_CELLS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CELLS; c++) begin
        owner[c] <= OWNER_NONE;
        owner_generation[c] <= '0;
        owner_session[c] <= '0;
      end
    end else begin
      if (free_push) begin
        a_free_from_return :
        assert (init_active || (owner[free_push_cell] == OWNER_RETURNING))
        else
          $error(
              "gft_tx_pool: cell %0d freed from state %0d", free_push_cell, owner[free_push_cell]
          );
        owner[free_push_cell] <= OWNER_FREE;
      end
      if (init_active && !free_push) begin
        // The sweep put this cell straight into the prefetch queue.
        owner[free_push_cell] <= OWNER_FREE;
      end
      if (tcptx_pool_req.reserve_valid) begin
        for (int j = 0; j < GFT_MSG_CELLS; j++) begin
          if (j < int'(tcptx_pool_req.reserve_count)) begin
            owner[pool_tcptx_status.prefetch[j][CELL_INDEX_W-1:0]] <= OWNER_RESERVED;
            owner_session[pool_tcptx_status.prefetch[j][CELL_INDEX_W-1:0]] <= tcptx_pool_req.reserve_session;
            owner_generation[pool_tcptx_status.prefetch[j][CELL_INDEX_W-1:0]] <= pool_tcptx_status.generation;
          end
        end
      end
      if (tcptx_pool_req.release_valid) begin
        for (int j = 0; j < GFT_MSG_CELLS; j++) begin
          if (j < int'(reservation_count)) begin
            a_release_reserved :
            assert (owner[reservation_cell[j]] == OWNER_RESERVED)
            else $error("gft_tx_pool: released cell %0d is not reserved", reservation_cell[j]);
            owner[reservation_cell[j]] <= OWNER_FREE;
          end
        end
      end
      if (tcptx_pool_req.commit.valid) begin
        for (int j = 0; j < GFT_MSG_CELLS; j++) begin
          if (j < int'(reservation_count)) begin
            a_commit_reserved :
            assert (owner[reservation_cell[j]] == OWNER_RESERVED)
            else $error("gft_tx_pool: committed cell %0d is not reserved", reservation_cell[j]);
            owner[reservation_cell[j]] <= OWNER_LISTED;
          end
        end
      end
      if (reclaim_push) begin
        for (int j = 0; j < GFT_MSG_CELLS; j++) begin
          if (j < int'(reclaim_count)) begin
            owner[reclaim_cell[j]] <= OWNER_RETURNING;
          end
        end
      end
    end
  end

  // Session lists as the commits and reclaims build them. Every listed
  // message is named by its first cell, which keeps its cell count and the
  // next message of its session.
  logic        [   TXC_COUNT_W-1:0] message_count [NUM_CELLS];
  logic        [  CELL_INDEX_W-1:0] message_next  [NUM_CELLS];
  logic        [  CELL_INDEX_W-1:0] cell_message  [NUM_CELLS];
  logic        [  CELL_INDEX_W-1:0] message_last  [NUM_CELLS];
  logic        [  GFT_SESSIONS-1:0] list_nonempty;
  logic        [  CELL_INDEX_W-1:0] list_head     [GFT_SESSIONS];
  logic        [  CELL_INDEX_W-1:0] list_tail     [GFT_SESSIONS];
  logic        [  CELL_INDEX_W-1:0] commit_first;
  logic        [  CELL_INDEX_W-1:0] popped;

  assign commit_first = reservation_cell[0];
  assign popped = list_head[reclaim_session];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_nonempty <= '0;
      for (int c = 0; c < NUM_CELLS; c++) begin
        message_count[c] <= '0;
        message_next[c]  <= '0;
        cell_message[c]  <= '0;
        message_last[c]  <= '0;
      end
      for (int s = 0; s < GFT_SESSIONS; s++) begin
        list_head[s] <= '0;
        list_tail[s] <= '0;
      end
    end else begin
      for (int s = 0; s < GFT_SESSIONS; s++) begin
        logic pop_here;
        logic pop_last;
        pop_here = reclaim_push && (reclaim_session == GFT_SESSION_W'(s));
        pop_last = pop_here && (list_head[s] == list_tail[s]);
        if (pop_here && !pop_last) begin
          list_head[s] <= message_next[list_head[s]];
        end
        if (tcptx_pool_req.commit.valid && (reservation_session == GFT_SESSION_W'(s))) begin
          list_tail[s] <= commit_first;
          list_nonempty[s] <= 1'b1;
          if (list_nonempty[s]) begin
            message_next[list_tail[s]] <= commit_first;
          end
          if (!list_nonempty[s] || pop_last) begin
            list_head[s] <= commit_first;
          end
        end else if (pop_last) begin
          list_nonempty[s] <= 1'b0;
        end
      end
      if (tcptx_pool_req.commit.valid) begin
        message_count[commit_first] <= reservation_count;
        message_last[commit_first]  <= reservation_cell[2'(reservation_count-1'b1)];
        for (int j = 0; j < GFT_MSG_CELLS; j++) begin
          if (j < int'(reservation_count)) begin
            cell_message[reservation_cell[j]] <= commit_first;
          end
        end
      end
    end
  end

  // Cells in the free list, followed from its pushes and pops
  logic [NUM_CELLS-1:0] in_free_list;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_free_list <= '0;
    end else begin
      if (free_pop) begin
        in_free_list[free_head] <= 1'b0;
      end
      if (free_push) begin
        in_free_list[free_push_cell] <= 1'b1;
      end
    end
  end

  // Each proved ownership property, as the proof states it
  logic        reserve_ok;
  logic        reclaim_ok;
  logic        free_count_ok;
  logic        held_ok;
  logic        free_unique_ok;
  int unsigned free_cells;
  int unsigned listed_free;
  int unsigned session_cells[GFT_SESSIONS];

  always_comb begin
    reserve_ok = 1'b1;
    for (int j = 0; j < GFT_MSG_CELLS; j++) begin
      if (tcptx_pool_req.reserve_valid && (j < int'(tcptx_pool_req.reserve_count))) begin
        if (owner[pool_tcptx_status.prefetch[j][CELL_INDEX_W-1:0]] != OWNER_FREE) begin
          reserve_ok = 1'b0;
        end
        for (int k = 0; k < j; k++) begin
          if (pool_tcptx_status.prefetch[k] == pool_tcptx_status.prefetch[j]) begin
            reserve_ok = 1'b0;
          end
        end
      end
    end

    reclaim_ok = !reclaim_push
        || (list_nonempty[reclaim_session] && (reclaim_cell[0] == popped)
            && (reclaim_count == message_count[popped]));
    for (int j = 0; j < GFT_MSG_CELLS; j++) begin
      if (reclaim_push && (j < int'(reclaim_count))) begin
        if ((owner[reclaim_cell[j]] != OWNER_LISTED) || (owner_session[reclaim_cell[j]] != reclaim_session)
            || (cell_message[reclaim_cell[j]] != popped)) begin
          reclaim_ok = 1'b0;
        end
        for (int k = 0; k < j; k++) begin
          if (reclaim_cell[k] == reclaim_cell[j]) begin
            reclaim_ok = 1'b0;
          end
        end
      end
    end

    free_cells = 0;
    listed_free = 0;
    free_unique_ok = 1'b1;
    for (int s = 0; s < GFT_SESSIONS; s++) begin
      session_cells[s] = 0;
    end
    for (int c = 0; c < NUM_CELLS; c++) begin
      if (in_free_list[c]) begin
        listed_free++;
        if (owner[c] != OWNER_FREE) begin
          free_unique_ok = 1'b0;
        end
      end
      if (owner[c] == OWNER_FREE) begin
        free_cells++;
      end else if (owner[c] != OWNER_NONE) begin
        session_cells[owner_session[c]]++;
      end
    end
    free_count_ok = free_cells == int'(pool_all_free_count);
    held_ok = 1'b1;
    for (int s = 0; s < GFT_SESSIONS; s++) begin
      if (int'(held[s]) != session_cells[s]) begin
        held_ok = 1'b0;
      end
    end

    // Prefetch and return queues hold distinct cells, none of them also in
    // the free list, and every free cell sits in the free list or the
    // prefetch queue.
    for (int i = 0; i < TXC_PREFETCH_SLOTS; i++) begin
      if (i < int'(prefetch_count)) begin
        if (in_free_list[prefetch[i]] || (owner[prefetch[i]] != OWNER_FREE)) begin
          free_unique_ok = 1'b0;
        end
        for (int k = 0; k < i; k++) begin
          if (prefetch[k] == prefetch[i]) begin
            free_unique_ok = 1'b0;
          end
        end
      end
    end
    for (int i = 0; i < 8; i++) begin
      if (i < int'(return_count)) begin
        if (in_free_list[return_cell[i]] || (owner[return_cell[i]] != OWNER_RETURNING)) begin
          free_unique_ok = 1'b0;
        end
        for (int k = 0; k < i; k++) begin
          if (return_cell[k] == return_cell[i]) begin
            free_unique_ok = 1'b0;
          end
        end
      end
    end
    if ((listed_free != int'(free_level)) || (free_cells != int'(free_level) + int'(prefetch_count))) begin
      free_unique_ok = 1'b0;
    end
  end

  // Whole-pool invariants of the proof: every cell in exactly one place, each
  // list as long as its session's listed cells, each list ending at the tail
  // the pool keeps, and each message as many cells as its chain holds
  logic        [NUM_CELLS-1:0] in_prefetch;
  logic        [NUM_CELLS-1:0] in_return;
  logic                        partition_ok;
  logic                        lengths_ok;
  logic                        tails_ok;
  logic                        chains_ok;
  int unsigned                 chain_cells   [NUM_CELLS];
  int unsigned                 message_cells [GFT_SESSIONS];
  int unsigned                 listed_cells  [GFT_SESSIONS];

  always_comb begin
    in_prefetch = '0;
    in_return   = '0;
    for (int i = 0; i < TXC_PREFETCH_SLOTS; i++) begin
      if (i < int'(prefetch_count)) begin
        in_prefetch[prefetch[i]] = 1'b1;
      end
    end
    for (int i = 0; i < 8; i++) begin
      if (i < int'(return_count)) begin
        in_return[return_cell[i]] = 1'b1;
      end
    end

    partition_ok = 1'b1;
    for (int c = 0; c < NUM_CELLS; c++) begin
      chain_cells[c] = 0;
    end
    for (int s = 0; s < GFT_SESSIONS; s++) begin
      message_cells[s] = 0;
      listed_cells[s]  = 0;
    end
    for (int c = 0; c < NUM_CELLS; c++) begin
      if (3'(in_free_list[c]) + 3'(in_prefetch[c]) + 3'(in_return[c]) + 3'(owner[c] == OWNER_RESERVED)
          + 3'(owner[c] == OWNER_LISTED) != 3'd1) begin
        partition_ok = 1'b0;
      end
      if (owner[c] == OWNER_LISTED) begin
        chain_cells[cell_message[c]]++;
        listed_cells[owner_session[c]]++;
      end
    end

    chains_ok = 1'b1;
    for (int c = 0; c < NUM_CELLS; c++) begin
      if ((owner[c] == OWNER_LISTED) && (cell_message[c] == CELL_INDEX_W'(c))) begin
        message_cells[owner_session[c]] += int'(message_count[c]);
        if (chain_cells[c] != int'(message_count[c])) begin
          chains_ok = 1'b0;
        end
      end
    end
    lengths_ok = 1'b1;
    for (int s = 0; s < GFT_SESSIONS; s++) begin
      if (message_cells[s] != listed_cells[s]) begin
        lengths_ok = 1'b0;
      end
    end

    tails_ok = lists_nonempty == list_nonempty;
    for (int s = 0; s < GFT_SESSIONS; s++) begin
      if (list_nonempty[s] && ((lists_tail[s] != list_tail[s])
          || (lists_tail_last[s] != message_last[list_tail[s]]))) begin
        tails_ok = 1'b0;
      end
    end
  end

  a_partition :
  assert property (@(posedge clk) disable iff (!rst_n) pool_all_ready |-> partition_ok)
  else $error("gft_tx_pool: a cell is in no place or in two");

  a_list_lengths :
  assert property (@(posedge clk) disable iff (!rst_n) lengths_ok)
  else $error("gft_tx_pool: a session list does not hold its listed cells");

  a_list_tails :
  assert property (@(posedge clk) disable iff (!rst_n) tails_ok)
  else $error("gft_tx_pool: a session list does not end at its tail");

  a_message_chains :
  assert property (@(posedge clk) disable iff (!rst_n) chains_ok)
  else $error("gft_tx_pool: a message's cell count differs from its chain");

  a_reserve_free :
  assert property (@(posedge clk) disable iff (!rst_n) reserve_ok)
  else $error("gft_tx_pool: reservation takes a cell that is not free, or one cell twice");

  a_reclaim_listed :
  assert property (@(posedge clk) disable iff (!rst_n) reclaim_ok)
  else
    $error(
        "gft_tx_pool: reclaim of cell %0d for session %0d is not that session's oldest message",
        $sampled(reclaim_cell[0]),
        $sampled(reclaim_session)
    );

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) pool_all_ready |-> free_count_ok)
  else $error("gft_tx_pool: free count differs from the free cells");

  a_held_count :
  assert property (@(posedge clk) disable iff (!rst_n) pool_all_ready |-> held_ok)
  else $error("gft_tx_pool: a session count differs from the cells it holds");

  a_free_unique :
  assert property (@(posedge clk) disable iff (!rst_n) pool_all_ready |-> free_unique_ok)
  else $error("gft_tx_pool: a cell sits twice in the free structures, or a free cell in none");

  // A write lands only in a cell that its writer owns: the cell is reserved
  // or listed, and it was reserved under the tag that the write carries. A
  // write to any other cell would overwrite another order's data or set the
  // written mark of whichever order takes that cell next.
  a_write_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_buffer.valid |-> owner[write_buffer.cell_index[CELL_INDEX_W-1:0]] inside {
      OWNER_RESERVED, OWNER_LISTED}
      && (owner_generation[write_buffer.cell_index[CELL_INDEX_W-1:0]] == write_buffer.generation))
  else
    $error(
        "gft_tx_pool: write with tag %0d to cell %0d, which it does not own (state %0d, tag %0d)",
        write_buffer.generation,
        write_buffer.cell_index,
        owner[write_buffer.cell_index[CELL_INDEX_W-1:0]],
        owner_generation[write_buffer.cell_index[CELL_INDEX_W-1:0]]
    );

  // A tag comes back after 2^GFT_GENERATION_W reservations, at least one
  // cycle apart. A dropped write must come soon after its cell left its
  // order, well inside that, or it could meet its own tag on a new owner.
  localparam int unsigned LATE_WRITE_MAX = 8;

  int unsigned                    ended_at     [NUM_CELLS];
  int unsigned                    now;
  logic        [CELL_INDEX_W-1:0] late_cell;
  logic                           late_ending;

  assign late_cell = frame_pool_write.cell_index[CELL_INDEX_W-1:0];

  always_comb begin
    late_ending = 1'b0;
    for (int j = 0; j < GFT_MSG_CELLS; j++) begin
      if (tcptx_pool_req.release_valid && (j < int'(reservation_count))
          && (reservation_cell[j] == late_cell)) begin
        late_ending = 1'b1;
      end
      if (reclaim_push && (j < int'(reclaim_count)) && (reclaim_cell[j] == late_cell)) begin
        late_ending = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= 0;
      for (int c = 0; c < NUM_CELLS; c++) begin
        ended_at[c] <= 0;
      end
    end else begin
      now <= now + 1;
      for (int j = 0; j < GFT_MSG_CELLS; j++) begin
        if (tcptx_pool_req.release_valid && (j < int'(reservation_count))) begin
          ended_at[reservation_cell[j]] <= now;
        end
        if (reclaim_push && (j < int'(reclaim_count))) begin
          ended_at[reclaim_cell[j]] <= now;
        end
      end
    end
  end

  a_late_write_recent :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_pool_write.valid && !write_owned && !late_ending
      |-> now - ended_at[late_cell] <= LATE_WRITE_MAX)
  else
    $error(
        "gft_tx_pool: write to cell %0d dropped more than %0d cycles after the cell left its order",
        $sampled(late_cell),
        LATE_WRITE_MAX
    );

  // Last word of every committed message. A message whose last word never
  // reaches the pool is never reclaimed, so catch it here rather than as a
  // low free count at the end of a run. Reclaiming a removed session's
  // messages ends the wait too.
  localparam int unsigned UNWRITTEN_LIMIT = 20000;

  logic                           last_written [NUM_CELLS];
  logic                           last_awaited [NUM_CELLS];
  int unsigned                    awaited_since[NUM_CELLS];
  logic        [CELL_INDEX_W-1:0] commit_last;

  assign commit_last = tcptx_pool_req.commit.cells[2'((tcptx_pool_req.commit.length - 1'b1) >> 7)][CELL_INDEX_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CELLS; c++) begin
        last_written[c]  <= 1'b0;
        last_awaited[c]  <= 1'b0;
        awaited_since[c] <= 0;
      end
    end else begin
      if (tcptx_pool_req.reserve_valid) begin
        for (int j = 0; j < GFT_MSG_CELLS; j++) begin
          if (j < int'(tcptx_pool_req.reserve_count)) begin
            last_written[pool_tcptx_status.prefetch[j][CELL_INDEX_W-1:0]] <= 1'b0;
          end
        end
      end

      if (tcptx_pool_req.commit.valid && !last_written[commit_last]
          && !(write_buffer.valid && write_buffer.last
               && (write_buffer.cell_index[CELL_INDEX_W-1:0] == commit_last))) begin
        last_awaited[commit_last]  <= 1'b1;
        awaited_since[commit_last] <= now;
      end

      if (write_buffer.valid && write_buffer.last) begin
        last_written[write_buffer.cell_index[CELL_INDEX_W-1:0]] <= 1'b1;
        last_awaited[write_buffer.cell_index[CELL_INDEX_W-1:0]] <= 1'b0;
      end

      if (reclaim_push) begin
        for (int j = 0; j < GFT_MSG_CELLS; j++) begin
          if (j < int'(reclaim_count)) begin
            last_awaited[reclaim_cell[j]] <= 1'b0;
          end
        end
      end

      for (int c = 0; c < NUM_CELLS; c++) begin
        a_last_word_arrives :
        assert (!last_awaited[c] || (now - awaited_since[c] < UNWRITTEN_LIMIT))
        else
          $error(
              "gft_tx_pool: last word of the message ending in cell %0d missing %0d cycles after its commit",
              c,
              UNWRITTEN_LIMIT
          );
        if (last_awaited[c] && (now - awaited_since[c] >= UNWRITTEN_LIMIT)) begin
          last_awaited[c] <= 1'b0;
        end
      end
    end
  end

  c_late_write_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) frame_pool_write.valid && !write_owned);

  // Strategy port side
  a_reserve_available :
  assert property (@(posedge clk) disable iff (!rst_n)
      tcptx_pool_req.reserve_valid |-> (TXC_AVAIL_W'(tcptx_pool_req.reserve_count) <= pool_tcptx_status.ready)
          && (tcptx_pool_req.reserve_count != '0) && pool_all_ready)
  else
    $error(
        "gft_tx_pool: reservation of %0d cells with %0d ready",
        tcptx_pool_req.reserve_count,
        pool_tcptx_status.ready
    );

  a_head_taken_present :
  assert property (@(posedge clk) disable iff (!rst_n) take_head |-> !free_empty)
  else $error("gft_tx_pool: reservation reaches past an empty free list");

  a_prefetch_bound :
  assert property (@(posedge clk) disable iff (!rst_n) prefetch_count <= PREFETCH_COUNT_W'(TXC_PREFETCH_SLOTS))
  else $error("gft_tx_pool: prefetch queue holds %0d cells", prefetch_count);

  a_return_bound :
  assert property (@(posedge clk) disable iff (!rst_n) return_count <= RETURN_COUNT_W'(8))
  else $error("gft_tx_pool: return queue holds %0d cells", return_count);

  c_release_refills :
  cover property (@(posedge clk) disable iff (!rst_n)
      tcptx_pool_req.release_valid && tcptx_pool_req.reserve_valid);

  c_head_taken :
  cover property (@(posedge clk) disable iff (!rst_n) take_head);

  a_reserve_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      tcptx_pool_req.reserve_valid && reservation_valid
      |-> tcptx_pool_req.release_valid || tcptx_pool_req.commit.valid)
  else $error("gft_tx_pool: second reservation while one is open");

  a_end_needs_reservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      tcptx_pool_req.release_valid || tcptx_pool_req.commit.valid |-> reservation_valid)
  else $error("gft_tx_pool: commit or release without a reservation");

  a_commit_or_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(tcptx_pool_req.release_valid && tcptx_pool_req.commit.valid))
  else $error("gft_tx_pool: commit and release together");

  a_commit_cells :
  assert property (@(posedge clk) disable iff (!rst_n)
      tcptx_pool_req.commit.valid |-> tcptx_pool_req.commit.cells[0][CELL_INDEX_W-1:0] == reservation_cell[0])
  else $error("gft_tx_pool: committed cells differ from the reservation");

  // Arbiter and frame builder side
  logic lookup_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_open <= 1'b0;
    end else if (arb_pool_req.valid) begin
      lookup_open <= 1'b1;
    end else if (pool_arb_message.valid) begin
      lookup_open <= 1'b0;
    end
  end

  a_lookup_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      arb_pool_req.valid |-> !lookup_open || pool_arb_message.valid)
  else $error("gft_tx_pool: second lookup before the answer");

  a_answer_asked :
  assert property (@(posedge clk) disable iff (!rst_n) pool_arb_message.valid |-> lookup_open)
  else $error("gft_tx_pool: lookup answer without a lookup");

  a_answer_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      pool_arb_message.valid |-> !(pool_arb_message.present && pool_arb_message.hold))
  else $error("gft_tx_pool: lookup answer both present and held");

  // The last word of a message can follow the previous word at once, so two
  // writes in a row are legal. Three in a row are not.
  a_write_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) frame_pool_write.valid && $past(
      frame_pool_write.valid
  ) |=> !frame_pool_write.valid)
  else $error("gft_tx_pool: pool writes in three cycles in a row");

  a_no_traffic_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pool_all_ready |-> !tcptx_pool_req.reserve_valid && !frame_pool_write.valid && !pool_frame_read_ready)
  else $error("gft_tx_pool: traffic during the initialization sweep");

  // Read latency, from the first cycle a read is asked for to its data. A
  // retransmission starts with two lines in the frame builder, and each
  // later line must be back within about ten cycles of its request. A read
  // waits only behind writes, which come at most two in a row.
  localparam int unsigned READ_LATENCY_MAX = 3;

  int unsigned read_waited;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_waited <= 0;
    end else if (frame_pool_read.valid && !pool_frame_read_ready) begin
      read_waited <= read_waited + 1;
    end else begin
      read_waited <= 0;
    end
  end

  a_read_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      pool_all_ready && frame_pool_read.valid |-> read_waited < READ_LATENCY_MAX)
  else $error("gft_tx_pool: read waiting for %0d cycles", read_waited + 1);

  a_read_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_pool_read.valid && pool_frame_read_ready |=> pool_frame_read_valid)
  else $error("gft_tx_pool: read taken without its data in the next cycle");

  a_read_data_asked :
  assert property (@(posedge clk) disable iff (!rst_n)
      pool_frame_read_valid |-> $past(frame_pool_read.valid && pool_frame_read_ready))
  else $error("gft_tx_pool: read data without a read");

  c_read_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) frame_pool_read.valid && !pool_frame_read_ready);

endmodule

bind gft_tx_pool gft_tx_pool_checker #(
    .NUM_CELLS(NUM_CELLS)
) u_pool_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .pool_all_ready       (pool_all_ready),
    .pool_all_free_count  (pool_all_free_count),
    .init_active          (u_cells.init_active),
    .tcptx_pool_req       (tcptx_pool_req),
    .pool_tcptx_status    (pool_tcptx_status),
    .arb_pool_req         (arb_pool_req),
    .pool_arb_message     (pool_arb_message),
    .frame_pool_write     (frame_pool_write),
    .frame_pool_read      (frame_pool_read),
    .pool_frame_read_ready(pool_frame_read_ready),
    .pool_frame_read_valid(pool_frame_read_valid),
    .write_buffer         (u_cells.write_buffer),
    .write_owned          (u_cells.write_owned),
    .held                 (u_cells.held),
    .free_level           (u_cells.free_level),
    .prefetch_count       (u_cells.prefetch_count),
    .free_empty           (u_cells.free_empty),
    .take_head            (u_cells.take_head),
    .return_count         (u_cells.return_count),
    .reservation_valid    (u_cells.reservation_valid),
    .free_push            (u_cells.free_push),
    .free_push_cell       (u_cells.free_push_cell),
    .reclaim_push         (reclaim_push),
    .reclaim_count        (reclaim_count),
    .reclaim_cell         (reclaim_cell),
    .reservation_cell     (u_cells.reservation_cell),
    .reservation_count    (u_cells.reservation_count),
    .reservation_session  (u_cells.reservation_session),
    .reclaim_session      (reclaim_session),
    .free_pop             (u_cells.free_pop),
    .free_head            (u_cells.free_head),
    .prefetch             (u_cells.prefetch),
    .return_cell          (u_cells.return_cell),
    .lists_nonempty       (u_lists.nonempty),
    .lists_tail           (u_lists.tail),
    .lists_tail_last      (u_lists.tail_last)
);
