// Cluster finders of every link, with the bypass of links not clustered
module akt_cluster_finders
  import akt_pkg::*;
#(
    parameter int NUM_LINKS = 16,
    parameter int OPEN_CLUSTERS = OpenClusters,
    parameter int PIXELS_MAX = ClusterPixelsMax
) (
    input logic clk,
    input logic rst,

    akt_cfg_if.unit      cfg,
    akt_lane_if.sink     lane_in,
    akt_lane_if.source   lane_out,
    akt_stat_if.clusters stat
);

  logic [NUM_LINKS-1:0] cluster_enable;

  assign cluster_enable = cfg.cluster_enable;

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    logic        finder_valid;
    lane_entry_t finder_entry;
    logic        finder_sent;
    logic        finder_split_full;
    logic        finder_split_size;

    akt_cluster_finder #(
        .OPEN_CLUSTERS(OPEN_CLUSTERS),
        .PIXELS_MAX(PIXELS_MAX)
    ) u_finder (
        .clk(clk),
        .rst(rst),
        .in_valid(lane_in.valid[link] && cluster_enable[link]),
        .in_entry(lane_in.entry[link]),
        .out_valid(finder_valid),
        .out_entry(finder_entry),
        .cluster_sent(finder_sent),
        .split_full(finder_split_full),
        .split_size(finder_split_size)
    );

    // A link that is not clustered keeps the lane's timing, so its entry
    // goes straight through with no register.
    assign lane_out.valid[link] = cluster_enable[link] ? finder_valid : lane_in.valid[link];
    assign lane_out.entry[link] = cluster_enable[link] ? finder_entry : lane_in.entry[link];

    assign stat.cluster_sent[link] = cluster_enable[link] && finder_sent;
    assign stat.split_full[link] = cluster_enable[link] && finder_split_full;
    assign stat.split_size[link] = cluster_enable[link] && finder_split_size;
  end

endmodule
