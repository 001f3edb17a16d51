// Word output of one matcher context. The fetch stage walks the items in
// order (header and link words, each followed by its lists in slot order) and
// takes up to two segments a cycle, each an item word or one hit RAM row of a
// list, into a short word queue. The packer sends two words a transfer, or
// one when it ends the fragment, so every fragment starts on a fresh beat.
// A link word waits until the cells of its part's first 48 words have been
// read, and leaves patched with the bank errors found there. Lists left out
// after an early cut are fetched and dropped, and the fragment then ends with
// as many filler words and the error trailer.
module akt_match_output
  import akt_pkg::*;
#(
    parameter int LIST_SLOTS = 16,
    parameter int HIT_DEPTH = 64,
    parameter int ITEM_DEPTH = 8,
    localparam int SlotW = $clog2(LIST_SLOTS),
    localparam int SlotGroups = 4,
    localparam int GroupW = $clog2(SlotGroups),
    localparam int HitAddrW = 7,
    localparam int HitPtrW = $clog2(HIT_DEPTH),
    localparam int RowPtrW = HitPtrW - 1
) (
    input logic clk,
    input logic rst,

    // Items from the sequencer, item 0 first
    input logic [1:0]              item_valid,
    input logic [1:0][   HitW-1:0] item_data,
    input logic [1:0][WindowW-1:0] item_lists,
    input logic [1:0]              item_end,

    // Slots of the walker
    output logic [     SlotW-1:0]                 oldest_slot,
    input  logic [LIST_SLOTS-1:0]                 slot_active,
    input  logic [LIST_SLOTS-1:0][     HitPtrW:0] slot_fill,
    input  logic [LIST_SLOTS-1:0][ListCountW-1:0] slot_remaining,
    input  logic [LIST_SLOTS-1:0][   RowPtrW-1:0] slot_row,
    output logic [LIST_SLOTS-1:0][           1:0] slot_fetch,
    input  logic [LIST_SLOTS-1:0]                 slot_settled,
    input  logic [LIST_SLOTS-1:0]                 slot_covers,
    input  logic [LIST_SLOTS-1:0]                 slot_early_cut,
    input  logic [LIST_SLOTS-1:0][ListCountW-1:0] slot_cut_place,
    input  logic [LIST_SLOTS-1:0]                 slot_cut_empty,
    input  logic [LIST_SLOTS-1:0]                 slot_early_hit,
    input  logic [LIST_SLOTS-1:0]                 slot_error,

    // Hit RAM reads
    output logic [SlotGroups-1:0]               hit_re,
    output logic [SlotGroups-1:0][HitAddrW-1:0] hit_raddr,
    input  logic [SlotGroups-1:0][  2*HitW-1:0] hit_rdata,

    // Progress back to the sequencer
    output logic [1:0] items_popped,
    output logic [1:0] slots_retired,

    // Triggers whose read_done has gone
    input logic [SlotW+1:0] done_seq,

    // Fragment words
    output logic              out_valid,
    input  logic              out_ready,
    output logic [2*HitW-1:0] out_data,
    output logic              out_pair,
    output logic              out_last,

    output logic busy
);

  localparam int ItemPtrW = $clog2(ITEM_DEPTH);
  localparam int ItemCountW = $clog2(ITEM_DEPTH + 1);
  localparam int WordDepth = 8;
  localparam int QueuePtrW = $clog2(WordDepth);
  localparam int QueueCountW = $clog2(WordDepth + 1);
  localparam int FetchMax = 4;
  localparam int SeqW = SlotW + 2;

  if (SlotGroups * HIT_DEPTH / 2 * (LIST_SLOTS / SlotGroups) != SlotGroups * (1 << HitAddrW))
  begin : g_sizes
    $error("akt_match_output: slots and hit depth do not fill the hit RAMs");
  end

  // Item queue
  logic [ITEM_DEPTH-1:0][HitW-1:0] queue_item_word;
  logic [ITEM_DEPTH-1:0][WindowW-1:0] queue_item_lists;
  logic [ITEM_DEPTH-1:0] queue_item_end;
  logic [ItemPtrW-1:0] item_write_ptr;
  logic [ItemPtrW-1:0] item_read_ptr;
  logic [ItemCountW-1:0] item_count;

  logic [ItemPtrW-1:0] head1_ptr;
  logic head0_ok;
  logic head1_ok;
  logic [HitW-1:0] head0_word;
  logic [HitW-1:0] head1_word;
  logic [WindowW-1:0] head0_lists;
  logic [WindowW-1:0] head1_lists;
  logic head0_end;
  logic head1_end;

  // Patch of the head item's link word
  localparam int PadW = 16;
  localparam int LinkIdW = 4;

  logic [SlotW-1:0] base_slot;
  logic [SlotW-1:0] base_after;
  logic [WindowW-1:0] head0_lists_q;
  logic patch_found;
  logic [HitW-1:0] patch_word_now;
  logic [ListCountW-1:0] patch_pad_now;
  logic [WindowW-1:0] patch_drop_now;
  logic patch_drop_all_now;
  logic patch_empty_now;
  logic head0_link;
  logic head0_ok_now;
  logic head1_plain;
  logic [HitW-1:0] head0_out;

  // Lists dropped at the end of the current item, the link of that item, and
  // the fragment's pad words and trailer mask
  logic [WindowW-1:0] drop_lists;
  logic [WindowW-1:0] next_drop_lists;
  logic [LinkIdW-1:0] item_link;
  logic [LinkIdW-1:0] next_item_link;
  logic [PadW-1:0] pad_count;
  logic [1:0] pad_taken;
  logic [2:0][PadW-1:0] pad_after;
  logic [PadW-1:0] pad_next;
  logic [MaxLinks-1:0] trailer_mask;
  logic [MaxLinks-1:0] next_trailer_mask;
  logic tail;
  logic next_tail;
  logic tail_wait;
  logic next_tail_wait;
  logic take_link_pad;
  logic [ListCountW-1:0] pad_add_q;
  logic tail_needed;

  assign head1_ptr = item_read_ptr + 1'b1;
  assign head0_ok = item_count != '0;
  assign head1_ok = item_count >= ItemCountW'(2);
  assign head0_word = queue_item_word[item_read_ptr];
  assign head1_word = queue_item_word[head1_ptr];
  assign head0_lists = queue_item_lists[item_read_ptr];
  assign head1_lists = queue_item_lists[head1_ptr];
  assign head0_end = queue_item_end[item_read_ptr];
  assign head1_end = queue_item_end[head1_ptr];

  // Fetch state: the lists left of the current item, the first in slot
  // oldest_slot
  logic in_list;
  logic [WindowW-1:0] lists_left;
  logic list_end;

  // Segments taken in this cycle
  logic [SlotW-1:0] next_slot;
  logic [1:0] head_need;
  logic [1:0] next_need;
  logic head_row_ok;
  logic next_row_ok;
  logic head_row_ends;
  logic next_row_ends;
  logic fetch_room;

  logic a_valid;
  logic a_row;
  logic [1:0] a_count;
  logic a_last;
  logic [SlotW-1:0] a_slot;
  logic a_ends_list;
  logic b_valid;
  logic b_row;
  logic [1:0] b_count;
  logic b_last;
  logic [SlotW-1:0] b_slot;
  logic b_ends_list;
  logic [HitW-1:0] a_word;
  logic [HitW-1:0] b_word;
  logic [HitW-1:0] a_word_high;
  logic a_drop;
  logic b_drop;

  logic next_in_list;
  logic [WindowW-1:0] next_lists_left;
  logic next_list_end;
  logic [1:0] pop_items;
  logic [1:0] retire_count;

  // Fetch stage registers
  logic p_a_valid;
  logic p_a_row;
  logic [1:0] p_a_count;
  logic p_a_last;
  logic [GroupW-1:0] p_a_group;
  logic [HitW-1:0] p_a_word;
  logic [HitW-1:0] p_a_word_high;
  logic p_a_drop;
  logic p_b_valid;
  logic p_b_row;
  logic [1:0] p_b_count;
  logic p_b_last;
  logic [GroupW-1:0] p_b_group;
  logic [HitW-1:0] p_b_word;
  logic p_b_drop;
  logic [2:0] p_words;

  // Word queue
  logic [1:0] pop_words;
  logic [WordDepth-1:0][HitW-1:0] queue_word;
  logic [WordDepth-1:0] queue_last;
  logic [QueuePtrW-1:0] queue_write_ptr;
  logic [QueuePtrW-1:0] queue_read_ptr;
  logic [QueueCountW-1:0] queue_count;

  function automatic logic [1:0] row_need(input logic [ListCountW-1:0] remaining);
    return remaining >= ListCountW'(2) ? 2'd2 : 2'd1;
  endfunction

  // Row state of every slot first, then the two slots are selected, which
  // keeps the wide count multiplexers out of the fetch decision
  logic [LIST_SLOTS-1:0] slot_row_ok;
  logic [LIST_SLOTS-1:0] slot_row_ends;
  logic [LIST_SLOTS-1:0][1:0] slot_need;

  for (genvar slot = 0; slot < LIST_SLOTS; slot++) begin : g_slot_row
    assign slot_need[slot] = row_need(slot_remaining[slot]);
    assign slot_row_ok[slot] = slot_active[slot] &&
        slot_fill[slot] >= (HitPtrW + 1)'(slot_need[slot]);
    assign slot_row_ends[slot] = slot_remaining[slot] <= ListCountW'(2);
  end

  assign next_slot = oldest_slot + 1'b1;
  assign head_need = slot_need[oldest_slot];
  assign next_need = slot_need[next_slot];
  assign head_row_ok = slot_row_ok[oldest_slot];
  assign next_row_ok = slot_row_ok[next_slot];
  assign head_row_ends = slot_row_ends[oldest_slot];
  assign next_row_ends = slot_row_ends[next_slot];

  // First slot of the head item, after the lists left of the current item.
  // It is kept in a register that steps past a link item's lists when the
  // item is taken, because the sum of the oldest slot and the lists left
  // reached every rotation of the patch after its adder. The head's lists
  // come from a register for the same reason, because the item queue's read
  // multiplexer ahead of this adder put the second patch's rotation past the
  // cycle.
  assign base_after = base_slot + SlotW'(head0_lists_q);

  // Patch of the head item, and of the item behind it, whose first list
  // follows the head's lists
  logic [1:0] patch_item_ok;
  logic [1:0][ItemPtrW-1:0] patch_item_ptr;
  logic [1:0][SlotW-1:0] patch_item_base;
  logic [1:0][WindowW-1:0] patch_item_lists;
  logic [1:0][HitW-1:0] patch_item_word;

  assign patch_item_ok = {head1_ok, head0_ok};
  assign patch_item_ptr = {head1_ptr, item_read_ptr};
  assign patch_item_base = {base_after, base_slot};
  assign patch_item_lists = {head1_lists, head0_lists};
  assign patch_item_word = {head1_word, head0_word};

  akt_match_patch #(
      .LIST_SLOTS(LIST_SLOTS),
      .ITEM_DEPTH(ITEM_DEPTH)
  ) u_patch (
      .clk(clk),
      .rst(rst),
      .item_ok(patch_item_ok),
      .item_ptr(patch_item_ptr),
      .item_base(patch_item_base),
      .item_lists(patch_item_lists),
      .item_word(patch_item_word),
      .item_pop(pop_items),
      .slot_active(slot_active),
      .slot_settled(slot_settled),
      .slot_covers(slot_covers),
      .slot_early_cut(slot_early_cut),
      .slot_cut_place(slot_cut_place),
      .slot_cut_empty(slot_cut_empty),
      .slot_early_hit(slot_early_hit),
      .head_found(patch_found),
      .head_word(patch_word_now),
      .head_pad(patch_pad_now),
      .head_drop(patch_drop_now),
      .head_drop_all(patch_drop_all_now),
      .head_empty(patch_empty_now)
  );

  // The head item's link flag and lists are registers, found a cycle ahead
  // for each count of items the fetch can take and for reset, with this
  // cycle's writes. This keeps the item queue's read multiplexer off the
  // fetch decision and the patch rotation.
  logic [ITEM_DEPTH-1:0] queue_item_link;
  logic [3:0][ItemPtrW-1:0] link_ptr;
  logic [3:0] link_after;
  logic [3:0][WindowW-1:0] lists_after;

  for (genvar entry = 0; entry < ITEM_DEPTH; entry++) begin : g_item_link
    assign queue_item_link[entry] = queue_item_lists[entry] != '0;
  end

  assign link_ptr[0] = item_read_ptr;
  assign link_ptr[1] = head1_ptr;
  assign link_ptr[2] = head1_ptr + 1'b1;
  assign link_ptr[3] = '0;

  for (genvar taken = 0; taken < 4; taken++) begin : g_link_after
    always_comb begin
      link_after[taken]  = queue_item_link[link_ptr[taken]];
      lists_after[taken] = queue_item_lists[link_ptr[taken]];
      for (int index = 0; index < 2; index++) begin
        if (item_valid[index] && ItemPtrW'(item_write_ptr + index) == link_ptr[taken]) begin
          link_after[taken]  = item_lists[index] != '0;
          lists_after[taken] = item_lists[index];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      head0_link <= link_after[3];
    end else begin
      head0_link <= (pop_items == 2'd0 && link_after[0]) || (pop_items == 2'd1 && link_after[1]) ||
          (pop_items == 2'd2 && link_after[2]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      head0_lists_q <= lists_after[3];
    end else begin
      head0_lists_q <= lists_after[pop_items];
    end
  end

  // The head item can go now: a word without lists as it is, a link word
  // once its patch is ready for this same item and first slot
  assign head0_ok_now = head0_ok && (!head0_link || patch_found);
  assign head0_out = head0_link ? patch_word_now : head0_word;
  assign head1_plain = head1_ok && head1_lists == '0;

  // Room for the most a fetch can bring, counting the words still in flight
  // and those the packer takes now. The room is worked out for every count
  // the packer can take, and its late count only picks one. The pick is an
  // AND-OR term, because synthesis folds a multiplexer of these subtracts
  // back into one subtract after the packer.
  logic [QueueCountW-1:0] words_held;
  logic [3:0] room_after;

  assign p_words = (p_a_valid ? {1'b0, p_a_count} : 3'd0) + (p_b_valid ? {1'b0, p_b_count} : 3'd0);
  assign words_held = queue_count + QueueCountW'(p_words);

  for (genvar taken = 0; taken < 4; taken++) begin : g_room
    assign room_after[taken] = pop_words == 2'(taken) &&
        QueueCountW'(words_held - QueueCountW'(taken)) <= QueueCountW'(WordDepth - FetchMax);
  end

  assign fetch_room = room_after != '0;

  // Lists of the current item from the one at lists_left == drop_lists on
  // are dropped. So are the next slot's when it is one list further.
  logic head_drop;
  logic next_drop;
  logic tail_early;

  // A tail is due when the current list ends the fragment, so the next
  // fragment's first item must wait
  assign tail_early = trailer_mask != '0 || (slot_error[oldest_slot] && !head_drop);

  assign head_drop  = lists_left <= drop_lists;
  assign next_drop  = lists_left - 1'b1 <= drop_lists;

  always_comb begin
    a_valid = 1'b0;
    a_row = 1'b0;
    a_count = 2'd1;
    a_last = 1'b0;
    a_slot = oldest_slot;
    a_ends_list = 1'b0;
    a_word = head0_out;
    a_word_high = FragFiller;
    a_drop = 1'b0;
    b_valid = 1'b0;
    b_row = 1'b0;
    b_count = 2'd1;
    b_last = 1'b0;
    b_slot = oldest_slot;
    b_ends_list = 1'b0;
    b_word = head0_out;
    b_drop = 1'b0;
    next_in_list = in_list;
    next_lists_left = lists_left;
    next_list_end = list_end;
    next_drop_lists = drop_lists;
    next_item_link = item_link;
    pad_taken = '0;
    next_tail = tail || tail_wait;
    next_tail_wait = 1'b0;
    take_link_pad = 1'b0;
    pop_items = '0;

    if (tail_wait) begin
      // A cycle for the last link's pad words to reach the count
    end else if (fetch_room) begin
      if (tail) begin
        // Filler words for the hits left out, then the trailer
        a_valid = 1'b1;
        if (pad_count != '0) begin
          a_word = FragFiller;
          a_count = pad_count >= PadW'(2) ? 2'd2 : 2'd1;
          pad_taken = a_count;
        end else begin
          a_word = {FragTrailerMagic, 12'd0, 16'(trailer_mask)};
          a_last = 1'b1;
          next_tail = 1'b0;
        end
      end else if (in_list) begin
        // A row of the current list, then the next list's first row or the
        // next item
        if (head_row_ok) begin
          a_valid = 1'b1;
          a_row = 1'b1;
          a_drop = head_drop;
          a_count = head_need;
          a_ends_list = head_row_ends;
          a_last = head_row_ends && lists_left == WindowW'(1) && list_end;
          if (head_row_ends) begin
            next_lists_left = lists_left - 1'b1;
            if (lists_left != WindowW'(1)) begin
              if (next_row_ok) begin
                b_valid = 1'b1;
                b_row = 1'b1;
                b_drop = next_drop;
                b_slot = next_slot;
                b_count = next_need;
                b_ends_list = next_row_ends;
                b_last = next_row_ends && lists_left == WindowW'(2) && list_end;
                if (next_row_ends) begin
                  next_lists_left = lists_left - WindowW'(2);
                  next_in_list = lists_left != WindowW'(2);
                end
              end
            end else begin
              next_in_list = 1'b0;
              if (head0_ok_now && !(list_end && tail_early)) begin
                b_valid = 1'b1;
                b_word = head0_out;
                b_last = head0_end && !head0_link;
                pop_items = 2'd1;
                next_in_list = head0_link;
                next_lists_left = head0_lists;
                next_list_end = head0_end;
                next_drop_lists = patch_drop_now;
                next_item_link = LinkIdW'(head0_word[HitW-1-:LinkIdW]);
                take_link_pad = head0_link;
              end
            end
          end
        end
      end else if (head0_ok_now) begin
        // An item word, then its first list's first row or the next item
        a_valid = 1'b1;
        a_word = head0_out;
        a_last = head0_end && !head0_link;
        pop_items = 2'd1;
        next_in_list = head0_link;
        next_lists_left = head0_lists;
        next_list_end = head0_end;
        next_drop_lists = head0_link ? patch_drop_now : '0;
        next_item_link = LinkIdW'(head0_word[HitW-1-:LinkIdW]);
        take_link_pad = head0_link;
        if (head0_link) begin
          // The first row goes with its link word, so it takes the patch's
          // drop directly rather than from drop_lists, which loads only now
          if (head_row_ok) begin
            b_valid = 1'b1;
            b_row = 1'b1;
            b_drop = patch_drop_all_now;
            b_count = head_need;
            b_ends_list = head_row_ends;
            b_last = head_row_ends && head0_lists == WindowW'(1) && head0_end;
            if (head_row_ends) begin
              next_lists_left = head0_lists - 1'b1;
              next_in_list = head0_lists != WindowW'(1);
            end
          end
        end else if (head1_plain && !(head0_end && trailer_mask != '0)) begin
          b_valid = 1'b1;
          b_word = head1_word;
          b_last = head1_end;
          pop_items = 2'd2;
          next_in_list = 1'b0;
          next_lists_left = '0;
          next_list_end = head1_end;
        end
      end
    end

    // Errors of the lists ending now, into the trailer. The first row of an
    // item's first list belongs to the item just taken.
    next_trailer_mask = trailer_mask;
    if (take_link_pad && patch_empty_now) begin
      next_trailer_mask[next_item_link] = 1'b1;
    end
    if (a_valid && a_row && a_ends_list && !a_drop && slot_error[a_slot]) begin
      next_trailer_mask[item_link] = 1'b1;
    end
    if (b_valid && b_row && b_ends_list && !b_drop && slot_error[b_slot]) begin
      next_trailer_mask[in_list?item_link : next_item_link] = 1'b1;
    end

    // A fragment with bank errors ends with its filler words and trailer
    tail_needed = next_trailer_mask != '0;
    if (!tail && tail_needed && (a_last || b_last)) begin
      a_last = 1'b0;
      b_last = 1'b0;
      next_tail_wait = 1'b1;
      next_in_list = 1'b0;
    end
  end

  // Pad count after the filler words taken now, with the last link's pad
  // words added. It is summed for each count ahead of the fetch decision,
  // which only picks one.
  for (genvar taken = 0; taken < 3; taken++) begin : g_pad
    assign pad_after[taken] = pad_count - PadW'(taken) + PadW'(pad_add_q);
  end

  always_comb begin
    pad_next = '0;
    for (int taken = 0; taken < 3; taken++) begin
      pad_next = pad_next | ({PadW{pad_taken == 2'(taken)}} & pad_after[taken]);
    end
  end

  assign retire_count  = 2'(a_valid && a_row && a_ends_list) + 2'(b_valid && b_row && b_ends_list);
  assign items_popped  = pop_items;
  assign slots_retired = retire_count;

  always_comb begin
    slot_fetch = '0;
    hit_re = '0;
    hit_raddr = '0;
    if (a_valid && a_row) begin
      slot_fetch[a_slot] = a_count;
      hit_re[GroupW'(a_slot)] = 1'b1;
      hit_raddr[GroupW'(a_slot)] = HitAddrW'({a_slot[SlotW-1:GroupW], slot_row[a_slot]});
    end
    if (b_valid && b_row) begin
      slot_fetch[b_slot] = b_count;
      hit_re[GroupW'(b_slot)] = 1'b1;
      hit_raddr[GroupW'(b_slot)] = HitAddrW'({b_slot[SlotW-1:GroupW], slot_row[b_slot]});
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      in_list <= 1'b0;
      lists_left <= '0;
      list_end <= 1'b0;
      drop_lists <= '0;
      item_link <= '0;
      pad_count <= '0;
      pad_add_q <= '0;
      tail_wait <= 1'b0;
      trailer_mask <= '0;
      tail <= 1'b0;
      oldest_slot <= '0;
      base_slot <= '0;
      p_a_valid <= 1'b0;
      p_b_valid <= 1'b0;
    end else begin
      in_list <= next_in_list;
      lists_left <= next_lists_left;
      list_end <= next_list_end;
      drop_lists <= next_drop_lists;
      item_link <= next_item_link;
      pad_add_q <= take_link_pad ? patch_pad_now : '0;
      tail_wait <= next_tail_wait;
      if (tail && !next_tail) begin
        pad_count <= '0;
        trailer_mask <= '0;
      end else begin
        pad_count <= pad_next;
        trailer_mask <= next_trailer_mask;
      end
      tail <= next_tail;
      oldest_slot <= oldest_slot + SlotW'(retire_count);
      if (take_link_pad) begin
        base_slot <= base_after;
      end
      p_a_valid <= a_valid;
      p_b_valid <= b_valid;
    end
    p_a_row <= a_row;
    p_a_count <= a_count;
    p_a_last <= a_last;
    p_a_group <= GroupW'(a_slot);
    p_a_word <= a_word;
    p_a_word_high <= a_word_high;
    p_a_drop <= a_drop;
    p_b_row <= b_row;
    p_b_count <= b_count;
    p_b_last <= b_last;
    p_b_group <= GroupW'(b_slot);
    p_b_word <= b_word;
    p_b_drop <= b_drop;
  end

  // Words of the fetch, in order, with the hit RAM data
  logic [FetchMax-1:0][HitW-1:0] push_word;
  logic [FetchMax-1:0] push_last;
  logic [2:0] push_count;

  always_comb begin
    logic [2*HitW-1:0] a_data;
    logic [2*HitW-1:0] b_data;
    logic [FetchMax-1:0][HitW-1:0] words;
    logic [FetchMax-1:0] lasts;

    a_data = p_a_row ? hit_rdata[p_a_group] : {p_a_word_high, p_a_word};
    b_data = p_b_row ? hit_rdata[p_b_group] : {{HitW{1'b0}}, p_b_word};
    words = '0;
    lasts = '0;
    push_count = '0;
    if (p_a_valid && !p_a_drop) begin
      words[0] = a_data[HitW-1:0];
      words[1] = a_data[2*HitW-1:HitW];
      lasts[p_a_count-1'b1] = p_a_last;
      push_count = {1'b0, p_a_count};
    end
    if (p_b_valid && !p_b_drop) begin
      words[push_count] = b_data[HitW-1:0];
      words[push_count+1'b1] = b_data[2*HitW-1:HitW];
      lasts[2'(push_count+3'(p_b_count)-1'b1)] = p_b_last;
      push_count = push_count + {1'b0, p_b_count};
    end
    push_word = words;
    push_last = lasts;
  end

  // Packer
  logic [QueuePtrW-1:0] queue_next_ptr;
  logic load;
  logic send;
  logic send_pair;
  logic send_last;
  logic [SeqW-1:0] fragment_seq;

  assign queue_next_ptr = queue_read_ptr + 1'b1;
  assign load = !out_valid || out_ready;

  always_comb begin
    send = 1'b0;
    send_pair = 1'b0;
    send_last = 1'b0;
    pop_words = '0;
    if (queue_count != '0 && queue_last[queue_read_ptr]) begin
      send = 1'b1;
      send_last = 1'b1;
      pop_words = 2'd1;
    end else if (queue_count >= QueueCountW'(2)) begin
      send = 1'b1;
      send_pair = 1'b1;
      send_last = queue_last[queue_next_ptr];
      pop_words = 2'd2;
    end

    // Hold a fragment's last word until its read_done has gone, so that
    // read_done always comes before frag_done of the same trigger
    if (!load || (send_last && done_seq == fragment_seq)) begin
      send = 1'b0;
      pop_words = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid <= 1'b0;
      fragment_seq <= '0;
    end else begin
      if (load) begin
        out_valid <= send;
      end
      if (send && send_last) begin
        fragment_seq <= fragment_seq + 1'b1;
      end
    end
    // The beat loads whenever the port can take one, sent or not, so that
    // the late send decision does not drive its 66 enables. Its value counts
    // only while out_valid is set.
    if (load) begin
      out_data <= {
        send_pair ? queue_word[queue_next_ptr] : {HitW{1'b0}}, queue_word[queue_read_ptr]
      };
      out_pair <= send_pair;
      out_last <= send_last;
    end
  end

  // Queues
  always_ff @(posedge clk) begin
    if (rst) begin
      item_write_ptr <= '0;
      item_read_ptr <= '0;
      item_count <= '0;
      queue_write_ptr <= '0;
      queue_read_ptr <= '0;
      queue_count <= '0;
    end else begin
      item_write_ptr <= item_write_ptr + ItemPtrW'(item_valid[0]) + ItemPtrW'(item_valid[1]);
      item_read_ptr <= item_read_ptr + ItemPtrW'(pop_items);
      item_count <= item_count + ItemCountW'(item_valid[0]) + ItemCountW'(item_valid[1]) -
          ItemCountW'(pop_items);
      queue_write_ptr <= queue_write_ptr + QueuePtrW'(push_count);
      queue_read_ptr <= queue_read_ptr + QueuePtrW'(pop_words);
      queue_count <= queue_count + QueueCountW'(push_count) - QueueCountW'(pop_words);
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < 2; index++) begin
      if (item_valid[index]) begin
        queue_item_word[ItemPtrW'(item_write_ptr+index)]  <= item_data[index];
        queue_item_lists[ItemPtrW'(item_write_ptr+index)] <= item_lists[index];
        queue_item_end[ItemPtrW'(item_write_ptr+index)]   <= item_end[index];
      end
    end
    for (int index = 0; index < FetchMax; index++) begin
      if (index < 32'(push_count)) begin
        queue_word[QueuePtrW'(queue_write_ptr+index)] <= push_word[index];
        queue_last[QueuePtrW'(queue_write_ptr+index)] <= push_last[index];
      end
    end
  end

  assign busy = item_count != '0 || in_list || tail || tail_wait || p_a_valid || p_b_valid ||
      queue_count != '0 || out_valid;

endmodule
