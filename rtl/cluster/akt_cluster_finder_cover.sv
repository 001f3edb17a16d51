// Cover points of one cluster finder
module akt_cluster_finder_cover
  import akt_pkg::*;
#(
    parameter int OPEN_CLUSTERS = OpenClusters,
    localparam int Slots = 2 * OPEN_CLUSTERS + 2,
    localparam int SlotW = $clog2(Slots),
    localparam int HeldW = $clog2(OPEN_CLUSTERS + 1)
) (
    input logic clk,
    input logic rst,

    input logic        entry_valid,
    input lane_entry_t entry,
    input logic        out_valid,
    input lane_entry_t out_entry,
    input logic        split_full,
    input logic        split_size,

    input cluster_slot_kind_e [Slots-1:0] slot_kind,
    input cluster_slot_t      [Slots-1:0] slot_body,
    input logic               [SlotW-1:0] head,
    input logic               [SlotW-1:0] boundary,
    input logic               [SlotW-1:0] tail,
    input logic               [HeldW-1:0] held_count,
    input logic                           second,

    input logic [Slots-1:0] match,
    input logic [Slots-1:0] pick,
    input logic [Slots-1:0] fills,
    input logic             hit_joins,
    input logic             hit_opens,
    input logic             push_out,
    input logic             oldest_full
);

  localparam int HitTotW = 4;

  /* verilator lint_off UNUSEDSIGNAL */
  hit_t hit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Slots-1:0] pick_last;
  logic joins_last;
  logic [Slots-1:0] at_boundary;
  logic saturates;
  logic oldest_lone;
  logic head_lone_code;
  logic origin_out;
  int ring_words;

  assign hit = hit_t'(entry.data);
  assign at_boundary = Slots'(1) << boundary;
  assign origin_out = out_valid && out_entry.kind == LANE_HIT && cluster_origin(
      out_entry.data[ClusterCodeW-1:0]
  );

  always_comb begin
    saturates = 1'b0;
    oldest_lone = 1'b0;
    head_lone_code = 1'b0;
    ring_words = -int'(second);
    for (int i = 0; i < Slots; i++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      cluster_record_t record;
      /* verilator lint_on UNUSEDSIGNAL */
      int distance;
      record   = slot_body[i].cluster;
      distance = i >= int'(head) ? i - int'(head) : i + Slots - int'(head);
      if (pick[i] && int'(record.tot) + int'(hit.tot) > (1 << ClusterTotW) - 1) begin
        saturates = 1'b1;
      end
      if (at_boundary[i] && record.pixels == 1) begin
        oldest_lone = 1'b1;
      end
      if (head == SlotW'(i) && head != boundary && slot_kind[i] == SLOT_CLUSTER &&
          record.pixels == 1 && cluster_origin(
              {record.tot[HitTotW-1:0], record.flags}
          )) begin
        head_lone_code = 1'b1;
      end
      if (distance < (tail >= head ? int'(tail) - int'(head) : int'(tail) + Slots - int'(head))) begin
        ring_words += slot_kind[i] == SLOT_CLUSTER && record.pixels > 1 ? 2 : 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    pick_last  <= pick;
    joins_last <= hit_joins && !rst;
  end

  // Joins and opens
  c_join :
  cover property (@(posedge clk) disable iff (rst) hit_joins);

  c_open :
  cover property (@(posedge clk) disable iff (rst) hit_opens);

  c_bridge :
  cover property (@(posedge clk) disable iff (rst) hit_joins && (match & (match - 1'b1)) != '0);

  c_join_back_to_back :
  cover property (@(posedge clk) disable iff (rst) hit_joins && joins_last && pick == pick_last);

  c_edge_low :
  cover property (@(posedge clk) disable iff (rst) hit_joins && (hit.column == '0 || hit.row == '0));

  c_edge_high :
  cover property (@(posedge clk) disable iff (rst) hit_joins && (hit.column == '1 || hit.row == '1));

  c_tot_saturates :
  cover property (@(posedge clk) disable iff (rst) hit_joins && saturates);

  // Splits
  c_split_full :
  cover property (@(posedge clk) disable iff (rst) split_full);

  c_split_full_lone :
  cover property (@(posedge clk) disable iff (rst) push_out && !oldest_full && oldest_lone);

  c_split_size :
  cover property (@(posedge clk) disable iff (rst) split_size);

  c_full_behind_oldest :
  cover property (@(posedge clk) disable iff (rst) hit_joins && (pick & fills & ~at_boundary) != '0);

  c_open_behind_full_oldest :
  cover property (@(posedge clk) disable iff (rst) push_out && oldest_full);

  // Closes
  c_close_full_table :
  cover property (@(posedge clk) disable iff (rst)
      entry_valid && entry.kind == LANE_CLOSE && int'(held_count) == OPEN_CLUSTERS);

  c_close_ring_empty :
  cover property (@(posedge clk) disable iff (rst)
      entry_valid && entry.kind == LANE_CLOSE && head == tail);

  // Words out
  c_pair_out :
  cover property (@(posedge clk) disable iff (rst) origin_out);

  c_lone_hit_with_code :
  cover property (@(posedge clk) disable iff (rst) head_lone_code);

  c_words_while_hits :
  cover property (@(posedge clk) disable iff (rst)
      out_valid && out_entry.kind == LANE_HIT && entry_valid && entry.kind == LANE_HIT &&
      out_entry.xing[XingLowW-1:0] != entry.xing[XingLowW-1:0]);

  c_ring_peak :
  cover property (@(posedge clk) disable iff (rst) ring_words == 2 * OPEN_CLUSTERS + 1);

  // A reset while the finder holds words
  c_reset_with_words :
  cover property (@(posedge clk) rst && (head != tail || out_valid));

endmodule

bind akt_cluster_finder akt_cluster_finder_cover #(
    .OPEN_CLUSTERS(OPEN_CLUSTERS)
) u_cover (
    .clk(clk),
    .rst(rst),
    .entry_valid(entry_valid),
    .entry(entry),
    .out_valid(out_valid),
    .out_entry(out_entry),
    .split_full(split_full),
    .split_size(split_size),
    .slot_kind(slot_kind),
    .slot_body(slot_body),
    .head(head),
    .boundary(boundary),
    .tail(tail),
    .held_count(held_count),
    .second(second),
    .match(match),
    .pick(pick),
    .fills(fills),
    .hit_joins(hit_joins),
    .hit_opens(hit_opens),
    .push_out(push_out),
    .oldest_full(oldest_full)
);
