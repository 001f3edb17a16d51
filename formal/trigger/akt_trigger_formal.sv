// Proof harness of the trigger unit's command framing, every input left free
module akt_trigger_formal
  import akt_pkg::*;
#(
    parameter int NUM_LINKS  = 4,
    parameter int RING_DEPTH = 8,
    parameter int MAX_TRIG   = 4
) (
    input logic clk,
    input logic rst,
    input logic block_rst,

    input logic                  cfg_run,
    input logic [     BcidW-1:0] cfg_orbit_len,
    input logic [  LatencyW-1:0] cfg_latency,
    input logic [   WindowW-1:0] cfg_window,
    input logic [   OffsetW-1:0] cfg_offset,
    input logic [TrigCountW-1:0] cfg_trig_busy_level,
    input logic [  UsedCellsW:0] cfg_buf_busy_level,
    input logic [  UsedCellsW:0] used_cells,

    input logic                      xing_strobe,
    input logic                      loaded,
    input logic         [ BcidW-1:0] bcid,
    input logic         [OrbitW-1:0] orbit,
    input xing_t                     now,
    input xing_t                     sealed,
    input xing_t                     collect,
    input collect_lag_t              lag,

    input logic        cmd_tvalid,
    input logic [63:0] cmd_tdata,

    input logic                       admit_expired,
    input logic                       held,
    input logic      [NumClasses-1:0] trig_ready,
    input logic                       read_done,
    input trig_idx_t                  read_done_slot,
    input logic      [NumClasses-1:0] frag_done,

    // Command the proof follows, picked by the solver once per run
    input logic track
);

  localparam int SeqW = 3;

  akt_cfg_if #(.NUM_LINKS(NUM_LINKS)) cfg ();
  akt_xing_if xing ();
  akt_pin_if pins ();
  akt_quota_if #(.NUM_BANKS(NUM_LINKS)) quota ();
  akt_trig_if trig ();
  akt_stat_if #(.NUM_LINKS(NUM_LINKS)) stat ();

  logic cmd_tready;

  akt_trigger_unit #(
      .NUM_LINKS (NUM_LINKS),
      .RING_DEPTH(RING_DEPTH),
      .MAX_TRIG  (MAX_TRIG)
  ) u_trigger (
      .clk(clk),
      .rst(rst),
      .block_rst(block_rst),
      .cfg(cfg),
      .xing(xing),
      .cmd_tvalid(cmd_tvalid),
      .cmd_tready(cmd_tready),
      .cmd_tdata(cmd_tdata),
      .pins(pins),
      .quota(quota),
      .trig(trig),
      .stat(stat)
  );

  // Resets. The block reset and the data-path reset both open the run, and
  // the data-path reset follows every block reset a cycle later. Either can
  // come at any other time.
  logic started = 1'b0;
  logic block_rst_q;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    block_rst_q <= block_rst;
  end

  always_comb begin
    if (!started) begin
      assume (block_rst && rst);
    end else if (block_rst_q) begin
      assume (rst);
    end
  end

  // The data path is only reset while the block is disabled
  always_comb begin
    if (rst) begin
      assume (!cfg_run);
    end
  end

  // Configuration. The geometry only changes under the data-path reset,
  // while run goes up and down as it likes.
  bcid_t orbit_len_q;
  logic [LatencyW-1:0] latency_q;
  logic [WindowW-1:0] window_q;
  logic [OffsetW-1:0] offset_q;

  always_ff @(posedge clk) begin
    orbit_len_q <= cfg_orbit_len;
    latency_q <= cfg_latency;
    window_q <= cfg_window;
    offset_q <= cfg_offset;
  end

  always_comb begin
    if (started && !rst) begin
      assume (cfg_orbit_len == orbit_len_q);
      assume (cfg_latency == latency_q);
      assume (cfg_window == window_q);
      assume (cfg_offset == offset_q);
    end
  end

  assign cfg.run = cfg_run;
  assign cfg.active = 1'b1;
  assign cfg.enable_xing = '0;
  assign cfg.orbit_len = cfg_orbit_len;
  assign cfg.orbit_len_written = 1'b0;
  assign cfg.latency = cfg_latency;
  assign cfg.window = cfg_window;
  assign cfg.offset = cfg_offset;
  assign cfg.late_margin = '0;
  assign cfg.spy_weight = '0;
  assign cfg.police_rate = '0;
  assign cfg.police_burst = '0;
  assign cfg.trig_busy_level = cfg_trig_busy_level;
  assign cfg.buf_busy_level = cfg_buf_busy_level;
  assign cfg.link_reserve = '0;
  assign cfg.link_cap = '0;
  assign cfg.resync = '0;
  assign quota.used_cells = used_cells;

  // Time base, collector and directory, free. The crossing counter shows
  // the port's strobe a cycle late, from a register that the block reset
  // clears.
  logic strobe_q = 1'b0;

  always_ff @(posedge clk) begin
    strobe_q <= !block_rst && xing_strobe;
  end

  assign xing.strobe = strobe_q;
  assign xing.loaded = loaded;
  assign xing.bcid = bcid;
  assign xing.orbit = orbit;
  assign xing.now = now;
  assign xing.horizon = now;
  assign xing.sealed = sealed;
  assign xing.collect = collect;
  assign pins.admit_expired = admit_expired;
  assign pins.held = held;
  assign pins.lag = lag;

  // Matcher and builder, under the data-path reset too. A class ends its
  // fragments in hand-off order, and the reset drops every fragment under way.
  logic [NumClasses-1:0] hand_fire;
  logic [NumClasses-1:0][TrigCountW-1:0] outstanding;

  assign hand_fire = rst ? '0 : trig.valid & trig_ready;
  assign trig.ready = trig_ready;
  assign trig.read_done = read_done;
  assign trig.read_done_slot = read_done_slot;
  assign trig.frag_done = frag_done;

  always_ff @(posedge clk) begin
    if (rst) begin
      outstanding <= '0;
    end else begin
      for (int class_index = 0; class_index < NumClasses; class_index++) begin
        outstanding[class_index] <= outstanding[class_index] +
            TrigCountW'(hand_fire[class_index]) - TrigCountW'(frag_done[class_index]);
      end
    end
  end

  always_comb begin
    for (int class_index = 0; class_index < NumClasses; class_index++) begin
      if (frag_done[class_index]) begin
        assume (!rst && outstanding[class_index] != '0);
      end
    end
  end

  // Command framing as the specification gives it, from the port alone
  logic beat;
  logic [3:0] opcode;
  logic pending_q;
  logic [63:0] word_q;
  logic clean_q;
  logic [63:0] command;
  logic complete;
  logic complete_roi;
  logic unknown;
  logic [63:0] mask;
  logic mask_error;
  logic command_class;

  assign beat = cmd_tvalid && cmd_tready;
  assign opcode = cmd_tdata[CmdOpcodeLsb+:4];
  assign complete = beat && (pending_q || opcode == CMD_ACCEPT);
  assign complete_roi = beat && pending_q;
  assign unknown = beat && !pending_q && opcode != CMD_ACCEPT && opcode != CMD_ROI_ACCEPT;
  assign command = pending_q ? word_q : cmd_tdata;
  assign mask = pending_q ? cmd_tdata : '1;
  assign mask_error = pending_q &&
      (cmd_tdata[63:NUM_LINKS] != '0 || cmd_tdata[NUM_LINKS-1:0] == '0);
  assign command_class = command[CmdClassBit];

  // The held word goes only with the block reset. clean_q says that the
  // block has not been disabled since the command word was taken.
  always_ff @(posedge clk) begin
    if (block_rst) begin
      pending_q <= 1'b0;
      clean_q   <= 1'b0;
    end else begin
      if (beat) begin
        pending_q <= !pending_q && opcode == CMD_ROI_ACCEPT;
        clean_q   <= 1'b1;
      end
      if (!cfg_run) begin
        clean_q <= 1'b0;
      end
    end
    if (beat && !pending_q) begin
      word_q <= cmd_tdata;
    end
  end

  // Stall rule, on the port's strobe. A strobe counts when cmd_tready is low
  // in its own cycle, out of the block reset, and a transfer takes the count
  // of the run of such cycles before it. A held command word adds every
  // strobe from its transfer's cycle to the cycle before its mask beat's.
  bcid_t stall_q;
  bcid_t held_stall_q;
  bcid_t stall_limit;
  bcid_t word_stall;
  logic  stale;

  assign stall_limit = cfg_orbit_len - BcidW'(cfg_latency);
  assign stale = (pending_q ? held_stall_q : stall_q) >= stall_limit;
  assign word_stall = xing_strobe && stall_q != '1 ? stall_q + 1'b1 : stall_q;

  always_ff @(posedge clk) begin
    if (block_rst || cmd_tready) begin
      stall_q <= '0;
    end else if (xing_strobe && stall_q != '1) begin
      stall_q <= stall_q + 1'b1;
    end
    if (beat && !pending_q) begin
      held_stall_q <= word_stall;
    end else if (xing_strobe && held_stall_q != '1) begin
      held_stall_q <= held_stall_q + 1'b1;
    end
  end

  // Commands taken and triggers handed off, a count per class
  logic [NumClasses-1:0][SeqW-1:0] taken;
  logic [NumClasses-1:0][SeqW-1:0] handed;

  always_ff @(posedge clk) begin
    if (rst) begin
      taken  <= '0;
      handed <= '0;
    end else begin
      for (int class_index = 0; class_index < NumClasses; class_index++) begin
        taken[class_index] <= taken[class_index] +
            SeqW'(complete && command_class == 1'(class_index));
        handed[class_index] <= handed[class_index] + SeqW'(hand_fire[class_index]);
      end
    end
  end

  // Followed command and what its trigger must carry
  logic tracked_q;
  logic live_q;
  logic class_q;
  logic [SeqW-1:0] seq_q;
  logic [TrigIdW-1:0] id_q;
  bcid_t bcid_q;
  logic roi_q;
  logic [NUM_LINKS-1:0] links_q;
  logic mask_error_q;
  logic disabled_q;
  logic stale_q;
  logic tag;
  logic tag_out;

  assign tag = track && complete && !tracked_q;
  assign tag_out = live_q && hand_fire[class_q] && handed[class_q] == seq_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      tracked_q <= 1'b0;
      live_q <= 1'b0;
    end else if (tag) begin
      tracked_q <= 1'b1;
      live_q <= 1'b1;
      class_q <= command_class;
      seq_q <= taken[command_class];
      id_q <= command[TrigIdW-1:0];
      bcid_q <= command[CmdBcidLsb+:BcidW];
      roi_q <= pending_q;
      links_q <= mask[NUM_LINKS-1:0];
      mask_error_q <= mask_error;
      disabled_q <= pending_q && !clean_q;
      stale_q <= stale;
    end else if (tag_out) begin
      live_q <= 1'b0;
    end
  end

  // Counter events, a cycle after the beat, and for a command error three
  // cycles after it
  logic accept_q;
  logic roi_accept_q;
  logic unknown_q;
  logic [2:0] error_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      accept_q <= 1'b0;
      roi_accept_q <= 1'b0;
      unknown_q <= 1'b0;
      error_q <= '0;
    end else begin
      accept_q <= complete;
      roi_accept_q <= complete_roi;
      unknown_q <= unknown;
      error_q <= {
        error_q[1:0], complete && (mask_error || command[CmdBcidLsb+:BcidW] >= cfg_orbit_len)
      };
    end
  end

  // Properties
  trig_rec_t out;
  logic error;
  logic [NumClasses-1:0] order_right;
  logic record_right;
  logic events_right;
  logic mask_ready;

  assign out   = trig.rec[class_q];
  assign error = mask_error_q || bcid_q >= cfg_orbit_len;

  for (genvar class_index = 0; class_index < NumClasses; class_index++) begin : g_class
    assign order_right[class_index] =
        taken[class_index] - handed[class_index] <= SeqW'(MAX_TRIG) &&
        (!trig.valid[class_index] || (taken[class_index] != handed[class_index] &&
        trig.rec[class_index].trig_class == trig_class_e'(class_index)));
  end

  assign record_right = !tag_out || (out.trig_class == trig_class_e'(class_q) &&
      out.id == id_q && out.bcid == bcid_q && out.roi == roi_q &&
      out.links == MaxLinks'(links_q) && out.cmd_error == error && (!error || out.expired));

  // A trigger taken past the stall limit is expired, and so is a
  // region-of-interest accept whose command word was held through a disable
  logic held_right;

  assign held_right = !(tag_out && (disabled_q || stale_q)) || out.expired;

  // The first stage of every command takes the stall rule exactly: expired
  // when the counter was not loaded, the count reached the limit, or the
  // command word was kept through a disable
  logic stall_check_q = 1'b0;
  logic stall_expect_q;
  logic stall_right;

  always_ff @(posedge clk) begin
    stall_check_q <= complete;
    stall_expect_q <= !loaded || stale || (pending_q && !clean_q);
  end

  assign stall_right = !stall_check_q || u_trigger.u_intake.s1_expired == stall_expect_q;

  assign events_right = stat.accept == accept_q && stat.roi_accept == roi_accept_q &&
      stat.cmd_unknown == unknown_q && stat.cmd_error == error_q[2] &&
      stat.cmd_held == pending_q;

  // A mask beat never waits on a full set of triggers
  assign mask_ready = !(pending_q && clean_q && cfg_run && !rst && !block_rst) || cmd_tready;

  always_comb begin
    if (started) begin
      a_order : assert (&order_right);
      a_record : assert (record_right);
      a_events : assert (events_right);
      a_mask_ready : assert (mask_ready);
`ifdef HELD
      a_held : assert (held_right);
      a_stall : assert (stall_right);
`endif
    end
  end

`ifdef LEMMAS
  // Lemmas of the trigger unit: the held word, slots, class queues, the
  // hand-off register and where the followed command is
  typedef logic [$clog2(MAX_TRIG)-1:0] index_t;

  function automatic logic [TrigCountW-1:0] ones(logic [MAX_TRIG-1:0] bits);
    ones = '0;
    for (int index = 0; index < MAX_TRIG; index++) begin
      ones += TrigCountW'(bits[index]);
    end
  endfunction

  logic [NumClasses-1:0][2:0] in_pipe;
  logic [NumClasses-1:0][TrigCountW-1:0] waiting;
  logic [TrigCountW-1:0] total;
  logic [MAX_TRIG-1:0] held_slots;
  logic [5:0] lemma_word;
  logic [1:0] lemma_errors;
  logic [3:0] lemma_slot;
  logic [NumClasses-1:0][7:0] lemma_class;
  logic [6:0] lemma_track;

  assign lemma_word[0] = pending_q == u_trigger.roi_pending;
  assign lemma_word[1] = !pending_q || (u_trigger.u_intake.hold_id == word_q[TrigIdW-1:0] &&
      u_trigger.u_intake.hold_class == trig_class_e'(word_q[CmdClassBit]) &&
      u_trigger.u_intake.hold_bcid == word_q[CmdBcidLsb+:BcidW]);
  assign lemma_word[2] = !(pending_q && clean_q) || u_trigger.in_flight < TrigCountW'(MAX_TRIG);
  assign lemma_word[3] = !u_trigger.s3_valid || !u_trigger.s3_error || u_trigger.s3_expired;
  // The intake's registers hold the counts a strobe behind: its own strobe
  // is the port's of the cycle before
  bcid_t hold_shown;

  assign hold_shown = xing.strobe && u_trigger.u_intake.hold_stall != '1 ?
      u_trigger.u_intake.hold_stall + 1'b1 : u_trigger.u_intake.hold_stall;
  assign lemma_word[4] = stall_q == u_trigger.u_intake.stall_next;
  assign lemma_word[5] = !pending_q ||
      (hold_shown == held_stall_q && u_trigger.u_intake.hold_stale == !clean_q);
  assign lemma_errors[0] = error_q[0] ==
      (u_trigger.u_intake.s1_valid && (u_trigger.u_intake.s1_mask_error || u_trigger.u_intake.s1_bcid >= cfg_orbit_len));
  assign lemma_errors[1] = error_q[1] == (u_trigger.u_intake.s2_valid && u_trigger.u_intake.s2_error);

  always_comb begin
    total = '0;
    held_slots = '0;
    if (u_trigger.u_intake.s1_valid) held_slots |= MAX_TRIG'(1) << u_trigger.u_intake.s1_slot;
    if (u_trigger.u_intake.s2_valid) held_slots |= MAX_TRIG'(1) << u_trigger.u_intake.s2_slot;
    if (u_trigger.s3_valid) held_slots |= MAX_TRIG'(1) << u_trigger.s3_slot;
    for (int class_index = 0; class_index < NumClasses; class_index++) begin
      in_pipe[class_index] =
          3'(u_trigger.u_intake.s1_valid && u_trigger.u_intake.s1_class == trig_class_e'(class_index)) +
          3'(u_trigger.u_intake.s2_valid && u_trigger.u_intake.s2_class == trig_class_e'(class_index)) +
          3'(u_trigger.s3_valid && u_trigger.s3_class == trig_class_e'(class_index));
      waiting[class_index] = u_trigger.class_waiting[class_index];
      total += TrigCountW'(in_pipe[class_index]) + waiting[class_index] + outstanding[class_index];
      for (int place = 0; place < MAX_TRIG; place++) begin
        if (TrigCountW'(place) < waiting[class_index] + outstanding[class_index]) begin
          held_slots |= MAX_TRIG'(1) << u_trigger.class_fifo[class_index][
              index_t'(u_trigger.class_done[class_index] + index_t'(place))];
        end
      end
    end
  end

  // Every trigger in flight holds a busy slot of its own
  assign lemma_slot[0] = u_trigger.in_flight == total;
  assign lemma_slot[1] = total <= TrigCountW'(MAX_TRIG);
  assign lemma_slot[2] = held_slots == u_trigger.slot_busy;
  assign lemma_slot[3] = ones(u_trigger.slot_busy) == total;

  for (genvar c = 0; c < NumClasses; c++) begin : g_lemma_class
    logic [1:0] state;
    index_t head;
    index_t hand_slot;
    trig_rec_t rec;
    logic hand_expired;
    logic waiting_errors_expired;

    assign state = u_trigger.g_class[c].hand_state;
    assign head = u_trigger.class_fifo[c][u_trigger.class_hand[c]];
    assign hand_slot = u_trigger.g_class[c].hand_slot;
    assign rec = u_trigger.trig_rec[c];
    assign hand_expired = u_trigger.g_class[c].hand_expired;

    always_comb begin
      waiting_errors_expired = 1'b1;
      for (int place = 0; place < MAX_TRIG; place++) begin
        if (TrigCountW'(place) < waiting[c]) begin
          waiting_errors_expired &= !u_trigger.slot_error[u_trigger.class_fifo[c][
              index_t'(u_trigger.class_hand[c] + index_t'(place))]] ||
              u_trigger.slot_expired[u_trigger.class_fifo[c][
              index_t'(u_trigger.class_hand[c] + index_t'(place))]];
        end
      end
    end

    assign lemma_class[c][0] = taken[c] - handed[c] == SeqW'(in_pipe[c]) + SeqW'(waiting[c]);
    assign lemma_class[c][1] =
        u_trigger.class_tail[c] == index_t'(u_trigger.class_hand[c] + index_t'(waiting[c]));
    assign lemma_class[c][2] =
        u_trigger.class_hand[c] == index_t'(u_trigger.class_done[c] + index_t'(outstanding[c]));
    assign lemma_class[c][3] = state != 2'd3 && (state == 2'd2) == u_trigger.trig_valid[c];
    assign lemma_class[c][4] = state == 2'd0 || (waiting[c] != '0 && hand_slot == head &&
        (!u_trigger.slot_error[hand_slot] || u_trigger.g_class[c].hand_expired));
    assign lemma_class[c][5] = state != 2'd2 || (rec.slot == TrigIdxW'(hand_slot) &&
        rec.id == u_trigger.slot_id[hand_slot] && rec.bcid == u_trigger.slot_bcid[hand_slot] &&
        rec.roi == u_trigger.slot_roi[hand_slot] && rec.links == u_trigger.slot_links[hand_slot] &&
        rec.cmd_error == u_trigger.slot_error[hand_slot] &&
        rec.expired == u_trigger.g_class[c].hand_expired &&
        rec.trig_class == trig_class_e'(c));
    assign lemma_class[c][6] = waiting_errors_expired;
    assign lemma_class[c][7] = waiting[c] <= TrigCountW'(MAX_TRIG) &&
        outstanding[c] <= TrigCountW'(MAX_TRIG) && waiting[c] + outstanding[c] <= TrigCountW'(MAX_TRIG);
  end

  // Where the followed command is: a place in its class queue, or a stage
  logic [SeqW-1:0] place;
  logic [SeqW-1:0] stage_place;
  index_t tracked_slot;
  logic at_s3;
  logic at_s2;
  logic at_s1;
  logic [2:0] at_stage;
  logic in_queue;

  assign place = seq_q - handed[class_q];
  assign in_queue = TrigCountW'(place) < waiting[class_q];
  assign stage_place = place - SeqW'(waiting[class_q]);
  assign at_s3 = u_trigger.s3_valid && u_trigger.s3_class == trig_class_e'(class_q) &&
      stage_place == '0;
  assign at_s2 = u_trigger.u_intake.s2_valid && u_trigger.u_intake.s2_class == trig_class_e'(class_q) &&
      stage_place == SeqW'(u_trigger.s3_valid && u_trigger.s3_class == trig_class_e'(class_q));
  assign at_s1 = u_trigger.u_intake.s1_valid && u_trigger.u_intake.s1_class == trig_class_e'(class_q) &&
      stage_place == SeqW'(in_pipe[class_q]) - 1'b1;
  assign at_stage = {at_s1, at_s2, at_s3};
  assign tracked_slot = u_trigger.class_fifo[class_q][
      index_t'(u_trigger.class_hand[class_q] + index_t'(place))];

  assign lemma_track[0] = !live_q || place < taken[class_q] - handed[class_q];
  assign lemma_track[1] = !live_q || in_queue || (at_stage == 3'b001 || at_stage == 3'b010 || at_stage == 3'b100);
  assign lemma_track[2] = !(live_q && in_queue) || (u_trigger.slot_id[tracked_slot] == id_q &&
      u_trigger.slot_bcid[tracked_slot] == bcid_q && u_trigger.slot_roi[tracked_slot] == roi_q &&
      u_trigger.slot_links[tracked_slot] == MaxLinks'(links_q) &&
      u_trigger.slot_error[tracked_slot] == error);
  assign lemma_track[3] = !(live_q && !in_queue && at_s3) || (u_trigger.s3_id == id_q &&
      u_trigger.s3_bcid == bcid_q && u_trigger.s3_roi == roi_q &&
      u_trigger.s3_links == MaxLinks'(links_q) && u_trigger.s3_error == error);
  assign lemma_track[4] = !(live_q && !in_queue && at_s2) || (u_trigger.u_intake.s2_id == id_q &&
      u_trigger.u_intake.s2_bcid == bcid_q && u_trigger.u_intake.s2_roi == roi_q &&
      u_trigger.u_intake.s2_links == MaxLinks'(links_q) && u_trigger.u_intake.s2_error == error);
  assign lemma_track[5] = !(live_q && !in_queue && at_s1) || (u_trigger.u_intake.s1_id == id_q &&
      u_trigger.u_intake.s1_bcid == bcid_q && u_trigger.u_intake.s1_roi == roi_q &&
      u_trigger.u_intake.s1_links == MaxLinks'(links_q) && u_trigger.u_intake.s1_mask_error == mask_error_q);

  // A followed trigger that must be expired is marked so wherever it is
  logic expired_there;

  always_comb begin
    if (in_queue) begin
      expired_there = u_trigger.slot_expired[tracked_slot] && (place != '0 ||
          (class_q ? g_lemma_class[1].state == 2'd0 || g_lemma_class[1].hand_expired :
          g_lemma_class[0].state == 2'd0 || g_lemma_class[0].hand_expired));
    end else if (at_s3) begin
      expired_there = u_trigger.s3_expired;
    end else if (at_s2) begin
      expired_there = u_trigger.u_intake.s2_expired;
    end else begin
      expired_there = u_trigger.u_intake.s1_expired;
    end
  end

  assign lemma_track[6] = !(live_q && (stale_q || disabled_q)) || expired_there;

  always_comb begin
    if (started) begin
      a_lemma_word : assert (&lemma_word);
      a_lemma_slot : assert (&lemma_slot);
      a_lemma_class : assert (&lemma_class);
    end
    if (started && !rst) begin
      a_lemma_track : assert (&lemma_track);
      a_lemma_errors : assert (&lemma_errors);
    end
  end
`endif

  // Reached: a region-of-interest trigger handed off with a good mask, one
  // with a bad mask, one whose command word outlived a drain, and a mask
  // beat that fills the last free slot
  logic drained_q;
  logic [TrigCountW-1:0] flight;

  always_comb begin
    flight = '0;
    for (int class_index = 0; class_index < NumClasses; class_index++) begin
      flight += TrigCountW'(taken[class_index] - handed[class_index]) + outstanding[class_index];
    end
  end

  always_ff @(posedge clk) begin
    if (block_rst || (beat && !pending_q)) begin
      drained_q <= 1'b0;
    end else if (pending_q && rst) begin
      drained_q <= 1'b1;
    end
  end

  always_comb begin
    if (started && !rst) begin
      c_roi : cover (tag_out && roi_q && !error && handed[class_q] == 3'd1);
      c_bad_mask : cover (tag_out && mask_error_q && links_q != '0);
      c_drained : cover (complete_roi && drained_q && track);
      c_fill : cover (complete_roi && clean_q && flight == TrigCountW'(MAX_TRIG - 1));
    end
  end

endmodule
