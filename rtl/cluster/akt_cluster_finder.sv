// Cluster finder of one link. Each lane entry is registered first. Hits of
// the open crossing then join or open clusters in a ring of slots, and a
// close turns the held clusters into records waiting to leave, followed by
// the close itself. The head of the ring leaves one word a cycle: a close, a
// lone hit, or the origin and then the size word of a larger cluster.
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

  localparam int Slots = 2 * OPEN_CLUSTERS + 2;
  localparam int SlotW = $clog2(Slots);
  localparam int HeldW = $clog2(OPEN_CLUSTERS + 1);
  localparam int ColumnW = 9;
  localparam int RowW = 10;
  localparam int HitTotW = 4;

  typedef logic [SlotW-1:0] slot_index_t;
  typedef logic [HeldW-1:0] held_count_t;
  typedef logic [ClusterSizeW-1:0] pixels_t;
  typedef logic [ClusterTotW-1:0] tot_t;

  if (OPEN_CLUSTERS < 1) begin : g_open_check
    $error("OPEN_CLUSTERS must be at least 1");
  end
  if (PIXELS_MAX < 2 || PIXELS_MAX > ClusterPixelsMax) begin : g_size_check
    $error("PIXELS_MAX must be 2 to %0d", ClusterPixelsMax);
  end

  function automatic slot_index_t slot_add(input slot_index_t base, input int step);
    int sum;
    sum = int'(base) + step;
    return slot_index_t'(sum >= Slots ? sum - Slots : sum);
  endfunction

  function automatic tot_t tot_add(input tot_t sum, input logic [HitTotW-1:0] tot);
    logic [ClusterTotW:0] wide;
    wide = {1'b0, sum} + {{(ClusterTotW - HitTotW + 1) {1'b0}}, tot};
    return wide[ClusterTotW] ? '1 : wide[ClusterTotW-1:0];
  endfunction

  // Full clusters in a row from the given place of the held part
  function automatic held_count_t full_run(input logic [OPEN_CLUSTERS-1:0] full, input int first);
    held_count_t length;
    logic going;
    length = '0;
    going  = 1'b1;
    for (int k = first; k < OPEN_CLUSTERS; k++) begin
      going  = going && full[k];
      length = length + held_count_t'(going);
    end
    return length;
  endfunction

  function automatic logic [Slots-1:0] lowest_one(input logic [Slots-1:0] bits);
    return bits & ~(bits - 1'b1);
  endfunction

  function automatic logic [Slots-1:0] from_mask(input slot_index_t first);
    logic [Slots-1:0] mask;
    for (int i = 0; i < Slots; i++) begin
      mask[i] = i >= int'(first);
    end
    return mask;
  endfunction

  // Ring. From the head: records waiting to leave up to the boundary, then
  // the held clusters up to the tail.
  cluster_slot_kind_e [Slots-1:0] slot_kind;
  cluster_slot_t [Slots-1:0] slot_body;
  slot_index_t head;
  slot_index_t boundary;
  slot_index_t tail;
  held_count_t held_count;
  logic [Slots-1:0] held;
  logic [Slots-1:0] from_boundary;
  logic second;

  // Entry register. The lane's entry arrives behind the lane's reset mask and
  // fans out to the compare of every slot, so we register it here first at
  // the cost of a cycle.
  logic entry_valid;
  lane_entry_t entry;
  hit_t hit;
  logic entry_hit;
  logic entry_close;
  logic [ColumnW:0] column_up;
  logic [RowW:0] row_up;
  /* verilator lint_off UNUSEDSIGNAL */
  hit_t in_hit;
  /* verilator lint_on UNUSEDSIGNAL */

  assign in_hit = hit_t'(in_entry.data);

  always_ff @(posedge clk) begin
    if (rst) begin
      entry_valid <= 1'b0;
    end else begin
      entry_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    entry <= in_entry;
    column_up <= {1'b0, in_hit.column} + 1'b1;
    row_up <= {1'b0, in_hit.row} + 1'b1;
  end

  assign hit = hit_t'(entry.data);
  assign entry_hit = entry_valid && entry.kind == LANE_HIT;
  assign entry_close = entry_valid && entry.kind == LANE_CLOSE;

  // Compare and update of every slot
  logic [Slots-1:0] match;
  logic [Slots-1:0] fills;
  cluster_record_t [Slots-1:0] joined;

  for (genvar i = 0; i < Slots; i++) begin : g_slot
    cluster_record_t record;
    logic column_near;
    logic row_near;

    assign record = slot_body[i].cluster;
    assign column_near = {1'b0, record.column_low} <= column_up &&
        {1'b0, record.column_high} + 1'b1 >= {1'b0, hit.column};
    assign row_near = {1'b0, record.row_low} <= row_up &&
        {1'b0, record.row_high} + 1'b1 >= {1'b0, hit.row};
    assign match[i] = held[i] && !record.full && record.chip == hit.chip && column_near && row_near;
    assign fills[i] = record.pixels == pixels_t'(PIXELS_MAX - 1);

    always_comb begin
      joined[i] = record;
      if (hit.column < record.column_low) begin
        joined[i].column_low = hit.column;
      end
      if (hit.column > record.column_high) begin
        joined[i].column_high = hit.column;
      end
      if (hit.row < record.row_low) begin
        joined[i].row_low = hit.row;
      end
      if (hit.row > record.row_high) begin
        joined[i].row_high = hit.row;
      end
      joined[i].pixels = record.pixels + 1'b1;
      joined[i].tot = tot_add(record.tot, hit.tot);
      joined[i].flags = record.flags | hit.flags;
      joined[i].full = fills[i];
      joined[i].split = record.split || fills[i];
    end
  end

  // Oldest match, the first from the boundary
  logic [Slots-1:0] match_late;
  logic [Slots-1:0] pick;
  logic hit_joins;
  logic hit_opens;
  logic table_full;
  logic push_out;

  assign match_late = match & from_boundary;
  assign pick = match_late != '0 ? lowest_one(match_late) : lowest_one(match);
  assign hit_joins = entry_hit && match != '0;
  assign hit_opens = entry_hit && match == '0;
  assign table_full = held_count == held_count_t'(OPEN_CLUSTERS);
  assign push_out = hit_opens && table_full;

  // Full clusters at the boundary, from registers alone
  logic [OPEN_CLUSTERS-1:0] held_full;
  held_count_t lead_full;
  held_count_t lead_full_behind;
  logic oldest_full;

  always_comb begin
    held_full = '0;
    for (int k = 0; k < OPEN_CLUSTERS; k++) begin
      for (int i = 0; i < Slots; i++) begin
        if (slot_add(boundary, k) == slot_index_t'(i)) begin
          held_full[k] = held[i] && slot_body[i].cluster.full;
        end
      end
    end
  end

  assign lead_full = full_run(held_full, 0);
  assign lead_full_behind = full_run(held_full, 1);
  assign oldest_full = held_full[0];

  // The same runs as slots: the full run from the boundary, and the one
  // right behind the oldest held cluster. They are found with gates on the
  // held flags, without the counts' adds.
  logic [Slots-1:0] full_slot;
  logic [Slots-1:0] boundary_slot;
  logic [Slots-1:0] lead_slots;
  logic [Slots-1:0] behind_slots;

  assign boundary_slot = Slots'(1) << boundary;

  always_comb begin
    for (int i = 0; i < Slots; i++) begin
      full_slot[i] = held[i] && slot_body[i].cluster.full;
    end
    lead_slots   = '0;
    behind_slots = '0;
    for (int i = 0; i < Slots; i++) begin
      logic run;
      run = 1'b1;
      for (int k = 0; k < OPEN_CLUSTERS; k++) begin
        int place;
        place = (i - k + Slots) % Slots;
        run   = run && full_slot[place];
        if (run && boundary_slot[place]) begin
          lead_slots[i] = 1'b1;
        end
        if (run && boundary_slot[(place+Slots-1)%Slots] && k < OPEN_CLUSTERS - 1) begin
          behind_slots[i] = 1'b1;
        end
      end
    end
  end

  // Boundary and held part. Every outcome of the entry is worked out from
  // registers, and the late hit_opens and push_out only gate bits at the end.
  // The held slots are built with gates rather than a select, so that
  // synthesis cannot move a compare behind the late select.
  slot_index_t tail_next;
  slot_index_t boundary_stay;
  slot_index_t boundary_push;
  slot_index_t boundary_close;
  held_count_t count_stay;
  held_count_t count_open;
  held_count_t count_push;
  logic [Slots-1:0] leave_stay;
  logic [Slots-1:0] leave_push;
  logic [Slots-1:0] tail_slot;
  logic [Slots-1:0] from_stay;
  logic [Slots-1:0] from_push;
  logic [Slots-1:0] from_close;
  slot_index_t boundary_next;
  held_count_t held_count_next;
  logic [Slots-1:0] held_next;
  logic [Slots-1:0] from_boundary_next;

  assign tail_next = hit_opens || entry_close ? slot_add(tail, 1) : tail;

  assign boundary_stay = slot_add(boundary, int'(lead_full));
  assign boundary_push = slot_add(boundary, 1 + int'(lead_full_behind));
  assign boundary_close = slot_add(tail, 1);
  assign count_stay = held_count - lead_full;
  assign count_open = count_stay + 1'b1;
  assign count_push = held_count - lead_full_behind;
  assign leave_stay = lead_slots;
  assign leave_push = boundary_slot | behind_slots;
  assign tail_slot = Slots'(1) << tail;
  assign from_stay = from_mask(boundary_stay);
  assign from_push = from_mask(boundary_push);
  assign from_close = from_mask(boundary_close);

  // The held part runs from the boundary up to the tail, so an open adds the
  // tail slot, and the slots that leave at the boundary come off.
  always_comb begin
    boundary_next = boundary_stay;
    held_count_next = count_stay;
    held_next = held & ~(leave_stay & ~{Slots{push_out}}) & ~(leave_push & {Slots{push_out}}) |
        tail_slot & {Slots{hit_opens}};
    from_boundary_next = (from_stay & ~{Slots{push_out}}) | (from_push & {Slots{push_out}});
    if (entry_close) begin
      boundary_next = boundary_close;
      held_count_next = '0;
      held_next = '0;
      from_boundary_next = from_close;
    end else if (push_out) begin
      boundary_next   = boundary_push;
      held_count_next = count_push;
    end else if (hit_opens) begin
      held_count_next = count_open;
    end
  end

  // New records
  cluster_record_t opened;
  cluster_close_t  closing;

  always_comb begin
    opened = '0;
    opened.chip = hit.chip;
    opened.column_low = hit.column;
    opened.column_high = hit.column;
    opened.row_low = hit.row;
    opened.row_high = hit.row;
    opened.pixels = pixels_t'(1);
    opened.tot = tot_t'(hit.tot);
    opened.flags = hit.flags;
    opened.xing = entry.xing[XingLowW-1:0];
  end

  always_comb begin
    closing = '0;
    closing.last = entry.xing;
    closing.data = entry.data;
  end

  // Slot writes. Every hit writes its new cluster into the tail slot, which
  // is free and only joins the ring if the hit opens a cluster. This keeps
  // the late match out of the tail's write select. A pushed cluster sits at
  // the boundary and is never the tail or a joined slot, so the cases never
  // meet.
  always_ff @(posedge clk) begin
    for (int i = 0; i < Slots; i++) begin
      if (tail == slot_index_t'(i) && entry_hit) begin
        slot_kind[i] <= SLOT_CLUSTER;
        slot_body[i].cluster <= opened;
      end else if (tail == slot_index_t'(i) && entry_close) begin
        slot_kind[i] <= SLOT_CLOSE;
        slot_body[i].close <= closing;
      end else if (entry_hit && pick[i]) begin
        slot_body[i].cluster <= joined[i];
      end else if (push_out && !oldest_full && boundary == slot_index_t'(i)) begin
        slot_body[i].cluster.split <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      boundary <= '0;
      tail <= '0;
      held_count <= '0;
      held <= '0;
      from_boundary <= '1;
    end else begin
      boundary <= boundary_next;
      tail <= tail_next;
      held_count <= held_count_next;
      held <= held_next;
      from_boundary <= from_boundary_next;
    end
  end

  // Head
  cluster_slot_kind_e head_kind;
  cluster_slot_t head_body;
  cluster_record_t head_cluster;
  cluster_close_t head_close;
  logic waiting;
  logic head_lone;
  logic head_done;
  hit_t lone_word;
  cluster_origin_t origin_word;
  cluster_size_t size_word;
  lane_entry_t word;

  always_comb begin
    head_kind = SLOT_CLUSTER;
    head_body = '0;
    for (int i = 0; i < Slots; i++) begin
      if (head == slot_index_t'(i)) begin
        head_kind = slot_kind[i];
        head_body = slot_body[i];
      end
    end
  end

  assign head_cluster = head_body.cluster;
  assign head_close = head_body.close;
  assign waiting = head != boundary;
  assign head_lone = head_cluster.pixels == pixels_t'(1);
  assign head_done = head_kind == SLOT_CLOSE || head_lone || second;

  // Kept in the record only for the boundary, and padding
  logic unused_head;
  assign unused_head = ^{head_cluster.full, head_close.spare};

  // A lone hit with the code in its low bits gives up one count of ToT
  always_comb begin
    lone_word.chip = head_cluster.chip;
    lone_word.column = head_cluster.column_low;
    lone_word.row = head_cluster.row_low;
    lone_word.tot = head_cluster.tot[HitTotW-1:0];
    lone_word.flags = head_cluster.flags;
    if (cluster_origin({lone_word.tot, lone_word.flags})) begin
      lone_word.tot = ClusterLoneTot;
    end
  end

  assign origin_word = '{
          chip: head_cluster.chip,
          column: head_cluster.column_low,
          row: head_cluster.row_low,
          code: ClusterCode
      };

  assign size_word = '{
          flags: head_cluster.flags,
          split: head_cluster.split,
          tot: head_cluster.tot,
          pixels: head_cluster.pixels,
          column_span: ClusterSizeW'(head_cluster.column_high - head_cluster.column_low),
          row_span: ClusterSizeW'(head_cluster.row_high - head_cluster.row_low)
      };

  always_comb begin
    word.kind = LANE_HIT;
    word.xing = XingW'(head_cluster.xing);
    if (head_kind == SLOT_CLOSE) begin
      word.kind = LANE_CLOSE;
      word.xing = head_close.last;
      word.data = head_close.data;
    end else if (second) begin
      word.data = size_word;
    end else if (head_lone) begin
      word.data = lone_word;
    end else begin
      word.data = origin_word;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      head <= '0;
      second <= 1'b0;
      out_valid <= 1'b0;
      out_entry <= '0;
      cluster_sent <= 1'b0;
      split_full <= 1'b0;
      split_size <= 1'b0;
    end else begin
      if (waiting && head_done) begin
        head <= slot_add(head, 1);
      end
      second <= waiting && !head_done;
      out_valid <= waiting;
      if (waiting) begin
        out_entry <= word;
      end
      cluster_sent <= waiting && head_kind == SLOT_CLUSTER && !second;
      split_full   <= push_out && !oldest_full;
      split_size   <= hit_joins && (pick & fills) != '0;
    end
  end

endmodule
