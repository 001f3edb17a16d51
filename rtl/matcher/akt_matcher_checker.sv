// Assertions for akt_matcher
module akt_matcher_checker
  import akt_pkg::*;
#(
    parameter int NUM_LINKS  = 16,
    parameter int LIST_SLOTS = 8
) (
    input logic clk,
    input logic rst,

    input logic [WeightW-1:0] spy_weight,

    input logic      [NumClasses-1:0] trig_valid,
    input logic      [NumClasses-1:0] trig_ready,
    input trig_rec_t [NumClasses-1:0] trig_rec,
    input logic                       read_done,
    input trig_idx_t                  read_done_slot,

    input logic dir_req_valid,
    input logic dir_req_ready,
    input logic dir_rsp_valid,

    input logic [NUM_LINKS-1:0]               walk_req_valid,
    input logic [NUM_LINKS-1:0]               walk_req_ready,
    input logic [NUM_LINKS-1:0][WalkTagW-1:0] walk_req_tag,
    input logic [NUM_LINKS-1:0]               walk_rsp_valid,
    input logic [NUM_LINKS-1:0][WalkTagW-1:0] walk_rsp_tag,
    input logic [NUM_LINKS-1:0]               walk_rsp_void,

    input logic [NumClasses-1:0]                         has_work,
    input logic [NumClasses-1:0]                         alloc_valid,
    input logic [NumClasses-1:0][$clog2(LIST_SLOTS)-1:0] alloc_slot,
    input logic [NumClasses-1:0][        ListCountW-1:0] alloc_count,

    input logic [NumClasses-1:0]             frag_valid,
    input logic [NumClasses-1:0]             frag_ready,
    input logic [NumClasses-1:0][2*HitW-1:0] frag_data,
    input logic [NumClasses-1:0]             frag_pair,
    input logic [NumClasses-1:0]             frag_last
);

  localparam int SlotW = $clog2(LIST_SLOTS);
  localparam int OrderDepth = 32;
  localparam int OrderPtrW = $clog2(OrderDepth);
  localparam int HistoryLen = SpyWeightMax - 1;

  // Cells given to a slot never pass the list's count. A void answer gives
  // no cell, so the count is kept on the answers.
  logic [NumClasses-1:0][LIST_SLOTS-1:0][ListCountW-1:0] reads_left;
  logic [NumClasses-1:0][LIST_SLOTS-1:0][ NUM_LINKS-1:0] slot_accept;
  logic [NumClasses-1:0][LIST_SLOTS-1:0][ NUM_LINKS-1:0] slot_answer;

  for (genvar class_index = 0; class_index < NumClasses; class_index++) begin : g_class
    for (genvar slot = 0; slot < LIST_SLOTS; slot++) begin : g_slot
      for (genvar bank = 0; bank < NUM_LINKS; bank++) begin : g_bank
        assign slot_accept[class_index][slot][bank] = walk_req_valid[bank] &&
            walk_req_ready[bank] &&
            walk_req_tag[bank] == {1'(class_index), (WalkTagW - 1)'(slot)};
        assign slot_answer[class_index][slot][bank] = walk_rsp_valid[bank] &&
            !walk_rsp_void[bank] &&
            walk_rsp_tag[bank] == {1'(class_index), (WalkTagW - 1)'(slot)};
      end

      always_ff @(posedge clk) begin
        if (alloc_valid[class_index] && alloc_slot[class_index] == SlotW'(slot)) begin
          reads_left[class_index][slot] <= alloc_count[class_index];
        end else if (slot_answer[class_index][slot] != '0) begin
          reads_left[class_index][slot] <= reads_left[class_index][slot] - 1'b1;
        end
      end

      a_one_read_a_cycle :
      assert property (@(posedge clk) disable iff (rst) $onehot0(slot_accept[class_index][slot]));

      a_reads_within_count :
      assert property (@(posedge clk) disable iff (rst)
          slot_answer[class_index][slot] != '0 |-> reads_left[class_index][slot] != '0);
    end
  end

  // Walk answers two cycles after acceptance, with the request's tag
  for (genvar bank = 0; bank < NUM_LINKS; bank++) begin : g_walk
    a_walk_latency :
    assert property (@(posedge clk) disable iff (rst) walk_rsp_valid[bank] |-> $past(
        walk_req_valid[bank] && walk_req_ready[bank], 2
    ) && walk_rsp_tag[bank] == $past(
        walk_req_tag[bank], 2
    ));
  end

  // Every request of one cycle comes from one context
  logic [NumClasses-1:0] context_issues;

  always_comb begin
    context_issues = '0;
    for (int bank = 0; bank < NUM_LINKS; bank++) begin
      if (walk_req_valid[bank]) begin
        context_issues[walk_req_tag[bank][WalkTagW-1]] = 1'b1;
      end
    end
  end

  a_one_context :
  assert property (@(posedge clk) disable iff (rst) context_issues != 2'b11);

  // Spy issues in at most SPY_WEIGHT of any 16 cycles in which both
  // contexts have reads ready
  logic [HistoryLen-1:0] spy_history;
  logic contention;
  int spy_recent;
  logic [WeightW-1:0] weight_in_force;

  assign contention = has_work[0] && has_work[1];

  // The scheduler compares with SPY_WEIGHT a cycle ahead, so a new weight
  // governs from the cycle after the one it shows in
  always_ff @(posedge clk) begin
    weight_in_force <= spy_weight;
  end

  always_comb begin
    spy_recent = 0;
    for (int index = 0; index < HistoryLen; index++) begin
      spy_recent += int'(spy_history[index]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      spy_history <= '0;
    end else if (contention) begin
      spy_history <= {spy_history[HistoryLen-2:0], context_issues[1]};
    end
  end

  a_spy_weight :
  assert property (@(posedge clk) disable iff (rst)
      contention && context_issues[1] |-> spy_recent < int'(weight_in_force));

  a_work_issues :
  assert property (@(posedge clk) disable iff (rst) has_work != '0 |-> context_issues != '0);

  // Directory answers only reads in flight
  int dir_outstanding;

  always_ff @(posedge clk) begin
    if (rst) begin
      dir_outstanding <= 0;
    end else begin
      dir_outstanding <= dir_outstanding + int'(dir_req_valid && dir_req_ready) -
          int'(dir_rsp_valid);
    end
  end

  a_dir_answer :
  assert property (@(posedge clk) disable iff (rst) dir_rsp_valid |-> dir_outstanding > 0);

  // read_done once for each trigger that was not expired
  logic [MaxTrig-1:0] reading;

  always_ff @(posedge clk) begin
    if (rst) begin
      reading <= '0;
    end else begin
      if (read_done) begin
        reading[read_done_slot] <= 1'b0;
      end
      for (int class_index = 0; class_index < NumClasses; class_index++) begin
        if (trig_valid[class_index] && trig_ready[class_index] &&
            !trig_rec[class_index].expired) begin
          reading[trig_rec[class_index].slot] <= 1'b1;
        end
      end
    end
  end

  a_read_done_pending :
  assert property (@(posedge clk) disable iff (rst) read_done |-> reading[read_done_slot]);

  // Fragments of each class in trigger order
  for (genvar class_index = 0; class_index < NumClasses; class_index++) begin : g_order
    logic [OrderDepth-1:0][TrigIdW-1:0] order_id;
    logic [OrderPtrW-1:0] order_write;
    logic [OrderPtrW-1:0] order_read;
    logic [OrderPtrW:0] order_count;
    logic in_fragment;
    logic trig_fire;
    logic frag_fire;
    // Only the magic and the class are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    frag_info_t info;
    /* verilator lint_on UNUSEDSIGNAL */

    assign trig_fire = trig_valid[class_index] && trig_ready[class_index];
    assign frag_fire = frag_valid[class_index] && frag_ready[class_index];
    assign info = frag_data[class_index][HitW-1:0];

    always_ff @(posedge clk) begin
      if (rst) begin
        order_write <= '0;
        order_read  <= '0;
        order_count <= '0;
        in_fragment <= 1'b0;
      end else begin
        if (trig_fire) begin
          order_id[order_write] <= trig_rec[class_index].id;
          order_write <= order_write + 1'b1;
        end
        if (frag_fire && frag_last[class_index]) begin
          order_read <= order_read + 1'b1;
        end
        order_count <= order_count + (OrderPtrW + 1)'(trig_fire) -
            (OrderPtrW + 1)'(frag_fire && frag_last[class_index]);
        if (frag_fire) begin
          in_fragment <= !frag_last[class_index];
        end
      end
    end

    a_fragment_expected :
    assert property (@(posedge clk) disable iff (rst) frag_fire |-> order_count != '0);

    a_fragment_order :
    assert property (@(posedge clk) disable iff (rst)
        frag_fire && !in_fragment |->
        frag_data[class_index][2*HitW-1:HitW] == order_id[order_read] &&
        info.magic == FragMagic && info.trig_class == trig_class_e'(class_index));

    a_frag_stable :
    assert property (@(posedge clk) disable iff (rst)
        !rst && frag_valid[class_index] && !frag_ready[class_index] |=>
        frag_valid[class_index] && $stable(
        frag_data[class_index]
    ) && $stable(
        frag_pair[class_index]
    ) && $stable(
        frag_last[class_index]
    ));

    a_half_only_last :
    assert property (@(posedge clk) disable iff (rst)
        frag_valid[class_index] && !frag_pair[class_index] |-> frag_last[class_index]);
  end

endmodule

bind akt_matcher akt_matcher_checker #(
    .NUM_LINKS (NUM_LINKS),
    .LIST_SLOTS(ListSlots)
) u_akt_matcher_checker (
    .clk(clk),
    .rst(rst),
    .spy_weight(cfg.spy_weight),
    .trig_valid(trig.valid),
    .trig_ready(trig.ready),
    .trig_rec(trig.rec),
    .read_done(trig.read_done),
    .read_done_slot(trig.read_done_slot),
    .dir_req_valid(dir_rd.req_valid),
    .dir_req_ready(dir_rd.req_ready),
    .dir_rsp_valid(dir_rd.rsp_valid),
    .walk_req_valid(walk.req_valid[NUM_LINKS-1:0]),
    .walk_req_ready(walk.req_ready[NUM_LINKS-1:0]),
    .walk_req_tag(walk.req_tag[NUM_LINKS-1:0]),
    .walk_rsp_valid(walk.rsp_valid[NUM_LINKS-1:0]),
    .walk_rsp_tag(walk.rsp_tag[NUM_LINKS-1:0]),
    .walk_rsp_void(walk.rsp_void[NUM_LINKS-1:0]),
    .has_work(has_work),
    .alloc_valid(alloc_valid),
    .alloc_slot(alloc_slot),
    .alloc_count(alloc_count),
    .frag_valid(frag.valid),
    .frag_ready(frag.ready),
    .frag_data(frag.data),
    .frag_pair(frag.pair),
    .frag_last(frag.last)
);
