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
    input logic block_rst,
    input logic run,
    input logic [WindowW-1:0] window,
    input xing_t sealed,
    input xing_t collect,
    input logic cmd_tvalid,
    input logic cmd_tready,
    input logic [63:0] cmd_tdata,
    input logic take_accept,
    input logic take_unknown,
    input logic roi_pending,
    input logic [TrigIdW-1:0] hold_id,
    input logic hold_class,
    input logic [BcidW-1:0] hold_bcid,
    input logic strobe,
    input logic loaded,
    input logic [BcidW-1:0] stall,
    input logic [BcidW-1:0] stall_limit,
    input logic [BcidW-1:0] hold_stall,
    input logic hold_stale,
    input logic s1_expired,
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

  // Command stream
  a_tready_idle :
  assert property (@(posedge clk) rst || block_rst || !run |-> !cmd_tready);

  a_tready_full :
  assert property (@(posedge clk) disable iff (rst)
      in_flight >= TrigCountW'(MAX_TRIG) |-> !cmd_tready);

  a_take_only_ready :
  assert property (@(posedge clk) disable iff (rst) take_accept |-> cmd_tvalid && cmd_tready);

  a_events_after_transfer :
  assert property (@(posedge clk) disable iff (rst) stat_accept || stat_cmd_unknown |-> $past(
      cmd_tvalid && cmd_tready
  ));

  // Two-beat commands. The beat after a region-of-interest command word is
  // its mask, taken as an accept whatever it holds.
  logic take;
  logic [3:0] opcode;

  assign take   = cmd_tvalid && cmd_tready;
  assign opcode = cmd_tdata[CmdOpcodeLsb+:4];

  a_mask_beat_completes :
  assert property (@(posedge clk) disable iff (rst) take && roi_pending |-> take_accept);

  a_mask_beat_not_decoded :
  assert property (@(posedge clk) disable iff (rst) take_unknown |-> !roi_pending);

  a_take_kind :
  assert property (@(posedge clk) disable iff (rst) take && !roi_pending |->
      take_accept == (opcode == CMD_ACCEPT) &&
      take_unknown == (opcode != CMD_ACCEPT && opcode != CMD_ROI_ACCEPT));

  logic [TrigIdW+BcidW:0] hold_word;
  logic [TrigIdW+BcidW:0] port_word;

  assign hold_word = {hold_class, hold_bcid, hold_id};
  assign port_word = {cmd_tdata[CmdClassBit], cmd_tdata[CmdBcidLsb+:BcidW], cmd_tdata[TrigIdW-1:0]};

  a_pending_after_word :
  assert property (@(posedge clk) disable iff (block_rst)
      take && !roi_pending && opcode == CMD_ROI_ACCEPT |=> roi_pending && hold_word == $past(
      port_word
  ));

  a_pending_ends_at_mask :
  assert property (@(posedge clk) disable iff (block_rst) take && roi_pending |=> !roi_pending);

  // The data-path reset of a drain keeps the word
  a_pending_holds :
  assert property (@(posedge clk) disable iff (block_rst)
      roi_pending && !take |=> roi_pending && $stable(
      hold_word
  ));

  a_pending_idle :
  assert property (@(posedge clk) disable iff (block_rst) !roi_pending && !(take && opcode == CMD_ROI_ACCEPT)
      |=> !roi_pending);

  a_block_reset_clears :
  assert property (@(posedge clk) block_rst |=> !roi_pending);

  // Age of the held word: the stall count at the word, then every strobe
  // until the mask beat, and a stale bit for a disable in between
  logic [BcidW-1:0] hold_stepped;
  logic mask_over;
  logic accept_over;

  assign hold_stepped = strobe && hold_stall != '1 ? hold_stall + 1'b1 : hold_stall;
  assign mask_over = !loaded || hold_stall >= stall_limit || hold_stale;
  assign accept_over = !loaded || stall >= stall_limit;

  a_hold_count_load :
  assert property (@(posedge clk) disable iff (block_rst)
      take && !roi_pending && opcode == CMD_ROI_ACCEPT |=> hold_stall == $past(
      stall
  ) && !hold_stale);

  a_hold_count_step :
  assert property (@(posedge clk) disable iff (block_rst)
      roi_pending && !take |=> hold_stall == $past(
      hold_stepped
  ));

  a_hold_stale_on_disable :
  assert property (@(posedge clk) disable iff (block_rst) roi_pending && !take && !run |=> hold_stale);

  a_hold_stale_cause :
  assert property (@(posedge clk) disable iff (block_rst)
      roi_pending && !hold_stale && run |=> !hold_stale);

  a_hold_block_reset :
  assert property (@(posedge clk) block_rst |=> hold_stall == '0 && !hold_stale);

  // Stall test at the command's last beat
  a_mask_stall_test :
  assert property (@(posedge clk) disable iff (rst) take && roi_pending |=> s1_expired == $past(
      mask_over
  ));

  a_accept_stall_test :
  assert property (@(posedge clk) disable iff (rst)
      take && !roi_pending && opcode == CMD_ACCEPT |=> s1_expired == $past(
      accept_over
  ));

  // No trigger enters between the two beats, so a full set never holds a
  // mask beat back
  a_mask_never_full :
  assert property (@(posedge clk) disable iff (rst) roi_pending |-> in_flight < TrigCountW'(MAX_TRIG));

  a_roi_event :
  assert property (@(posedge clk) disable iff (rst) stat_roi_accept == $past(take && roi_pending));

  a_roi_counted_as_accept :
  assert property (@(posedge clk) disable iff (rst) stat_roi_accept |-> stat_accept);

  a_source_holds :
  assert property (@(posedge clk) disable iff (rst || block_rst)
      cmd_tvalid && !cmd_tready |=> cmd_tvalid && $stable(
      cmd_tdata
  ));

  // Occupancy
  a_in_flight_max :
  assert property (@(posedge clk) disable iff (rst) in_flight <= TrigCountW'(MAX_TRIG));

  a_order_max :
  assert property (@(posedge clk) disable iff (rst) order_count <= TrigCountW'(MAX_TRIG));

  a_unpin_max :
  assert property (@(posedge clk) disable iff (rst) unpin_count <= TrigCountW'(MAX_TRIG));

  // Pins only within one lap of g, first pin right after the admission
  a_admit_reach :
  assert property (@(posedge clk) disable iff (rst) admit_valid |-> $signed(
      pin_last - collect
  ) < RING_DEPTH);

  // The ring-space test corrects its registered distance by one step of g
  xing_t collect_before;
  logic  out_of_reset;

  always_ff @(posedge clk) begin
    collect_before <= collect;
    out_of_reset   <= !rst;
  end

  a_collect_single_step :
  assert property (@(posedge clk) disable iff (rst)
      out_of_reset |-> collect - collect_before <= XingW'(1));

  a_first_pin :
  assert property (@(posedge clk) disable iff (rst)
      admit_valid && !admit_expired |=> inc_valid && inc_slot == $past(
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
        slot_guard[index] && !waited[index] |-> $signed(
        slot_first[index] - collect
    ) >= 0);
  end

  a_admit_expired_after_wait :
  assert property (@(posedge clk) disable iff (rst)
      admit_valid && admit_expired |-> waited[pin_slot]);

  // The window being pinned lies in the ring from g, with no wrap of the
  // signed distances, and its cursor is the next crossing after the pins
  // already counted
  a_pin_window :
  assert property (@(posedge clk) disable iff (rst)
      pin_run |-> pin_left <= window - 1'b1 && $signed(
      pin_first - collect
  ) >= 0 && $signed(
      pin_last - collect
  ) >= $signed(
      pin_first - collect
  ) && $signed(
      pin_last - collect
  ) < RING_DEPTH && pin_last == pin_first + XingW'(window) - 1'b1 &&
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

  a_alloc_free :
  assert property (@(posedge clk) disable iff (rst) take_accept |-> !live[free_slot]);

  a_read_done_handed :
  assert property (@(posedge clk) disable iff (rst) read_done |-> handed[read_done_slot]);

  // A handed window keeps its first crossing from the collector until the
  // fragment's last beat, whatever read_done says
  for (genvar index = 0; index < MAX_TRIG; index++) begin : g_held
    a_window_held_to_last_beat :
    assert property (@(posedge clk) disable iff (rst) window_held[index] |-> $signed(
        slot_first[index] - collect
    ) >= 0);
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
        trig_valid[class_index] && !trig_ready[class_index] |=> trig_valid[class_index] &&
        $stable(
        trig_rec[class_index]
    ));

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
        trig_valid[class_index] && !rec_expired |-> $signed(
        rec_first + XingW'(window) - 1'b1 - sealed
    ) < 0);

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
    .block_rst(block_rst),
    .run(cfg.run),
    .window(cfg.window),
    .sealed(xing.sealed),
    .collect(xing.collect),
    .cmd_tvalid(cmd_tvalid),
    .cmd_tready(cmd_tready),
    .cmd_tdata(cmd_tdata),
    .take_accept(take_accept),
    .take_unknown(take_unknown),
    .roi_pending(roi_pending),
    .hold_id(hold_id),
    .hold_class(hold_class),
    .hold_bcid(hold_bcid),
    .strobe(xing.strobe),
    .loaded(xing.loaded),
    .stall(stall),
    .stall_limit(stall_limit),
    .hold_stall(hold_stall),
    .hold_stale(hold_stale),
    .s1_expired(s1_expired),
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
