// Assertion start for the Verilator runs
module gft_assertion_gate (
    input logic rst_n
);

  // Before the first reset edge every flop holds its random start value, and
  // a clock edge at time zero would sample it with rst_n still high. So the
  // assertions start at the first edge of the reset, either way.
  initial begin
    $assertoff;
  end

  always @(negedge rst_n) begin
    $asserton;
  end

  always @(posedge rst_n) begin
    $asserton;
  end

endmodule
