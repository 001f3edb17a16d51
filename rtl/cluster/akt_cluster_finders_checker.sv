// Cluster finders invariants
module akt_cluster_finders_checker
  import akt_pkg::*;
#(
    parameter int NUM_LINKS = 16
) (
    input logic clk,
    input logic rst,

    input logic [NUM_LINKS-1:0] cluster_enable,
    input logic [NUM_LINKS-1:0] lane_valid
);

  logic running;
  logic [NUM_LINKS-1:0] enable_last;

  always_ff @(posedge clk) begin
    running <= !rst;
    enable_last <= cluster_enable;
  end

  // The enable changes only while the data path is held in reset
  a_enable_stable :
  assert property (@(posedge clk) disable iff (rst) !running || cluster_enable == enable_last);

  c_bypass_beside_cluster :
  cover property (@(posedge clk) disable iff (rst)
      (lane_valid & ~cluster_enable) != '0 && cluster_enable != '0);

endmodule

bind akt_cluster_finders akt_cluster_finders_checker #(
    .NUM_LINKS(NUM_LINKS)
) u_checker (
    .clk(clk),
    .rst(rst),
    .cluster_enable(cluster_enable),
    .lane_valid(lane_in.valid)
);
