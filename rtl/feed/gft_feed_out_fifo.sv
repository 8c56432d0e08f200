// Elastic FIFO of the output unit: payload words in RAM, sideband in flops
module gft_feed_out_fifo
  import gft_feed_pkg::*;
  import gft_feed_out_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                                            push,
    input  gft_feed_out_entry_t                             push_entry,
    output logic                                            full,
    input  logic                                            pop,
    output gft_feed_out_entry_t                             pop_entry,
    output logic                                            empty,
    output logic                [GFT_FEED_FIFO_LEVEL_W-1:0] level
);

  localparam int unsigned SIDE_W = $bits(gft_feed_out_entry_t) - 64;

  logic [63:0] push_data;
  logic [SIDE_W-1:0] push_side;
  logic [63:0] pop_data;
  logic [SIDE_W-1:0] pop_side;

  assign push_data = push_entry.word.data;
  assign push_side = push_entry[$bits(gft_feed_out_entry_t)-1:64];
  assign pop_entry = {pop_side, pop_data};

  gft_fifo #(
      .WIDTH(64),
      .DEPTH(GFT_FEED_FIFO_WORDS)
  ) u_data (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .full     (full),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .level    (level)
  );

  // Pushed and popped with the data, so its flags equal the data FIFO's
  /* verilator lint_off UNUSEDSIGNAL */
  logic                             side_full;
  logic                             side_empty;
  logic [GFT_FEED_FIFO_LEVEL_W-1:0] side_level;
  /* verilator lint_on UNUSEDSIGNAL */

  gft_fifo #(
      .WIDTH(SIDE_W),
      .DEPTH(GFT_FEED_FIFO_WORDS)
  ) u_side (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_side),
      .full     (side_full),
      .pop      (pop),
      .pop_data (pop_side),
      .empty    (side_empty),
      .level    (side_level)
  );

endmodule
