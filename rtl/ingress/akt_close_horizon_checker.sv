// Assertions for akt_close_horizon
module akt_close_horizon_checker
  import akt_pkg::*;
(
    input logic clk,
    input logic rst,

    input xing_t now,
    input xing_t lanes_min,
    input xing_t lanes_distance
);

  xing_t now_last;

  always_ff @(posedge clk) begin
    now_last <= now;
  end

  // The winner's distance picked beside the compares equals NOW of the
  // cycle before less the lane minimum
  a_lanes_distance :
  assert property (@(posedge clk) disable iff (rst) lanes_distance == now_last - lanes_min);

endmodule

bind akt_close_horizon akt_close_horizon_checker u_akt_close_horizon_checker (
    .clk(clk),
    .rst(rst),
    .now(now),
    .lanes_min(lanes_min),
    .lanes_distance(lanes_distance)
);
