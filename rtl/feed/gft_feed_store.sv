// Packet store of the feed handler: 128-byte cells in one single-port RAM of
// 256-bit words, shared by the two line writers and the chain reader in
// fixed slots of four cycles. The data RAM, its slots and the descriptors are
// in gft_feed_store_ram, links and the free list in gft_feed_store_list, and
// grants and per-feed counts in gft_feed_store_count.
module gft_feed_store
  import gft_feed_pkg::*;
#(
    parameter int unsigned CELLS = GFT_FEED_CELLS
) (
    input logic clk,
    input logic rst_n,

    input  gft_feed_feed_cfg_t [GFT_FEED_FEEDS-1:0] regs_store_feed_cfg,
    output logic                                    store_all_init_done,

    input logic           [GFT_FEED_LINES-1:0] parse_store_valid,
    input gft_feed_word_t [GFT_FEED_LINES-1:0] parse_store_word,

    input  gft_feed_alloc_req_t                      decide_store_alloc,
    output gft_feed_alloc_t                          store_decide_alloc,
    output gft_feed_stored_t    [GFT_FEED_LINES-1:0] store_decide_stored,
    input  gft_feed_chain_t                          decide_store_chain,

    input  gft_feed_read_t out_store_read,
    output logic           store_out_read_ready,
    output logic           store_out_valid,
    output gft_feed_word_t store_out_word,
    input  logic           out_store_ready,
    input  logic           out_store_drop,

    output logic [GFT_FEED_COUNT_CELLS_W-1:0]                             store_regs_free_cells,
    output logic [        GFT_FEED_FEEDS-1:0][GFT_FEED_COUNT_CELLS_W-1:0] store_regs_feed_cells
);

  localparam int unsigned CELL_W = $clog2(CELLS);
  localparam int unsigned ADDR_W = CELL_W + 2;
  localparam int unsigned COUNT_W = GFT_FEED_COUNT_CELLS_W;
  localparam int unsigned LINK_BANKS = 4;

  // Free list and links
  logic                                             init_done;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the bound checker
  logic            [       COUNT_W-1:0]             free_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [GFT_FEED_LINES-1:0]             writer_pop;
  logic            [GFT_FEED_LINES-1:0][CELL_W-1:0] pop_cell;
  logic            [GFT_FEED_LINES-1:0]             writer_link;
  logic            [GFT_FEED_LINES-1:0][CELL_W-1:0] writer_link_cell;
  logic            [GFT_FEED_LINES-1:0][CELL_W-1:0] writer_link_next;
  gft_feed_chain_t                                  read_free;
  gft_feed_chain_t [GFT_FEED_LINES-1:0]             writer_free;
  logic            [        CELL_W-1:0]             walk_cell;
  logic            [    LINK_BANKS-1:0][CELL_W-1:0] walk_link;

  assign store_all_init_done = init_done;

  gft_feed_store_list #(
      .CELLS(CELLS),
      .BANKS(LINK_BANKS)
  ) u_list (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (init_done),
      .free_count      (free_count),
      .pop             (writer_pop),
      .pop_cell        (pop_cell),
      .writer_link     (writer_link),
      .writer_link_cell(writer_link_cell),
      .writer_link_next(writer_link_next),
      .decide_chain    (decide_store_chain),
      .read_free       (read_free),
      .writer_free     (writer_free),
      .read_cell       (walk_cell),
      .read_next       (walk_link)
  );

  // Grants and counts
  logic [GFT_FEED_LINES-1:0]                              grant_room;
  logic [GFT_FEED_LINES-1:0]                              grant_push;
  logic [GFT_FEED_LINES-1:0]                              release_valid;
  logic [GFT_FEED_LINES-1:0][             GFT_FEED_W-1:0] release_feed;
  logic [GFT_FEED_LINES-1:0][GFT_FEED_PACKET_CELLS_W-1:0] release_cells;

  gft_feed_store_count #(
      .CELLS(CELLS)
  ) u_count (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_done          (init_done),
      .regs_store_feed_cfg(regs_store_feed_cfg),
      .decide_store_alloc (decide_store_alloc),
      .store_decide_alloc (store_decide_alloc),
      .grant_room         (grant_room),
      .grant_push         (grant_push),
      .decide_chain       (decide_store_chain),
      .read_free          (read_free),
      .release_valid      (release_valid),
      .release_feed       (release_feed),
      .release_cells      (release_cells),
      .available          (store_regs_free_cells),
      .feed_cells         (store_regs_feed_cells)
  );

  // Writers
  logic [GFT_FEED_LINES-1:0]                     writer_request;
  logic [GFT_FEED_LINES-1:0]                     writer_urgent;
  logic [GFT_FEED_LINES-1:0]                     writer_grant;
  logic [GFT_FEED_LINES-1:0]                     writer_write;
  logic [GFT_FEED_LINES-1:0][        ADDR_W-1:0] writer_addr;
  logic [GFT_FEED_LINES-1:0][GFT_FEED_RAM_W-1:0] writer_data;
  logic [GFT_FEED_LINES-1:0]                     descriptor_write;
  logic [GFT_FEED_LINES-1:0][        CELL_W-1:0] descriptor_write_cell;
  logic [GFT_FEED_LINES-1:0][GFT_FEED_LEN_W-1:0] descriptor_write_length;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the bound checker
  logic [GFT_FEED_LINES-1:0][       COUNT_W-1:0] writer_reserved;
  logic [GFT_FEED_LINES-1:0]                     writer_active;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar line = 0; line < GFT_FEED_LINES; line++) begin : g_writer
    gft_feed_store_writer #(
        .CELLS(CELLS),
        .LINE (line[0])
    ) u_writer (
        .clk                (clk),
        .rst_n              (rst_n),
        .parse_store_valid  (parse_store_valid[line]),
        .parse_store_word   (parse_store_word[line]),
        .grant_push         (grant_push[line]),
        .grant_feed         (decide_store_alloc.feed),
        .grant_cells        (decide_store_alloc.cells),
        .grant_room         (grant_room[line]),
        .reserved           (writer_reserved[line]),
        .packet_active      (writer_active[line]),
        .pop                (writer_pop[line]),
        .pop_cell           (pop_cell[line]),
        .link_valid         (writer_link[line]),
        .link_cell          (writer_link_cell[line]),
        .link_next          (writer_link_next[line]),
        .ram_request        (writer_request[line]),
        .ram_urgent         (writer_urgent[line]),
        .ram_grant          (writer_grant[line]),
        .ram_write          (writer_write[line]),
        .ram_addr           (writer_addr[line]),
        .ram_data           (writer_data[line]),
        .descriptor_write   (descriptor_write[line]),
        .descriptor_cell    (descriptor_write_cell[line]),
        .descriptor_length  (descriptor_write_length[line]),
        .writer_free        (writer_free[line]),
        .release_valid      (release_valid[line]),
        .release_feed       (release_feed[line]),
        .release_cells      (release_cells[line]),
        .store_decide_stored(store_decide_stored[line])
    );
  end

  // Reader
  logic                      reader_request;
  logic                      reader_grant;
  logic [        ADDR_W-1:0] reader_addr;
  logic [GFT_FEED_RAM_W-1:0] ram_read_data;
  logic                      descriptor_read;
  logic [        CELL_W-1:0] descriptor_read_cell;
  logic [GFT_FEED_LEN_W-1:0] descriptor_read_length;

  gft_feed_store_reader #(
      .CELLS(CELLS),
      .BANKS(LINK_BANKS)
  ) u_reader (
      .clk                 (clk),
      .rst_n               (rst_n),
      .init_done           (init_done),
      .out_store_read      (out_store_read),
      .store_out_read_ready(store_out_read_ready),
      .store_out_valid     (store_out_valid),
      .store_out_word      (store_out_word),
      .out_store_ready     (out_store_ready),
      .out_store_drop      (out_store_drop),
      .walk_cell           (walk_cell),
      .walk_link           (walk_link),
      .descriptor_read     (descriptor_read),
      .descriptor_cell     (descriptor_read_cell),
      .descriptor_length   (descriptor_read_length),
      .ram_request         (reader_request),
      .ram_grant           (reader_grant),
      .ram_addr            (reader_addr),
      .ram_data            (ram_read_data),
      .read_free           (read_free)
  );

  // Data RAM and descriptors
  gft_feed_store_ram #(
      .CELLS(CELLS)
  ) u_ram (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .writer_request         (writer_request),
      .writer_urgent          (writer_urgent),
      .writer_grant           (writer_grant),
      .writer_write           (writer_write),
      .writer_addr            (writer_addr),
      .writer_data            (writer_data),
      .reader_request         (reader_request),
      .reader_grant           (reader_grant),
      .reader_addr            (reader_addr),
      .read_data              (ram_read_data),
      .descriptor_write       (descriptor_write),
      .descriptor_write_cell  (descriptor_write_cell),
      .descriptor_write_length(descriptor_write_length),
      .descriptor_read        (descriptor_read),
      .descriptor_read_cell   (descriptor_read_cell),
      .descriptor_read_length (descriptor_read_length)
  );

endmodule
