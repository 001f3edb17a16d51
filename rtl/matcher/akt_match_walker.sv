// List walker and word output of one matcher context. Each list to walk holds
// a slot, taken in fragment order, with its next cell, its reads left and a
// small hit buffer. A slot reads one cell at a time (issue, response two cycles
// later, issue again the cycle after), and up to LIST_SLOTS lists walk at
// once, so the output can take two words a cycle from the items in order.
// Once a list longer than HIT_DEPTH has drained its buffer, its remaining
// hits leave at one every three cycles.
module akt_match_walker
  import akt_pkg::*;
#(
    parameter int NUM_LINKS = 16,
    parameter int LIST_SLOTS = 8,
    parameter int HIT_DEPTH = 4,
    parameter int ITEM_DEPTH = 16,
    parameter int DONE_DEPTH = 4,
    parameter logic CONTEXT = 1'b0,
    localparam int SlotW = $clog2(LIST_SLOTS),
    localparam int LinkW = $clog2(NUM_LINKS)
) (
    input logic clk,
    input logic rst,

    // Items from the sequencer, item 0 first
    input logic [1:0]           item_valid,
    input logic [1:0]           item_list,
    input logic [1:0]           item_end,
    input logic [1:0][HitW-1:0] item_data,

    // New list
    input logic                   alloc_valid,
    input logic  [     SlotW-1:0] alloc_slot,
    input logic  [     LinkW-1:0] alloc_bank,
    input cell_t                  alloc_head,
    input logic  [ListCountW-1:0] alloc_count,

    // Last item of a trigger
    input logic      trig_end_valid,
    input trig_idx_t trig_end_slot,
    input logic      trig_end_expired,

    // Progress back to the sequencer
    output logic [1:0] items_popped,
    output logic [1:0] slots_retired,
    output logic       done_room,

    // Walk reads, one candidate a bank
    output logic                                    has_work,
    output logic      [NUM_LINKS-1:0]               bank_req_valid,
    output logic      [NUM_LINKS-1:0][   SlotW-1:0] bank_req_slot,
    output cell_t     [NUM_LINKS-1:0]               bank_req_cell,
    input  logic      [NUM_LINKS-1:0]               bank_accept,
    input  logic      [NUM_LINKS-1:0]               rsp_valid,
    input  hit_word_t [NUM_LINKS-1:0]               rsp_hit,
    input  cell_t     [NUM_LINKS-1:0]               rsp_next,
    input  logic      [NUM_LINKS-1:0][WalkTagW-1:0] rsp_tag,

    // Fragment words
    output logic              out_valid,
    input  logic              out_ready,
    output logic [2*HitW-1:0] out_data,
    output logic              out_pair,
    output logic              out_last,

    // Trigger whose lists have all been read
    output logic      done_req,
    output trig_idx_t done_slot,
    input  logic      done_ack,

    output logic busy
);

  localparam int HitPtrW = $clog2(HIT_DEPTH);
  localparam int ItemPtrW = $clog2(ITEM_DEPTH);
  localparam int ItemCountW = $clog2(ITEM_DEPTH + 1);
  localparam int DonePtrW = $clog2(DONE_DEPTH);
  localparam int DoneCountW = $clog2(DONE_DEPTH + 1);
  localparam int SeqW = ItemPtrW + 1;

  // Ring pointers wrap by their width
  if ((LIST_SLOTS & (LIST_SLOTS - 1)) != 0 || (HIT_DEPTH & (HIT_DEPTH - 1)) != 0 ||
      (ITEM_DEPTH & (ITEM_DEPTH - 1)) != 0 || (DONE_DEPTH & (DONE_DEPTH - 1)) != 0) begin : g_sizes
    $error("akt_match_walker: slot, buffer and queue sizes must be powers of two");
  end

  function automatic logic [WalkTagW-1:0] slot_tag(input logic [SlotW-1:0] slot);
    return {CONTEXT, (WalkTagW - 1)'(slot)};
  endfunction

  // Slots
  logic [LIST_SLOTS-1:0] slot_active;
  logic [LIST_SLOTS-1:0] slot_outstanding;
  logic [LIST_SLOTS-1:0][LinkW-1:0] slot_bank;
  cell_t [LIST_SLOTS-1:0] slot_cell;
  logic [LIST_SLOTS-1:0][ListCountW-1:0] slot_issue_left;
  logic [LIST_SLOTS-1:0][ListCountW-1:0] slot_remaining;
  logic [LIST_SLOTS-1:0][HitPtrW-1:0] slot_write_ptr;
  logic [LIST_SLOTS-1:0][HitPtrW-1:0] slot_read_ptr;
  logic [LIST_SLOTS-1:0][HitPtrW:0] slot_fill;
  hit_word_t [LIST_SLOTS-1:0][HIT_DEPTH-1:0] slot_hits;
  logic [LIST_SLOTS-1:0][SeqW-1:0] slot_seq;

  logic [LIST_SLOTS-1:0] want;
  logic [LIST_SLOTS-1:0] arrive;
  logic [LIST_SLOTS-1:0] accept;
  logic [LIST_SLOTS-1:0][1:0] pop_count;
  logic [LIST_SLOTS-1:0] retire;
  logic [SlotW-1:0] oldest_slot;

  // Items
  logic [ITEM_DEPTH-1:0] item_is_list;
  logic [ITEM_DEPTH-1:0] item_is_end;
  logic [ITEM_DEPTH-1:0][HitW-1:0] item_word;
  logic [ItemPtrW-1:0] item_write_ptr;
  logic [ItemPtrW-1:0] item_read_ptr;
  logic [ItemCountW-1:0] item_count;

  // Read done
  logic [DONE_DEPTH-1:0] done_expired;
  trig_idx_t [DONE_DEPTH-1:0] done_trig;
  logic [DonePtrW-1:0] done_write_ptr;
  logic [DonePtrW-1:0] done_read_ptr;
  logic [DoneCountW-1:0] done_count;
  logic [SeqW-1:0] alloc_seq;
  logic [SeqW-1:0] done_seq;
  logic [SeqW-1:0] fragment_seq;

  // Slot state
  for (genvar slot = 0; slot < LIST_SLOTS; slot++) begin : g_slot
    logic [LinkW-1:0] bank;

    assign bank = slot_bank[slot];
    assign arrive[slot] = slot_outstanding[slot] && rsp_valid[bank] && rsp_tag[bank] == slot_tag(
        SlotW'(slot)
    );
    assign accept[slot] = bank_accept[bank] && bank_req_slot[bank] == SlotW'(slot);
    assign want[slot] = slot_active[slot] && slot_issue_left[slot] != '0 &&
        !slot_outstanding[slot] && slot_fill[slot] != (HitPtrW + 1)'(HIT_DEPTH);
    assign retire[slot] = pop_count[slot] != '0 &&
        slot_remaining[slot] == ListCountW'(pop_count[slot]);

    always_ff @(posedge clk) begin
      if (rst) begin
        slot_active[slot] <= 1'b0;
        slot_outstanding[slot] <= 1'b0;
      end else if (alloc_valid && alloc_slot == SlotW'(slot)) begin
        slot_active[slot] <= 1'b1;
        slot_outstanding[slot] <= 1'b0;
      end else begin
        if (retire[slot]) begin
          slot_active[slot] <= 1'b0;
        end
        if (accept[slot]) begin
          slot_outstanding[slot] <= 1'b1;
        end else if (arrive[slot]) begin
          slot_outstanding[slot] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (alloc_valid && alloc_slot == SlotW'(slot)) begin
        slot_bank[slot] <= alloc_bank;
        slot_cell[slot] <= alloc_head;
        slot_issue_left[slot] <= alloc_count;
        slot_remaining[slot] <= alloc_count;
        slot_write_ptr[slot] <= '0;
        slot_read_ptr[slot] <= '0;
        slot_fill[slot] <= '0;
        slot_seq[slot] <= alloc_seq;
      end else begin
        if (accept[slot]) begin
          slot_issue_left[slot] <= slot_issue_left[slot] - 1'b1;
        end
        if (arrive[slot]) begin
          slot_cell[slot] <= rsp_next[bank];
          slot_hits[slot][slot_write_ptr[slot]] <= rsp_hit[bank];
          slot_write_ptr[slot] <= slot_write_ptr[slot] + 1'b1;
        end
        slot_read_ptr[slot] <= slot_read_ptr[slot] + HitPtrW'(pop_count[slot]);
        slot_remaining[slot] <= slot_remaining[slot] - ListCountW'(pop_count[slot]);
        slot_fill[slot] <= slot_fill[slot] + (HitPtrW + 1)'(arrive[slot]) -
            (HitPtrW + 1)'(pop_count[slot]);
      end
    end
  end

  // One candidate a bank, oldest list first
  for (genvar bank = 0; bank < NUM_LINKS; bank++) begin : g_bank
    logic [LIST_SLOTS-1:0] request;
    logic [LIST_SLOTS-1:0] request_upper;
    logic [SlotW-1:0] pick;

    for (genvar slot = 0; slot < LIST_SLOTS; slot++) begin : g_request
      assign request[slot] = want[slot] && slot_bank[slot] == LinkW'(bank);
    end

    assign request_upper = request & ({LIST_SLOTS{1'b1}} << oldest_slot);

    always_comb begin
      pick = '0;
      for (int slot = LIST_SLOTS - 1; slot >= 0; slot--) begin
        if (request[slot]) begin
          pick = SlotW'(slot);
        end
      end
      for (int slot = LIST_SLOTS - 1; slot >= 0; slot--) begin
        if (request_upper[slot]) begin
          pick = SlotW'(slot);
        end
      end
    end

    assign bank_req_valid[bank] = request != '0;
    assign bank_req_slot[bank]  = pick;
    assign bank_req_cell[bank]  = slot_cell[pick];
  end

  assign has_work = want != '0;

  // Output: two words a transfer from the oldest items, one only at the end
  // of a fragment, so every fragment starts on a fresh beat
  logic [ItemPtrW-1:0] head1_ptr;
  logic head0_valid;
  logic head1_valid;
  logic head0_list;
  logic head1_list;
  logic head0_end;
  logic head1_end;
  logic [SlotW-1:0] head0_slot;
  logic [SlotW-1:0] head1_slot;
  logic head0_one;
  logic head1_one;
  logic head0_has_one;
  logic head0_has_two;
  logic head1_has_one;
  logic head0_rest_two;
  hit_word_t head0_first;
  hit_word_t head0_second;
  hit_word_t head1_first;

  logic load;
  logic send;
  logic send_pair;
  logic send_last;
  logic [2*HitW-1:0] send_data;
  logic [1:0] pop_items;
  logic [1:0] pop_head0;
  logic pop_head1;

  assign head1_ptr = item_read_ptr + 1'b1;
  assign head0_valid = item_count != '0;
  assign head1_valid = item_count >= ItemCountW'(2);
  assign head0_list = item_is_list[item_read_ptr];
  assign head1_list = item_is_list[head1_ptr];
  assign head0_end = item_is_end[item_read_ptr];
  assign head1_end = item_is_end[head1_ptr];
  assign head0_slot = item_word[item_read_ptr][SlotW-1:0];
  assign head1_slot = item_word[head1_ptr][SlotW-1:0];
  assign head0_one = !head0_list || slot_remaining[head0_slot] == ListCountW'(1);
  assign head1_one = !head1_list || slot_remaining[head1_slot] == ListCountW'(1);
  assign head0_rest_two = slot_remaining[head0_slot] == ListCountW'(2);
  assign head0_has_one = !head0_list || slot_fill[head0_slot] != '0;
  assign head0_has_two = slot_fill[head0_slot] >= (HitPtrW + 1)'(2);
  assign head1_has_one = !head1_list || slot_fill[head1_slot] != '0;
  assign head0_first = head0_list ? slot_hits[head0_slot][slot_read_ptr[head0_slot]] :
      item_word[item_read_ptr];
  assign head0_second = slot_hits[head0_slot][HitPtrW'(slot_read_ptr[head0_slot]+1'b1)];
  assign head1_first = head1_list ? slot_hits[head1_slot][slot_read_ptr[head1_slot]] :
      item_word[head1_ptr];

  assign load = !out_valid || out_ready;

  always_comb begin
    send = 1'b0;
    send_pair = 1'b0;
    send_last = 1'b0;
    send_data = {{HitW{1'b0}}, head0_first};
    pop_items = '0;
    pop_head0 = '0;
    pop_head1 = 1'b0;

    if (head0_valid && head0_has_one) begin
      if (!head0_one) begin
        if (head0_has_two) begin
          send = 1'b1;
          send_pair = 1'b1;
          send_data = {head0_second, head0_first};
          pop_head0 = 2'd2;
          if (head0_rest_two) begin
            pop_items = 2'd1;
            send_last = head0_end;
          end
        end
      end else if (head0_end) begin
        send = 1'b1;
        send_last = 1'b1;
        pop_items = 2'd1;
        pop_head0 = {1'b0, head0_list};
      end else if (head1_valid && head1_has_one) begin
        send = 1'b1;
        send_pair = 1'b1;
        send_data = {head1_first, head0_first};
        pop_items = head1_one ? 2'd2 : 2'd1;
        pop_head0 = {1'b0, head0_list};
        pop_head1 = head1_list;
        send_last = head1_one && head1_end;
      end
    end

    // Hold a fragment's last word until its read_done has gone, so that
    // read_done always comes before frag_done of the same trigger
    if (!load || (send_last && done_seq == fragment_seq)) begin
      send = 1'b0;
      pop_items = '0;
      pop_head0 = '0;
      pop_head1 = 1'b0;
    end
  end

  always_comb begin
    for (int slot = 0; slot < LIST_SLOTS; slot++) begin
      pop_count[slot] = '0;
      if (head0_slot == SlotW'(slot)) begin
        pop_count[slot] = pop_head0;
      end
      if (head1_slot == SlotW'(slot) && pop_head1) begin
        pop_count[slot] = 2'd1;
      end
    end
  end

  assign items_popped = pop_items;
  assign slots_retired = 2'((pop_head0 != '0 && pop_items != '0)) +
      2'(pop_head1 && pop_items == 2'd2);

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
    if (load && send) begin
      out_data <= send_data;
      out_pair <= send_pair;
      out_last <= send_last;
    end
  end

  // Item queue
  always_ff @(posedge clk) begin
    if (rst) begin
      item_write_ptr <= '0;
      item_read_ptr <= '0;
      item_count <= '0;
      oldest_slot <= '0;
    end else begin
      item_write_ptr <= item_write_ptr + ItemPtrW'(item_valid[0]) + ItemPtrW'(item_valid[1]);
      item_read_ptr <= item_read_ptr + ItemPtrW'(pop_items);
      item_count <= item_count + ItemCountW'(item_valid[0]) + ItemCountW'(item_valid[1]) -
          ItemCountW'(pop_items);
      oldest_slot <= oldest_slot + SlotW'(slots_retired);
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < 2; index++) begin
      if (item_valid[index]) begin
        item_is_list[ItemPtrW'(item_write_ptr+index)] <= item_list[index];
        item_is_end[ItemPtrW'(item_write_ptr+index)] <= item_end[index];
        item_word[ItemPtrW'(item_write_ptr+index)] <= item_data[index];
      end
    end
  end

  // Read done, in trigger order once no slot of the oldest trigger has reads
  // left
  logic [LIST_SLOTS-1:0] slot_reading;
  logic done_ready;
  logic done_pop;

  for (genvar slot = 0; slot < LIST_SLOTS; slot++) begin : g_reading
    assign slot_reading[slot] = slot_active[slot] && slot_seq[slot] == done_seq &&
        (slot_issue_left[slot] != '0 || slot_outstanding[slot]);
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

  assign busy = item_count != '0 || out_valid || slot_active != '0 || done_count != '0;

endmodule
