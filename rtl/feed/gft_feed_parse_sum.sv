// Running 16-bit one's-complement check over the masked bytes of a frame
module gft_feed_parse_sum #(
    parameter int unsigned SUM_W = 20
) (
    input logic clk,
    input logic rst_n,

    input logic        beat_valid,
    input logic        beat_first,
    input logic [63:0] beat_data,
    input logic [ 7:0] beat_mask,

    input  logic [16:0] sum_extra,
    output logic        sum_ok
);

  localparam int unsigned WORDS = 4;
  localparam int unsigned BEAT_SUM_W = 18;

  // Masked beat sum, lane 2i is the high byte of word i
  logic [BEAT_SUM_W-1:0] beat_sum;

  always_comb begin
    beat_sum = '0;
    for (int unsigned word = 0; word < WORDS; word++) begin
      logic [7:0] high;
      logic [7:0] low;
      high = beat_mask[2*word] ? beat_data[16*word+:8] : 8'h00;
      low = beat_mask[2*word+1] ? beat_data[16*word+8+:8] : 8'h00;
      beat_sum = beat_sum + BEAT_SUM_W'({high, low});
    end
  end

  logic [BEAT_SUM_W-1:0] beat_sum_q;
  logic                  first_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_sum_q <= '0;
      first_q    <= 1'b0;
    end else begin
      beat_sum_q <= beat_valid ? beat_sum : '0;
      first_q    <= beat_valid && beat_first;
    end
  end

  // Accumulator, restarted by the first beat of a frame
  logic [SUM_W-1:0] running;
  logic [SUM_W-1:0] running_q;
  logic [SUM_W-1:0] total;

  assign running = (first_q ? '0 : running_q) + SUM_W'(beat_sum_q);
  assign total   = running + SUM_W'(sum_extra);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= '0;
    end else begin
      running_q <= running;
    end
  end

  // The folded sum is 0xffff exactly when the low half and the carries add
  // up to 0xffff, which needs a compare and no second adder. A total of zero
  // cannot match, and the carries stay far below 0xffff.
  assign sum_ok = total[15:0] == ~16'(total[SUM_W-1:16]);

endmodule
