// Flat ports around gft_feed_store for the cocotb testbench
module gft_feed_store_harness
  import gft_feed_pkg::*;
#(
    parameter int unsigned CELLS = GFT_FEED_CELLS
) (
    input logic clk,
    input logic rst_n,

    input  logic [GFT_FEED_FEEDS*GFT_FEED_CELL_W-1:0] quota_flat,
    output logic                                      init_done,

    input logic [   GFT_FEED_LINES-1:0] parse_valid,
    input logic [   GFT_FEED_LINES-1:0] parse_sop,
    input logic [   GFT_FEED_LINES-1:0] parse_eop,
    input logic [   GFT_FEED_LINES-1:0] parse_good,
    input logic [ GFT_FEED_LINES*3-1:0] parse_last_lane,
    input logic [GFT_FEED_LINES*64-1:0] parse_data,

    input  logic                               alloc_valid,
    input  logic                               alloc_line,
    input  logic [             GFT_FEED_W-1:0] alloc_feed,
    input  logic [GFT_FEED_PACKET_CELLS_W-1:0] alloc_cells,
    input  logic                               alloc_covers,
    output logic                               answer_valid,
    output logic                               answer_grant,
    output logic                               answer_refuse_quota,
    output logic                               answer_refuse_full,

    output logic [                        GFT_FEED_LINES-1:0] stored_valid,
    output logic [                        GFT_FEED_LINES-1:0] stored_line,
    output logic [                        GFT_FEED_LINES-1:0] stored_good,
    output logic [        GFT_FEED_LINES*GFT_FEED_CELL_W-1:0] stored_head,
    output logic [        GFT_FEED_LINES*GFT_FEED_CELL_W-1:0] stored_tail,
    output logic [GFT_FEED_LINES*GFT_FEED_PACKET_CELLS_W-1:0] stored_cells,

    input logic                              chain_valid,
    input logic                              chain_op,
    input logic [            GFT_FEED_W-1:0] chain_feed,
    input logic [       GFT_FEED_CELL_W-1:0] chain_first,
    input logic [       GFT_FEED_CELL_W-1:0] chain_last,
    input logic [GFT_FEED_COUNT_CELLS_W-1:0] chain_cells,

    input  logic                              read_valid,
    input  logic [            GFT_FEED_W-1:0] read_feed,
    input  logic [       GFT_FEED_CELL_W-1:0] read_head,
    input  logic [       GFT_FEED_CELL_W-1:0] read_tail,
    input  logic [GFT_FEED_COUNT_CELLS_W-1:0] read_cells,
    output logic                              read_ready,
    input  logic                              read_drop,

    output logic        out_valid,
    output logic        out_sop,
    output logic        out_eop,
    output logic [ 2:0] out_last_lane,
    output logic        out_good,
    output logic [63:0] out_data,
    input  logic        out_ready,

    output logic [               GFT_FEED_COUNT_CELLS_W-1:0] free_cells,
    output logic [GFT_FEED_FEEDS*GFT_FEED_COUNT_CELLS_W-1:0] feed_cells_flat
);

  gft_feed_feed_cfg_t  [GFT_FEED_FEEDS-1:0]                             feed_cfg;
  gft_feed_word_t      [GFT_FEED_LINES-1:0]                             parse_word;
  gft_feed_alloc_req_t                                                  alloc;
  gft_feed_alloc_t                                                      answer;
  gft_feed_stored_t    [GFT_FEED_LINES-1:0]                             stored;
  gft_feed_chain_t                                                      chain;
  gft_feed_read_t                                                       read;
  gft_feed_word_t                                                       out_word;
  logic                [GFT_FEED_FEEDS-1:0][GFT_FEED_COUNT_CELLS_W-1:0] feed_cells;

  always_comb begin
    for (int f = 0; f < GFT_FEED_FEEDS; f++) begin
      feed_cfg[f] = '0;
      feed_cfg[f].quota = quota_flat[f*GFT_FEED_CELL_W+:GFT_FEED_CELL_W];
      feed_cells_flat[f*GFT_FEED_COUNT_CELLS_W+:GFT_FEED_COUNT_CELLS_W] = feed_cells[f];
    end
    for (int line = 0; line < GFT_FEED_LINES; line++) begin
      parse_word[line].sop = parse_sop[line];
      parse_word[line].eop = parse_eop[line];
      parse_word[line].good = parse_good[line];
      parse_word[line].last_lane = parse_last_lane[line*3+:3];
      parse_word[line].data = parse_data[line*64+:64];
      stored_valid[line] = stored[line].valid;
      stored_line[line] = stored[line].line;
      stored_good[line] = stored[line].good;
      stored_head[line*GFT_FEED_CELL_W+:GFT_FEED_CELL_W] = stored[line].head;
      stored_tail[line*GFT_FEED_CELL_W+:GFT_FEED_CELL_W] = stored[line].tail;
      stored_cells[line*GFT_FEED_PACKET_CELLS_W+:GFT_FEED_PACKET_CELLS_W] = stored[line].cells;
    end

    alloc.valid = alloc_valid;
    alloc.line = alloc_line;
    alloc.feed = alloc_feed;
    alloc.cells = alloc_cells;
    alloc.covers_expected = alloc_covers;
    answer_valid = answer.valid;
    answer_grant = answer.grant;
    answer_refuse_quota = answer.refuse_quota;
    answer_refuse_full = answer.refuse_full;

    chain.valid = chain_valid;
    chain.op = gft_feed_chain_op_e'(chain_op);
    chain.feed = chain_feed;
    chain.first_cell = chain_first;
    chain.last_cell = chain_last;
    chain.cells = chain_cells;

    read.valid = read_valid;
    read.feed = read_feed;
    read.head = read_head;
    read.tail = read_tail;
    read.cells = read_cells;

    out_sop = out_word.sop;
    out_eop = out_word.eop;
    out_last_lane = out_word.last_lane;
    out_good = out_word.good;
    out_data = out_word.data;
  end

  gft_feed_store #(
      .CELLS(CELLS)
  ) u_store (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_store_feed_cfg  (feed_cfg),
      .store_all_init_done  (init_done),
      .parse_store_valid    (parse_valid),
      .parse_store_word     (parse_word),
      .decide_store_alloc   (alloc),
      .store_decide_alloc   (answer),
      .store_decide_stored  (stored),
      .decide_store_chain   (chain),
      .out_store_read       (read),
      .store_out_read_ready (read_ready),
      .store_out_valid      (out_valid),
      .store_out_word       (out_word),
      .out_store_ready      (out_ready),
      .out_store_drop       (read_drop),
      .store_regs_free_cells(free_cells),
      .store_regs_feed_cells(feed_cells)
  );

endmodule
