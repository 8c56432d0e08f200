// Packet store of the feed handler: 128-byte cells in one single-port RAM of
// 256-bit words, shared by the two line writers and the chain reader in
// fixed slots of four cycles. Links and the free list are in
// gft_feed_store_list, grants and per-feed counts in gft_feed_store_count.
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
  localparam int unsigned RAM_DEPTH = CELLS * GFT_FEED_CELL_BYTES * 8 / GFT_FEED_RAM_W;
  localparam int unsigned COUNT_W = GFT_FEED_COUNT_CELLS_W;

  typedef enum logic [1:0] {
    SLOT_A,
    SLOT_B,
    SLOT_READ,
    SLOT_SPARE
  } slot_e;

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
  logic            [        CELL_W-1:0]             walk_next;

  assign store_all_init_done = init_done;

  gft_feed_store_list #(
      .CELLS(CELLS)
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
      .read_next       (walk_next)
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
      .CELLS(CELLS)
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
      .walk_next           (walk_next),
      .descriptor_read     (descriptor_read),
      .descriptor_cell     (descriptor_read_cell),
      .descriptor_length   (descriptor_read_length),
      .ram_request         (reader_request),
      .ram_grant           (reader_grant),
      .ram_addr            (reader_addr),
      .ram_data            (ram_read_data),
      .read_free           (read_free)
  );

  // RAM slots. Each slot has its own first claimant and lends itself in a
  // fixed order when that one has nothing to do. The spare slot goes first to
  // a writer with two words waiting, so a short packet end never backs up.
  slot_e slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot <= SLOT_A;
    end else begin
      slot <= slot_e'(slot + 1'b1);
    end
  end

  always_comb begin
    writer_grant = '0;
    reader_grant = 1'b0;
    unique case (slot)
      SLOT_A: begin
        if (writer_request[0]) writer_grant[0] = 1'b1;
        else if (reader_request) reader_grant = 1'b1;
        else writer_grant[1] = writer_request[1];
      end
      SLOT_B: begin
        if (writer_request[1]) writer_grant[1] = 1'b1;
        else if (reader_request) reader_grant = 1'b1;
        else writer_grant[0] = writer_request[0];
      end
      SLOT_READ: begin
        if (reader_request) reader_grant = 1'b1;
        else if (writer_request[0]) writer_grant[0] = 1'b1;
        else writer_grant[1] = writer_request[1];
      end
      default: begin
        if (writer_urgent[0]) writer_grant[0] = 1'b1;
        else if (writer_urgent[1]) writer_grant[1] = 1'b1;
        else if (reader_request) reader_grant = 1'b1;
        else if (writer_request[0]) writer_grant[0] = 1'b1;
        else writer_grant[1] = writer_request[1];
      end
    endcase
  end

  // Data RAM
  logic                      ram_enable;
  logic                      ram_write_enable;
  logic [        ADDR_W-1:0] ram_addr;
  logic [GFT_FEED_RAM_W-1:0] ram_write_data;

  always_comb begin
    ram_enable = reader_grant;
    ram_write_enable = 1'b0;
    ram_addr = reader_addr;
    ram_write_data = writer_data[0];
    for (int line = 0; line < GFT_FEED_LINES; line++) begin
      if (writer_grant[line]) begin
        ram_enable = writer_write[line];
        ram_write_enable = 1'b1;
        ram_addr = writer_addr[line];
        ram_write_data = writer_data[line];
      end
    end
  end

  gft_ram_sp #(
      .WIDTH(GFT_FEED_RAM_W),
      .DEPTH(RAM_DEPTH)
  ) u_data (
      .clk  (clk),
      .en   (ram_enable),
      .we   (ram_write_enable),
      .addr (ram_addr),
      .wdata(ram_write_data),
      .rdata(ram_read_data)
  );

  // Descriptors, written with a packet's last RAM word, so by one writer at a
  // time
  logic                      descriptor_write_any;
  logic [        CELL_W-1:0] descriptor_cell;
  logic [GFT_FEED_LEN_W-1:0] descriptor_length;

  always_comb begin
    descriptor_write_any = 1'b0;
    descriptor_cell = descriptor_write_cell[0];
    descriptor_length = descriptor_write_length[0];
    for (int line = 0; line < GFT_FEED_LINES; line++) begin
      if (descriptor_write[line]) begin
        descriptor_write_any = 1'b1;
        descriptor_cell = descriptor_write_cell[line];
        descriptor_length = descriptor_write_length[line];
      end
    end
  end

  gft_ram_1r1w #(
      .WIDTH(GFT_FEED_LEN_W),
      .DEPTH(CELLS)
  ) u_descriptors (
      .clk    (clk),
      .rd_en  (descriptor_read),
      .rd_addr(descriptor_read_cell),
      .rd_data(descriptor_read_length),
      .wr_en  (descriptor_write_any),
      .wr_addr(descriptor_cell),
      .wr_data(descriptor_length)
  );

endmodule
