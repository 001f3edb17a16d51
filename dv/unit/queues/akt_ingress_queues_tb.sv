// Flat-port wrapper of the ingress queues for the unit testbench
module akt_ingress_queues_tb
  import akt_pkg::*;
#(
    parameter int NUM_LINKS = 16,
    parameter int RING_DEPTH = 512,
    localparam int EntryW = $bits(lane_entry_t),
    localparam int WordW = $bits(net_word_t)
) (
    input logic clk,
    input logic rst,

    input xing_t enable_xing,
    input xing_t horizon,
    input xing_t collect,
    input xing_t sealed,

    input logic [NUM_LINKS-1:0] cluster_enable,

    input logic [NUM_LINKS-1:0] lane_valid,
    input logic [NUM_LINKS*EntryW-1:0] lane_entry,

    output logic [NUM_LINKS-1:0] net_valid,
    input logic [NUM_LINKS-1:0] net_ready,
    output logic [NUM_LINKS*WordW-1:0] net_word,

    output logic [NUM_LINKS-1:0] overflow_drop
);

  akt_cfg_if #(.NUM_LINKS(NUM_LINKS)) cfg ();
  akt_xing_if xing ();
  akt_lane_if #(.NUM_LINKS(NUM_LINKS)) lanes ();
  akt_net_if #(.NUM_PORTS(NUM_LINKS)) net ();
  akt_stat_if #(.NUM_LINKS(NUM_LINKS)) stat ();

  // Only the enable crossing and the cluster enable are used by the queues
  assign cfg.run = 1'b1;
  assign cfg.active = 1'b1;
  assign cfg.enable_xing = enable_xing;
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

  assign xing.strobe = 1'b0;
  assign xing.loaded = 1'b1;
  assign xing.bcid = '0;
  assign xing.orbit = '0;
  assign xing.now = '0;
  assign xing.horizon = horizon;
  assign xing.sealed = sealed;
  assign xing.collect = collect;

  assign lanes.valid = lane_valid;
  assign lanes.entry = lane_entry;

  assign net_valid = net.valid;
  assign net_word = net.word;
  assign net.ready = net_ready;

  assign overflow_drop = stat.overflow_drop;

  akt_ingress_queues #(
      .NUM_LINKS (NUM_LINKS),
      .RING_DEPTH(RING_DEPTH)
  ) u_queues (
      .clk  (clk),
      .rst  (rst),
      .cfg  (cfg.unit),
      .xing (xing.reader),
      .lanes(lanes.sink),
      .net  (net.source),
      .stat (stat.queues)
  );

endmodule
