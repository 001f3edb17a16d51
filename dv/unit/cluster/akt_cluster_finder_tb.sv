// Flat-port wrapper of one cluster finder for the unit testbench
module akt_cluster_finder_tb
  import akt_pkg::*;
#(
    parameter int OPEN_CLUSTERS = OpenClusters,
    parameter int PIXELS_MAX = ClusterPixelsMax,
    localparam int EntryW = $bits(lane_entry_t)
) (
    input logic clk,
    input logic rst,

    input logic in_valid,
    input logic [EntryW-1:0] in_entry,

    output logic out_valid,
    output logic [EntryW-1:0] out_entry,

    output logic cluster_sent,
    output logic split_full,
    output logic split_size
);

  lane_entry_t out_struct;

  assign out_entry = out_struct;

  akt_cluster_finder #(
      .OPEN_CLUSTERS(OPEN_CLUSTERS),
      .PIXELS_MAX   (PIXELS_MAX)
  ) u_finder (
      .clk         (clk),
      .rst         (rst),
      .in_valid    (in_valid),
      .in_entry    (lane_entry_t'(in_entry)),
      .out_valid   (out_valid),
      .out_entry   (out_struct),
      .cluster_sent(cluster_sent),
      .split_full  (split_full),
      .split_size  (split_size)
  );

endmodule
