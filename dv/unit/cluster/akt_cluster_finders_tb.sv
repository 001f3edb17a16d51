// Flat-port wrapper of the cluster finders of every link for the unit testbench
module akt_cluster_finders_tb
  import akt_pkg::*;
#(
    parameter int NUM_LINKS = 16,
    parameter int OPEN_CLUSTERS = OpenClusters,
    parameter int PIXELS_MAX = ClusterPixelsMax,
    localparam int EntryW = $bits(lane_entry_t)
) (
    input logic clk,
    input logic rst,

    input logic [NUM_LINKS-1:0] cluster_enable,

    input logic [NUM_LINKS-1:0] in_valid,
    input logic [NUM_LINKS*EntryW-1:0] in_entry,

    output logic [NUM_LINKS-1:0] out_valid,
    output logic [NUM_LINKS*EntryW-1:0] out_entry,

    output logic [NUM_LINKS-1:0] cluster_sent,
    output logic [NUM_LINKS-1:0] split_full,
    output logic [NUM_LINKS-1:0] split_size
);

  akt_lane_if #(.NUM_LINKS(NUM_LINKS)) lane_in ();
  akt_lane_if #(.NUM_LINKS(NUM_LINKS)) lane_out ();

  assign lane_in.valid = in_valid;
  assign lane_in.entry = in_entry;

  assign out_valid = lane_out.valid;
  assign out_entry = lane_out.entry;

  akt_cluster_finders #(
      .NUM_LINKS    (NUM_LINKS),
      .OPEN_CLUSTERS(OPEN_CLUSTERS),
      .PIXELS_MAX   (PIXELS_MAX)
  ) u_finders (
      .clk           (clk),
      .rst           (rst),
      .cluster_enable(cluster_enable),
      .lane_in       (lane_in.sink),
      .lane_out      (lane_out.source),
      .cluster_sent  (cluster_sent),
      .split_full    (split_full),
      .split_size    (split_size)
  );

endmodule
