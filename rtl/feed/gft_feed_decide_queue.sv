// Flop queue that takes up to PUSH_MAX entries a cycle and gives one. DEPTH
// must be a power of two.
module gft_feed_decide_queue #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned PUSH_MAX = 2,
    localparam int unsigned INDEX_W = $clog2(DEPTH),
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1),
    localparam int unsigned PUSH_W = $clog2(PUSH_MAX + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [  PUSH_W-1:0]            push_count,
    input logic [PUSH_MAX-1:0][WIDTH-1:0] push_data,

    input  logic               pop,
    output logic               head_valid,
    output logic [  WIDTH-1:0] head_data,
    output logic [LEVEL_W-1:0] level
);

  logic [  DEPTH-1:0][WIDTH-1:0] entries;
  logic [INDEX_W-1:0]            read_index;
  logic [INDEX_W-1:0]            write_index;
  logic                          pop_taken;

  assign head_valid = level != '0;
  assign head_data  = entries[read_index];
  assign pop_taken  = pop && head_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_index  <= '0;
      write_index <= '0;
      level       <= '0;
    end else begin
      if (pop_taken) begin
        read_index <= read_index + INDEX_W'(1);
      end
      write_index <= write_index + INDEX_W'(push_count);
      level <= LEVEL_W'(32'(level) + 32'(push_count) - 32'(pop_taken));
    end
  end

  // Entries carry no control state
  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < PUSH_MAX; slot++) begin
      if (slot < 32'(push_count)) begin
        entries[write_index+INDEX_W'(slot)] <= push_data[slot];
      end
    end
  end

endmodule
