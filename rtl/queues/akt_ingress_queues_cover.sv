// Cover points of the ingress queues, on their ports and interfaces
module akt_ingress_queues_cover
  import akt_pkg::*;
#(
    parameter int NUM_LINKS  = 16,
    parameter int RING_DEPTH = 512
) (
    input logic clk,
    input logic rst,

    input xing_t collect,

    input logic        [NUM_LINKS-1:0] lane_valid,
    input lane_entry_t [NUM_LINKS-1:0] lane_entry,

    input logic      [NUM_LINKS-1:0] net_valid,
    input logic      [NUM_LINKS-1:0] net_ready,
    input net_word_t [NUM_LINKS-1:0] net_word,

    input logic [NUM_LINKS-1:0] overflow_drop
);

  localparam int MarkerW = $bits(list_flags_t) + DropW;

  logic [NUM_LINKS-1:0] close_past_ring;
  logic [NUM_LINKS-1:0] marker_lost;
  logic [NUM_LINKS-1:0] marker_dropped;
  logic [NUM_LINKS-1:0] marker_flagged;
  logic [NUM_LINKS-1:0] net_fire;

  assign net_fire = net_valid & net_ready;

  for (genvar lane = 0; lane < NUM_LINKS; lane++) begin : g_lane
    list_flags_t marker_flags;
    logic [DropW-1:0] marker_count;

    assign {marker_flags, marker_count} = net_word[lane].data[MarkerW-1:0];
    assign close_past_ring[lane] = lane_valid[lane] && lane_entry[lane].kind == LANE_CLOSE
        && lane_entry[lane].xing - collect >= xing_t'(RING_DEPTH);
    assign marker_lost[lane] = net_fire[lane] && net_word[lane].kind == NET_MARKER
        && marker_flags.lost;
    assign marker_flagged[lane] = net_fire[lane] && net_word[lane].kind == NET_MARKER
        && {marker_flags.error, marker_flags.late, marker_flags.truncated} != '0;
    assign marker_dropped[lane] = net_fire[lane] && net_word[lane].kind == NET_MARKER
        && marker_count != '0;
  end

  // Queue full
  c_overflow_drop :
  cover property (@(posedge clk) disable iff (rst) overflow_drop != '0);


  c_marker_lost :
  cover property (@(posedge clk) disable iff (rst) marker_lost != '0);

  c_marker_flagged :
  cover property (@(posedge clk) disable iff (rst) marker_flagged != '0);

  c_marker_with_dropped_count :
  cover property (@(posedge clk) disable iff (rst) marker_dropped != '0);

  // Ring guard
  c_close_past_ring :
  cover property (@(posedge clk) disable iff (rst) close_past_ring != '0);

  // Network side
  c_net_held :
  cover property (@(posedge clk) disable iff (rst) (net_valid & ~net_ready) != '0);

  c_net_all_ports :
  cover property (@(posedge clk) disable iff (rst) &net_fire);

endmodule

bind akt_ingress_queues akt_ingress_queues_cover #(
    .NUM_LINKS (NUM_LINKS),
    .RING_DEPTH(RING_DEPTH)
) u_cover (
    .clk          (clk),
    .rst          (rst),
    .collect      (xing.collect),
    .lane_valid   (lanes.valid),
    .lane_entry   (lanes.entry),
    .net_valid    (net.valid),
    .net_ready    (net.ready),
    .net_word     (net.word),
    .overflow_drop(stat.overflow_drop)
);
