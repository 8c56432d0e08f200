// Cell links and free list of the packet store: the free list's control and
// the banks of link flops. The links sit in flops, so the writers' pops and
// links, the decision unit's LINK and FREE, the joins and the reader's walk
// all use them in the same cycle.
module gft_feed_store_list
  import gft_feed_pkg::*;
#(
    parameter  int unsigned CELLS   = GFT_FEED_CELLS,
    parameter  int unsigned BANKS   = 4,
    localparam int unsigned CELL_W  = $clog2(CELLS),
    localparam int unsigned COUNT_W = GFT_FEED_COUNT_CELLS_W
) (
    input logic clk,
    input logic rst_n,

    output logic               init_done,
    output logic [COUNT_W-1:0] free_count,

    input  logic [GFT_FEED_LINES-1:0]             pop,
    output logic [GFT_FEED_LINES-1:0][CELL_W-1:0] pop_cell,

    input logic [GFT_FEED_LINES-1:0]             writer_link,
    input logic [GFT_FEED_LINES-1:0][CELL_W-1:0] writer_link_cell,
    input logic [GFT_FEED_LINES-1:0][CELL_W-1:0] writer_link_next,

    input gft_feed_chain_t                      decide_chain,
    input gft_feed_chain_t                      read_free,
    input gft_feed_chain_t [GFT_FEED_LINES-1:0] writer_free,

    // One answer per bank, ORed by the reader
    input  logic [ CELL_W-1:0]             read_cell,
    output logic [  BANKS-1:0][CELL_W-1:0] read_next
);

  localparam int unsigned LIST_WRITES = 5;
  localparam int unsigned WRITES = GFT_FEED_LINES + LIST_WRITES;

  // Free list
  logic [     CELL_W-1:0]             head;
  logic [     CELL_W-1:0]             second;
  logic [      BANKS-1:0][CELL_W-1:0] head_link;
  logic [      BANKS-1:0][CELL_W-1:0] second_link;
  logic [LIST_WRITES-1:0]             list_write_valid;
  logic [LIST_WRITES-1:0][CELL_W-1:0] list_write_cell;
  logic [LIST_WRITES-1:0][CELL_W-1:0] list_write_next;

  gft_feed_store_list_control #(
      .CELLS(CELLS),
      .BANKS(BANKS)
  ) u_control (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_done   (init_done),
      .free_count  (free_count),
      .pop         (pop),
      .pop_cell    (pop_cell),
      .decide_chain(decide_chain),
      .read_free   (read_free),
      .writer_free (writer_free),
      .head        (head),
      .second      (second),
      .head_link   (head_link),
      .second_link (second_link),
      .write_valid (list_write_valid),
      .write_cell  (list_write_cell),
      .write_next  (list_write_next)
  );

  // Link banks, the writers' links first in precedence
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    gft_feed_store_list_bank #(
        .CELLS (CELLS),
        .BANKS (BANKS),
        .BANK  (bank),
        .WRITES(WRITES)
    ) u_bank (
        .clk             (clk),
        .write_valid     ({list_write_valid, writer_link}),
        .write_cell      ({list_write_cell, writer_link_cell}),
        .write_next      ({list_write_next, writer_link_next}),
        .list_head       (head),
        .list_head_link  (head_link[bank]),
        .list_second     (second),
        .list_second_link(second_link[bank]),
        .walk_cell       (read_cell),
        .walk_link       (read_next[bank])
    );
  end

endmodule
