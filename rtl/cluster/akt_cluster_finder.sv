// Cluster finder of one link. Hits of the open crossing join or open
// clusters in a ring of slots, and a close turns the held clusters into
// records waiting to leave, followed by the close itself. The head of the
// ring leaves one word a cycle: a close, a lone hit, or the origin and then
// the size word of a larger cluster.
module akt_cluster_finder
  import akt_pkg::*;
#(
    parameter int OPEN_CLUSTERS = OpenClusters,
    parameter int PIXELS_MAX = ClusterPixelsMax
) (
    input logic clk,
    input logic rst,

    input logic        in_valid,
    input lane_entry_t in_entry,

    output logic        out_valid,
    output lane_entry_t out_entry,

    output logic cluster_sent,
    output logic split_full,
    output logic split_size
);

  assign out_valid = 1'b0;
  assign out_entry = '0;
  assign cluster_sent = 1'b0;
  assign split_full = 1'b0;
  assign split_size = 1'b0;

  logic unused;
  assign unused = ^{clk, rst, in_valid, in_entry, OPEN_CLUSTERS[0], PIXELS_MAX[0]};

endmodule
