// Per-session message lists of the retransmit pool. One read of the message
// and link tables is in flight at a time: either a lookup for the arbiter of
// a session's head or of its cut message, or a reclaimer probe of one
// session's head. The table words are registered before the decision, which
// takes a cycle of its own. The reclaimer takes sessions round-robin and pops
// a head that snd_una covers completely, that is fully written and that no
// retransmission holds. A committed order cut on the wire is kept as its
// session's cut message until a retransmission of it ends on the wire.
module gft_tx_pool_lists
  import gft_pkg::*;
  import gft_txc_pkg::*;
#(
    parameter int unsigned NUM_CELLS = GFT_POOL_CELLS,
    localparam int unsigned CELL_INDEX_W = $clog2(NUM_CELLS)
) (
    input logic clk,
    input logic rst_n,

    input gft_session_op_t sess_pool_op,
    input logic [31:0] tcprx_pool_snd_una[GFT_SESSIONS],

    input gft_commit_t                    commit,
    input logic                           reserve_valid,
    input logic        [ TXC_COUNT_W-1:0] reserve_count,
    input logic        [CELL_INDEX_W-1:0] reserve_cells[GFT_MSG_CELLS],
    input logic                           written_valid,
    input logic        [CELL_INDEX_W-1:0] written_cell,

    input  arb_pool_t arb_pool_req,
    output pool_arb_t pool_arb_message,

    // The ACK fields of a frame end are not used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input gft_frame_end_t frame_pool_frame_end,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic                     return_room,
    output logic                     reclaim_push,
    output logic [GFT_SESSION_W-1:0] reclaim_session,
    output logic [  TXC_COUNT_W-1:0] reclaim_count,
    output logic [ CELL_INDEX_W-1:0] reclaim_cell   [GFT_MSG_CELLS],
    output logic [ GFT_SESSIONS-1:0] list_busy
);

  localparam int unsigned MESSAGE_W = $bits(txc_message_t);

  typedef logic [CELL_INDEX_W-1:0] cell_index_t;

  // List heads and tails
  cell_index_t                    head             [GFT_SESSIONS];
  cell_index_t                    tail             [GFT_SESSIONS];
  cell_index_t                    tail_last        [GFT_SESSIONS];
  logic        [GFT_SESSIONS-1:0] nonempty;
  logic        [GFT_SESSIONS-1:0] lock;
  cell_index_t                    lock_cell        [GFT_SESSIONS];
  logic        [GFT_SESSIONS-1:0] cut;
  cell_index_t                    cut_cell         [GFT_SESSIONS];
  logic        [GFT_SESSIONS-1:0] remove_pending;
  logic        [   NUM_CELLS-1:0] written;

  // Commit
  cell_index_t                    commit_first;
  cell_index_t                    commit_last;
  logic        [             1:0] commit_last_slot;

  assign commit_first = commit.cells[0][CELL_INDEX_W-1:0];
  assign commit_last_slot = 2'((commit.length - 1'b1) >> 7);
  assign commit_last = commit.cells[commit_last_slot][CELL_INDEX_W-1:0];

  // Tables
  txc_message_t                 commit_message;
  logic         [MESSAGE_W-1:0] message_read_data;
  logic                         table_read;
  cell_index_t                  table_read_cell;
  cell_index_t                  link_read_data;
  logic                         link_write;

  always_comb begin
    commit_message = '0;
    commit_message.seq = commit.seq;
    commit_message.length = commit.length;
    commit_message.payload_sum = commit.payload_sum;
    commit_message.start_lane4 = commit.start_lane4;
    commit_message.cells = commit.cells;
  end

  assign link_write = commit.valid && nonempty[commit.session];

  gft_ram_1r1w #(
      .WIDTH(MESSAGE_W),
      .DEPTH(NUM_CELLS)
  ) u_message_table (
      .clk    (clk),
      .rd_en  (table_read),
      .rd_addr(table_read_cell),
      .rd_data(message_read_data),
      .wr_en  (commit.valid),
      .wr_addr(commit_first),
      .wr_data(commit_message)
  );

  gft_ram_1r1w #(
      .WIDTH(CELL_INDEX_W),
      .DEPTH(NUM_CELLS)
  ) u_link_table (
      .clk    (clk),
      .rd_en  (table_read),
      .rd_addr(table_read_cell),
      .rd_data(link_read_data),
      .wr_en  (link_write),
      .wr_addr(tail[commit.session]),
      .wr_data(commit_first)
  );

  // Lookup request
  logic                     lookup_valid;
  logic [GFT_SESSION_W-1:0] lookup_session;
  logic                     lookup_lock;
  logic                     lookup_reissue;
  logic                     lookup_cut;
  logic                     lookup_issue;
  logic                     lookup_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid <= 1'b0;
      lookup_session <= '0;
      lookup_lock <= 1'b0;
      lookup_reissue <= 1'b0;
      lookup_cut <= 1'b0;
    end else if (arb_pool_req.valid) begin
      lookup_valid <= 1'b1;
      lookup_session <= arb_pool_req.session;
      lookup_lock <= arb_pool_req.lock;
      lookup_reissue <= arb_pool_req.reissue;
      lookup_cut <= arb_pool_req.cut;
    end else if (lookup_issue || lookup_empty) begin
      lookup_valid <= 1'b0;
    end
  end

  // Reclaimer pick, round-robin from the pointer
  logic [ GFT_SESSIONS-1:0] reclaim_candidates;
  logic [ GFT_SESSIONS-1:0] candidates_above;
  logic [GFT_SESSION_W-1:0] reclaim_pointer;
  logic                     reclaim_any;
  logic [GFT_SESSION_W-1:0] reclaim_pick;

  // A locked session is never probed, so the head a retransmission holds
  // stays in its list until that frame ends.
  assign reclaim_candidates = nonempty & ~lock;
  assign reclaim_any = |reclaim_candidates;

  always_comb begin
    for (int s = 0; s < GFT_SESSIONS; s++) begin
      candidates_above[s] = reclaim_candidates[s] && (s >= int'(reclaim_pointer));
    end
  end

  always_comb begin
    reclaim_pick = '0;
    if (|candidates_above) begin
      for (int s = GFT_SESSIONS - 1; s >= 0; s--) begin
        if (candidates_above[s]) begin
          reclaim_pick = GFT_SESSION_W'(s);
        end
      end
    end else begin
      for (int s = GFT_SESSIONS - 1; s >= 0; s--) begin
        if (reclaim_candidates[s]) begin
          reclaim_pick = GFT_SESSION_W'(s);
        end
      end
    end
  end

  // Table operation in flight
  logic                            op_valid;
  logic                            op_lookup;
  logic                            op_lock;
  logic                            op_reissue;
  logic                            op_cut;
  logic        [GFT_SESSION_W-1:0] op_session;
  cell_index_t                     op_cell;
  logic                            bypass_valid;
  cell_index_t                     bypass_cell;
  logic                            issue;
  logic        [GFT_SESSION_W-1:0] issue_session;

  logic                            decide_valid;
  logic                            decide_lookup;
  logic                            decide_lock;
  logic                            decide_reissue;
  logic                            decide_cut;
  logic        [GFT_SESSION_W-1:0] decide_session;
  cell_index_t                     decide_cell;
  logic                            table_idle;

  assign table_idle = !op_valid && !decide_valid;
  // A cut lookup whose message has gone is answered at once, as for an
  // empty list.
  logic lookup_found;

  assign lookup_found = nonempty[lookup_session] && (!lookup_cut || cut[lookup_session]);
  assign lookup_empty = table_idle && lookup_valid && !lookup_found;
  assign lookup_issue = table_idle && lookup_valid && lookup_found;
  assign issue = lookup_issue || (table_idle && !lookup_valid && reclaim_any);
  assign issue_session = lookup_valid ? lookup_session : reclaim_pick;
  assign table_read = issue;
  assign table_read_cell = lookup_valid && lookup_cut ? cut_cell[issue_session] : head[issue_session];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid <= 1'b0;
      op_lookup <= 1'b0;
      op_lock <= 1'b0;
      op_reissue <= 1'b0;
      op_cut <= 1'b0;
      op_session <= '0;
      op_cell <= '0;
      bypass_valid <= 1'b0;
      bypass_cell <= '0;
    end else begin
      op_valid <= issue;
      if (issue) begin
        op_lookup <= lookup_issue;
        op_lock <= lookup_lock;
        op_reissue <= lookup_reissue;
        op_cut <= lookup_issue && lookup_cut;
        op_session <= issue_session;
        op_cell <= table_read_cell;
        // The link table returns the old word when it is written in the
        // cycle of the read, so keep the new next pointer aside.
        bypass_valid <= link_write && (tail[commit.session] == table_read_cell);
        bypass_cell <= commit_first;
      end
    end
  end

  // Table words, registered. A commit in the cycle after the read links the
  // tail that the read just passed, so its new next pointer is kept too.
  txc_message_t record;
  cell_index_t  next_cell;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_valid   <= 1'b0;
      decide_lookup  <= 1'b0;
      decide_lock    <= 1'b0;
      decide_reissue <= 1'b0;
      decide_cut     <= 1'b0;
      decide_session <= '0;
      decide_cell    <= '0;
      record         <= '0;
      next_cell      <= '0;
    end else begin
      decide_valid <= op_valid;
      if (op_valid) begin
        decide_lookup  <= op_lookup;
        decide_lock    <= op_lock;
        decide_reissue <= op_reissue;
        decide_cut     <= op_cut;
        decide_session <= op_session;
        decide_cell    <= op_cell;
        record         <= txc_message_t'(message_read_data);
        if (link_write && (tail[commit.session] == op_cell)) begin
          next_cell <= commit_first;
        end else begin
          next_cell <= bypass_valid ? bypass_cell : link_read_data;
        end
      end
    end
  end

  // Head decision
  logic         [31:0] record_end;
  logic                covered;
  logic                eligible;
  logic         [ 1:0] record_last_slot;
  logic                locked;
  logic                same_head;
  logic                cut_here;
  logic                force_free;
  logic                pop;
  logic                pop_last;
  logic                respond_present;
  logic                respond_hold;

  assign record_end = record.seq + 32'(record.length);
  assign covered = gft_seq_ge(tcprx_pool_snd_una[decide_session], record_end);
  assign record_last_slot = 2'((record.length - 1'b1) >> 7);
  assign eligible = written[record.cells[record_last_slot][CELL_INDEX_W-1:0]];
  assign locked = lock[decide_session];
  assign same_head = (lock_cell[decide_session] == decide_cell);
  assign cut_here = cut[decide_session] && (cut_cell[decide_session] == decide_cell);
  assign force_free = remove_pending[decide_session];

  assign pop = decide_valid && !decide_lookup && return_room && ((covered && eligible) || force_free);
  assign pop_last = pop && (tail[decide_session] == decide_cell);

  always_comb begin
    respond_present = 1'b0;
    respond_hold = 1'b0;
    if (locked) begin
      respond_hold = 1'b1;
    end else if (decide_cut && (covered || !cut_here)) begin
      respond_hold = 1'b0;
    end else if (!decide_cut && decide_reissue && (covered || !same_head)) begin
      respond_hold = 1'b0;
    end else if (covered || !eligible) begin
      respond_hold = 1'b1;
    end else begin
      respond_present = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_arb_message <= '0;
    end else begin
      pool_arb_message.valid <= lookup_empty || (decide_valid && decide_lookup);
      pool_arb_message.present <= !lookup_empty && respond_present;
      pool_arb_message.hold <= !lookup_empty && respond_hold;
      if (decide_valid && decide_lookup) begin
        pool_arb_message.message <= record;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reclaim_pointer <= '0;
    end else if (decide_valid && !decide_lookup && !pop) begin
      reclaim_pointer <= decide_session + 1'b1;
    end
  end

  // Reclaimed message to the return queue
  assign reclaim_push = pop;
  assign reclaim_session = decide_session;
  assign reclaim_count = TXC_COUNT_W'(record_last_slot) + 1'b1;

  always_comb begin
    for (int j = 0; j < GFT_MSG_CELLS; j++) begin
      reclaim_cell[j] = record.cells[j][CELL_INDEX_W-1:0];
    end
  end

  // List state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonempty <= '0;
      for (int s = 0; s < GFT_SESSIONS; s++) begin
        head[s] <= '0;
        tail[s] <= '0;
        tail_last[s] <= '0;
      end
    end else begin
      for (int s = 0; s < GFT_SESSIONS; s++) begin
        logic commit_here;
        logic pop_here;
        commit_here = commit.valid && (commit.session == GFT_SESSION_W'(s));
        pop_here = pop && (decide_session == GFT_SESSION_W'(s));
        if (pop_here && !pop_last) begin
          head[s] <= next_cell;
        end
        if (commit_here) begin
          tail[s] <= commit_first;
          tail_last[s] <= commit_last;
          nonempty[s] <= 1'b1;
          if (!nonempty[s] || (pop_here && pop_last)) begin
            head[s] <= commit_first;
          end
        end else if (pop_here && pop_last) begin
          nonempty[s] <= 1'b0;
        end
      end
    end
  end

  // Retransmission locks, cut messages and removal
  logic retrans_end;
  logic retrans_sent;
  logic order_cut;

  assign retrans_end = frame_pool_frame_end.valid && (frame_pool_frame_end.kind == GFT_FRAME_RETRANS);
  assign retrans_sent = retrans_end && !frame_pool_frame_end.errored && !frame_pool_frame_end.flushed;
  assign order_cut = frame_pool_frame_end.valid && (frame_pool_frame_end.kind == GFT_FRAME_ORDER)
                  && frame_pool_frame_end.errored && !frame_pool_frame_end.flushed
                  && frame_pool_frame_end.committed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock <= '0;
      cut <= '0;
      remove_pending <= '0;
      for (int s = 0; s < GFT_SESSIONS; s++) begin
        lock_cell[s] <= '0;
        cut_cell[s] <= '0;
      end
    end else begin
      for (int s = 0; s < GFT_SESSIONS; s++) begin
        logic ended_here;
        logic cut_gone;
        ended_here = frame_pool_frame_end.session == GFT_SESSION_W'(s);

        // A second cut of the session while one waits is left to the usual
        // retransmission rules, so only the older one is kept. Any
        // retransmission of the cut message that ends whole clears it.
        cut_gone = (retrans_sent && ended_here && lock[s] && (lock_cell[s] == cut_cell[s]))
                || (pop && (decide_session == GFT_SESSION_W'(s)) && (decide_cell == cut_cell[s]))
                || (remove_pending[s] && !nonempty[s]);
        if (order_cut && ended_here && (!cut[s] || cut_gone)) begin
          cut[s] <= 1'b1;
          cut_cell[s] <= frame_pool_frame_end.first_cell[CELL_INDEX_W-1:0];
        end else if (cut_gone) begin
          cut[s] <= 1'b0;
        end

        if (decide_valid && decide_lookup && decide_lock && respond_present
            && (decide_session == GFT_SESSION_W'(s))) begin
          lock[s] <= 1'b1;
          lock_cell[s] <= decide_cell;
        end else if (frame_pool_frame_end.valid && (frame_pool_frame_end.kind == GFT_FRAME_RETRANS)
            && (frame_pool_frame_end.session == GFT_SESSION_W'(s))) begin
          lock[s] <= 1'b0;
        end else if (arb_pool_req.unlock && (arb_pool_req.session == GFT_SESSION_W'(s))) begin
          lock[s] <= 1'b0;
        end
        if (sess_pool_op.valid && (sess_pool_op.cmd == GFT_CMD_REMOVE)
            && (sess_pool_op.session == GFT_SESSION_W'(s))) begin
          remove_pending[s] <= 1'b1;
        end else if (!nonempty[s]) begin
          remove_pending[s] <= 1'b0;
        end
      end
    end
  end

  // Last word written per cell
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
    end else begin
      for (int c = 0; c < NUM_CELLS; c++) begin
        logic reserved_here;
        reserved_here = 1'b0;
        for (int j = 0; j < GFT_MSG_CELLS; j++) begin
          if (reserve_valid && (j < int'(reserve_count)) && (reserve_cells[j] == cell_index_t'(c))) begin
            reserved_here = 1'b1;
          end
        end
        if (written_valid && (written_cell == cell_index_t'(c))) begin
          written[c] <= 1'b1;
        end else if (reserved_here) begin
          written[c] <= 1'b0;
        end
      end
    end
  end

  // Busy per session
  always_comb begin
    for (int s = 0; s < GFT_SESSIONS; s++) begin
      list_busy[s] = lock[s] || remove_pending[s]
          || (op_valid && (op_session == GFT_SESSION_W'(s)))
          || (decide_valid && (decide_session == GFT_SESSION_W'(s)))
          || (nonempty[s] && !written[tail_last[s]]);
    end
  end

endmodule
