// Patch of the link word at the head of the output stage's item queue. We
// work it out in two registered stages, for the head item and for the item
// behind it, so that neither the rotation nor the scan and its arithmetic
// meet the fetch decision, and an item whose lists are read finds its patch
// ready as soon as it becomes the head. A list that reaches the part's held
// words, or cuts them early, ends the hold. A list cut before its first word
// is dropped whole, with its link's trailer bit set when the word leaves.
// When that list is the item's first, every list of the item is dropped.
module akt_match_patch
  import akt_pkg::*;
#(
    parameter int LIST_SLOTS = 16,
    parameter int ITEM_DEPTH = 8,
    localparam int SlotW = $clog2(LIST_SLOTS),
    localparam int ItemPtrW = $clog2(ITEM_DEPTH)
) (
    input logic clk,
    input logic rst,

    // Head item (0) and the item behind it (1), each with its first slot
    input logic [1:0]               item_ok,
    input logic [1:0][ItemPtrW-1:0] item_ptr,
    input logic [1:0][   SlotW-1:0] item_base,
    input logic [1:0][ WindowW-1:0] item_lists,
    input logic [1:0][    HitW-1:0] item_word,

    // Items the fetch takes in this cycle, late
    input logic [1:0] item_pop,

    // Slots of the walker
    input logic [LIST_SLOTS-1:0]                 slot_active,
    input logic [LIST_SLOTS-1:0]                 slot_settled,
    input logic [LIST_SLOTS-1:0]                 slot_covers,
    input logic [LIST_SLOTS-1:0]                 slot_early_cut,
    input logic [LIST_SLOTS-1:0][ListCountW-1:0] slot_cut_place,
    input logic [LIST_SLOTS-1:0]                 slot_cut_empty,
    input logic [LIST_SLOTS-1:0]                 slot_early_hit,

    // Patch of the head item, once one is ready for its place and first slot
    output logic                  head_found,
    output logic [      HitW-1:0] head_word,
    output logic [ListCountW-1:0] head_pad,
    output logic [   WindowW-1:0] head_drop,
    output logic                  head_drop_all,
    output logic                  head_empty
);

  localparam int Candidates = 2;
  localparam int PlaceW = $clog2(EarlyHits + 1);

  logic [Candidates-1:0] patch_match_q;
  logic [Candidates-1:0] stage_ready;
  logic [Candidates-1:0][ItemPtrW-1:0] stage_ptr;
  logic [Candidates-1:0][SlotW-1:0] stage_base;
  logic [Candidates-1:0][HitW-1:0] patch_word_q;
  logic [Candidates-1:0][ListCountW-1:0] patch_pad_q;
  logic [Candidates-1:0][WindowW-1:0] patch_drop_q;
  logic [Candidates-1:0] patch_drop_all_q;
  logic [Candidates-1:0] patch_empty_q;

  for (genvar candidate = 0; candidate < Candidates; candidate++) begin : g_patch
    logic rot_valid_q;
    logic [ItemPtrW-1:0] rot_ptr_q;
    logic [SlotW-1:0] rot_base_q;
    logic [WindowW-1:0] rot_lists_q;
    logic [HitW-1:0] rot_word_q;
    logic [LinkDropW+1:0] rot_sum_q;
    logic [LIST_SLOTS-1:0] rot_ok_q;
    logic [LIST_SLOTS-2:0] rot_stop_q;
    logic [LIST_SLOTS-1:0] rot_cut_q;
    logic [LIST_SLOTS-1:0] rot_empty_q;
    logic [LIST_SLOTS-1:0] rot_hit_q;
    logic [LIST_SLOTS-1:0] rot_in_q;
    logic [LIST_SLOTS-1:0][PlaceW-1:0] rot_place_q;

    logic patch_ready;
    logic [HitW-1:0] patch_word;
    logic [ListCountW-1:0] patch_pad;
    logic [WindowW-1:0] patch_drop;
    logic patch_drop_all;
    logic patch_empty;

    // Stage one: the item's slots, rotated so that its first list is at 0
    always_ff @(posedge clk) begin
      if (rst) begin
        rot_valid_q <= 1'b0;
      end else begin
        rot_valid_q <= item_ok[candidate] && item_lists[candidate] != '0;
      end
      rot_ptr_q <= item_ptr[candidate];
      rot_base_q <= item_base[candidate];
      rot_lists_q <= item_lists[candidate];
      rot_word_q <= item_word[candidate];
      rot_sum_q   <= (LinkDropW + 2)'(item_word[candidate][ListCountW+:LinkDropW]) +
          (LinkDropW + 2)'(item_word[candidate][ListCountW-1:0]);
      for (int index = 0; index < LIST_SLOTS; index++) begin
        logic [SlotW-1:0] slot;
        slot = item_base[candidate] + SlotW'(index);
        rot_ok_q[index] <= slot_active[slot] && slot_settled[slot];
        if (index < LIST_SLOTS - 1) begin
          rot_stop_q[index] <= slot_active[slot] && (slot_covers[slot] || slot_early_cut[slot]);
        end
        rot_cut_q[index] <= slot_active[slot] && slot_early_cut[slot];
        rot_empty_q[index] <= slot_cut_empty[slot];
        rot_hit_q[index] <= slot_active[slot] && slot_early_hit[slot];
        rot_place_q[index] <= PlaceW'(slot_cut_place[slot]);
        rot_in_q[index] <= index < 32'(item_lists[candidate]);
      end
    end

    // Stage two: the lists up to the first that stops the hold, and the
    // patched word. A cut stops the hold, so at most one live list cuts.
    logic [LIST_SLOTS-1:0] stop_before;
    logic [LIST_SLOTS-1:0] live;
    logic [LIST_SLOTS-1:0] live_cut;

    for (genvar index = 0; index < LIST_SLOTS; index++) begin : g_stop
      if (index == 0) begin : g_first
        assign stop_before[index] = 1'b0;
      end else begin : g_later
        assign stop_before[index] = rot_stop_q[index-1:0] != '0;
      end
    end

    assign live = rot_in_q & ~stop_before;
    assign live_cut = live & rot_cut_q;

    always_comb begin
      logic cut_found;
      logic hit_found;
      logic [PlaceW-1:0] cut_place;
      logic [WindowW-1:0] cut_lists;
      logic [LinkDropW+1:0] dropped;
      link_word_t word;

      patch_ready = rot_valid_q && (rot_ok_q | ~live) == '1;
      cut_found = live_cut != '0;
      hit_found = (live & rot_hit_q) != '0;
      cut_place = '0;
      cut_lists = '0;
      patch_empty = (live_cut & rot_empty_q) != '0;
      patch_drop_all = live_cut[0] && rot_empty_q[0];
      for (int index = 0; index < LIST_SLOTS; index++) begin
        cut_place = cut_place | (live_cut[index] ? rot_place_q[index] : '0);
        cut_lists = cut_lists |
            (live_cut[index] ? WindowW'(index) + WindowW'(!rot_empty_q[index]) : '0);
      end

      // The dropped count takes the hits left out, count - place, from the
      // sum of both registered in stage one
      word = link_word_t'(rot_word_q);
      dropped = rot_sum_q - (LinkDropW + 2)'(cut_place);
      patch_pad = '0;
      patch_drop = '0;
      if (cut_found) begin
        patch_pad = word.count - ListCountW'(cut_place);
        patch_drop = rot_lists_q - cut_lists;
        word.count = ListCountW'(cut_place);
        word.dropped = dropped[LinkDropW+1:LinkDropW] != '0 ? '1 : dropped[LinkDropW-1:0];
        word.flags.truncated = 1'b1;
        word.data_error = 1'b1;
      end else if (hit_found) begin
        word.data_error = 1'b1;
      end
      patch_word = word;
    end

    assign stage_ready[candidate] = patch_ready;
    assign stage_ptr[candidate]   = rot_ptr_q;
    assign stage_base[candidate]  = rot_base_q;

    // Match with the next cycle's head item for each count of items the fetch
    // can take now, which the late count then only picks. The head's pointer
    // and first slot drive the whole rotation, so a compare behind their
    // buffer trees would reach the fetch decision. A plain head item has no
    // lists, so item 1's first slot is the head's once one or two leave.
    logic [ItemPtrW-1:0] after_two_ptr;
    logic [2:0] next_head;

    assign after_two_ptr = item_ptr[1] + 1'b1;
    assign next_head[0]  = rot_ptr_q == item_ptr[0] && rot_base_q == item_base[0];
    assign next_head[1]  = rot_ptr_q == item_ptr[1] && rot_base_q == item_base[1];
    assign next_head[2]  = rot_ptr_q == after_two_ptr && rot_base_q == item_base[1];

    always_ff @(posedge clk) begin
      if (rst) begin
        patch_match_q[candidate] <= 1'b0;
      end else begin
        patch_match_q[candidate] <= patch_ready && (
            (item_pop == 2'd0 && next_head[0]) ||
            (item_pop == 2'd1 && next_head[1]) ||
            (item_pop == 2'd2 && next_head[2]));
      end
      patch_word_q[candidate] <= patch_word;
      patch_pad_q[candidate] <= patch_pad;
      patch_drop_q[candidate] <= patch_drop;
      patch_drop_all_q[candidate] <= patch_drop_all;
      patch_empty_q[candidate] <= patch_empty;
    end
  end

  // Either candidate may hold the head item's patch; both agree when both do
  assign head_found = patch_match_q != '0;
  assign head_word = patch_match_q[1] ? patch_word_q[1] : patch_word_q[0];
  assign head_pad = patch_match_q[1] ? patch_pad_q[1] : patch_pad_q[0];
  assign head_drop = patch_match_q[1] ? patch_drop_q[1] : patch_drop_q[0];
  assign head_drop_all = patch_match_q[1] ? patch_drop_all_q[1] : patch_drop_all_q[0];
  assign head_empty = patch_match_q[1] ? patch_empty_q[1] : patch_empty_q[0];

endmodule
