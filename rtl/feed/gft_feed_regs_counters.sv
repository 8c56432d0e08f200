// Line and block event counters and the microsecond time base
module gft_feed_regs_counters
  import gft_feed_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Registered event pulses
    input logic [ GFT_FEED_LINES-1:0][GFT_FEED_LINE_EVENTS-1:0] line_events,
    input logic [GFT_FEED_EVENTS-1:0]                           events,

    input  logic [15:0] tick_period,
    output logic [31:0] us_count,

    // Read port, value registered one cycle after the address
    input  logic [13:0] read_word,
    output logic [31:0] count_value
);

  localparam int unsigned EIGHTHS_PER_CYCLE = 8;
  localparam int unsigned INDEX_W = 5;
  localparam logic [7:0] LINE_COUNT_PAGE = 8'h04;  // byte offsets 0x0400 to 0x04FF
  localparam logic [8:0] COUNT_PAGE = 9'h00c;  // byte offsets 0x0600 to 0x067F

  logic [31:0] line_counts[GFT_FEED_LINES][GFT_FEED_LINE_EVENTS];
  logic [31:0] counts[GFT_FEED_EVENTS];

  for (genvar line = 0; line < GFT_FEED_LINES; line++) begin : g_line
    for (genvar i = 0; i < GFT_FEED_LINE_EVENTS; i++) begin : g_count
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          line_counts[line][i] <= '0;
        end else if (line_events[line][i]) begin
          line_counts[line][i] <= line_counts[line][i] + 32'd1;
        end
      end
    end
  end

  for (genvar i = 0; i < GFT_FEED_EVENTS; i++) begin : g_count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counts[i] <= '0;
      end else if (events[i]) begin
        counts[i] <= counts[i] + 32'd1;
      end
    end
  end

  // Read select, indexes past the last event read zero
  logic               line_page;
  logic               count_page;
  logic               read_line;
  logic [INDEX_W-1:0] read_index;
  logic [       31:0] value;

  assign line_page  = read_word[13:6] == LINE_COUNT_PAGE;
  assign count_page = read_word[13:5] == COUNT_PAGE;
  assign read_line  = read_word[5];
  assign read_index = read_word[INDEX_W-1:0];

  always_comb begin
    value = '0;
    for (int i = 0; i < GFT_FEED_LINE_EVENTS; i++) begin
      if (line_page && read_index == INDEX_W'(i)) begin
        value = line_counts[read_line][i];
      end
    end
    for (int i = 0; i < GFT_FEED_EVENTS; i++) begin
      if (count_page && read_index == INDEX_W'(i)) begin
        value = counts[i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_value <= '0;
    end else begin
      count_value <= value;
    end
  end

  // Fractional divider: eight eighths a cycle are added and a tick is taken
  // when the sum reaches the period. A period under one cycle counts as one
  // cycle, because at most one tick a cycle is given.
  logic [15:0] period;
  logic [16:0] accumulator;
  logic [16:0] accumulator_sum;
  logic [16:0] remainder;
  logic        tick;

  assign period = (tick_period < 16'(EIGHTHS_PER_CYCLE)) ? 16'(EIGHTHS_PER_CYCLE) : tick_period;
  assign accumulator_sum = accumulator + 17'(EIGHTHS_PER_CYCLE);
  assign tick = accumulator_sum >= {1'b0, period};
  assign remainder = accumulator_sum - {1'b0, period};

  // After the period is shortened the remainder can exceed it. It is dropped
  // then, which gives one early tick instead of a burst.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accumulator <= '0;
    end else if (!tick) begin
      accumulator <= accumulator_sum;
    end else begin
      accumulator <= (remainder >= {1'b0, period}) ? '0 : remainder;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      us_count <= '0;
    end else if (tick) begin
      us_count <= us_count + 32'd1;
    end
  end

endmodule
