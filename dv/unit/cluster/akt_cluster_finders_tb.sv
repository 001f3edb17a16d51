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

  akt_cfg_if #(.NUM_LINKS(NUM_LINKS)) cfg ();
  akt_lane_if #(.NUM_LINKS(NUM_LINKS)) lane_in ();
  akt_lane_if #(.NUM_LINKS(NUM_LINKS)) lane_out ();
  akt_stat_if #(.NUM_LINKS(NUM_LINKS)) stat ();

  // Only the enable is read by the finders
  assign cfg.run = 1'b1;
  assign cfg.active = 1'b1;
  assign cfg.enable_xing = '0;
  assign cfg.orbit_len = '0;
  assign cfg.orbit_len_written = 1'b0;
  assign cfg.latency = '0;
  assign cfg.window = '0;
  assign cfg.offset = '0;
  assign cfg.late_margin = '0;
  assign cfg.spy_weight = '0;
  assign cfg.police_rate = '0;
  assign cfg.police_burst = '0;
  assign cfg.trig_busy_level = '0;
  assign cfg.buf_busy_level = '0;
  assign cfg.link_reserve = '0;
  assign cfg.link_cap = '0;
  assign cfg.resync = '0;
  assign cfg.cluster_enable = cluster_enable;

  assign lane_in.valid = in_valid;
  assign lane_in.entry = in_entry;

  assign out_valid = lane_out.valid;
  assign out_entry = lane_out.entry;

  assign cluster_sent = stat.cluster_sent;
  assign split_full = stat.split_full;
  assign split_size = stat.split_size;

  akt_cluster_finders #(
      .NUM_LINKS    (NUM_LINKS),
      .OPEN_CLUSTERS(OPEN_CLUSTERS),
      .PIXELS_MAX   (PIXELS_MAX)
  ) u_finders (
      .clk     (clk),
      .rst     (rst),
      .cfg     (cfg.unit),
      .lane_in (lane_in.sink),
      .lane_out(lane_out.source),
      .stat    (stat.clusters)
  );

endmodule
