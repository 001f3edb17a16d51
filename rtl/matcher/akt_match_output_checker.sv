// Assertions for akt_match_output
module akt_match_output_checker #(
    parameter int ITEM_DEPTH = 8,
    parameter int WORD_DEPTH = 8
) (
    input logic clk,
    input logic rst,

    input logic [1:0] item_valid,
    input logic [1:0] items_popped,
    input int         item_count,
    input int         queue_count,
    input int         push_count,
    input int         pop_words,
    input logic       in_list,
    input int         lists_left,
    input logic       base_in_step,
    input logic       link_in_step,
    input logic       lists_in_step,
    input logic       out_valid,
    input logic       out_ready,
    input logic       out_last,
    input logic       out_pair,

    input logic tail,
    input logic link_held,
    input logic link_patched_cut,
    input logic row_dropped,
    input logic trailer_taken
);

  // Queues stay within their depth
  a_item_queue :
  assert property (@(posedge clk) disable iff (rst)
      item_count + int'(item_valid[0]) + int'(item_valid[1]) - int'(items_popped) <= ITEM_DEPTH);

  a_item_pop :
  assert property (@(posedge clk) disable iff (rst) int'(items_popped) <= item_count);

  a_word_queue :
  assert property (@(posedge clk) disable iff (rst)
      queue_count + push_count - pop_words <= WORD_DEPTH && pop_words <= queue_count);

  a_lists_left :
  assert property (@(posedge clk) disable iff (rst) in_list |-> lists_left != 0);

  a_lists_left_idle :
  assert property (@(posedge clk) disable iff (rst) !in_list |-> lists_left == 0);

  // The head item's first slot register follows the oldest slot and the lists left
  a_base_slot :
  assert property (@(posedge clk) disable iff (rst) base_in_step);

  // The registered link flag matches the head item while there is one. The
  // queue's entries are unknown until first written, so it is not checked
  // on an empty queue.
  a_head_link :
  assert property (@(posedge clk) disable iff (rst) link_in_step);

  // So do the head item's registered lists, which give the second patch its
  // first slot
  a_head_lists :
  assert property (@(posedge clk) disable iff (rst) lists_in_step);

  // The transfer holds while the builder is not ready
  a_out_stable :
  assert property (@(posedge clk) disable iff (rst)
      !rst && out_valid && !out_ready |=> out_valid && $stable(
      out_last
  ) && $stable(
      out_pair
  ));

  // The tail of a fragment takes no item and ends with the trailer
  a_tail_no_items :
  assert property (@(posedge clk) disable iff (rst) tail |-> items_popped == '0);

  a_tail_ends :
  assert property (@(posedge clk) disable iff (rst) !rst && tail && !trailer_taken |=> tail);

  c_link_held :
  cover property (@(posedge clk) disable iff (rst) link_held);

  c_link_cut :
  cover property (@(posedge clk) disable iff (rst) link_patched_cut);

  c_row_dropped :
  cover property (@(posedge clk) disable iff (rst) row_dropped);

  c_trailer :
  cover property (@(posedge clk) disable iff (rst) trailer_taken);

endmodule

bind akt_match_output akt_match_output_checker #(
    .ITEM_DEPTH(ITEM_DEPTH),
    .WORD_DEPTH(WordDepth)
) u_akt_match_output_checker (
    .clk(clk),
    .rst(rst),
    .item_valid(item_valid),
    .items_popped(items_popped),
    .item_count(int'(item_count)),
    .queue_count(int'(queue_count)),
    .push_count(int'(push_count)),
    .pop_words(int'(pop_words)),
    .in_list(in_list),
    .lists_left(int'(lists_left)),
    .base_in_step(base_slot == oldest_slot + (in_list ? SlotW'(lists_left) : '0)),
    .link_in_step(!head0_ok || head0_link == (head0_lists != '0)),
    .lists_in_step(!head0_ok || head0_lists_q == head0_lists),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_last(out_last),
    .out_pair(out_pair),
    .tail(tail),
    .link_held(head0_ok && head0_link && !head0_ok_now && !in_list),
    .link_patched_cut(pop_items != '0 && head0_link && head0_ok_now && patch_pad_now != '0),
    .row_dropped((a_valid && a_row && a_drop) || (b_valid && b_row && b_drop)),
    .trailer_taken(tail && a_valid && a_last)
);
