// Cluster finder invariants
module akt_cluster_finder_checker
  import akt_pkg::*;
#(
    parameter int OPEN_CLUSTERS = OpenClusters,
    parameter int PIXELS_MAX = ClusterPixelsMax,
    localparam int Slots = 2 * OPEN_CLUSTERS + 2,
    localparam int SlotW = $clog2(Slots),
    localparam int HeldW = $clog2(OPEN_CLUSTERS + 1)
) (
    input logic clk,
    input logic rst,

    input logic        in_valid,
    input lane_entry_t in_entry,
    input logic        out_valid,
    input lane_entry_t out_entry,
    input logic        cluster_sent,
    input logic        split_full,
    input logic        split_size,

    input cluster_slot_kind_e [Slots-1:0] slot_kind,
    input cluster_slot_t      [Slots-1:0] slot_body,
    input logic               [SlotW-1:0] head,
    input logic               [SlotW-1:0] boundary,
    input logic               [SlotW-1:0] tail,
    input logic               [HeldW-1:0] held_count,
    input logic               [Slots-1:0] held,
    input logic                           second
);

  // Closes between the finder's input and its output. Two more than the
  // ring holds, for the closes in the entry and output registers.
  localparam int Depth = Slots + 2;
  localparam int DepthW = $clog2(Depth + 1);
  localparam int CountW = 16;
  localparam int AgeW = 8;
  localparam int WordsW = 8;
  localparam int LatencyMax = Slots + 1;

  typedef logic [CountW-1:0] count_t;

  typedef struct packed {
    lane_entry_t close;
    xing_low_t xing;
    count_t hits;
    logic [AgeW-1:0] age;
  } closed_t;

  function automatic logic precedes(xing_t a, xing_t b);
    xing_t difference;
    difference = a - b;
    return difference[XingW-1];
  endfunction

  function automatic int slot_distance(int from, int to);
    return to >= from ? to - from : to + Slots - from;
  endfunction

  function automatic int record_words(cluster_slot_kind_e kind, cluster_slot_t body);
    return kind == SLOT_CLUSTER && body.cluster.pixels > 1 ? 2 : 1;
  endfunction

  default clocking @(posedge clk);
  endclocking

  // Words of the ring
  int used;
  int waiting;
  logic [WordsW-1:0] pending_words;
  logic [WordsW-1:0] held_words;
  logic held_right;
  logic records_right;

  always_comb begin
    used = slot_distance(int'(head), int'(tail));
    waiting = slot_distance(int'(head), int'(boundary));
    pending_words = '0;
    held_words = '0;
    held_right = 1'b1;
    records_right = 1'b1;
    for (int k = 0; k < Slots; k++) begin
      int place;
      place = (int'(head) + k) % Slots;
      if (k < waiting) begin
        pending_words = pending_words + WordsW'(record_words(slot_kind[place], slot_body[place]));
      end else if (k < used) begin
        held_words = held_words + WordsW'(record_words(slot_kind[place], slot_body[place]));
        held_right = held_right && slot_kind[place] == SLOT_CLUSTER;
      end
      if (k < used && slot_kind[place] == SLOT_CLUSTER) begin
        records_right = records_right && slot_body[place].cluster.pixels != '0 &&
            int'(slot_body[place].cluster.pixels) <= PIXELS_MAX &&
            slot_body[place].cluster.full == (int'(slot_body[place].cluster.pixels) == PIXELS_MAX);
      end
      held_right = held_right && held[place] == (k >= waiting && k < used);
    end
    pending_words = pending_words - WordsW'(second);
  end

  a_ring_bound :
  assert property (disable iff (rst) int'(pending_words) + int'(held_words) <= 2 * OPEN_CLUSTERS + 1 &&
                   used <= Slots - 1);

  a_held_part :
  assert property (disable iff (rst) int'(held_count) == used - waiting && int'(held_count) <= OPEN_CLUSTERS &&
                   held_right);

  a_records :
  assert property (disable iff (rst) records_right);

  a_second_on_pair :
  assert property (disable iff (rst) !second || (waiting != 0 && slot_kind[head] == SLOT_CLUSTER &&
                   slot_body[head].cluster.pixels > 1));

  // Lane order at the input
  logic   segment_hits;
  xing_t  segment_xing;
  count_t segment_count;
  logic   close_seen;
  xing_t  close_last;

  a_lane_one_crossing :
  assert property (disable iff (rst) !(in_valid && in_entry.kind == LANE_HIT && segment_hits) ||
                   in_entry.xing == segment_xing);

  a_lane_next_crossing :
  assert property (disable iff (rst) !(in_valid && in_entry.kind == LANE_HIT && !segment_hits &&
                   close_seen) || precedes(
      close_last, in_entry.xing
  ));

  a_lane_close_after_hits :
  assert property (disable iff (rst) !(in_valid && in_entry.kind == LANE_CLOSE && segment_hits) ||
                   !precedes(
      in_entry.xing, segment_xing
  ));

  // Closes taken and not yet sent, with the hits of their crossing
  closed_t [Depth-1:0] closed;
  logic [DepthW-1:0] closed_count;
  logic origin_last;
  count_t out_pixels;
  logic out_close;
  logic out_hit;
  logic out_first;
  logic out_pixels_word;
  count_t word_pixels;
  xing_low_t expected_xing;
  /* verilator lint_off UNUSEDSIGNAL */
  cluster_size_t out_size;
  /* verilator lint_on UNUSEDSIGNAL */

  assign out_close = out_valid && out_entry.kind == LANE_CLOSE;
  assign out_hit = out_valid && out_entry.kind == LANE_HIT;
  assign out_first = out_hit && !origin_last;
  assign out_size = out_entry.data;
  assign out_pixels_word = out_hit && (origin_last || !cluster_origin(
      out_entry.data[ClusterCodeW-1:0]
  ));
  assign word_pixels = origin_last ? count_t'(out_size.pixels) : count_t'(1);
  assign expected_xing = closed_count != '0 ? closed[0].xing : segment_xing[XingLowW-1:0];

  always_ff @(posedge clk) begin
    if (rst) begin
      segment_hits <= 1'b0;
      segment_count <= '0;
      close_seen <= 1'b0;
      closed_count <= '0;
      origin_last <= 1'b0;
      out_pixels <= '0;
    end else begin
      for (int j = 0; j < Depth; j++) begin
        closed[j].age <= closed[j].age + 1'b1;
      end

      if (out_close) begin
        for (int j = 0; j < Depth - 1; j++) begin
          closed[j] <= closed[j+1];
          closed[j].age <= closed[j+1].age + 1'b1;
        end
      end

      if (in_valid && in_entry.kind == LANE_CLOSE) begin
        for (int j = 0; j < Depth; j++) begin
          if (j == int'(closed_count) - int'(out_close)) begin
            closed[j] <= '{
                close: in_entry,
                xing: segment_xing[XingLowW-1:0],
                hits: segment_count,
                age: AgeW'(1)
            };
          end
        end
        segment_hits <= 1'b0;
        segment_count <= '0;
        close_seen <= 1'b1;
        close_last <= in_entry.xing;
      end else if (in_valid) begin
        segment_hits  <= 1'b1;
        segment_xing  <= in_entry.xing;
        segment_count <= segment_count + 1'b1;
      end

      closed_count <= closed_count + DepthW'(in_valid && in_entry.kind == LANE_CLOSE) -
          DepthW'(out_close);
      origin_last <= out_hit && !origin_last && cluster_origin(out_entry.data[ClusterCodeW-1:0]);

      if (out_close) begin
        out_pixels <= '0;
      end else if (out_pixels_word) begin
        out_pixels <= out_pixels + word_pixels;
      end
    end
  end

  a_closes_in_order :
  assert property (disable iff (rst) int'(closed_count) <= Depth && (!out_close || closed_count != '0));

  a_close_unchanged :
  assert property (disable iff (rst) !out_close || out_entry == closed[0].close);

  a_close_latency :
  assert property (disable iff (rst) !out_close || int'(closed[0].age) <= LatencyMax);

  a_crossing_pixels :
  assert property (disable iff (rst) !out_close || out_pixels == closed[0].hits);

  a_cluster_before_close :
  assert property (disable iff (rst) !out_first || out_entry.xing == XingW'(expected_xing));

  a_pair_adjacent :
  assert property (disable iff (rst) !origin_last || out_hit);

  a_size_word_without_code :
  assert property (disable iff (rst) !origin_last || !cluster_origin(
      out_entry.data[ClusterCodeW-1:0]
  ));

  a_sent_with_first_word :
  assert property (disable iff (rst) cluster_sent == out_first);

  a_one_split :
  assert property (disable iff (rst) !(split_full && split_size));

endmodule

bind akt_cluster_finder akt_cluster_finder_checker #(
    .OPEN_CLUSTERS(OPEN_CLUSTERS),
    .PIXELS_MAX(PIXELS_MAX)
) u_checker (
    .clk(clk),
    .rst(rst),
    .in_valid(in_valid),
    .in_entry(in_entry),
    .out_valid(out_valid),
    .out_entry(out_entry),
    .cluster_sent(cluster_sent),
    .split_full(split_full),
    .split_size(split_size),
    .slot_kind(slot_kind),
    .slot_body(slot_body),
    .head(head),
    .boundary(boundary),
    .tail(tail),
    .held_count(held_count),
    .held(held),
    .second(second)
);
