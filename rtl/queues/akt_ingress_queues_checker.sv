// Assertions on the lane streams and the words offered to the network
module akt_ingress_queues_checker
  import akt_pkg::*;
#(
    parameter int NUM_LINKS  = 16,
    parameter int RING_DEPTH = 512
) (
    input logic clk,
    input logic rst,

    input xing_t enable_xing,
    input xing_t horizon,
    input xing_t collect,
    input xing_t sealed,

    input logic        [NUM_LINKS-1:0] lane_valid,
    input lane_entry_t [NUM_LINKS-1:0] lane_entry,

    input logic      [NUM_LINKS-1:0] net_valid,
    input logic      [NUM_LINKS-1:0] net_ready,
    input net_word_t [NUM_LINKS-1:0] net_word
);

  localparam int BankW = $clog2(NUM_LINKS);
  localparam int NumPairs = NUM_LINKS / 2;

  a_quiet_in_reset :
  assert property (@(posedge clk) rst |-> net_valid == '0);

  for (genvar lane = 0; lane < NUM_LINKS; lane++) begin : g_lane
    logic hit_in;
    logic close_in;
    logic fire;
    logic marker_out;
    logic [BankW-1:0] bank;
    xing_t open_xing;
    xing_t due[NUM_LINKS];
    xing_t word_xing;

    assign hit_in = !rst && lane_valid[lane] && lane_entry[lane].kind == LANE_HIT;
    assign close_in = !rst && lane_valid[lane] && lane_entry[lane].kind == LANE_CLOSE;
    assign fire = net_valid[lane] && net_ready[lane];
    assign marker_out = net_word[lane].kind == NET_MARKER;
    assign bank = net_word[lane].bank[BankW-1:0];

    // Oldest crossing the lane stream has not closed yet
    always_ff @(posedge clk) begin
      if (rst) begin
        open_xing <= enable_xing;
      end else if (close_in) begin
        open_xing <= lane_entry[lane].xing + 1'b1;
      end
    end

    // Per bank, the oldest crossing of this lane without its marker on the
    // network. Every word offered to a bank must be of that crossing, so it
    // also gives the word's full crossing.
    for (genvar target = 0; target < NUM_LINKS; target++) begin : g_bank
      logic [BankW-1:0] first_offset;

      assign first_offset = BankW'(target - lane) - enable_xing[BankW-1:0];

      always_ff @(posedge clk) begin
        if (rst) begin
          due[target] <= enable_xing + xing_t'(first_offset);
        end else if (fire && marker_out && bank == BankW'(target)) begin
          due[target] <= due[target] + xing_t'(NUM_LINKS);
        end
      end
    end

    assign word_xing = due[bank];

    // Lane stream as the link ingress must send it
    a_lane_hit_in_open_crossing :
    assert property (@(posedge clk) disable iff (rst)
        hit_in |-> lane_entry[lane].xing == open_xing);

    a_lane_close_not_behind :
    assert property (@(posedge clk) disable iff (rst) close_in |-> $signed(
        lane_entry[lane].xing - open_xing
    ) >= 0);

    // Per lane and bank, the words leave in stream order: the hits of the
    // oldest open crossing of the bank, then its marker. So every crossing
    // from the enable crossing on gets one marker in each bank's order.
    a_bank_order :
    assert property (@(posedge clk) disable iff (rst)
        net_valid[lane] |-> net_word[lane].xing == word_xing[XingLowW-1:0]);

    a_marker_in_order :
    assert property (@(posedge clk) disable iff (rst)
        fire && marker_out |-> net_word[lane].xing == word_xing[XingLowW-1:0]);

    a_hit_after_older_markers :
    assert property (@(posedge clk) disable iff (rst)
        fire && !marker_out |-> net_word[lane].xing == word_xing[XingLowW-1:0]);

    a_word_addressed :
    assert property (@(posedge clk) disable iff (rst)
        net_valid[lane] |-> net_word[lane].bank ==
        link_idx_t'(BankW'(net_word[lane].xing[BankW-1:0] + BankW'(lane))) &&
        net_word[lane].link == link_idx_t'(lane) && net_word[lane].blocked == '0);

    // Nothing early
    a_deskew :
    assert property (@(posedge clk) disable iff (rst) net_valid[lane] |-> $signed(
        word_xing - horizon
    ) <= 0);

    a_ring_guard :
    assert property (@(posedge clk) disable iff (rst)
        net_valid[lane] |-> word_xing - collect < xing_t'(RING_DEPTH));

    a_seal_span :
    assert property (@(posedge clk) disable iff (rst)
        net_valid[lane] |-> word_xing - sealed < xing_t'(SealSpan));

    c_marker_sent :
    cover property (@(posedge clk) disable iff (rst) fire && marker_out);

    c_marker_out_of_crossing_order :
    cover property (@(posedge clk) disable iff (rst) fire && marker_out && $signed(
        due[BankW'(bank-1'b1)] - word_xing
    ) < 0);
  end

  for (genvar pair = 0; pair < NumPairs; pair++) begin : g_pair
    a_pair_apart :
    assert property (@(posedge clk) disable iff (rst)
        net_valid[pair] && net_valid[pair+NumPairs] |->
        net_word[pair].bank[BankW-1] != net_word[pair+NumPairs].bank[BankW-1]);

    c_pair_both :
    cover property (@(posedge clk) disable iff (rst) net_valid[pair] && net_valid[pair+NumPairs]);
  end

endmodule

bind akt_ingress_queues akt_ingress_queues_checker #(
    .NUM_LINKS (NUM_LINKS),
    .RING_DEPTH(RING_DEPTH)
) u_akt_ingress_queues_checker (
    .clk(clk),
    .rst(rst),
    .enable_xing(cfg.enable_xing),
    .horizon(xing.horizon),
    .collect(xing.collect),
    .sealed(xing.sealed),
    .lane_valid(lanes.valid),
    .lane_entry(lanes.entry),
    .net_valid(net.valid),
    .net_ready(net.ready),
    .net_word(net.word)
);
