// Microsecond tick and the per-feed gap timers
module gft_feed_decide_timers
  import gft_feed_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [15:0] tick_period,

    input logic [  GFT_FEED_FEEDS-1:0] timer_run,
    input logic                        load_valid,
    input logic [      GFT_FEED_W-1:0] load_feed,
    input logic [GFT_FEED_TIMER_W-1:0] load_value,

    output logic [GFT_FEED_FEEDS-1:0] timer_zero
);

  localparam int unsigned EIGHTHS_PER_CYCLE = 8;

  logic [              15:0]                       period;
  logic [              16:0]                       accumulator;
  logic [              16:0]                       accumulator_sum;
  logic [              16:0]                       remainder;
  logic                                            tick;
  logic                                            tick_q;

  logic [GFT_FEED_FEEDS-1:0][GFT_FEED_TIMER_W-1:0] timer;

  // Fractional divider in eighths of a cycle, as the engine's time base
  assign period = (tick_period < 16'(EIGHTHS_PER_CYCLE)) ? 16'(EIGHTHS_PER_CYCLE) : tick_period;
  assign accumulator_sum = accumulator + 17'(EIGHTHS_PER_CYCLE);
  assign tick = accumulator_sum >= {1'b0, period};
  assign remainder = accumulator_sum - {1'b0, period};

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
      tick_q <= 1'b0;
    end else begin
      tick_q <= tick;
    end
  end

  // Gap timers count down while their feed waits, and a load wins over a tick
  for (genvar feed = 0; feed < GFT_FEED_FEEDS; feed++) begin : g_timer
    logic load_here;

    assign load_here = load_valid && load_feed == GFT_FEED_W'(feed);
    assign timer_zero[feed] = timer[feed] == '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        timer[feed] <= '0;
      end else if (load_here) begin
        timer[feed] <= load_value;
      end else if (tick_q && timer_run[feed] && !timer_zero[feed]) begin
        timer[feed] <= timer[feed] - GFT_FEED_TIMER_W'(1);
      end
    end
  end

endmodule
