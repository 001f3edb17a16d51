// Cover points of the collector's lag
module akt_garbage_collector_cover
  import akt_pkg::*;
(
    input logic         clk,
    input logic         rst,
    input logic         strobe,
    input logic         commit,
    input collect_lag_t lag
);

  logic lag_far;
  logic lag_full;

  assign lag_far = !lag[CollectLagW-1] && lag >= CollectLagFar;
  assign lag_full = lag == CollectLagMax;

  c_lag_far_with_strobe :
  cover property (@(posedge clk) disable iff (rst) lag_far && !lag_full && strobe);

  c_commit_while_far :
  cover property (@(posedge clk) disable iff (rst) lag_far && !lag_full && commit);

  c_lag_stopped :
  cover property (@(posedge clk) disable iff (rst) lag_full && strobe);

endmodule

bind akt_garbage_collector akt_garbage_collector_cover u_cover (
    .clk   (clk),
    .rst   (rst),
    .strobe(xing.strobe),
    .commit(commit),
    .lag   (lag)
);
