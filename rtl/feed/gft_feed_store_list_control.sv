// Free list of the packet store: its head, tail and count, the writers' pops,
// the initialization sweep and the joins. The links themselves sit in the
// banks beside it, which answer the reads of the head's link and the next
// one in the same cycle. Up to four chains join the free list at once, in a
// fixed order, each linked behind the one before.
module gft_feed_store_list_control
  import gft_feed_pkg::*;
#(
    parameter  int unsigned CELLS   = GFT_FEED_CELLS,
    parameter  int unsigned BANKS   = 4,
    localparam int unsigned CELL_W  = $clog2(CELLS),
    localparam int unsigned COUNT_W = GFT_FEED_COUNT_CELLS_W,
    localparam int unsigned WRITES  = 5
) (
    input logic clk,
    input logic rst_n,

    output logic               init_done,
    output logic [COUNT_W-1:0] free_count,

    // Writer A takes the head and writer B the cell after it when both pop
    input  logic [GFT_FEED_LINES-1:0]             pop,
    output logic [GFT_FEED_LINES-1:0][CELL_W-1:0] pop_cell,

    // The list needs no feed, and no cell bits above CELL_W
    /* verilator lint_off UNUSEDSIGNAL */
    input gft_feed_chain_t                      decide_chain,
    input gft_feed_chain_t                      read_free,
    input gft_feed_chain_t [GFT_FEED_LINES-1:0] writer_free,
    /* verilator lint_on UNUSEDSIGNAL */

    // Links of the head and of the cell after it, one answer per bank
    output logic [ CELL_W-1:0]             head,
    output logic [ CELL_W-1:0]             second,
    input  logic [  BANKS-1:0][CELL_W-1:0] head_link,
    input  logic [  BANKS-1:0][CELL_W-1:0] second_link,

    // LINK, the joins in list order and the list tail, after the writers'
    // links in precedence
    output logic [WRITES-1:0]             write_valid,
    output logic [WRITES-1:0][CELL_W-1:0] write_cell,
    output logic [WRITES-1:0][CELL_W-1:0] write_next
);

  localparam int unsigned SOURCES = 4;

  // Initialization sweep, one cell a cycle through the join of source 0
  logic [CELL_W-1:0] sweep_cell;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_cell <= '0;
      init_done  <= 1'b0;
    end else if (!init_done) begin
      sweep_cell <= sweep_cell + 1'b1;
      init_done  <= sweep_cell == CELL_W'(CELLS - 1);
    end
  end

  // Join sources in list order
  logic [SOURCES-1:0]              append_valid;
  logic [SOURCES-1:0][ CELL_W-1:0] append_head;
  logic [SOURCES-1:0][ CELL_W-1:0] append_tail;
  logic [SOURCES-1:0][COUNT_W-1:0] append_cells;

  always_comb begin
    if (!init_done) begin
      append_valid[0] = 1'b1;
      append_head[0]  = sweep_cell;
      append_tail[0]  = sweep_cell;
      append_cells[0] = COUNT_W'(1);
    end else begin
      append_valid[0] = decide_chain.valid && (decide_chain.op == GFT_FEED_CHAIN_FREE);
      append_head[0]  = decide_chain.first_cell[CELL_W-1:0];
      append_tail[0]  = decide_chain.last_cell[CELL_W-1:0];
      append_cells[0] = decide_chain.cells;
    end

    append_valid[1] = read_free.valid;
    append_head[1]  = read_free.first_cell[CELL_W-1:0];
    append_tail[1]  = read_free.last_cell[CELL_W-1:0];
    append_cells[1] = read_free.cells;

    for (int line = 0; line < GFT_FEED_LINES; line++) begin
      append_valid[2+line] = writer_free[line].valid;
      append_head[2+line]  = writer_free[line].first_cell[CELL_W-1:0];
      append_tail[2+line]  = writer_free[line].last_cell[CELL_W-1:0];
      append_cells[2+line] = writer_free[line].cells;
    end
  end

  // Each present source links its tail to the head of the next present one
  logic                           append_any;
  logic [ CELL_W-1:0]             append_first_head;
  logic [ CELL_W-1:0]             append_last_tail;
  logic [COUNT_W-1:0]             append_total;
  logic [SOURCES-1:0]             follow_valid;
  logic [SOURCES-1:0][CELL_W-1:0] follow_head;

  always_comb begin
    append_any = |append_valid;
    append_first_head = '0;
    append_last_tail = '0;
    append_total = '0;
    for (int k = SOURCES - 1; k >= 0; k--) begin
      if (append_valid[k]) begin
        append_first_head = append_head[k];
      end
    end
    for (int k = 0; k < SOURCES; k++) begin
      if (append_valid[k]) begin
        append_last_tail = append_tail[k];
        append_total = append_total + append_cells[k];
      end
    end

    follow_valid[SOURCES-1] = 1'b0;
    follow_head[SOURCES-1]  = '0;
    for (int k = SOURCES - 2; k >= 0; k--) begin
      follow_valid[k] = append_valid[k+1] || follow_valid[k+1];
      follow_head[k]  = append_valid[k+1] ? append_head[k+1] : follow_head[k+1];
    end
  end

  // Pops
  logic [ CELL_W-1:0] tail;
  logic [ CELL_W-1:0] third;
  logic [ CELL_W-1:0] head_after_pops;
  logic [COUNT_W-1:0] pop_count;
  logic [COUNT_W-1:0] remaining;

  always_comb begin
    second = '0;
    third  = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      second |= head_link[bank];
      third  |= second_link[bank];
    end
  end

  assign pop_cell[0] = head;
  assign pop_cell[1] = pop[0] ? second : head;
  assign pop_count = COUNT_W'(pop[0]) + COUNT_W'(pop[1]);
  assign remaining = free_count - pop_count;

  always_comb begin
    head_after_pops = head;
    if (pop[0] && pop[1]) begin
      head_after_pops = third;
    end else if (pop[0] || pop[1]) begin
      head_after_pops = second;
    end
  end

  // Head, tail and count. The head is left alone when the list runs empty,
  // because the link it would take is stale.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
      free_count <= '0;
    end else begin
      if (append_any && (remaining == '0)) begin
        head <= append_first_head;
      end else if ((pop_count != '0) && (remaining != '0)) begin
        head <= head_after_pops;
      end
      if (append_any) begin
        tail <= append_last_tail;
      end
      if (append_any || (pop_count != '0)) begin
        free_count <= remaining + append_total;
      end
    end
  end

  // Link writes
  logic free_tail_link;

  assign free_tail_link = append_any && (remaining != '0);

  always_comb begin
    write_valid[0] = init_done && decide_chain.valid && (decide_chain.op == GFT_FEED_CHAIN_LINK);
    write_cell[0]  = decide_chain.first_cell[CELL_W-1:0];
    write_next[0]  = decide_chain.last_cell[CELL_W-1:0];
    for (int k = 0; k < SOURCES - 1; k++) begin
      write_valid[1+k] = append_valid[k] && follow_valid[k];
      write_cell[1+k]  = append_tail[k];
      write_next[1+k]  = follow_head[k];
    end
    write_valid[WRITES-1] = free_tail_link;
    write_cell[WRITES-1]  = tail;
    write_next[WRITES-1]  = append_first_head;
  end

endmodule
