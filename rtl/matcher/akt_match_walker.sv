// List walker of one matcher context. Each list to walk holds a slot, taken
// in fragment order, with its next cell, its reads left and room for
// HIT_DEPTH hits in the slot group's hit RAM. The bank gives the next cell one
// cycle after it accepts a read, so a slot can read one cell every cycle, and
// the hit arrives a cycle later. Offers to the banks are chosen a cycle ahead,
// at most one per slot group, so every answer finds its hit RAM's write port
// free. The bank checks the pointer beside the raw chase, so a read chased
// from a pointer that then fails its check comes back void: the slot drops it,
// pauses after a corrected pointer and reads again from its own register, and
// stops at an uncorrectable one. On a clustered link each slot frames its list
// from the first word, so that a pointer error never splits a cluster.
module akt_match_walker
  import akt_pkg::*;
#(
    parameter int NUM_LINKS = 16,
    parameter int LIST_SLOTS = 16,
    parameter int HIT_DEPTH = 64,
    parameter int DONE_DEPTH = 4,
    localparam int SlotW = $clog2(LIST_SLOTS),
    localparam int LinkW = $clog2(NUM_LINKS),
    localparam int SlotGroups = 4,
    localparam int GroupW = $clog2(SlotGroups),
    localparam int HitRows = 128,
    localparam int HitAddrW = $clog2(HitRows),
    localparam int HitPtrW = $clog2(HIT_DEPTH),
    localparam int RowPtrW = HitPtrW - 1
) (
    input logic clk,
    input logic rst,

    // New list
    input logic                   alloc_valid,
    input logic  [     SlotW-1:0] alloc_slot,
    input logic  [     LinkW-1:0] alloc_bank,
    input cell_t                  alloc_head,
    input logic  [ListCountW-1:0] alloc_count,
    input logic                   alloc_first,
    input logic                   alloc_clustered,

    // Last list of a trigger
    input logic      trig_end_valid,
    input trig_idx_t trig_end_slot,
    input logic      trig_end_expired,

    // Walk reads, one candidate a bank
    output logic                                    has_work,
    output logic         [NUM_LINKS-1:0]            bank_req_valid,
    output logic         [NUM_LINKS-1:0][SlotW-1:0] bank_req_slot,
    output cell_t        [NUM_LINKS-1:0]            bank_req_cell,
    output walk_source_e [NUM_LINKS-1:0]            bank_req_source,
    input  logic         [NUM_LINKS-1:0]            bank_accept,
    input  hit_word_t    [NUM_LINKS-1:0]            rsp_hit,
    input  cell_t        [NUM_LINKS-1:0]            rsp_next,
    input  cell_t        [NUM_LINKS-1:0]            rsp_link,
    input  logic         [NUM_LINKS-1:0]            rsp_void,
    input  logic         [NUM_LINKS-1:0]            rsp_hit_error,
    input  ecc_status_e  [NUM_LINKS-1:0]            rsp_next_status,

    // Slot state for the output, and the hits it fetched
    input  logic [     SlotW-1:0]                 oldest_slot,
    output logic [LIST_SLOTS-1:0]                 slot_active,
    output logic [LIST_SLOTS-1:0][     HitPtrW:0] slot_fill,
    output logic [LIST_SLOTS-1:0][ListCountW-1:0] slot_remaining,
    output logic [LIST_SLOTS-1:0][   RowPtrW-1:0] slot_row,
    input  logic [LIST_SLOTS-1:0][           1:0] slot_fetch,

    // Error state of each slot for the link word's hold and patch
    output logic [LIST_SLOTS-1:0]                 slot_settled,
    output logic [LIST_SLOTS-1:0]                 slot_covers,
    output logic [LIST_SLOTS-1:0]                 slot_early_cut,
    output logic [LIST_SLOTS-1:0][ListCountW-1:0] slot_cut_place,
    output logic [LIST_SLOTS-1:0]                 slot_cut_empty,
    output logic [LIST_SLOTS-1:0]                 slot_early_hit,
    output logic [LIST_SLOTS-1:0]                 slot_error,

    // Hit RAM reads of the output, data one cycle later
    input  logic [SlotGroups-1:0]               hit_re,
    input  logic [SlotGroups-1:0][HitAddrW-1:0] hit_raddr,
    output logic [SlotGroups-1:0][  2*HitW-1:0] hit_rdata,

    // Trigger whose lists have all been read
    output logic                  done_req,
    output trig_idx_t             done_slot,
    input  logic                  done_ack,
    output logic                  done_room,
    output logic      [SlotW+1:0] done_seq,

    output logic busy
);

  localparam int DonePtrW = $clog2(DONE_DEPTH);
  localparam int DoneCountW = $clog2(DONE_DEPTH + 1);
  localparam int SeqW = SlotW + 2;
  localparam int SlotsPerGroup = LIST_SLOTS / SlotGroups;
  localparam int FetchSteps = 4;
  localparam int FillGains = 3;

  // Ring pointers wrap by their width, and a group's slots fill its RAM
  if ((LIST_SLOTS & (LIST_SLOTS - 1)) != 0 || (HIT_DEPTH & (HIT_DEPTH - 1)) != 0 ||
      (DONE_DEPTH & (DONE_DEPTH - 1)) != 0 ||
      SlotsPerGroup * HIT_DEPTH / 2 != HitRows) begin : g_sizes
    $error("akt_match_walker: slots, hit depth and queue sizes do not fit the hit RAMs");
  end

  // Slots
  logic [LIST_SLOTS-1:0][LinkW-1:0] slot_bank;
  cell_t [LIST_SLOTS-1:0] slot_cell;
  logic [LIST_SLOTS-1:0][ListCountW-1:0] slot_issue_left;
  logic [LIST_SLOTS-1:0][HitPtrW-1:0] slot_write_ptr;
  logic [LIST_SLOTS-1:0][SeqW-1:0] slot_seq;
  logic [LIST_SLOTS-1:0] slot_sent;
  logic [LIST_SLOTS-1:0] slot_arrive;

  // Error handling of each slot
  localparam int EarlyW = $clog2(EarlyHits + 1);
  localparam int PauseCycles = 2;
  localparam int PauseW = $clog2(PauseCycles + 1);

  logic [LIST_SLOTS-1:0][EarlyW-1:0] slot_early_room;
  logic [LIST_SLOTS-1:0][ListCountW-1:0] slot_index;
  logic [LIST_SLOTS-1:0][ListCountW-1:0] slot_last_index;
  logic [LIST_SLOTS-1:0][PauseW-1:0] slot_pause;
  logic [LIST_SLOTS-1:0] slot_stopped;
  logic [LIST_SLOTS-1:0][ListCountW-1:0] slot_filler_left;
  logic [LIST_SLOTS-1:0] good_arrive;
  logic [LIST_SLOTS-1:0] filler_write;
  logic [LIST_SLOTS-1:0] filler_want;
  logic [ListCountW-1:0] place_next;
  logic [ListCountW-1:0] alloc_place;
  logic [LIST_SLOTS-1:0] slot_pause_flags;
  logic [LIST_SLOTS-1:0] slot_cut;
  logic [LIST_SLOTS-1:0] slot_late_hit_error;
  logic [LIST_SLOTS-1:0] slot_last_pointer_error;
  logic [NUM_LINKS-1:0] bank_cut;
  logic [LIST_SLOTS-1:0] slot_late_cut_flags;

  // Cluster framing of each slot
  logic [LIST_SLOTS-1:0] slot_clustered;
  logic [LIST_SLOTS-1:0] slot_size_next;
  logic [LIST_SLOTS-1:0] slot_size_early;
  logic [LIST_SLOTS-1:0] origin_arrive;
  logic [LIST_SLOTS-1:0] origin_filler;

  logic [LIST_SLOTS-1:0] want_next;
  logic [LIST_SLOTS-1:0] slot_offered;
  logic [LIST_SLOTS-1:0] slot_left_some;
  logic [LIST_SLOTS-1:0] slot_left_more;
  logic [LIST_SLOTS-1:0] slot_room_one;
  logic [LIST_SLOTS-1:0] slot_room_two;
  logic [LIST_SLOTS-1:0] accept;
  logic [LIST_SLOTS-1:0] retire;
  logic [LIST_SLOTS-1:0][1:0] slot_gain;
  logic [LIST_SLOTS-1:0][HitPtrW:0] slot_fill_picked;
  logic [SeqW-1:0] alloc_seq;

  // Place of each list's first word in its link's part
  assign alloc_place = alloc_first ? '0 : place_next;

  always_ff @(posedge clk) begin
    if (rst) begin
      place_next <= '0;
    end else if (alloc_valid) begin
      place_next <= alloc_place + alloc_count;
    end
  end

  for (genvar slot = 0; slot < LIST_SLOTS; slot++) begin : g_slot
    logic [LinkW-1:0] bank;
    logic allocate;
    logic pointer_fixed;
    logic cut;
    logic cut_early;
    logic hit_early;
    logic place_early;
    logic origin;
    logic cut_origin;
    logic size_pending;
    logic [ListCountW-1:0] index_next;
    logic [ListCountW-1:0] cut_remaining;

    assign bank = slot_bank[slot];
    assign allocate = alloc_valid && alloc_slot == SlotW'(slot);
    assign accept[slot] = slot_offered[slot] && bank_accept[bank];

    // Offers are registered, so a slot's want is for the next cycle. A slot
    // offered now is taken as accepted, so that the bank's answer stays out of
    // the next offers: it needs a second read left and room for one more hit
    // than the reads already in flight. If the bank refuses, the slot only
    // loses a cycle where it was down to its last read or credit.
    assign want_next[slot] = slot_active[slot] && slot_pause[slot] == '0 && (slot_offered[slot] ?
        slot_left_more[slot] && slot_room_two[slot] : slot_left_some[slot] && slot_room_one[slot]);

    // Answers. A void one is dropped and gives its read back. The link of the
    // last cell the list gives is never followed, so its check changes
    // nothing.
    assign good_arrive[slot] = slot_arrive[slot] && !rsp_void[bank] && !slot_stopped[slot];
    assign cut = good_arrive[slot] && rsp_next_status[bank] == ECC_UNCORRECTABLE &&
        slot_index[slot] != slot_last_index[slot];
    assign pointer_fixed = good_arrive[slot] && rsp_next_status[bank] == ECC_CORRECTED &&
        slot_index[slot] != slot_last_index[slot];
    // A size word is never classified by its own code, and it is early or
    // late with its origin word
    assign origin = slot_clustered[slot] && !slot_size_next[slot] && cluster_origin(
        rsp_hit[bank][ClusterCodeW-1:0]
    );
    assign origin_arrive[slot] = good_arrive[slot] && origin;
    assign size_pending = good_arrive[slot] ? origin : slot_size_next[slot];
    assign place_early = 32'(slot_index[slot]) < 32'(slot_early_room[slot]);
    assign hit_early = slot_size_next[slot] ? slot_size_early[slot] : place_early;
    assign slot_cut[slot] = cut;
    assign slot_late_hit_error[slot] = good_arrive[slot] && rsp_hit_error[bank] && !hit_early;
    assign slot_last_pointer_error[slot] = good_arrive[slot] &&
        rsp_next_status[bank] == ECC_UNCORRECTABLE && slot_index[slot] == slot_last_index[slot];
    assign cut_early = cut && hit_early;

    // An early cut in an origin word's cell ends the list before that word.
    // When the origin word is the list's first, it is still written and the
    // patch drops the whole list, because the output cannot end an empty one.
    assign cut_origin = cut_early && origin && slot_index[slot] != '0;
    assign origin_filler[slot] = cut && !hit_early && origin;
    assign index_next = slot_index[slot] + ListCountW'(good_arrive[slot]);
    assign cut_remaining = slot_remaining[slot] + slot_index[slot] - slot_last_index[slot];

    // Reads left and credit, kept as flags for the next cycle. The credit
    // leaves out the hits fetched in this cycle, which only frees room. Both
    // are worked out for every outcome of the accept and of a void answer,
    // which come late from the banks, and the outcome only picks one.
    logic [HitPtrW+1:0] held_before;
    logic void_answer;
    logic [2:0] step_pick;
    logic [2:0][ListCountW-1:0] left_step;
    logic [2:0] some_step;
    logic [2:0] more_step;
    logic [ListCountW-1:0] left_next;
    logic left_some_next;
    logic left_more_next;
    logic [3:1] room_after;

    assign held_before = (HitPtrW + 2)'(slot_fill[slot]) + (HitPtrW + 2)'(slot_arrive[slot]) +
        (HitPtrW + 2)'(slot_sent[slot]) + (HitPtrW + 2)'(filler_write[slot]);
    assign void_answer = slot_arrive[slot] && rsp_void[bank];

    // Held hits against the buffer with room for 1, 2 or 3 more
    for (genvar more = 1; more <= 3; more++) begin : g_room
      assign room_after[more] = held_before <= (HitPtrW + 2)'(HIT_DEPTH - more);
    end

    // Steps of one read down, none and one read back up
    assign step_pick[0] = accept[slot] && !void_answer;
    assign step_pick[1] = accept[slot] == void_answer;
    assign step_pick[2] = !accept[slot] && void_answer;

    for (genvar step = 0; step < 3; step++) begin : g_left
      assign left_step[step] = slot_issue_left[slot] + ListCountW'(step) - ListCountW'(1);
      assign some_step[step] = left_step[step] != '0;
      assign more_step[step] = left_step[step] > ListCountW'(1);
    end

    always_comb begin
      left_next = '0;
      left_some_next = 1'b0;
      left_more_next = 1'b0;
      if (allocate) begin
        left_next = alloc_count;
        left_some_next = alloc_count != '0;
        left_more_next = alloc_count > ListCountW'(1);
      end else if (!cut && !slot_stopped[slot]) begin
        for (int step = 0; step < 3; step++) begin
          left_next = left_next | ({ListCountW{step_pick[step]}} & left_step[step]);
        end
        left_some_next = (step_pick & some_step) != '0;
        left_more_next = (step_pick & more_step) != '0;
      end
    end

    always_ff @(posedge clk) begin
      slot_left_some[slot] <= left_some_next;
      slot_left_more[slot] <= left_more_next;
      slot_room_one[slot] <= allocate || (accept[slot] && room_after[2]) ||
          (!accept[slot] && room_after[1]);
      slot_room_two[slot] <= allocate || (accept[slot] && room_after[3]) ||
          (!accept[slot] && room_after[2]);
    end

    // Counts after each fetch step, worked out from registers ahead of the
    // output's late decision, which then only picks one. The answer's cut and
    // arrival pick among them too, since they come late from the bank.
    logic [1:0] fill_gain;
    logic [FetchSteps-1:0][ListCountW-1:0] remaining_after;
    logic [FetchSteps-1:0][ListCountW-1:0] cut_after;
    logic [FetchSteps-1:0][ListCountW-1:0] origin_cut_after;
    logic [FillGains-1:0][FetchSteps-1:0][HitPtrW:0] fill_after;
    logic [FetchSteps-1:0] remaining_ends;

    // An answer and a filler word can each add one hit
    assign fill_gain = 2'(good_arrive[slot] && !cut_origin) + 2'(filler_write[slot]);
    assign slot_gain[slot] = fill_gain;

    for (genvar step = 0; step < FetchSteps; step++) begin : g_step
      assign remaining_after[step] = slot_remaining[slot] - ListCountW'(step);
      assign cut_after[step] = cut_remaining - ListCountW'(step);
      assign origin_cut_after[step] = cut_remaining - ListCountW'(step + 1);
      assign remaining_ends[step] = step != 0 && slot_remaining[slot] == ListCountW'(step);

      for (genvar gain = 0; gain < FillGains; gain++) begin : g_gain
        assign fill_after[gain][step] = slot_fill[slot] + (HitPtrW + 1)'(gain) -
            (HitPtrW + 1)'(step);
      end
    end

    // The picks are AND-OR terms rather than multiplexers, because synthesis
    // folds a multiplexer of these subtracts back into one subtract after the
    // fetch decision.
    logic [ListCountW-1:0] remaining_picked;
    logic [HitPtrW:0] fill_picked;

    always_comb begin
      remaining_picked = '0;
      fill_picked = '0;
      for (int step = 0; step < FetchSteps; step++) begin
        remaining_picked = remaining_picked |
            ({ListCountW{slot_fetch[slot] == 2'(step) && cut_origin}} & origin_cut_after[step]) |
            ({ListCountW{slot_fetch[slot] == 2'(step) && cut_early && !cut_origin}} &
            cut_after[step]) |
            ({ListCountW{slot_fetch[slot] == 2'(step) && !cut_early}} & remaining_after[step]);
        for (int gain = 0; gain < FillGains; gain++) begin
          fill_picked = fill_picked |
              ({(HitPtrW + 1){slot_fetch[slot] == 2'(step) && fill_gain == 2'(gain)}} &
              fill_after[gain][step]);
        end
      end
    end

    assign retire[slot] = remaining_ends[slot_fetch[slot]];
    assign slot_fill_picked[slot] = fill_picked;

    always_ff @(posedge clk) begin
      if (rst) begin
        slot_active[slot] <= 1'b0;
        slot_sent[slot]   <= 1'b0;
        slot_arrive[slot] <= 1'b0;
      end else if (allocate) begin
        slot_active[slot] <= 1'b1;
        slot_sent[slot]   <= 1'b0;
        slot_arrive[slot] <= 1'b0;
      end else begin
        if (retire[slot]) begin
          slot_active[slot] <= 1'b0;
        end
        slot_sent[slot]   <= accept[slot];
        slot_arrive[slot] <= slot_sent[slot];
      end
    end

    always_ff @(posedge clk) begin
      if (allocate) begin
        slot_bank[slot] <= alloc_bank;
        slot_cell[slot] <= alloc_head;
        slot_issue_left[slot] <= alloc_count;
        slot_remaining[slot] <= alloc_count;
        slot_write_ptr[slot] <= '0;
        slot_row[slot] <= '0;
        slot_fill[slot] <= '0;
        slot_seq[slot] <= alloc_seq;
      end else begin
        slot_issue_left[slot] <= left_next;
        if (good_arrive[slot] && !cut) begin
          slot_cell[slot] <= rsp_next[bank];
        end
        if (good_arrive[slot] || filler_write[slot]) begin
          slot_write_ptr[slot] <= slot_write_ptr[slot] + 1'b1;
        end
        if (slot_fetch[slot] != '0) begin
          slot_row[slot] <= slot_row[slot] + 1'b1;
        end

        // An early cut ends the list after this hit
        slot_remaining[slot] <= remaining_picked;
        slot_fill[slot] <= fill_picked;
      end
    end

    // Error state, cleared at allocation
    always_ff @(posedge clk) begin
      if (rst) begin
        slot_pause[slot] <= '0;
        slot_stopped[slot] <= 1'b0;
        slot_filler_left[slot] <= '0;
        slot_size_next[slot] <= 1'b0;
      end else if (allocate) begin
        slot_pause[slot] <= '0;
        slot_stopped[slot] <= 1'b0;
        slot_filler_left[slot] <= '0;
        slot_size_next[slot] <= 1'b0;
      end else begin
        if (good_arrive[slot]) begin
          slot_size_next[slot] <= origin;
        end
        if (pointer_fixed) begin
          slot_pause[slot] <= PauseW'(PauseCycles);
        end else if (slot_pause[slot] != '0) begin
          slot_pause[slot] <= slot_pause[slot] - 1'b1;
        end
        if (cut) begin
          slot_stopped[slot] <= 1'b1;
        end
        if (cut && !cut_early) begin
          slot_filler_left[slot] <= slot_last_index[slot] - slot_index[slot];
        end else if (filler_write[slot]) begin
          slot_filler_left[slot] <= slot_filler_left[slot] - 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (allocate) begin
        slot_early_room[slot] <= alloc_place < ListCountW'(EarlyHits) ?
            EarlyW'(ListCountW'(EarlyHits) - alloc_place) : '0;
        slot_last_index[slot] <= alloc_count - 1'b1;
        slot_index[slot] <= '0;
        slot_covers[slot] <= (ListCountW + 1)'(alloc_place) + (ListCountW + 1)'(alloc_count) >=
            (ListCountW + 1)'(EarlyHits);
        slot_settled[slot] <= alloc_place >= ListCountW'(EarlyHits);
        slot_early_cut[slot] <= 1'b0;
        slot_cut_place[slot] <= '0;
        slot_cut_empty[slot] <= 1'b0;
        slot_early_hit[slot] <= 1'b0;
        slot_error[slot] <= 1'b0;
        slot_clustered[slot] <= alloc_clustered;
        slot_size_early[slot] <= 1'b0;
      end else begin
        slot_index[slot] <= index_next;
        if (origin_arrive[slot]) begin
          slot_size_early[slot] <= place_early;
        end

        // Settled once the cells of the part's first words have answered,
        // and the size word of an origin word among them
        if (cut_early || (32'(index_next) >= 32'(slot_early_room[slot]) && !size_pending) ||
            index_next == slot_last_index[slot] + 1'b1) begin
          slot_settled[slot] <= 1'b1;
        end
        // The list's first place is EarlyHits less its early room, which is
        // not zero when a cut is early
        if (cut_early) begin
          slot_early_cut[slot] <= 1'b1;
          slot_cut_place[slot] <= ListCountW'(EarlyHits) - ListCountW'(slot_early_room[slot]) +
              slot_index[slot] + ListCountW'(!origin);
          slot_cut_empty[slot] <= origin && slot_index[slot] == '0;
        end
        if (good_arrive[slot] && rsp_hit_error[bank] && hit_early) begin
          slot_early_hit[slot] <= 1'b1;
        end
        if (cut || (good_arrive[slot] && rsp_hit_error[bank])) begin
          slot_error[slot] <= 1'b1;
        end
      end
    end
  end

  for (genvar slot = 0; slot < LIST_SLOTS; slot++) begin : g_filler
    assign slot_pause_flags[slot] = slot_pause[slot] != '0;
    assign slot_late_cut_flags[slot] = slot_filler_left[slot] != '0;
    assign filler_want[slot] = slot_active[slot] && slot_filler_left[slot] != '0 &&
        slot_room_one[slot] && !slot_sent[slot] && !slot_arrive[slot];
  end

  // One offer a bank for the next cycle, oldest list first, then one a slot
  // group, to the group's oldest offered slot. Everything is kept one-hot over
  // the slots, and each slot's bank match comes straight from its registers.
  logic [NUM_LINKS-1:0][LIST_SLOTS-1:0] bank_match;
  logic [NUM_LINKS-1:0][LIST_SLOTS-1:0] bank_choice;
  logic [LIST_SLOTS-1:0] offered;
  logic [LIST_SLOTS-1:0] granted;
  logic [NUM_LINKS-1:0][SlotW-1:0] bank_pick;
  logic [NUM_LINKS-1:0] offer_valid;
  logic [NUM_LINKS-1:0] offer_link;
  logic [NUM_LINKS-1:0] offer_next;
  logic [LIST_SLOTS-1:0] oldest_upper;
  logic [NUM_LINKS-1:0] bank_from_link;
  logic [NUM_LINKS-1:0] bank_from_next;

  // Slots at or after the oldest, a cycle late. Only a retired slot can be
  // passed over in that cycle, and it has no reads to offer.
  always_ff @(posedge clk) begin
    if (rst) begin
      oldest_upper <= '1;
    end else begin
      oldest_upper <= {LIST_SLOTS{1'b1}} << oldest_slot;
    end
  end

  for (genvar bank = 0; bank < NUM_LINKS; bank++) begin : g_bank
    logic [LIST_SLOTS-1:0] request;
    logic [LIST_SLOTS-1:0] request_upper;
    logic [LIST_SLOTS-1:0] first_upper;
    logic [LIST_SLOTS-1:0] first_any;

    for (genvar slot = 0; slot < LIST_SLOTS; slot++) begin : g_request
      assign bank_match[bank][slot] = slot_bank[slot] == LinkW'(bank);
    end

    assign request = want_next & bank_match[bank];
    // The first request at or after the oldest slot and the first of all
    // are both found before the choice between them, so that no carry
    // waits for the choice.
    assign request_upper = request & oldest_upper;
    assign first_upper = request_upper & (~request_upper + 1'b1);
    assign first_any = request & (~request + 1'b1);
    assign bank_choice[bank] = request_upper != '0 ? first_upper : first_any;

    always_comb begin
      bank_pick[bank] = '0;
      for (int slot = 0; slot < LIST_SLOTS; slot++) begin
        if (bank_choice[bank][slot]) begin
          bank_pick[bank] = SlotW'(slot);
        end
      end
    end

    assign offer_valid[bank] = (granted & bank_match[bank]) != '0;

    // Where the chosen slot's next cell will come from in the next cycle
    assign offer_link[bank]  = (bank_choice[bank] & accept) != '0;
    assign offer_next[bank]  = (bank_choice[bank] & slot_sent) != '0;

    // A slot continues from the newest pointer the bank has given it
    always_comb begin
      if (bank_from_link[bank]) begin
        bank_req_cell[bank]   = rsp_link[bank];
        bank_req_source[bank] = WALK_FROM_LINK;
      end else if (bank_from_next[bank]) begin
        bank_req_cell[bank]   = rsp_next[bank];
        bank_req_source[bank] = WALK_FROM_NEXT;
      end else begin
        bank_req_cell[bank]   = slot_cell[bank_req_slot[bank]];
        bank_req_source[bank] = WALK_FROM_SLOT;
      end
    end
  end

  always_comb begin
    offered = '0;
    for (int bank = 0; bank < NUM_LINKS; bank++) begin
      offered = offered | bank_choice[bank];
    end
  end

  for (genvar group = 0; group < SlotGroups; group++) begin : g_group
    logic [SlotsPerGroup-1:0] member_offered;
    logic [SlotsPerGroup-1:0] member_older;
    logic [SlotsPerGroup-1:0] member_upper;
    logic [SlotsPerGroup-1:0] member_first_upper;
    logic [SlotsPerGroup-1:0] member_first_any;
    logic [SlotsPerGroup-1:0] member_granted;

    for (genvar member = 0; member < SlotsPerGroup; member++) begin : g_member
      assign member_offered[member] = offered[member*SlotGroups+group];
      assign member_older[member] = oldest_upper[member*SlotGroups+group];
      assign granted[member*SlotGroups+group] = member_granted[member];
    end

    // The group's oldest member is the first at or after the oldest slot
    assign member_upper = member_offered & member_older;
    assign member_first_upper = member_upper & (~member_upper + 1'b1);
    assign member_first_any = member_offered & (~member_offered + 1'b1);
    assign member_granted = member_upper != '0 ? member_first_upper : member_first_any;
  end

  // Registered offers keep the bank's port decision short. A slot that cuts
  // its list now drops the offer it was given for the next cycle, because
  // that offer can come from its own register and would read a cell past the
  // cut for real.
  for (genvar bank = 0; bank < NUM_LINKS; bank++) begin : g_cut
    assign bank_cut[bank] = (granted & slot_cut & bank_match[bank]) != '0;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      bank_req_valid <= '0;
      slot_offered   <= '0;
    end else begin
      bank_req_valid <= offer_valid & ~bank_cut;
      slot_offered   <= granted & ~slot_cut;
    end
    bank_req_slot  <= bank_pick;
    bank_from_link <= offer_link;
    bank_from_next <= offer_next;
  end

  assign has_work = bank_req_valid != '0;

  // Hit RAMs, one a slot group. Row {slot / 4, hit index / 2}, lane hit index
  // bit 0, written one hit at a time through the bit mask.
  logic [SlotGroups-1:0] hit_we;
  logic [SlotGroups-1:0][HitAddrW-1:0] hit_waddr;
  logic [SlotGroups-1:0][2*HitW-1:0] hit_wdata;
  logic [SlotGroups-1:0][2*HitW-1:0] hit_wmask;

  for (genvar group = 0; group < SlotGroups; group++) begin : g_hits
    logic [SlotsPerGroup-1:0] member_answer;
    logic [SlotsPerGroup-1:0] member_filler;
    logic [SlotsPerGroup-1:0] member_filler_pick;

    // A slot past a late cut writes filler words into its own rows when no
    // answer of the group takes the write port
    for (genvar member = 0; member < SlotsPerGroup; member++) begin : g_member
      assign member_answer[member] = good_arrive[member*SlotGroups+group];
      assign member_filler[member] = filler_want[member*SlotGroups+group];
      assign filler_write[member*SlotGroups+group] = member_filler_pick[member];
    end

    assign member_filler_pick = member_answer != '0 ? '0 : member_filler & (~member_filler + 1'b1);

    always_comb begin
      hit_we[group] = 1'b0;
      hit_waddr[group] = '0;
      hit_wdata[group] = '0;
      hit_wmask[group] = '0;
      for (int member = 0; member < SlotsPerGroup; member++) begin
        if (member_answer[member] || member_filler_pick[member]) begin
          hit_we[group] = 1'b1;
          hit_waddr[group] = HitAddrW'({
            (SlotW - GroupW)'(member), slot_write_ptr[member*SlotGroups+group][HitPtrW-1:1]
          });
          hit_wdata[group] = member_answer[member] && !origin_filler[member*SlotGroups+group] ?
              {2{rsp_hit[slot_bank[member*SlotGroups+group]]}} : {2{FragFiller}};
          hit_wmask[group] = slot_write_ptr[member*SlotGroups+group][0] ?
              {{HitW{1'b1}}, {HitW{1'b0}}} : {{HitW{1'b0}}, {HitW{1'b1}}};
        end
      end
    end

    akt_ram_1r1w #(
        .DEPTH(HitRows),
        .WIDTH(2 * HitW)
    ) u_hits (
        .clk(clk),
        .re(hit_re[group]),
        .raddr(hit_raddr[group]),
        .rdata(hit_rdata[group]),
        .we(hit_we[group]),
        .waddr(hit_waddr[group]),
        .wdata(hit_wdata[group]),
        .wmask(hit_wmask[group])
    );
  end

  // Read done, in trigger order once no slot of the oldest trigger has reads
  // left
  logic [DONE_DEPTH-1:0] done_expired;
  trig_idx_t [DONE_DEPTH-1:0] done_trig;
  logic [DonePtrW-1:0] done_write_ptr;
  logic [DonePtrW-1:0] done_read_ptr;
  logic [DoneCountW-1:0] done_count;
  logic [LIST_SLOTS-1:0] slot_reading;
  logic done_ready;
  logic done_pop;

  for (genvar slot = 0; slot < LIST_SLOTS; slot++) begin : g_reading
    assign slot_reading[slot] = slot_active[slot] && slot_seq[slot] == done_seq &&
        (slot_issue_left[slot] != '0 || slot_sent[slot] || slot_arrive[slot] ||
        slot_filler_left[slot] != '0);
  end

  assign done_ready = done_count != '0 && slot_reading == '0;
  assign done_req   = done_ready && !done_expired[done_read_ptr] && !rst;
  assign done_slot  = done_trig[done_read_ptr];
  assign done_pop   = done_ready && (done_expired[done_read_ptr] || done_ack);
  assign done_room  = done_count <= DoneCountW'(DONE_DEPTH - 2);

  always_ff @(posedge clk) begin
    if (rst) begin
      done_write_ptr <= '0;
      done_read_ptr <= '0;
      done_count <= '0;
      alloc_seq <= '0;
      done_seq <= '0;
    end else begin
      if (trig_end_valid) begin
        done_write_ptr <= done_write_ptr + 1'b1;
        alloc_seq <= alloc_seq + 1'b1;
      end
      if (done_pop) begin
        done_read_ptr <= done_read_ptr + 1'b1;
        done_seq <= done_seq + 1'b1;
      end
      done_count <= done_count + DoneCountW'(trig_end_valid) - DoneCountW'(done_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (trig_end_valid) begin
      done_trig[done_write_ptr] <= trig_end_slot;
      done_expired[done_write_ptr] <= trig_end_expired;
    end
  end

  assign busy = slot_active != '0 || done_count != '0;

endmodule
