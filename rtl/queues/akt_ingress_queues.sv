// Ingress queues of every lane and the first-stage steering of each pair.
// Lane l feeds network port l, and lanes l and l + N/2 share first-stage
// element l. Each lane registers the frontiers beside its own compares.
module akt_ingress_queues
  import akt_pkg::*;
#(
    parameter int NUM_LINKS  = 16,
    parameter int RING_DEPTH = 512
) (
    input logic clk,
    input logic rst,

    akt_cfg_if.unit    cfg,
    akt_xing_if.reader xing,
    akt_lane_if.sink   lanes,
    akt_net_if.source  net,
    akt_stat_if.queues stat
);

  localparam int NumPairs = NUM_LINKS / 2;
  localparam int WindowDepth = 4;
  localparam int SlotW = $clog2(WindowDepth);

  // Lanes
  logic [NUM_LINKS-1:0][1:0][WindowDepth-1:0] next_candidate;
  logic [NUM_LINKS-1:0][1:0][WindowDepth-1:0] next_msb;
  logic [NUM_LINKS-1:0][SlotW-1:0] choice;
  logic [NUM_LINKS-1:0] offer;
  logic [NUM_LINKS-1:0] send;
  logic [NUM_LINKS-1:0] overflow_drop;
  net_word_t [NUM_LINKS-1:0] word;

  for (genvar lane = 0; lane < NUM_LINKS; lane++) begin : g_lane
    akt_ingress_queue #(
        .NUM_LINKS(NUM_LINKS),
        .RING_DEPTH(RING_DEPTH),
        .LANE(lane),
        .WINDOW_DEPTH(WindowDepth)
    ) u_queue (
        .clk(clk),
        .rst(rst),
        .cluster_enable(cfg.cluster_enable[lane]),
        .enable_xing(cfg.enable_xing),
        .horizon(xing.horizon),
        .collect(xing.collect),
        .sealed(xing.sealed),
        .lane_valid(lanes.valid[lane]),
        .lane_entry(lanes.entry[lane]),
        .next_candidate(next_candidate[lane]),
        .next_msb(next_msb[lane]),
        .choice(choice[lane]),
        .word(word[lane]),
        .send(send[lane]),
        .overflow_drop(overflow_drop[lane])
    );
  end

  // Pairs
  for (genvar pair = 0; pair < NumPairs; pair++) begin : g_pair
    akt_queue_pair_steer #(
        .WINDOW_DEPTH(WindowDepth)
    ) u_steer (
        .clk(clk),
        .rst(rst),
        .next_candidate({next_candidate[pair+NumPairs], next_candidate[pair]}),
        .next_msb({next_msb[pair+NumPairs], next_msb[pair]}),
        .ready({net.ready[pair+NumPairs], net.ready[pair]}),
        .offer({offer[pair+NumPairs], offer[pair]}),
        .choice({choice[pair+NumPairs], choice[pair]})
    );
  end

  // Nothing leaves while in reset. The lanes see a send even then, which the
  // reset overrides, to keep the reset out of the send path.
  assign net.valid = rst ? '0 : offer;
  assign net.word = word;
  assign send = offer & net.ready;
  assign stat.overflow_drop = rst ? '0 : overflow_drop;

endmodule
