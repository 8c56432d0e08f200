// Assertion start for the Verilator runs
module gft_assertion_gate (
    input logic rst_n
);

  // Before the first reset every flop holds its random start value, and the
  // testbench's first clock edge at time zero would sample it while rst_n
  // still holds its own start value. So the assertions start when the first
  // reset ends.
  initial begin
    $assertoff;
  end

  always @(posedge rst_n) begin
    if ($time > 0) begin
      $asserton;
    end
  end

endmodule
