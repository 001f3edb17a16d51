// Trigger unit. The intake (akt_trigger_intake) decodes the command stream
// and extends each accept to a crossing window, and the trigger takes one of
// MAX_TRIG slots here. A window whose first crossing was already collected at
// the transfer is expired; any other window holds the collector off its first
// crossing until it is pinned. In trigger order, each trigger is admitted by
// the collector and pins its window; each class then hands its triggers to
// the matcher in order once their windows are sealed. A window stays pinned,
// and its slot taken, until the fragment's last beat leaves its port
// (frag_done).
module akt_trigger_unit
  import akt_pkg::*;
#(
    parameter int NUM_LINKS  = 16,
    parameter int RING_DEPTH = 512,
    parameter int MAX_TRIG   = 16
) (
    input logic clk,
    input logic rst,
    input logic block_rst,
    akt_cfg_if.unit cfg,
    akt_xing_if.reader xing,
    input logic cmd_tvalid,
    output logic cmd_tready,
    input logic [63:0] cmd_tdata,
    akt_pin_if.trigger pins,
    akt_quota_if.reader quota,
    akt_trig_if.trigger trig,
    akt_stat_if.trigger stat
);

  localparam int SlotW = $clog2(RING_DEPTH);
  localparam int IndexW = $clog2(MAX_TRIG);

  // Trigger slot, as wide as this build needs
  typedef logic [IndexW-1:0] index_t;

  localparam index_t LastIndex = IndexW'(MAX_TRIG - 1);

  function automatic index_t next_index(index_t index);
    return index == LastIndex ? '0 : index + 1'b1;
  endfunction

  typedef enum logic [1:0] {
    PIN_IDLE,
    PIN_REACH,
    PIN_RUN
  } pin_state_e;

  typedef enum logic [1:0] {
    HAND_IDLE,
    HAND_CHECK,
    HAND_OFFER
  } hand_state_e;

  // Slot allocation, lowest free slot first
  logic [TrigCountW-1:0] in_flight;
  logic [MAX_TRIG-1:0] slot_busy;
  index_t free_slot;

  always_comb begin
    free_slot = '0;
    for (int index = MAX_TRIG - 1; index >= 0; index--) begin
      if (!slot_busy[index]) begin
        free_slot = IndexW'(index);
      end
    end
  end

  // Command intake and extension
  logic take_accept;
  logic take_mask;
  logic take_unknown;
  logic roi_pending;
  logic cmd_error;
  logic pipe_hold;
  logic s3_valid;
  index_t s3_slot;
  logic [TrigIdW-1:0] s3_id;
  trig_class_e s3_class;
  bcid_t s3_bcid;
  logic s3_expired;
  logic s3_error;
  logic s3_roi;
  logic [MaxLinks-1:0] s3_links;
  xing_t s3_first;
  xing_t s3_ahead;
  orbit_t s3_orbit;

  akt_trigger_intake #(
      .NUM_LINKS(NUM_LINKS),
      .MAX_TRIG (MAX_TRIG)
  ) u_intake (
      .clk(clk),
      .rst(rst),
      .block_rst(block_rst),
      .cfg(cfg),
      .xing(xing),
      .cmd_tvalid(cmd_tvalid),
      .cmd_tready(cmd_tready),
      .cmd_tdata(cmd_tdata),
      .lag(pins.lag),
      .in_flight(in_flight),
      .free_slot(free_slot),
      .take_accept(take_accept),
      .take_mask(take_mask),
      .take_unknown(take_unknown),
      .roi_pending(roi_pending),
      .cmd_error(cmd_error),
      .pipe_hold(pipe_hold),
      .s3_valid(s3_valid),
      .s3_slot(s3_slot),
      .s3_id(s3_id),
      .s3_class(s3_class),
      .s3_bcid(s3_bcid),
      .s3_expired(s3_expired),
      .s3_error(s3_error),
      .s3_roi(s3_roi),
      .s3_links(s3_links),
      .s3_first(s3_first),
      .s3_ahead(s3_ahead),
      .s3_orbit(s3_orbit)
  );


  logic s3_collected;
  logic s3_live;

  // The expiry test of the transfer. s3_ahead is the first crossing less g as
  // it stood right after the transfer; g cannot move until this stage.
  assign s3_collected = s3_ahead[XingW-1];
  assign s3_live = !s3_expired && !s3_collected;

  // Slot storage
  logic [TrigIdW-1:0] slot_id[MAX_TRIG];
  bcid_t slot_bcid[MAX_TRIG];
  orbit_t slot_orbit[MAX_TRIG];
  xing_t slot_first[MAX_TRIG];
  xing_t slot_last[MAX_TRIG];
  logic [MAX_TRIG-1:0] slot_error;
  logic [MAX_TRIG-1:0] slot_roi;
  logic [MaxLinks-1:0] slot_links[MAX_TRIG];
  logic [WindowW-1:0] window_less_one;
  logic [MAX_TRIG-1:0] slot_expired;
  logic [MAX_TRIG-1:0] slot_decided;
  logic [MAX_TRIG-1:0] slot_pinned;
  logic [MAX_TRIG-1:0] slot_guard;
  logic [MAX_TRIG-1:0] unpin_pending;
  logic [SlotW-1:0] unpin_start[MAX_TRIG];

  always_ff @(posedge clk) begin
    window_less_one <= cfg.window - 1'b1;
  end

  always_ff @(posedge clk) begin
    if (s3_valid) begin
      slot_id[s3_slot] <= s3_id;
      slot_bcid[s3_slot] <= s3_bcid;
      slot_orbit[s3_slot] <= s3_orbit;
      slot_first[s3_slot] <= s3_first;
      slot_last[s3_slot] <= s3_first + XingW'(window_less_one);
      slot_error[s3_slot] <= s3_error;
      slot_roi[s3_slot] <= s3_roi;
      slot_links[s3_slot] <= s3_links;
    end
  end

  // Trigger order, for admission and pins
  index_t order_fifo[MAX_TRIG];
  index_t order_head;
  index_t order_tail;
  logic [TrigCountW-1:0] order_count;
  logic order_pop;

  always_ff @(posedge clk) begin
    if (s3_valid) begin
      order_fifo[order_tail] <= s3_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      order_head  <= '0;
      order_tail  <= '0;
      order_count <= '0;
    end else begin
      if (s3_valid) begin
        order_tail <= next_index(order_tail);
      end
      if (order_pop) begin
        order_head <= next_index(order_head);
      end
      order_count <= order_count + TrigCountW'(s3_valid) - TrigCountW'(order_pop);
    end
  end

  // Admission and pins
  pin_state_e pin_state;
  index_t pin_slot;
  xing_t pin_first;
  xing_t pin_last;
  logic pin_expired;
  logic reach_ok;
  logic reach_known;
  logic reach_far;
  logic [SlotW-1:0] pin_cursor;
  logic [WindowW-1:0] pin_left;
  logic admit;
  logic decide_expired;
  logic decide_pinned;

  assign admit = pin_state == PIN_REACH && !pin_expired && reach_ok && !unpin_pending[pin_slot];
  assign decide_expired = pin_state == PIN_REACH && (pin_expired || (admit && pins.admit_expired));
  assign decide_pinned = pin_state == PIN_RUN && pin_left == '0;
  assign order_pop = decide_expired || decide_pinned;

  assign pins.admit_valid = admit;
  assign pins.admit_first = pin_first;
  assign pins.inc_valid = pin_state == PIN_RUN;
  assign pins.inc_slot = slot_t'(pin_cursor);

  always_ff @(posedge clk) begin
    if (rst) begin
      pin_state <= PIN_IDLE;
      reach_ok  <= 1'b0;
    end else begin
      reach_ok <= pin_state == PIN_REACH && reach_known && !reach_far;
      case (pin_state)
        PIN_IDLE: begin
          if (order_count != '0) begin
            pin_state <= PIN_REACH;
          end
        end
        PIN_REACH: begin
          if (decide_expired) begin
            pin_state <= PIN_IDLE;
          end else if (admit) begin
            pin_state <= PIN_RUN;
          end
        end
        PIN_RUN: begin
          if (decide_pinned) begin
            pin_state <= PIN_IDLE;
          end
        end
        default: pin_state <= PIN_IDLE;
      endcase
    end
  end

  // Copies of g a cycle old, and of g + 1. g reaches far across the block, so
  // the ring and guard tests take it from here, and synthesis must not merge
  // these with the equal copies in the queues. A commit is never followed by
  // another in the next cycle, so g moves at most one crossing in any two
  // cycles.
  (* keep *) xing_t collect_copy;
  (* keep *) xing_t collect_copy_next;
  logic [1:0] collect_low;

  always_ff @(posedge clk) begin
    if (rst) begin
      collect_copy <= cfg.enable_xing;
      collect_copy_next <= cfg.enable_xing + 1'b1;
      collect_low <= {2{cfg.enable_xing[0]}};
    end else begin
      collect_copy <= xing.collect;
      collect_copy_next <= xing.collect + 1'b1;
      collect_low <= {collect_low[0], xing.collect[0]};
    end
  end

  // Room in the ring. The registered distance from g to the window's last
  // crossing is that of g two cycles back, and it is corrected by the one
  // step g may have made since, so the 32-bit subtract is not in series with
  // the compare. It is known from the second cycle in PIN_REACH, when
  // pin_last has been loaded for a cycle. A live window lies less than
  // 2^(XingW-1) crossings from g, so the signed distance does not wrap.
  xing_t reach_distance;
  logic  collect_step;
  logic  far_still;
  logic  far_after_step;

  assign collect_step = xing.collect[0] != collect_low[1];
  assign far_still = $signed(reach_distance) >= $signed(xing_t'(RING_DEPTH));
  assign far_after_step = $signed(reach_distance) > $signed(xing_t'(RING_DEPTH));
  assign reach_far = collect_step ? far_after_step : far_still;

  always_ff @(posedge clk) begin
    reach_distance <= pin_last - collect_copy;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      reach_known <= 1'b0;
    end else begin
      reach_known <= pin_state == PIN_REACH;
    end
  end

  always_ff @(posedge clk) begin
    if (pin_state == PIN_IDLE) begin
      pin_slot <= order_fifo[order_head];
      pin_first <= slot_first[order_fifo[order_head]];
      pin_last <= slot_last[order_fifo[order_head]];
      pin_expired <= slot_expired[order_fifo[order_head]];
    end
    if (pin_state == PIN_REACH) begin
      pin_cursor <= pin_first[SlotW-1:0];
      pin_left   <= cfg.window - 1'b1;
    end else if (pin_state == PIN_RUN) begin
      pin_cursor <= pin_cursor + 1'b1;
      pin_left   <= pin_left - 1'b1;
    end
  end

  // Hold of the collector. From the transfer to the last pin, the first
  // crossing of a live trigger must not be collected. Until stage 3 knows
  // that crossing, any live accept in the pipeline stops the collector, and
  // from then on a registered compare of every guarded first crossing with g
  // and g + 1 does. The compare takes g a cycle old, which still covers the
  // g of the next cycle, as g moves at most once in two cycles. It is
  // dropped while the oldest unpinned trigger waits for ring space, because
  // that wait ends only when g moves on. A younger window that g then passes
  // is expired at its admission.
  logic [MAX_TRIG-1:0] guard_match;
  logic s3_near;
  logic guard_hit;
  logic ring_wait;

  assign s3_near = s3_valid && s3_live && s3_ahead[XingW-1:1] == '0;

  for (genvar index = 0; index < MAX_TRIG; index++) begin : g_guard
    assign guard_match[index] = slot_guard[index] &&
        (slot_first[index] == collect_copy || slot_first[index] == collect_copy_next);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      guard_hit <= 1'b0;
      ring_wait <= 1'b0;
    end else begin
      guard_hit <= |guard_match || s3_near;
      ring_wait <= pin_state == PIN_REACH && reach_known && !pin_expired && reach_far;
    end
  end

  assign pins.hold = pipe_hold || (s3_valid && !s3_expired && s3_ahead == '0) ||
      (guard_hit && !ring_wait);

  // Handoff to the matcher, one stream a class
  index_t class_fifo[NumClasses][MAX_TRIG];
  index_t [NumClasses-1:0] class_tail;
  index_t [NumClasses-1:0] class_hand;
  index_t [NumClasses-1:0] class_done;
  logic [NumClasses-1:0][TrigCountW-1:0] class_waiting;
  logic [NumClasses-1:0] hand_fire;
  logic [NumClasses-1:0] class_push;
  index_t [NumClasses-1:0] done_slot;
  logic [NumClasses-1:0][MAX_TRIG-1:0] done_mask;
  logic [NumClasses-1:0] trig_valid;
  trig_rec_t [NumClasses-1:0] trig_rec;

  for (genvar class_index = 0; class_index < NumClasses; class_index++) begin : g_class
    hand_state_e hand_state;
    index_t hand_head;
    index_t hand_slot;
    xing_t hand_last;
    logic hand_expired;
    logic hand_ready;

    assign class_push[class_index] = s3_valid && s3_class == trig_class_e'(class_index);
    assign hand_head = class_fifo[class_index][class_hand[class_index]];
    assign hand_ready = hand_expired || $signed(hand_last - xing.sealed) < 0;
    assign hand_fire[class_index] = trig_valid[class_index] && trig.ready[class_index];
    assign done_slot[class_index] = class_fifo[class_index][class_done[class_index]];
    assign done_mask[class_index] = trig.frag_done[class_index] ?
        MAX_TRIG'(1) << done_slot[class_index] : '0;

    always_ff @(posedge clk) begin
      if (class_push[class_index]) begin
        class_fifo[class_index][class_tail[class_index]] <= s3_slot;
      end
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        class_tail[class_index] <= '0;
        class_hand[class_index] <= '0;
        class_done[class_index] <= '0;
        class_waiting[class_index] <= '0;
        hand_state <= HAND_IDLE;
        trig_valid[class_index] <= 1'b0;
      end else begin
        if (class_push[class_index]) begin
          class_tail[class_index] <= next_index(class_tail[class_index]);
        end
        if (hand_fire[class_index]) begin
          class_hand[class_index] <= next_index(class_hand[class_index]);
        end
        if (trig.frag_done[class_index]) begin
          class_done[class_index] <= next_index(class_done[class_index]);
        end
        class_waiting[class_index] <= class_waiting[class_index] +
            TrigCountW'(class_push[class_index]) - TrigCountW'(hand_fire[class_index]);

        case (hand_state)
          HAND_IDLE: begin
            if (class_waiting[class_index] != '0 && slot_decided[hand_head]) begin
              hand_state <= HAND_CHECK;
            end
          end
          HAND_CHECK: begin
            if (hand_ready) begin
              hand_state <= HAND_OFFER;
              trig_valid[class_index] <= 1'b1;
            end
          end
          HAND_OFFER: begin
            if (hand_fire[class_index]) begin
              hand_state <= HAND_IDLE;
              trig_valid[class_index] <= 1'b0;
            end
          end
          default: hand_state <= HAND_IDLE;
        endcase
      end
    end

    always_ff @(posedge clk) begin
      if (hand_state == HAND_IDLE) begin
        hand_slot <= hand_head;
        hand_last <= slot_last[hand_head];
        hand_expired <= slot_expired[hand_head];
      end
      if (hand_state == HAND_CHECK) begin
        trig_rec[class_index] <= '{
            slot: TrigIdxW'(hand_slot),
            id: slot_id[hand_slot],
            orbit: slot_orbit[hand_slot],
            bcid: slot_bcid[hand_slot],
            first: slot_first[hand_slot],
            window: cfg.window,
            offset: cfg.offset,
            trig_class: trig_class_e'(class_index),
            expired: hand_expired,
            cmd_error: slot_error[hand_slot],
            roi: slot_roi[hand_slot],
            links: slot_links[hand_slot]
        };
      end
    end
  end

  assign trig.valid = trig_valid;
  assign trig.rec   = trig_rec;

  // Unpins, one window at a time in the order the fragments end. Both ports
  // can end a fragment in the same cycle, so the queue takes two a cycle,
  // physics first. A slot has at most one window queued, because its next
  // trigger is admitted only once that window is unpinned.
  index_t unpin_fifo[MAX_TRIG];
  index_t unpin_head;
  index_t unpin_tail;
  index_t unpin_tail_next;
  index_t unpin_spy_at;
  logic [TrigCountW-1:0] unpin_count;
  logic [NumClasses-1:0] unpin_push;
  logic unpin_active;
  index_t unpin_slot;
  logic [SlotW-1:0] unpin_cursor;
  logic [WindowW-1:0] unpin_left;
  logic unpin_load;
  logic unpin_end;

  for (genvar class_index = 0; class_index < NumClasses; class_index++) begin : g_unpin_push
    assign unpin_push[class_index] = trig.frag_done[class_index] &&
        slot_pinned[done_slot[class_index]];
  end

  assign unpin_tail_next = next_index(unpin_tail);
  assign unpin_spy_at = unpin_push[CLASS_PHYS] ? unpin_tail_next : unpin_tail;
  assign unpin_load = !unpin_active && unpin_count != '0;
  assign unpin_end = unpin_active && unpin_left == '0;
  assign pins.dec_valid = unpin_active;
  assign pins.dec_slot = slot_t'(unpin_cursor);

  always_ff @(posedge clk) begin
    if (unpin_push[CLASS_PHYS]) begin
      unpin_fifo[unpin_tail] <= done_slot[CLASS_PHYS];
      unpin_start[done_slot[CLASS_PHYS]] <= slot_first[done_slot[CLASS_PHYS]][SlotW-1:0];
    end
    if (unpin_push[CLASS_SPY]) begin
      unpin_fifo[unpin_spy_at] <= done_slot[CLASS_SPY];
      unpin_start[done_slot[CLASS_SPY]] <= slot_first[done_slot[CLASS_SPY]][SlotW-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      unpin_head   <= '0;
      unpin_tail   <= '0;
      unpin_count  <= '0;
      unpin_active <= 1'b0;
    end else begin
      if (&unpin_push) begin
        unpin_tail <= next_index(unpin_tail_next);
      end else if (|unpin_push) begin
        unpin_tail <= unpin_tail_next;
      end
      if (unpin_load) begin
        unpin_head   <= next_index(unpin_head);
        unpin_active <= 1'b1;
      end else if (unpin_end) begin
        unpin_active <= 1'b0;
      end
      unpin_count <= unpin_count + TrigCountW'(unpin_push[CLASS_PHYS]) +
          TrigCountW'(unpin_push[CLASS_SPY]) - TrigCountW'(unpin_load);
    end
  end

  always_ff @(posedge clk) begin
    if (unpin_load) begin
      unpin_slot   <= unpin_fifo[unpin_head];
      unpin_cursor <= unpin_start[unpin_fifo[unpin_head]];
      unpin_left   <= cfg.window - 1'b1;
    end else if (unpin_active) begin
      unpin_cursor <= unpin_cursor + 1'b1;
      unpin_left   <= unpin_left - 1'b1;
    end
  end

  // Per-slot state
  logic [MAX_TRIG-1:0] alloc_mask;
  logic [MAX_TRIG-1:0] unpin_end_mask;

  assign alloc_mask = take_accept ? MAX_TRIG'(1) << free_slot : '0;
  assign unpin_end_mask = unpin_end ? MAX_TRIG'(1) << unpin_slot : '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      slot_busy <= '0;
      slot_expired <= '0;
      slot_decided <= '0;
      slot_pinned <= '0;
      slot_guard <= '0;
      unpin_pending <= '0;
    end else begin
      slot_busy <= (slot_busy | alloc_mask) & ~done_mask[0] & ~done_mask[1];
      unpin_pending <= unpin_pending & ~unpin_end_mask;
      if (take_accept) begin
        slot_decided[free_slot] <= 1'b0;
      end
      if (s3_valid) begin
        slot_expired[s3_slot] <= !s3_live;
        slot_guard[s3_slot]   <= s3_live;
      end
      if (decide_expired) begin
        slot_expired[pin_slot] <= 1'b1;
        slot_decided[pin_slot] <= 1'b1;
        slot_guard[pin_slot]   <= 1'b0;
      end
      if (decide_pinned) begin
        slot_decided[pin_slot] <= 1'b1;
        slot_pinned[pin_slot]  <= 1'b1;
        slot_guard[pin_slot]   <= 1'b0;
      end
      for (int class_index = 0; class_index < NumClasses; class_index++) begin
        if (unpin_push[class_index]) begin
          slot_pinned[done_slot[class_index]]   <= 1'b0;
          unpin_pending[done_slot[class_index]] <= 1'b1;
        end
      end
    end
  end

  // Triggers in flight
  always_ff @(posedge clk) begin
    if (rst) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + TrigCountW'(take_accept) - TrigCountW'(trig.frag_done[0]) -
          TrigCountW'(trig.frag_done[1]);
    end
  end

  // Events and busy
  logic busy;

  always_ff @(posedge clk) begin
    if (rst) begin
      stat.accept <= 1'b0;
      stat.roi_accept <= 1'b0;
      stat.cmd_unknown <= 1'b0;
      stat.cmd_error <= 1'b0;
      stat.expired <= 1'b0;
      busy <= 1'b0;
    end else begin
      stat.accept <= take_accept;
      stat.roi_accept <= take_mask;
      stat.cmd_unknown <= take_unknown;
      stat.cmd_error <= cmd_error;
      stat.expired <= decide_expired;
      busy <= in_flight >= cfg.trig_busy_level || quota.used_cells >= cfg.buf_busy_level ||
          pins.held;
    end
  end

  assign stat.in_flight = in_flight;
  assign stat.cmd_held = roi_pending;
  assign stat.busy = busy;

  logic unused;
  assign unused = ^{
      cfg.active,
      cfg.orbit_len_written,
      cfg.late_margin,
      cfg.spy_weight,
      cfg.police_rate,
      cfg.police_burst,
      cfg.link_reserve,
      cfg.link_cap,
      cfg.resync,
      xing.horizon,
      trig.read_done,
      trig.read_done_slot
  };

endmodule
