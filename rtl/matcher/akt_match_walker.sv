// List walker of one matcher context. Each list to walk holds a slot, taken
// in fragment order, with its next cell, its reads left and room for
// HIT_DEPTH hits in the slot group's hit RAM. The bank gives the next cell one
// cycle after it accepts a read, so a slot can read one cell every cycle, and
// the hit arrives a cycle later. Offers to the banks are chosen a cycle ahead,
// at most one per slot group, so every answer finds its hit RAM's write port
// free.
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

    // Last list of a trigger
    input logic      trig_end_valid,
    input trig_idx_t trig_end_slot,
    input logic      trig_end_expired,

    // Walk reads, one candidate a bank
    output logic                                 has_work,
    output logic      [NUM_LINKS-1:0]            bank_req_valid,
    output logic      [NUM_LINKS-1:0][SlotW-1:0] bank_req_slot,
    output cell_t     [NUM_LINKS-1:0]            bank_req_cell,
    input  logic      [NUM_LINKS-1:0]            bank_accept,
    input  hit_word_t [NUM_LINKS-1:0]            rsp_hit,
    input  cell_t     [NUM_LINKS-1:0]            rsp_next,
    input  cell_t     [NUM_LINKS-1:0]            rsp_link,

    // Slot state for the output, and the hits it fetched
    input  logic [     SlotW-1:0]                 oldest_slot,
    output logic [LIST_SLOTS-1:0]                 slot_active,
    output logic [LIST_SLOTS-1:0][     HitPtrW:0] slot_fill,
    output logic [LIST_SLOTS-1:0][ListCountW-1:0] slot_remaining,
    output logic [LIST_SLOTS-1:0][   RowPtrW-1:0] slot_row,
    input  logic [LIST_SLOTS-1:0][           1:0] slot_fetch,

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

  logic [LIST_SLOTS-1:0] want_next;
  logic [LIST_SLOTS-1:0] slot_offered;
  logic [LIST_SLOTS-1:0] slot_left_some;
  logic [LIST_SLOTS-1:0] slot_left_more;
  logic [LIST_SLOTS-1:0] slot_room_one;
  logic [LIST_SLOTS-1:0] slot_room_two;
  logic [LIST_SLOTS-1:0] accept;
  logic [LIST_SLOTS-1:0] retire;
  logic [SeqW-1:0] alloc_seq;

  for (genvar slot = 0; slot < LIST_SLOTS; slot++) begin : g_slot
    logic [LinkW-1:0] bank;
    logic allocate;

    assign bank = slot_bank[slot];
    assign allocate = alloc_valid && alloc_slot == SlotW'(slot);
    assign accept[slot] = slot_offered[slot] && bank_accept[bank];

    // Offers are registered, so a slot's want is for the next cycle. A slot
    // offered now is taken as accepted, so that the bank's answer stays out of
    // the next offers: it needs a second read left and room for one more hit
    // than the reads already in flight. If the bank refuses, the slot only
    // loses a cycle where it was down to its last read or credit.
    assign want_next[slot] = slot_active[slot] && (slot_offered[slot] ?
        slot_left_more[slot] && slot_room_two[slot] : slot_left_some[slot] && slot_room_one[slot]);

    // Reads left and credit, kept as flags for the next cycle. The credit
    // leaves out the hits fetched in this cycle, which only frees room.
    logic [HitPtrW+1:0] held_next;
    logic [ListCountW-1:0] left_next;

    assign held_next = (HitPtrW + 2)'(slot_fill[slot]) + (HitPtrW + 2)'(slot_arrive[slot]) +
        (HitPtrW + 2)'(slot_sent[slot]) + (HitPtrW + 2)'(accept[slot]);
    assign left_next = allocate ? alloc_count : slot_issue_left[slot] - ListCountW'(accept[slot]);

    always_ff @(posedge clk) begin
      slot_left_some[slot] <= left_next != '0;
      slot_left_more[slot] <= left_next > ListCountW'(1);
      slot_room_one[slot]  <= allocate || held_next <= (HitPtrW + 2)'(HIT_DEPTH - 1);
      slot_room_two[slot]  <= allocate || held_next <= (HitPtrW + 2)'(HIT_DEPTH - 2);
    end

    assign retire[slot] = slot_fetch[slot] != '0 &&
        slot_remaining[slot] == ListCountW'(slot_fetch[slot]);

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
        if (accept[slot]) begin
          slot_issue_left[slot] <= slot_issue_left[slot] - 1'b1;
        end
        if (slot_arrive[slot]) begin
          slot_cell[slot] <= rsp_next[bank];
          slot_write_ptr[slot] <= slot_write_ptr[slot] + 1'b1;
        end
        if (slot_fetch[slot] != '0) begin
          slot_row[slot] <= slot_row[slot] + 1'b1;
        end
        slot_remaining[slot] <= slot_remaining[slot] - ListCountW'(slot_fetch[slot]);
        slot_fill[slot] <= slot_fill[slot] + (HitPtrW + 1)'(slot_arrive[slot]) -
            (HitPtrW + 1)'(slot_fetch[slot]);
      end
    end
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
    logic [LIST_SLOTS-1:0] chosen_from;

    for (genvar slot = 0; slot < LIST_SLOTS; slot++) begin : g_request
      assign bank_match[bank][slot] = slot_bank[slot] == LinkW'(bank);
    end

    assign request = want_next & bank_match[bank];
    assign request_upper = request & oldest_upper;
    assign chosen_from = request_upper != '0 ? request_upper : request;
    assign bank_choice[bank] = chosen_from & (~chosen_from + 1'b1);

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
        bank_req_cell[bank] = rsp_link[bank];
      end else if (bank_from_next[bank]) begin
        bank_req_cell[bank] = rsp_next[bank];
      end else begin
        bank_req_cell[bank] = slot_cell[bank_req_slot[bank]];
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
    logic [SlotsPerGroup-1:0] member_from;
    logic [SlotsPerGroup-1:0] member_granted;

    for (genvar member = 0; member < SlotsPerGroup; member++) begin : g_member
      assign member_offered[member] = offered[member*SlotGroups+group];
      assign member_older[member] = oldest_upper[member*SlotGroups+group];
      assign granted[member*SlotGroups+group] = member_granted[member];
    end

    // The group's oldest member is the first at or after the oldest slot
    assign member_upper = member_offered & member_older;
    assign member_from = member_upper != '0 ? member_upper : member_offered;
    assign member_granted = member_from & (~member_from + 1'b1);
  end

  // Registered offers keep the bank's port decision short

  always_ff @(posedge clk) begin
    if (rst) begin
      bank_req_valid <= '0;
      slot_offered   <= '0;
    end else begin
      bank_req_valid <= offer_valid;
      slot_offered   <= granted;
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
    always_comb begin
      hit_we[group] = 1'b0;
      hit_waddr[group] = '0;
      hit_wdata[group] = '0;
      hit_wmask[group] = '0;
      for (int member = 0; member < SlotsPerGroup; member++) begin
        if (slot_arrive[member*SlotGroups+group]) begin
          hit_we[group] = 1'b1;
          hit_waddr[group] = HitAddrW'({
            (SlotW - GroupW)'(member), slot_write_ptr[member*SlotGroups+group][HitPtrW-1:1]
          });
          hit_wdata[group] = {2{rsp_hit[slot_bank[member*SlotGroups+group]]}};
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
        (slot_issue_left[slot] != '0 || slot_sent[slot] || slot_arrive[slot]);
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
