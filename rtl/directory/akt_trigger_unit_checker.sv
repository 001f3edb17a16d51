// Assertions for akt_trigger_unit
module akt_trigger_unit_checker
  import akt_pkg::*;
#(
    parameter int NUM_LINKS = 16,
    parameter int RING_DEPTH = 512,
    parameter int MAX_TRIG = 16,
    localparam int SlotW = $clog2(RING_DEPTH),
    localparam int IndexW = $clog2(MAX_TRIG)
) (
    input logic clk,
    input logic rst,
    input logic [WindowW-1:0] window,
    input xing_t sealed,
    input xing_t collect,
    input collect_lag_t lag,
    input logic cmd_tvalid,
    input logic cmd_tready,
    input logic take_accept,
    input logic roi_pending,
    input logic [IndexW-1:0] free_slot,
    input logic [TrigCountW-1:0] in_flight,
    input logic [TrigCountW-1:0] order_count,
    input logic [TrigCountW-1:0] unpin_count,
    input logic stat_accept,
    input logic stat_roi_accept,
    input logic stat_cmd_unknown,
    input logic [NumClasses-1:0] trig_valid,
    input logic [NumClasses-1:0] trig_ready,
    input trig_rec_t [NumClasses-1:0] trig_rec,
    input logic read_done,
    input logic [IndexW-1:0] read_done_slot,
    input logic [NumClasses-1:0] frag_done,
    input logic [NumClasses-1:0][IndexW-1:0] done_slot,
    input logic admit_valid,
    input logic admit_expired,
    input logic [SlotW-1:0] admit_slot,
    input xing_t pin_last,
    input logic [IndexW-1:0] pin_slot,
    input logic inc_valid,
    input logic [SlotW-1:0] inc_slot,
    input logic [MAX_TRIG-1:0] slot_guard,
    input xing_t slot_first[MAX_TRIG],
    input logic ring_wait,
    input logic pin_run,
    input xing_t pin_first,
    input logic [WindowW-1:0] pin_left,
    input logic [SlotW-1:0] pin_cursor,
    input logic [MAX_TRIG-1:0] slot_busy,
    input logic [MAX_TRIG-1:0] slot_decided,
    input logic [MAX_TRIG-1:0] slot_pinned,
    input logic [MAX_TRIG-1:0] unpin_pending,
    input logic unpin_active,
    input logic [IndexW-1:0] unpin_slot,
    input logic [WindowW-1:0] unpin_left
);

  localparam int SeqW = 16;

  // Events of the command stream
  logic take;

  assign take = cmd_tvalid && cmd_tready;

  a_events_after_transfer :
  assert property (@(posedge clk) disable iff (rst) stat_accept || stat_cmd_unknown |-> $past(
      cmd_tvalid && cmd_tready
  ));

  a_roi_event :
  assert property (@(posedge clk) disable iff (rst) stat_roi_accept == $past(take && roi_pending));

  a_roi_counted_as_accept :
  assert property (@(posedge clk) disable iff (rst) stat_roi_accept |-> stat_accept);

  // Occupancy
  a_in_flight_max :
  assert property (@(posedge clk) disable iff (rst) in_flight <= TrigCountW'(MAX_TRIG));

  a_order_max :
  assert property (@(posedge clk) disable iff (rst) order_count <= TrigCountW'(MAX_TRIG));

  a_unpin_max :
  assert property (@(posedge clk) disable iff (rst) unpin_count <= TrigCountW'(MAX_TRIG));

  // Pins only within one lap of g, first pin right after the admission. A
  // window that g has passed is expired there.
  a_admit_reach :
  assert property (@(posedge clk) disable iff (rst)
      admit_valid |-> admit_expired || pin_last - collect < XingW'(RING_DEPTH));

  // The ring-space test and the guard take g from copies up to two cycles
  // old, and correct for one step of g
  xing_t collect_before[2];
  logic [1:0] out_of_reset;

  always_ff @(posedge clk) begin
    collect_before[0] <= collect;
    collect_before[1] <= collect_before[0];
    out_of_reset <= {out_of_reset[0], !rst};
  end

  a_collect_single_step :
  assert property (@(posedge clk) disable iff (rst)
      out_of_reset[0] |-> collect - collect_before[0] <= XingW'(1));

  a_collect_one_step_in_two :
  assert property (@(posedge clk) disable iff (rst)
      &out_of_reset |-> collect - collect_before[1] <= XingW'(1));

  a_first_pin :
  assert property (@(posedge clk) disable iff (rst)
      !rst && admit_valid && !admit_expired |=> inc_valid && inc_slot == $past(
      admit_slot
  ));

  // A guarded first crossing stays at or after g, unless the collector was let
  // past it while the oldest unpinned trigger waited for ring space. Only
  // such a window may be expired at its admission.
  logic [MAX_TRIG-1:0] waited;

  always_ff @(posedge clk) begin
    if (rst) begin
      waited <= '0;
    end else begin
      waited <= slot_guard & (waited | {MAX_TRIG{ring_wait}});
    end
  end

  for (genvar index = 0; index < MAX_TRIG; index++) begin : g_guard
    a_guard_holds :
    assert property (@(posedge clk) disable iff (rst)
        slot_guard[index] && !waited[index] |-> slot_first[index] - collect < XingW'(CollectLagFar));
  end

  a_admit_expired_after_wait :
  assert property (@(posedge clk) disable iff (rst)
      admit_valid && admit_expired |-> waited[pin_slot]);

  // The window being pinned lies in the ring from g, and its cursor is the
  // next crossing after the pins already counted
  a_pin_window :
  assert property (@(posedge clk) disable iff (rst)
      pin_run |-> pin_left <= window - 1'b1 && pin_first - collect < XingW'(RING_DEPTH) &&
      pin_last - collect < XingW'(RING_DEPTH) && pin_last == pin_first + XingW'(window) - 1'b1 &&
      pin_cursor == pin_first[SlotW-1:0] + SlotW'(window) - 1'b1 - SlotW'(pin_left));

  // A slot is pinned, being pinned or waiting for its unpin, one at a time
  a_pin_slot_states :
  assert property (@(posedge clk) disable iff (rst)
      pin_run |-> !slot_decided[pin_slot] && !slot_pinned[pin_slot] && !unpin_pending[pin_slot]);

  a_pinned_busy :
  assert property (@(posedge clk) disable iff (rst)
      (slot_pinned & ~(slot_busy & slot_decided & ~unpin_pending)) == '0);

  // Unpin queue: every slot waiting for its unpin is queued or active
  a_unpin_queue :
  assert property (@(posedge clk) disable iff (rst) $countones(
      unpin_pending
  ) == int'(unpin_count) + int'(unpin_active) &&
      (!unpin_active || (unpin_pending[unpin_slot] && unpin_left <= window - 1'b1)));

  // Every accepted trigger is handed off once, in order within its class,
  // and leaves only after its handoff
  logic [MAX_TRIG-1:0] live;
  logic [MAX_TRIG-1:0] handed;
  logic [MAX_TRIG-1:0] window_held;
  logic [SeqW-1:0] seq[MAX_TRIG];
  logic [SeqW-1:0] seq_next;
  logic [NumClasses-1:0][SeqW-1:0] seq_last;
  logic [NumClasses-1:0] seq_seen;
  logic [NumClasses-1:0][TrigCountW-1:0] outstanding;
  logic [NumClasses-1:0] hand_fire;

  assign hand_fire = trig_valid & trig_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      live <= '0;
      handed <= '0;
      window_held <= '0;
      seq_next <= '0;
      seq_seen <= '0;
      outstanding <= '0;
    end else begin
      for (int class_index = 0; class_index < NumClasses; class_index++) begin
        if (hand_fire[class_index]) begin
          handed[IndexW'(trig_rec[class_index].slot)] <= 1'b1;
          window_held[IndexW'(trig_rec[class_index].slot)] <= !trig_rec[class_index].expired;
          seq_last[class_index] <= seq[IndexW'(trig_rec[class_index].slot)];
          seq_seen[class_index] <= 1'b1;
        end
        if (frag_done[class_index]) begin
          live[done_slot[class_index]] <= 1'b0;
          handed[done_slot[class_index]] <= 1'b0;
          window_held[done_slot[class_index]] <= 1'b0;
        end
        outstanding[class_index] <= outstanding[class_index] +
            TrigCountW'(hand_fire[class_index]) - TrigCountW'(frag_done[class_index]);
      end
      if (take_accept) begin
        live[free_slot] <= 1'b1;
        handed[free_slot] <= 1'b0;
        seq[free_slot] <= seq_next;
        seq_next <= seq_next + 1'b1;
      end
    end
  end

  // Lag of each accept a cycle after its transfer, which is NOW at the
  // transfer less g right after it
  logic accepted;
  logic [IndexW-1:0] accepted_slot;
  logic [MAX_TRIG-1:0] far;

  always_ff @(posedge clk) begin
    accepted <= take_accept && !rst;
    accepted_slot <= free_slot;
    if (rst) begin
      far <= '0;
    end else if (accepted) begin
      far[accepted_slot] <= !lag[CollectLagW-1] && lag >= CollectLagFar;
    end
  end

  a_alloc_free :
  assert property (@(posedge clk) disable iff (rst) take_accept |-> !live[free_slot]);

  a_read_done_handed :
  assert property (@(posedge clk) disable iff (rst) read_done |-> handed[read_done_slot]);

  // A handed window keeps its first crossing from the collector until the
  // fragment's last beat, whatever read_done says
  for (genvar index = 0; index < MAX_TRIG; index++) begin : g_held
    a_window_held_to_last_beat :
    assert property (@(posedge clk) disable iff (rst)
        window_held[index] |-> slot_first[index] - collect < XingW'(RING_DEPTH));
  end

  for (genvar class_index = 0; class_index < NumClasses; class_index++) begin : g_class
    logic [IndexW-1:0] rec_slot;
    trig_class_e rec_class;
    logic rec_expired;
    xing_t rec_first;

    assign rec_slot = IndexW'(trig_rec[class_index].slot);
    assign rec_class = trig_rec[class_index].trig_class;
    assign rec_expired = trig_rec[class_index].expired;
    assign rec_first = trig_rec[class_index].first;

    // Links of the record: every link for an accept, the mask as taken for
    // a region-of-interest accept, and nothing above NUM_LINKS
    localparam logic [MaxLinks-1:0] AllLinks = MaxLinks'((1 << NUM_LINKS) - 1);

    logic rec_roi;
    logic [MaxLinks-1:0] rec_links;

    assign rec_roi   = trig_rec[class_index].roi;
    assign rec_links = trig_rec[class_index].links;

    a_rec_links :
    assert property (@(posedge clk) disable iff (rst) trig_valid[class_index] |->
        (rec_links & ~AllLinks) == '0 && (rec_roi || rec_links == AllLinks));

    a_rec_empty_mask_error :
    assert property (@(posedge clk) disable iff (rst) trig_valid[class_index] && rec_links == '0 |->
        trig_rec[class_index].cmd_error && rec_expired);

    a_trig_stable :
    assert property (@(posedge clk) disable iff (rst)
        !rst && trig_valid[class_index] && !trig_ready[class_index] |=> trig_valid[class_index] &&
        $stable(
        trig_rec[class_index]
    ));

    a_far_expired :
    assert property (@(posedge clk) disable iff (rst)
        hand_fire[class_index] && far[rec_slot] |-> rec_expired);

    a_hand_once :
    assert property (@(posedge clk) disable iff (rst)
        hand_fire[class_index] |-> live[rec_slot] && !handed[rec_slot] &&
        rec_class == trig_class_e'(class_index));

    a_hand_order :
    assert property (@(posedge clk) disable iff (rst)
        hand_fire[class_index] && seq_seen[class_index] |-> $signed(
        seq[rec_slot] - seq_last[class_index]
    ) > 0);

    a_hand_complete :
    assert property (@(posedge clk) disable iff (rst)
        trig_valid[class_index] && !rec_expired |->
        sealed - (rec_first + XingW'(window)) < XingW'(RING_DEPTH));

    a_done_after_hand :
    assert property (@(posedge clk) disable iff (rst)
        frag_done[class_index] |-> outstanding[class_index] != '0 && handed[done_slot[class_index]]);
  end

endmodule

bind akt_trigger_unit akt_trigger_unit_checker #(
    .NUM_LINKS (NUM_LINKS),
    .RING_DEPTH(RING_DEPTH),
    .MAX_TRIG  (MAX_TRIG)
) u_checker (
    .clk(clk),
    .rst(rst),
    .window(cfg.window),
    .sealed(xing.sealed),
    .collect(xing.collect),
    .lag(pins.lag),
    .cmd_tvalid(cmd_tvalid),
    .cmd_tready(cmd_tready),
    .take_accept(take_accept),
    .roi_pending(roi_pending),
    .free_slot(free_slot),
    .in_flight(in_flight),
    .order_count(order_count),
    .unpin_count(unpin_count),
    .stat_accept(stat.accept),
    .stat_roi_accept(stat.roi_accept),
    .stat_cmd_unknown(stat.cmd_unknown),
    .trig_valid(trig.valid),
    .trig_ready(trig.ready),
    .trig_rec(trig.rec),
    .read_done(trig.read_done),
    .read_done_slot(IndexW'(trig.read_done_slot)),
    .frag_done(trig.frag_done),
    .done_slot(done_slot),
    .admit_valid(pins.admit_valid),
    .admit_expired(pins.admit_expired),
    .admit_slot(pins.admit_first[SlotW-1:0]),
    .pin_last(pin_last),
    .pin_slot(pin_slot),
    .inc_valid(pins.inc_valid),
    .inc_slot(pins.inc_slot[SlotW-1:0]),
    .slot_guard(slot_guard),
    .slot_first(slot_first),
    .ring_wait(ring_wait),
    .pin_run(pin_state == PIN_RUN),
    .pin_first(pin_first),
    .pin_left(pin_left),
    .pin_cursor(pin_cursor),
    .slot_busy(slot_busy),
    .slot_decided(slot_decided),
    .slot_pinned(slot_pinned),
    .unpin_pending(unpin_pending),
    .unpin_active(unpin_active),
    .unpin_slot(unpin_slot),
    .unpin_left(unpin_left)
);
