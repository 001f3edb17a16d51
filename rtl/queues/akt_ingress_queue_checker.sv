// Assertions on the storage and head window of one ingress lane queue
module akt_ingress_queue_checker
  import akt_pkg::*;
#(
    parameter int NUM_LINKS = 16,
    parameter int LANE = 0,
    parameter int WINDOW_DEPTH = 4,
    localparam int BankW = $clog2(NUM_LINKS),
    localparam int SlotW = $clog2(WINDOW_DEPTH),
    localparam int WindowCountW = $clog2(WINDOW_DEPTH + 1),
    localparam int AddrW = $clog2(QueueDepth),
    localparam int OccupancyW = $clog2(QueueDepth + 1),
    localparam int EntryW = 1 + 2 * XingW + 2 * BankW + 1 + HitW
) (
    input logic clk,
    input logic rst,

    input logic [  OccupancyW-1:0] occupancy,
    input logic [  OccupancyW-1:0] ram_count,
    input logic                    read_pending,
    input logic [WindowCountW-1:0] window_count,
    input logic                    ram_we,
    input logic                    ram_re,
    input logic [       AddrW-1:0] write_addr,
    input logic [       AddrW-1:0] read_addr,

    input logic full,
    input logic room_two,
    input logic cluster_enable,
    input logic in_origin,
    input logic open_truncated,
    input logic pending_write,
    input logic write_pick_pending,
    input logic in_hit,
    input logic in_close,
    input logic hit_accept,
    input logic pending_valid,
    input logic overflow_drop,

    input logic       load,
    input lane_kind_e load_kind,
    input xing_low_t  load_hit_xing,
    input xing_t      load_end,
    input xing_t      tail_xing,

    input logic [WINDOW_DEPTH-1:0][      EntryW-1:0] window,
    input logic [WINDOW_DEPTH-1:0]                   last,
    input logic [WINDOW_DEPTH-1:0][WINDOW_DEPTH-1:0] view_last,
    input logic                                      send,
    input logic [       SlotW-1:0]                   choice,

    input logic [1:0][WINDOW_DEPTH-1:0] next_candidate,
    input logic                         view_load,
    input logic                         load_pick_ram,
    input logic                         span_pick_ram,
    input logic                         span_pick_pending,

    input xing_t     enable_xing,
    input link_idx_t word_bank,
    input net_kind_e word_kind,
    input xing_low_t word_xing
);

  // Same layout as the window entry of the lane queue
  typedef struct packed {
    lane_kind_e kind;
    xing_t first;
    xing_t span;
    logic [BankW-1:0] bank;
    logic [BankW-1:0] reach;
    logic cleared;
    hit_word_t data;
  } head_entry_t;

  head_entry_t [WINDOW_DEPTH-1:0] entry;
  logic [WINDOW_DEPTH-1:0] slot_valid;
  logic [SlotW-1:0] newest;
  xing_t newest_end;

  assign entry = window;
  assign newest = SlotW'(window_count - 1'b1);
  assign newest_end = entry[newest].first + entry[newest].span;

  for (genvar slot = 0; slot < WINDOW_DEPTH; slot++) begin : g_valid
    assign slot_valid[slot] = WindowCountW'(slot) < window_count;
  end

  // Storage
  a_occupancy_within_depth :
  assert property (@(posedge clk) disable iff (rst) occupancy <= OccupancyW'(QueueDepth));

  a_occupancy_adds_up :
  assert property (@(posedge clk) disable iff (rst)
      occupancy == ram_count + OccupancyW'(read_pending) + OccupancyW'(window_count));

  a_window_within_depth :
  assert property (@(posedge clk) disable iff (rst) window_count <= WindowCountW'(WINDOW_DEPTH));

  // Registered flags and their copies
  a_full_flag :
  assert property (@(posedge clk) disable iff (rst) full == (occupancy == OccupancyW'(QueueDepth)));

  a_room_two_flag :
  assert property (@(posedge clk) disable iff (rst)
      room_two == (occupancy <= OccupancyW'(QueueDepth - 2)));

  a_pending_write_flag :
  assert property (@(posedge clk) disable iff (rst)
      pending_write == (pending_valid && !full) && write_pick_pending == pending_write &&
      span_pick_pending == pending_write);

  a_load_picks :
  assert property (@(posedge clk) disable iff (rst)
      load_pick_ram == read_pending && span_pick_ram == read_pending);

  a_ram_ports_apart :
  assert property (@(posedge clk) disable iff (rst) ram_we && ram_re |-> write_addr != read_addr);

  // Entries enter the window at the crossing the stream has reached
  a_head_hit_in_send_crossing :
  assert property (@(posedge clk) disable iff (rst)
      load && load_kind == LANE_HIT |-> load_hit_xing == tail_xing[XingLowW-1:0]);

  a_head_close_not_behind :
  assert property (@(posedge clk) disable iff (rst) load && load_kind == LANE_CLOSE |-> $signed(
      load_end - tail_xing
  ) >= 0);

  a_tail_after_window :
  assert property (@(posedge clk) disable iff (rst) window_count != '0 |-> $signed(
      tail_xing - newest_end
  ) >= $signed(
      XingW'(entry[newest].kind == LANE_CLOSE)
  ));

  // Window entries
  for (genvar slot = 0; slot < WINDOW_DEPTH; slot++) begin : g_slot
    a_slot_bank :
    assert property (@(posedge clk) disable iff (rst)
        slot_valid[slot] |-> entry[slot].bank == entry[slot].first[BankW-1:0] + BankW'(LANE));

    a_slot_reach :
    assert property (@(posedge clk) disable iff (rst)
        slot_valid[slot] |-> entry[slot].reach ==
        ((entry[slot].span >= xing_t'(NUM_LINKS - 1)) ?
        BankW'(NUM_LINKS - 1) : entry[slot].span[BankW-1:0]));

    a_slot_last :
    assert property (@(posedge clk) disable iff (rst)
        slot_valid[slot] |-> last[slot] == (entry[slot].reach == '0));

    a_hit_single :
    assert property (@(posedge clk) disable iff (rst)
        slot_valid[slot] && entry[slot].kind == LANE_HIT |-> entry[slot].span == '0);

    if (slot > 0) begin : g_after
      a_window_in_order :
      assert property (@(posedge clk) disable iff (rst) slot_valid[slot] |-> $signed(
          entry[slot].first - entry[slot-1].first - entry[slot-1].span
      ) >= $signed(
          XingW'(entry[slot-1].kind == LANE_CLOSE)
      ));
    end

    // A word never passes an older word of its lane bound for the same bank
    for (genvar older = 0; older < slot; older++) begin : g_older
      a_no_same_bank_bypass :
      assert property (@(posedge clk) disable iff (rst)
          send && choice == SlotW'(slot) |->
          BankW'(entry[slot].bank - entry[older].bank) > entry[older].reach);
    end
  end

  a_sent_word_cleared :
  assert property (@(posedge clk) disable iff (rst)
      send |-> slot_valid[choice] && entry[choice].cleared);

  // Overflow. The antecedent also needs rst low, as the disable condition is
  // not sampled and misses the last cycle of a reset.
  a_drop_reported :
  assert property (@(posedge clk) disable iff (rst)
      !rst && in_hit && !hit_accept |=> overflow_drop);

  // Cluster pairs. The word in the cycle after a taken origin word finds
  // room, and the one after a dropped origin word finds the list truncated.
  logic origin_taken_q;
  logic origin_dropped_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      origin_taken_q   <= 1'b0;
      origin_dropped_q <= 1'b0;
    end else begin
      origin_taken_q   <= in_origin && in_hit && hit_accept;
      origin_dropped_q <= in_origin && in_hit && !hit_accept;
    end
  end

  a_origin_only_clustered :
  assert property (@(posedge clk) disable iff (rst) in_origin |-> cluster_enable && in_hit);

  a_origin_taken_with_room :
  assert property (@(posedge clk) disable iff (rst) in_origin && hit_accept |-> room_two);

  a_origin_then_size :
  assert property (@(posedge clk) disable iff (rst) !(in_origin && (origin_taken_q || origin_dropped_q)));

  a_size_word_taken :
  assert property (@(posedge clk) disable iff (rst)
      origin_taken_q |-> !full && !pending_valid && !open_truncated);

  a_size_word_dropped :
  assert property (@(posedge clk) disable iff (rst) origin_dropped_q |-> open_truncated);

  c_origin_without_room :
  cover property (@(posedge clk) disable iff (rst) in_origin && in_hit && !full && !room_two);

  c_pair_at_last_room :
  cover property (@(posedge clk) disable iff (rst)
      in_origin && hit_accept && occupancy == OccupancyW'(QueueDepth - 2));

  c_overflow :
  cover property (@(posedge clk) disable iff (rst) in_hit && full);

  c_pending_merge :
  cover property (@(posedge clk) disable iff (rst) in_close && pending_valid && full);

  c_pending_replaced :
  cover property (@(posedge clk) disable iff (rst) in_close && pending_valid && !full);

  c_look_ahead :
  cover property (@(posedge clk) disable iff (rst) send && choice != '0);

  c_hit_past_marker :
  cover property (@(posedge clk) disable iff (rst)
      send && choice != '0 && entry[choice].kind == LANE_HIT && entry[0].kind == LANE_CLOSE);

  // Each bank sees every crossing of the lane closed once and in order, with
  // the crossing's hits ahead of its marker: a sent word is always of the
  // crossing its bank has open, and only a marker moves that crossing on.
  xing_t expected_q[NUM_LINKS];
  lane_kind_e chosen_kind;
  xing_t chosen_first;
  logic [BankW-1:0] chosen_bank;

  assign chosen_kind  = entry[choice].kind;
  assign chosen_first = entry[choice].first;
  assign chosen_bank  = entry[choice].bank;

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < NUM_LINKS; bank++) begin
      automatic logic [BankW-1:0] ahead = BankW'(bank) - enable_xing[BankW-1:0] - BankW'(LANE);
      if (rst) begin
        expected_q[bank] <= enable_xing + xing_t'(ahead);
      end else if (send && chosen_kind == LANE_CLOSE && chosen_bank == BankW'(bank)) begin
        expected_q[bank] <= expected_q[bank] + xing_t'(NUM_LINKS);
      end
    end
  end

  a_bank_crossing_order :
  assert property (@(posedge clk) disable iff (rst)
      send |-> chosen_first == expected_q[chosen_bank] && word_bank == link_idx_t'(chosen_bank) &&
      word_xing == chosen_first[XingLowW-1:0] &&
      (word_kind == NET_MARKER) == (chosen_kind == LANE_CLOSE));

  // Steering view. The view's own load and last-word flags equal those of
  // the window, and a candidate the queue showed for the send outcome of one
  // cycle is in the window in the next with no older entry holding its bank.
  logic view_last_apart;

  always_comb begin
    view_last_apart = 1'b0;
    for (int copy = 0; copy < WINDOW_DEPTH; copy++) begin
      view_last_apart |= |((view_last[copy] ^ last) & slot_valid);
    end
  end

  a_view_flags :
  assert property (@(posedge clk) disable iff (rst) view_load == load && !view_last_apart);

  for (genvar slot = 0; slot < WINDOW_DEPTH; slot++) begin : g_candidate
    a_candidate_in_window :
    assert property (@(posedge clk) disable iff (rst)
        !rst && next_candidate[send][slot] |=> slot_valid[slot]);

    for (genvar older = 0; older < slot; older++) begin : g_older
      a_candidate_bank_free :
      assert property (@(posedge clk) disable iff (rst)
          !rst && next_candidate[send][slot] |=>
          BankW'(entry[slot].bank - entry[older].bank) > entry[older].reach);
    end
  end

endmodule

bind akt_ingress_queue akt_ingress_queue_checker #(
    .NUM_LINKS(NUM_LINKS),
    .LANE(LANE),
    .WINDOW_DEPTH(WINDOW_DEPTH)
) u_akt_ingress_queue_checker (
    .clk(clk),
    .rst(rst),
    .occupancy(occupancy),
    .ram_count(ram_count),
    .read_pending(read_pending),
    .window_count(window_count),
    .ram_we(ram_we),
    .ram_re(ram_re),
    .write_addr(write_addr),
    .read_addr(read_addr),
    .full(full),
    .room_two(room_two),
    .cluster_enable(cluster_enable),
    .in_origin(in_origin),
    .open_truncated(open_truncated),
    .pending_write(pending_write),
    .write_pick_pending(write_pick_pending),
    .in_hit(in_hit),
    .in_close(in_close),
    .hit_accept(hit_accept),
    .pending_valid(pending_valid),
    .overflow_drop(overflow_drop),
    .load(load),
    .load_kind(load_entry.kind),
    .load_hit_xing(load_hit.xing),
    .load_end(load_close.stop - 1'b1),
    .tail_xing(tail_xing),
    .window(window),
    .last(last),
    .view_last(u_candidates.view_last),
    .send(send),
    .choice(choice),
    .next_candidate(next_candidate),
    .view_load(u_candidates.view_load),
    .load_pick_ram(load_pick_ram),
    .span_pick_ram(span_pick_ram),
    .span_pick_pending(span_pick_pending),
    .enable_xing(enable_xing),
    .word_bank(word.bank),
    .word_kind(word.kind),
    .word_xing(word.xing)
);
