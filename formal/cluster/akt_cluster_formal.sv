// Proof harness of one cluster finder at a small size
module akt_cluster_formal
  import akt_pkg::*;
#(
    parameter int OPEN_CLUSTERS = 2,
    parameter int PIXELS_MAX = 3
) (
    input logic        clk,
    input logic        rst,
    input logic        in_valid,
    input lane_entry_t in_entry
);

  localparam int Slots = 2 * OPEN_CLUSTERS + 2;
  localparam int SlotW = $clog2(Slots);
  localparam int Depth = Slots + 2;
  localparam int DepthW = $clog2(Depth + 1);
  localparam int CountW = 16;

  typedef logic [CountW-1:0] count_t;

  logic        out_valid;
  lane_entry_t out_entry;
  logic        cluster_sent;
  logic        split_full;
  logic        split_size;

  akt_cluster_finder #(
      .OPEN_CLUSTERS(OPEN_CLUSTERS),
      .PIXELS_MAX(PIXELS_MAX)
  ) u_finder (
      .clk(clk),
      .rst(rst),
      .in_valid(in_valid),
      .in_entry(in_entry),
      .out_valid(out_valid),
      .out_entry(out_entry),
      .cluster_sent(cluster_sent),
      .split_full(split_full),
      .split_size(split_size)
  );

  // The run opens with a reset, and a reset can come at any time after it
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end
  end

  // Every hit between two closes has the crossing of that run of hits, and
  // each close moves on to the next crossing. Closes, coordinates, ToT and
  // flags are free.
  xing_low_t segment_xing;
  logic in_hit;
  logic in_close;

  assign in_hit   = in_valid && in_entry.kind == LANE_HIT;
  assign in_close = in_valid && in_entry.kind == LANE_CLOSE;

  always_comb begin
    if (in_hit) begin
      assume (in_entry.xing == XingW'(segment_xing));
    end
  end

  // Closes taken and not yet sent, with the hits and crossing of their run
  count_t [Depth-1:0] closed_hits;
  xing_low_t [Depth-1:0] closed_xing;
  logic [DepthW-1:0] closed_count;
  count_t segment_hits;
  count_t out_pixels;
  logic origin_last;

  logic out_close;
  logic out_hit;
  logic out_origin;
  count_t word_pixels;
  xing_low_t expected_xing;
  cluster_size_t out_size;

  assign out_close = out_valid && out_entry.kind == LANE_CLOSE;
  assign out_hit = out_valid && out_entry.kind == LANE_HIT;
  assign out_origin = out_hit && !origin_last && cluster_origin(out_entry.data[ClusterCodeW-1:0]);
  assign out_size = out_entry.data;
  assign word_pixels = !out_hit || out_origin ? '0 :
      origin_last ? count_t'(out_size.pixels) : count_t'(1);
  assign expected_xing = closed_count != '0 ? closed_xing[0] : segment_xing;

  always_ff @(posedge clk) begin
    if (in_close) begin
      segment_xing <= segment_xing + 1'b1;
    end

    if (rst) begin
      closed_count <= '0;
      segment_hits <= '0;
      out_pixels   <= '0;
      origin_last  <= 1'b0;
    end else begin
      if (out_close) begin
        for (int j = 0; j < Depth - 1; j++) begin
          closed_hits[j] <= closed_hits[j+1];
          closed_xing[j] <= closed_xing[j+1];
        end
      end
      if (in_close) begin
        for (int j = 0; j < Depth; j++) begin
          if (j == int'(closed_count) - int'(out_close)) begin
            closed_hits[j] <= segment_hits;
            closed_xing[j] <= segment_xing;
          end
        end
      end
      closed_count <= closed_count + DepthW'(in_close) - DepthW'(out_close);
      segment_hits <= in_close ? '0 : segment_hits + count_t'(in_hit);
      out_pixels   <= out_close ? '0 : out_pixels + word_pixels;
      origin_last  <= out_origin;
    end
  end

  // The properties: a crossing's pixels leave before its close and add up
  // to its hits
  logic conserve_right;
  logic order_right;

  assign conserve_right = !out_close || (closed_count != '0 && out_pixels == closed_hits[0]);
  assign order_right = !(out_hit && !origin_last) || out_entry.xing == XingW'(expected_xing);

  always_comb begin
    if (started && !rst) begin
`ifdef CONSERVE
      a_conserve : assert (conserve_right);
`endif
`ifdef ORDER
      a_order : assert (order_right);
`endif
    end
  end

`ifdef LEMMAS
  // Lemmas of the finder: its entry register, its ring, its output register,
  // and the records of each run of hits
  typedef logic [SlotW-1:0] slot_index_t;

  function automatic int distance(slot_index_t from, slot_index_t to);
    return to >= from ? int'(to) - int'(from) : int'(to) + Slots - int'(from);
  endfunction

  int used;
  int waiting;
  int ring_closes;
  int ring_words;
  logic out_has_close;
  logic entry_hit;
  logic entry_close;
  count_t out_word_pixels;
  count_t [Slots:0] run_pixels;
  logic ring_right;
  logic records_right;
  logic crossings_right;
  logic runs_right;
  logic out_right;

  assign used = distance(u_finder.head, u_finder.tail);
  assign waiting = distance(u_finder.head, u_finder.boundary);
  assign out_has_close = out_close;
  assign entry_hit = u_finder.entry_valid && u_finder.entry.kind == LANE_HIT;
  assign entry_close = u_finder.entry_valid && u_finder.entry.kind == LANE_CLOSE;
  assign out_word_pixels = word_pixels;

  always_comb begin
    int run;
    ring_right = int'(u_finder.held_count) == used - waiting &&
        int'(u_finder.held_count) <= OPEN_CLUSTERS && used <= Slots - 1 &&
        int'(u_finder.boundary) < Slots && int'(u_finder.head) < Slots &&
        int'(u_finder.tail) < Slots;
    records_right = 1'b1;
    crossings_right = 1'b1;
    ring_words = -int'(u_finder.second);
    run = 0;
    run_pixels = '0;
    for (int k = 0; k < Slots; k++) begin
      int place;
      cluster_record_t record;
      place = int'(u_finder.head) + k;
      if (place >= Slots) begin
        place = place - Slots;
      end
      record = u_finder.slot_body[place].cluster;
      ring_right = ring_right && u_finder.held[place] == (k >= waiting && k < used) &&
          u_finder.from_boundary[place] == (place >= int'(u_finder.boundary));
      if (k < used) begin
        ring_words = ring_words +
            (u_finder.slot_kind[place] == SLOT_CLUSTER && record.pixels > 1 ? 2 : 1);
        if (u_finder.slot_kind[place] == SLOT_CLOSE) begin
          ring_right = ring_right && k < waiting;
          run = run + 1;
        end else begin
          records_right = records_right && record.pixels != '0 &&
              int'(record.pixels) <= PIXELS_MAX &&
              record.full == (int'(record.pixels) == PIXELS_MAX) &&
              (k < waiting || !record.split || record.full);
          run_pixels[run] = run_pixels[run] + count_t'(record.pixels);
          if (run < ring_closes + int'(entry_close)) begin
            crossings_right = crossings_right &&
                record.xing == closed_xing[run+int'(out_has_close)];
          end else begin
            crossings_right = crossings_right && record.xing == segment_xing;
          end
        end
      end
    end
  end

  always_comb begin
    ring_closes = 0;
    for (int k = 0; k < Slots; k++) begin
      int place;
      place = int'(u_finder.head) + k;
      if (place >= Slots) begin
        place = place - Slots;
      end
      if (k < used && u_finder.slot_kind[place] == SLOT_CLOSE) begin
        ring_closes = ring_closes + 1;
      end
    end
  end

  // Every run of the ring against the close it waits for, the first run
  // with the words already sent
  always_comb begin
    runs_right = int'(closed_count) == ring_closes + int'(out_has_close) + int'(entry_close) &&
        int'(closed_count) <= Depth && (!out_has_close || closed_hits[0] == out_pixels);
    for (int j = 0; j < Depth; j++) begin
      int run;
      count_t sent;
      run  = j - int'(out_has_close);
      sent = run == 0 && !out_has_close ? out_pixels + out_word_pixels : '0;
      if (j < int'(closed_count) && run >= 0) begin
        runs_right = runs_right && closed_hits[j] == run_pixels[run] + sent;
      end
    end
    if (entry_close) begin
      runs_right = runs_right && segment_hits == '0;
    end else begin
      runs_right = runs_right && segment_hits == run_pixels[ring_closes] +
          (closed_count == '0 ? out_pixels + out_word_pixels : '0) + count_t'(entry_hit);
    end
  end

  // The entry register holds a hit of the open run
  logic entry_right;

  assign entry_right = !entry_hit || u_finder.entry.xing == XingW'(segment_xing);

  // The output register holds the origin exactly while the finder owes its
  // size word, and every hit word carries the crossing of its run
  assign out_right = u_finder.second == out_origin && (!origin_last || out_hit) &&
      (!out_hit || out_entry.xing == XingW'(expected_xing)) &&
      (!u_finder.second || (waiting != 0 &&
       u_finder.slot_kind[u_finder.head] == SLOT_CLUSTER &&
       u_finder.slot_body[u_finder.head].cluster.pixels > 1));

  always_comb begin
    if (started && !rst) begin
      l_ring : assert (ring_right && ring_words <= 2 * OPEN_CLUSTERS + 1);
      l_records : assert (records_right);
      l_crossings : assert (crossings_right);
      l_runs : assert (runs_right);
      l_out : assert (out_right);
      l_entry : assert (entry_right);
    end
  end
`endif

`ifdef REACH
  // A full table and a size-limit split, each seen before a close leaves
  logic full_seen;
  logic size_seen;

  always_ff @(posedge clk) begin
    if (rst) begin
      full_seen <= 1'b0;
      size_seen <= 1'b0;
    end else begin
      full_seen <= full_seen || split_full;
      size_seen <= size_seen || split_size;
    end
  end

  always_comb begin
    if (started && !rst) begin
      c_split_full : cover (split_full);
      c_split_size : cover (split_size);
      c_both_then_close : cover (full_seen && size_seen && out_close);
      c_size_word_of_full : cover (origin_last && out_size.pixels == ClusterSizeW'(PIXELS_MAX));
    end
  end
`endif

endmodule
