// Assertions and cover points wait for the first reset of a random start
module akt_start_checks (
    input logic rst
);

  // A random start draws the flops that the checkers' disable conditions
  // read (the data-path reset among them), so the clock edges before reset
  // has reached every flop would judge state that no reset has touched. We
  // switch the checks on when the testbench first releases rst.
  initial $assertoff;

  always @(negedge rst) begin
    $asserton;
  end

endmodule
