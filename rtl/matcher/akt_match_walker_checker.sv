// Assertions for akt_match_walker
module akt_match_walker_checker #(
    parameter int LIST_SLOTS = 16,
    parameter int HIT_DEPTH = 64,
    parameter int SLOT_GROUPS = 4,
    parameter int ADDR_W = 7,
    parameter int COUNT_W = 12,
    parameter int EARLY_HITS = 48
) (
    input logic clk,
    input logic rst,

    input logic                                               alloc_valid,
    input logic [$clog2(LIST_SLOTS)-1:0]                      alloc_slot,
    input logic [        LIST_SLOTS-1:0]                      slot_active,
    input logic [        LIST_SLOTS-1:0]                      slot_sent,
    input logic [        LIST_SLOTS-1:0]                      slot_arrive,
    input logic [        LIST_SLOTS-1:0]                      accept,
    input logic [        LIST_SLOTS-1:0][$clog2(HIT_DEPTH):0] slot_fill,
    input logic [        LIST_SLOTS-1:0][        COUNT_W-1:0] slot_issue_left,
    input logic [        LIST_SLOTS-1:0][        COUNT_W-1:0] slot_remaining,
    input logic [        LIST_SLOTS-1:0][                1:0] slot_fetch,
    input logic [        LIST_SLOTS-1:0][                1:0] slot_gain,
    input logic [        LIST_SLOTS-1:0][$clog2(HIT_DEPTH):0] slot_fill_picked,

    input logic [LIST_SLOTS-1:0]              good_arrive,
    input logic [LIST_SLOTS-1:0]              void_arrive,
    input logic [LIST_SLOTS-1:0]              filler_write,
    input logic [LIST_SLOTS-1:0]              slot_stopped,
    input logic [LIST_SLOTS-1:0]              slot_paused,
    input logic [LIST_SLOTS-1:0]              slot_settled,
    input logic [LIST_SLOTS-1:0]              slot_early_cut,
    input logic [LIST_SLOTS-1:0]              slot_late_cut,
    input logic [LIST_SLOTS-1:0]              slot_early_hit,
    input logic [LIST_SLOTS-1:0]              late_hit_error,
    input logic [LIST_SLOTS-1:0]              last_pointer_error,
    input logic [LIST_SLOTS-1:0][COUNT_W-1:0] slot_cut_place,

    input logic [LIST_SLOTS-1:0]                           slot_clustered,
    input logic [LIST_SLOTS-1:0]                           slot_size_next,
    input logic [LIST_SLOTS-1:0]                           origin_arrive,
    input logic [LIST_SLOTS-1:0]                           origin_filler,
    input logic [LIST_SLOTS-1:0]                           slot_cut_empty,
    input logic [LIST_SLOTS-1:0]                           cut,
    input logic [LIST_SLOTS-1:0][             COUNT_W-1:0] slot_index,
    input logic [LIST_SLOTS-1:0][             COUNT_W-1:0] slot_last_index,
    input logic [LIST_SLOTS-1:0][$clog2(EARLY_HITS+1)-1:0] slot_early_room,

    input logic [SLOT_GROUPS-1:0]             hit_re,
    input logic [SLOT_GROUPS-1:0][ADDR_W-1:0] hit_raddr,
    input logic [SLOT_GROUPS-1:0]             hit_we,
    input logic [SLOT_GROUPS-1:0][ADDR_W-1:0] hit_waddr
);

  localparam int Members = LIST_SLOTS / SLOT_GROUPS;

  // New lists take free slots
  a_alloc_free :
  assert property (@(posedge clk) disable iff (rst) alloc_valid |-> !slot_active[alloc_slot]);

  for (genvar slot = 0; slot < LIST_SLOTS; slot++) begin : g_slot
    // The answer of an accepted read arrives two cycles later
    a_answer_after_two :
    assert property (@(posedge clk) disable iff (rst)
        !rst && accept[slot] |-> ##2 slot_arrive[slot]);

    a_arrive_accepted :
    assert property (@(posedge clk) disable iff (rst) slot_arrive[slot] |-> $past(accept[slot], 2));

    // Read-ahead credit: hits held and in flight fit the slot's buffer
    a_credit :
    assert property (@(posedge clk) disable iff (rst)
        slot_active[slot] |->
        int'(slot_fill[slot]) + int'(slot_sent[slot]) + int'(slot_arrive[slot]) <= HIT_DEPTH);

    a_credit_at_accept :
    assert property (@(posedge clk) disable iff (rst)
        accept[slot] |->
        int'(slot_fill[slot]) + int'(slot_sent[slot]) + int'(slot_arrive[slot]) < HIT_DEPTH);

    a_accept_within_count :
    assert property (@(posedge clk) disable iff (rst)
        accept[slot] |-> slot_active[slot] && slot_issue_left[slot] != '0);

    // A stopped slot writes no answer, and a paused one makes no offer
    a_stopped_stays :
    assert property (@(posedge clk) disable iff (rst)
        !rst && slot_stopped[slot] && !(alloc_valid && alloc_slot == $clog2(
        LIST_SLOTS
    )'(slot)) |=> slot_stopped[slot]);

    a_stopped_no_read :
    assert property (@(posedge clk) disable iff (rst) slot_stopped[slot] |-> !accept[slot]);

    a_filler_alone :
    assert property (@(posedge clk) disable iff (rst)
        filler_write[slot] |-> !good_arrive[slot] && !void_arrive[slot] && slot_stopped[slot]);

    // An early cut settles the slot and lies in the held words, one more on
    // a clustered link for a size word at place EARLY_HITS
    a_early_cut_settled :
    assert property (@(posedge clk) disable iff (rst)
        slot_active[slot] && slot_early_cut[slot] |->
        slot_settled[slot] && slot_stopped[slot] &&
        int'(slot_cut_place[slot]) <= EARLY_HITS + int'(slot_clustered[slot]));

    // Cluster framing: only a clustered slot finds origin words, the word
    // after one is its size word, and a list cut before its first word is
    // an early cut
    a_origin_clustered :
    assert property (@(posedge clk) disable iff (rst)
        origin_arrive[slot] |-> slot_clustered[slot] && !slot_size_next[slot]);

    a_size_after_origin :
    assert property (@(posedge clk) disable iff (rst)
        !rst && origin_arrive[slot] && !cut[slot] |=>
        slot_size_next[slot] || (alloc_valid && alloc_slot == $clog2(
        LIST_SLOTS
    )'(slot)));

    a_origin_filler_late :
    assert property (@(posedge clk) disable iff (rst)
        origin_filler[slot] |-> origin_arrive[slot] && cut[slot] && !slot_early_cut[slot]);

    a_cut_empty_early :
    assert property (@(posedge clk) disable iff (rst)
        slot_active[slot] && slot_cut_empty[slot] |-> slot_early_cut[slot]);

    // The hold waits for the size word of an origin word at the last held
    // place
    a_hold_waits_for_size :
    assert property (@(posedge clk) disable iff (rst)
        origin_arrive[slot] && !cut[slot] && slot_index[slot] != slot_last_index[slot] &&
        int'(slot_index[slot]) + 1 == int'(slot_early_room[slot]) &&
        !(alloc_valid && alloc_slot == $clog2(
        LIST_SLOTS
    )'(slot)) |=> !slot_settled[slot]);

    c_origin_at_last_held_place :
    cover property (@(posedge clk) disable iff (rst)
        origin_arrive[slot] && int'(slot_index[slot]) + 1 == int'(slot_early_room[slot]));

    c_origin_early_cut :
    cover property (@(posedge clk) disable iff (rst)
        origin_arrive[slot] && cut[slot] && !origin_filler[slot]);

    c_origin_late_cut :
    cover property (@(posedge clk) disable iff (rst) origin_filler[slot]);

    c_cut_empty :
    cover property (@(posedge clk) disable iff (rst) slot_active[slot] && slot_cut_empty[slot]);

    c_void_answer :
    cover property (@(posedge clk) disable iff (rst) void_arrive[slot]);

    c_pause :
    cover property (@(posedge clk) disable iff (rst) slot_paused[slot] && slot_active[slot]);

    c_early_cut :
    cover property (@(posedge clk) disable iff (rst) slot_active[slot] && slot_early_cut[slot]);

    c_late_cut :
    cover property (@(posedge clk) disable iff (rst) slot_late_cut[slot] && filler_write[slot]);

    c_early_hit_error :
    cover property (@(posedge clk) disable iff (rst) slot_active[slot] && slot_early_hit[slot]);

    c_late_hit_error :
    cover property (@(posedge clk) disable iff (rst) late_hit_error[slot]);

    c_last_cell_pointer_error :
    cover property (@(posedge clk) disable iff (rst) last_pointer_error[slot]);

    // The fill is picked from steps worked out for gains of up to 2 hits
    a_fill_gain :
    assert property (@(posedge clk) disable iff (rst)
        slot_active[slot] |-> slot_gain[slot] <= 2'd2 &&
        int'(slot_fill_picked[slot]) ==
        int'(slot_fill[slot]) + int'(slot_gain[slot]) - int'(slot_fetch[slot]));

    // The output fetches only hits that have arrived, and never past the list
    a_fetch_arrived :
    assert property (@(posedge clk) disable iff (rst)
        slot_fetch[slot] != '0 |->
        slot_active[slot] && int'(slot_fetch[slot]) <= int'(slot_fill[slot]) &&
        int'(slot_fetch[slot]) <= int'(slot_remaining[slot]));
  end

  for (genvar group = 0; group < SLOT_GROUPS; group++) begin : g_group
    logic [Members-1:0] arriving;

    for (genvar member = 0; member < Members; member++) begin : g_member
      assign arriving[member] = good_arrive[member*SLOT_GROUPS+group] ||
          filler_write[member*SLOT_GROUPS+group];
    end

    // Every answer has its group's write port
    a_one_write :
    assert property (@(posedge clk) disable iff (rst) $onehot0(arriving));

    // The macro's read of a row written in the same cycle is undefined
    a_no_read_of_written_row :
    assert property (@(posedge clk) disable iff (rst)
        hit_re[group] && hit_we[group] |-> hit_raddr[group] != hit_waddr[group]);
  end

endmodule

bind akt_match_walker akt_match_walker_checker #(
    .LIST_SLOTS(LIST_SLOTS),
    .HIT_DEPTH(HIT_DEPTH),
    .SLOT_GROUPS(SlotGroups),
    .ADDR_W(HitAddrW),
    .COUNT_W(akt_pkg::ListCountW),
    .EARLY_HITS(akt_pkg::EarlyHits)
) u_akt_match_walker_checker (
    .clk(clk),
    .rst(rst),
    .alloc_valid(alloc_valid),
    .alloc_slot(alloc_slot),
    .slot_active(slot_active),
    .slot_sent(slot_sent),
    .slot_arrive(slot_arrive),
    .accept(accept),
    .slot_fill(slot_fill),
    .slot_issue_left(slot_issue_left),
    .slot_remaining(slot_remaining),
    .slot_fetch(slot_fetch),
    .slot_gain(slot_gain),
    .slot_fill_picked(slot_fill_picked),
    .good_arrive(good_arrive),
    .void_arrive(slot_arrive & ~good_arrive),
    .filler_write(filler_write),
    .slot_stopped(slot_stopped),
    .slot_paused(slot_pause_flags),
    .slot_settled(slot_settled),
    .slot_early_cut(slot_early_cut),
    .slot_late_cut(slot_late_cut_flags),
    .slot_early_hit(slot_early_hit),
    .late_hit_error(slot_late_hit_error),
    .last_pointer_error(slot_last_pointer_error),
    .slot_cut_place(slot_cut_place),
    .slot_clustered(slot_clustered),
    .slot_size_next(slot_size_next),
    .origin_arrive(origin_arrive),
    .origin_filler(origin_filler),
    .slot_cut_empty(slot_cut_empty),
    .cut(slot_cut),
    .slot_index(slot_index),
    .slot_last_index(slot_last_index),
    .slot_early_room(slot_early_room),
    .hit_re(hit_re),
    .hit_raddr(hit_raddr),
    .hit_we(hit_we),
    .hit_waddr(hit_waddr)
);
