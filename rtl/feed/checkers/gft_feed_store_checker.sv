// Cell ownership, count and handshake assertions for gft_feed_store
module gft_feed_store_checker
  import gft_feed_pkg::*;
#(
    parameter  int unsigned CELLS   = GFT_FEED_CELLS,
    localparam int unsigned CELL_W  = $clog2(CELLS),
    localparam int unsigned ADDR_W  = CELL_W + 2,
    localparam int unsigned COUNT_W = GFT_FEED_COUNT_CELLS_W
) (
    input logic clk,
    input logic rst_n,

    input logic                                     init_done,
    input gft_feed_feed_cfg_t  [GFT_FEED_FEEDS-1:0] regs_store_feed_cfg,
    input logic                [GFT_FEED_LINES-1:0] parse_store_valid,
    input gft_feed_word_t      [GFT_FEED_LINES-1:0] parse_store_word,
    // The grant rule needs no line
    /* verilator lint_off UNUSEDSIGNAL */
    input gft_feed_alloc_req_t                      decide_store_alloc,
    /* verilator lint_on UNUSEDSIGNAL */
    input gft_feed_alloc_t                          store_decide_alloc,
    input gft_feed_stored_t    [GFT_FEED_LINES-1:0] store_decide_stored,
    input gft_feed_chain_t                          decide_store_chain,
    input gft_feed_read_t                           out_store_read,
    input logic                                     store_out_read_ready,
    input logic                                     store_out_valid,
    input gft_feed_word_t                           store_out_word,
    input logic                                     out_store_ready,
    input logic                                     out_store_drop,

    input logic [       COUNT_W-1:0]              available,
    input logic [GFT_FEED_FEEDS-1:0][COUNT_W-1:0] feed_cells,
    input logic [       COUNT_W-1:0]              free_count,
    input logic [GFT_FEED_LINES-1:0][COUNT_W-1:0] writer_reserved,
    input logic [GFT_FEED_LINES-1:0]              writer_active,

    input logic            [GFT_FEED_LINES-1:0]             writer_request,
    input logic            [GFT_FEED_LINES-1:0]             writer_grant,
    input logic            [GFT_FEED_LINES-1:0]             writer_write,
    input logic                                             reader_request,
    input logic                                             reader_grant,
    input logic                                             ram_enable,
    input logic                                             ram_write_enable,
    input logic            [        ADDR_W-1:0]             ram_addr,
    input logic            [GFT_FEED_LINES-1:0]             writer_pop,
    input logic            [GFT_FEED_LINES-1:0][CELL_W-1:0] pop_cell,
    input gft_feed_chain_t                                  read_free,
    input gft_feed_chain_t [GFT_FEED_LINES-1:0]             writer_free,
    input logic            [         CELLS-1:0][CELL_W-1:0] link,

    input logic [        CELL_W-1:0]                              list_head,
    input logic [        CELL_W-1:0]                              list_tail,
    input logic [GFT_FEED_LINES-1:0]                              grant_push,
    input logic [GFT_FEED_LINES-1:0][             GFT_FEED_W-1:0] writer_feed_now,
    input logic [GFT_FEED_LINES-1:0]                              release_valid,
    input logic [GFT_FEED_LINES-1:0][             GFT_FEED_W-1:0] release_feed,
    input logic [GFT_FEED_LINES-1:0][GFT_FEED_PACKET_CELLS_W-1:0] release_cells
);

  localparam int unsigned RESERVE = GFT_FEED_PACKET_CELLS_MAX;
  localparam int unsigned SOURCES = 4;

  // Counts
  int unsigned held_total;

  always_comb begin
    held_total = 0;
    for (int f = 0; f < GFT_FEED_FEEDS; f++) begin
      held_total += int'(feed_cells[f]);
    end
  end

  a_conservation :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |-> int'(available) + held_total == CELLS)
  else
    $error(
        "gft_feed_store: %0d available and %0d held or reserved, not %0d",
        available,
        held_total,
        CELLS
    );

  a_free_list_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done |-> int'(free_count) == int'(available) + int'(writer_reserved[0]) + int'(writer_reserved[1]))
  else
    $error(
        "gft_feed_store: free list of %0d cells, %0d available and %0d + %0d reserved",
        free_count,
        available,
        writer_reserved[0],
        writer_reserved[1]
    );

  a_pop_in_list :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(writer_pop[0]) + int'(writer_pop[1]) <= int'(free_count))
  else $error("gft_feed_store: pop from a free list of %0d cells", free_count);

  // Grant rule, taken on the counts of the request cycle
  logic quota_ok;
  logic floor_ok;
  logic quota_ok_q;
  logic floor_ok_q;
  logic request_q;

  assign quota_ok = int'(feed_cells[decide_store_alloc.feed]) + int'(decide_store_alloc.cells)
      <= int'(regs_store_feed_cfg[decide_store_alloc.feed].quota);
  assign floor_ok = int'(available) >= int'(decide_store_alloc.cells)
      + (decide_store_alloc.covers_expected ? 0 : int'(RESERVE));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quota_ok_q <= 1'b0;
      floor_ok_q <= 1'b0;
      request_q  <= 1'b0;
    end else begin
      quota_ok_q <= quota_ok;
      floor_ok_q <= floor_ok && init_done;
      request_q  <= decide_store_alloc.valid;
    end
  end

  a_answer_once :
  assert property (@(posedge clk) disable iff (!rst_n) store_decide_alloc.valid == request_q)
  else $error("gft_feed_store: grant answer not exactly one cycle after its request");

  a_grant_quota :
  assert property (@(posedge clk) disable iff (!rst_n) store_decide_alloc.grant |-> quota_ok_q && floor_ok_q)
  else $error("gft_feed_store: grant beyond the quota or into the reserve");

  a_grant_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_decide_alloc.grant |-> !store_decide_alloc.refuse_quota && !store_decide_alloc.refuse_full)
  else $error("gft_feed_store: answer both grants and refuses");

  // Handshakes
  a_read_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_store_read.valid && !store_out_read_ready |=> out_store_read.valid && $stable(
      out_store_read
  ))
  else $error("gft_feed_store: chain read request dropped or changed before it was taken");

  a_word_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_out_valid && !out_store_ready |=> out_store_drop || (store_out_valid && $stable(
      store_out_word
  )))
  else $error("gft_feed_store: output word dropped or changed before it was taken");

  a_nothing_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done |-> !store_out_read_ready && !store_decide_alloc.grant && (parse_store_valid == '0))
  else $error("gft_feed_store: transfer before the sweep ends");

  for (genvar line = 0; line < GFT_FEED_LINES; line++) begin : g_line
    a_sop_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        parse_store_valid[line] |-> parse_store_word[line].sop != writer_active[line])
    else $error("gft_feed_store: line %0d word breaks the sop and eop order", line);

    a_stored_line :
    assert property (@(posedge clk) disable iff (!rst_n)
        store_decide_stored[line].valid |-> store_decide_stored[line].line == line[0])
    else $error("gft_feed_store: stored pulse of line %0d names the other line", line);
  end

  // RAM slots
  a_slot_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({writer_grant, reader_grant}))
  else $error("gft_feed_store: two owners of one RAM slot");

  a_slot_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((writer_grant & ~writer_request) == '0) && (!reader_grant || reader_request))
  else $error("gft_feed_store: slot granted with no request");

  a_write_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_enable && ram_write_enable |-> (writer_grant & writer_write) != '0)
  else $error("gft_feed_store: RAM write outside a writer slot");

  // Cell ownership followed from pops and joins. A join walks its chain
  // through the store's own links before this edge writes them.
  logic            [  CELLS-1:0]                 cell_free;
  logic            [  CELLS-1:0][GFT_FEED_W-1:0] cell_feed;
  logic            [CELLS*4-1:0]                 word_written;
  int unsigned                                   free_model;
  gft_feed_chain_t [SOURCES-1:0]                 joins;

  always_comb begin
    joins[0] = decide_store_chain;
    joins[0].valid = decide_store_chain.valid && init_done && (decide_store_chain.op == GFT_FEED_CHAIN_FREE);
    joins[1] = read_free;
    joins[2] = writer_free[0];
    joins[3] = writer_free[1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_free  <= '0;
      free_model <= 0;
    end else if (!init_done) begin
      cell_free  <= '1;
      free_model <= CELLS;
    end else begin
      int unsigned change;
      change = free_model;
      for (int line = 0; line < GFT_FEED_LINES; line++) begin
        if (writer_pop[line]) begin
          a_pop_free :
          assert (cell_free[pop_cell[line]])
          else
            $error(
                "gft_feed_store: line %0d takes cell %0d, which is not free", line, pop_cell[line]
            );
          cell_free[pop_cell[line]] <= 1'b0;
          change -= 1;
        end
      end
      if (writer_pop == '1) begin
        a_pop_distinct :
        assert (pop_cell[0] != pop_cell[1])
        else $error("gft_feed_store: both lines take cell %0d", pop_cell[0]);
      end
      for (int k = 0; k < SOURCES; k++) begin
        if (joins[k].valid) begin
          logic        [CELL_W-1:0] walk_at;
          int unsigned              walked;
          logic                     reached;
          walk_at = joins[k].first_cell[CELL_W-1:0];
          walked  = 0;
          reached = 1'b0;
          for (int step = 0; step < CELLS; step++) begin
            if (!reached && (walked < int'(joins[k].cells))) begin
              a_join_held :
              assert (!cell_free[walk_at])
              else
                $error(
                    "gft_feed_store: cell %0d joins the free list twice (source %0d)", walk_at, k
                );
              a_join_feed :
              assert (cell_feed[walk_at] == joins[k].feed)
              else
                $error(
                    "gft_feed_store: cell %0d of feed %0d joins the free list for feed %0d",
                    walk_at,
                    cell_feed[walk_at],
                    joins[k].feed
                );
              cell_free[walk_at] <= 1'b1;
              walked += 1;
              reached = walk_at == joins[k].last_cell[CELL_W-1:0];
              walk_at = link[walk_at];
            end
          end
          a_join_length :
          assert (reached && (walked == int'(joins[k].cells)))
          else
            $error(
                "gft_feed_store: chain %0d..%0d from source %0d is not %0d cells long",
                joins[k].first_cell,
                joins[k].last_cell,
                k,
                joins[k].cells
            );
          change += int'(joins[k].cells);
        end
      end
      free_model <= change;
    end
  end

  a_free_model :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |-> free_model == int'(free_count))
  else
    $error("gft_feed_store: free list holds %0d cells, %0d were put there", free_count, free_model);

  a_link_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done && decide_store_chain.valid && (decide_store_chain.op == GFT_FEED_CHAIN_LINK)
      |-> !cell_free[decide_store_chain.first_cell[CELL_W-1:0]]
      && !cell_free[decide_store_chain.last_cell[CELL_W-1:0]])
  else $error("gft_feed_store: LINK on a free cell");

  // Words written since their walk_at was last taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_written <= '0;
    end else begin
      for (int line = 0; line < GFT_FEED_LINES; line++) begin
        if (writer_pop[line]) begin
          word_written[pop_cell[line]*4+:4] <= '0;
        end
      end
      if (ram_enable && ram_write_enable) begin
        word_written[ram_addr] <= 1'b1;
      end
    end
  end

  a_read_written :
  assert property (@(posedge clk) disable iff (!rst_n) reader_grant |-> word_written[ram_addr])
  else $error("gft_feed_store: reader reads RAM word %0d, which its packet never wrote", ram_addr);

  // Free list against the model: from the head, the list runs through
  // exactly the free cells once each and ends at its tail
  logic free_list_ok;

  always_comb begin
    logic        [ CELLS-1:0] seen;
    logic        [CELL_W-1:0] walk_at;
    int unsigned              free_cells;
    seen = '0;
    walk_at = list_head;
    free_list_ok = 1'b1;
    for (int step = 0; step < CELLS; step++) begin
      if (step < int'(free_count)) begin
        free_list_ok &= cell_free[walk_at] && !seen[walk_at];
        if (step + 1 == int'(free_count)) begin
          free_list_ok &= walk_at == list_tail;
        end
        seen[walk_at] = 1'b1;
        walk_at = link[walk_at];
      end
    end
    free_cells = 0;
    for (int c = 0; c < CELLS; c++) begin
      free_cells += int'(cell_free[c]);
    end
    free_list_ok &= free_cells == int'(free_count);
  end

  a_free_list :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |-> free_list_ok)
  else
    $error(
        "gft_feed_store: free list of %0d cells does not run through the free cells", free_count
    );

  a_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!writer_pop[0] || (pop_cell[0] == list_head))
      && (!writer_pop[1] || (pop_cell[1] == (writer_pop[0] ? link[list_head] : list_head))))
  else $error("gft_feed_store: a writer takes a cell other than the free list head");

  // A good packet's stored pulse names a whole chain outside the free list
  logic [GFT_FEED_LINES-1:0] stored_chain_ok;

  always_comb begin
    for (int line = 0; line < GFT_FEED_LINES; line++) begin
      logic        [CELL_W-1:0] walk_at;
      int unsigned              walked;
      logic                     reached;
      walk_at = store_decide_stored[line].head[CELL_W-1:0];
      walked = 0;
      reached = 1'b0;
      stored_chain_ok[line] = 1'b1;
      for (int step = 0; step < CELLS; step++) begin
        if (!reached && (walked < int'(store_decide_stored[line].cells))) begin
          stored_chain_ok[line] &= !cell_free[walk_at];
          walked += 1;
          reached = walk_at == store_decide_stored[line].tail[CELL_W-1:0];
          walk_at = link[walk_at];
        end
      end
      stored_chain_ok[line] &= reached && (walked == int'(store_decide_stored[line].cells));
    end
  end

  for (genvar line = 0; line < GFT_FEED_LINES; line++) begin : g_stored
    a_stored_chain :
    assert property (@(posedge clk) disable iff (!rst_n)
        store_decide_stored[line].valid && store_decide_stored[line].good |-> stored_chain_ok[line])
    else
      $error(
          "gft_feed_store: line %0d stored chain %0d..%0d is not %0d held cells",
          line,
          store_decide_stored[line].head,
          store_decide_stored[line].tail,
          store_decide_stored[line].cells
      );
  end

  // Per-feed counts against the model: cells taken and not yet freed, and
  // cells granted and not yet taken or given back
  int unsigned feed_owned   [GFT_FEED_FEEDS];
  int unsigned feed_reserved[GFT_FEED_FEEDS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < GFT_FEED_FEEDS; f++) begin
        feed_owned[f]    <= 0;
        feed_reserved[f] <= 0;
      end
    end else begin
      for (int f = 0; f < GFT_FEED_FEEDS; f++) begin
        int unsigned owned;
        int unsigned reserved;
        owned = feed_owned[f];
        reserved = feed_reserved[f];
        for (int line = 0; line < GFT_FEED_LINES; line++) begin
          if (grant_push[line] && (decide_store_alloc.feed == GFT_FEED_W'(f))) begin
            reserved += int'(decide_store_alloc.cells);
          end
          if (writer_pop[line] && (writer_feed_now[line] == GFT_FEED_W'(f))) begin
            owned += 1;
            reserved -= 1;
          end
          if (release_valid[line] && (release_feed[line] == GFT_FEED_W'(f))) begin
            reserved -= int'(release_cells[line]) - (writer_free[line].valid ? int'(writer_free[line].cells) : 0);
          end
        end
        for (int k = 0; k < SOURCES; k++) begin
          if (joins[k].valid && (joins[k].feed == GFT_FEED_W'(f))) begin
            owned -= int'(joins[k].cells);
          end
        end
        feed_owned[f] <= owned;
        feed_reserved[f] <= reserved;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int line = 0; line < GFT_FEED_LINES; line++) begin
      if (writer_pop[line]) begin
        cell_feed[pop_cell[line]] <= writer_feed_now[line];
      end
    end
  end

  for (genvar f = 0; f < GFT_FEED_FEEDS; f++) begin : g_feed
    a_feed_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        init_done |-> int'(feed_cells[f]) == feed_owned[f] + feed_reserved[f])
    else
      $error(
          "gft_feed_store: feed %0d counts %0d cells, %0d taken and %0d reserved",
          f,
          feed_cells[f],
          feed_owned[f],
          feed_reserved[f]
      );
  end

  // Meetings the tests should reach
  logic [SOURCES-1:0] join_valid;

  always_comb begin
    for (int k = 0; k < SOURCES; k++) begin
      join_valid[k] = joins[k].valid;
    end
  end

  c_free_and_read_join :
  cover property (@(posedge clk) disable iff (!rst_n) join_valid[0] && join_valid[1]);
  c_writer_and_other_join :
  cover property (@(posedge clk) disable iff (!rst_n) (join_valid[2] || join_valid[3]) && (join_valid[1:0] != '0));
  c_both_pop :
  cover property (@(posedge clk) disable iff (!rst_n) writer_pop == '1);
  c_list_empty :
  cover property (@(posedge clk) disable iff (!rst_n) init_done && (free_count == '0));
  c_spare_to_writer :
  cover property (@(posedge clk) disable iff (!rst_n) writer_grant != '0 && reader_request);

endmodule

bind gft_feed_store gft_feed_store_checker #(
    .CELLS(CELLS)
) u_gft_feed_store_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .init_done           (init_done),
    .regs_store_feed_cfg (regs_store_feed_cfg),
    .parse_store_valid   (parse_store_valid),
    .parse_store_word    (parse_store_word),
    .decide_store_alloc  (decide_store_alloc),
    .store_decide_alloc  (store_decide_alloc),
    .store_decide_stored (store_decide_stored),
    .decide_store_chain  (decide_store_chain),
    .out_store_read      (out_store_read),
    .store_out_read_ready(store_out_read_ready),
    .store_out_valid     (store_out_valid),
    .store_out_word      (store_out_word),
    .out_store_ready     (out_store_ready),
    .out_store_drop      (out_store_drop),
    .available           (store_regs_free_cells),
    .feed_cells          (store_regs_feed_cells),
    .free_count          (free_count),
    .writer_reserved     (writer_reserved),
    .writer_active       (writer_active),
    .writer_request      (writer_request),
    .writer_grant        (writer_grant),
    .writer_write        (writer_write),
    .reader_request      (reader_request),
    .reader_grant        (reader_grant),
    .ram_enable          (u_ram.ram_enable),
    .ram_write_enable    (u_ram.ram_write_enable),
    .ram_addr            (u_ram.ram_addr),
    .writer_pop          (writer_pop),
    .pop_cell            (pop_cell),
    .read_free           (read_free),
    .writer_free         (writer_free),
    .link                ({
        u_list.g_bank[3].u_bank.link,
        u_list.g_bank[2].u_bank.link,
        u_list.g_bank[1].u_bank.link,
        u_list.g_bank[0].u_bank.link
    }),
    .list_head           (u_list.u_control.head),
    .list_tail           (u_list.u_control.tail),
    .grant_push          (grant_push),
    .writer_feed_now     ({g_writer[1].u_writer.feed_now, g_writer[0].u_writer.feed_now}),
    .release_valid       (release_valid),
    .release_feed        (release_feed),
    .release_cells       (release_cells)
);
