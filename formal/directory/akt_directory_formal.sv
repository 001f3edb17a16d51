// Proof harness of the crossing directory, collector and trigger unit
module akt_directory_formal
  import akt_pkg::*;
#(
    parameter int NUM_BANKS  = 2,
    parameter int RING_DEPTH = 8,
    parameter int MAX_TRIG   = 2
) (
    input logic clk,
    input logic rst,

    // Configuration, held after reset
    input logic [     XingW-1:0] cfg_enable_xing,
    input logic [     BcidW-1:0] cfg_orbit_len,
    input logic [  LatencyW-1:0] cfg_latency,
    input logic [   WindowW-1:0] cfg_window,
    input logic [   OffsetW-1:0] cfg_offset,
    input logic [   MarginW-1:0] cfg_late_margin,
    input logic [TrigCountW-1:0] cfg_trig_busy_level,
    input logic [  UsedCellsW:0] cfg_buf_busy_level,
    input logic [  UsedCellsW:0] used_cells,

    // Time base
    input logic              strobe,
    input logic              loaded,
    input logic [ BcidW-1:0] bcid,
    input logic [OrbitW-1:0] orbit,

    // Banks, matcher and builder
    input logic       [ NUM_BANKS-1:0] close_valid,
    input xing_low_t  [ NUM_BANKS-1:0] close_xing,
    input dir_entry_t [ NUM_BANKS-1:0] close_entry,
    input logic                        match_valid,
    input xing_t                       match_xing,
    input logic       [ NUM_BANKS-1:0] splice_ready,
    input logic                        cmd_tvalid,
    input logic       [          63:0] cmd_tdata,
    input logic       [NumClasses-1:0] trig_ready,
    input logic                        read_done,
    input trig_idx_t                   read_done_slot,
    input logic       [NumClasses-1:0] frag_done,

    // Trigger unit side of the pins, free where the unit is left out
    input logic  free_inc_valid,
    input slot_t free_inc_slot,
    input logic  free_dec_valid,
    input slot_t free_dec_slot,
    input logic  free_admit_valid,
    input xing_t free_admit_first,
    input logic  free_hold,

    // NOW starts one crossing short of e
    input logic start_short
);

  localparam int SlotW = $clog2(RING_DEPTH);
  localparam int IndexW = $clog2(MAX_TRIG);
  localparam int SpanW = $clog2(SealSpan);

  akt_cfg_if #(.NUM_LINKS(NUM_BANKS)) cfg ();
  akt_xing_if xing ();
  akt_dir_wr_if #(.NUM_BANKS(NUM_BANKS)) dir_wr ();
  akt_dir_rd_if #(.NUM_BANKS(NUM_BANKS)) match_rd ();
  akt_dir_rd_if #(.NUM_BANKS(NUM_BANKS)) collect_rd ();
  akt_pin_if pins ();
  akt_splice_if #(.NUM_BANKS(NUM_BANKS)) splice ();
  akt_quota_if #(.NUM_BANKS(NUM_BANKS)) quota ();
  akt_trig_if trig ();
  akt_stat_if #(.NUM_LINKS(NUM_BANKS)) stat ();

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (rst == !started);
  end

  // Configuration, taken in the reset cycle
  xing_t enable_xing;
  bcid_t orbit_len;
  logic [LatencyW-1:0] latency;
  logic [WindowW-1:0] window;
  logic [OffsetW-1:0] offset;
  logic [MarginW-1:0] late_margin;
  xing_t enable_xing_q;
  bcid_t orbit_len_q;
  logic [LatencyW-1:0] latency_q;
  logic [WindowW-1:0] window_q;
  logic [OffsetW-1:0] offset_q;
  logic [MarginW-1:0] late_margin_q;

  assign enable_xing = started ? enable_xing_q : cfg_enable_xing;
  assign orbit_len = started ? orbit_len_q : cfg_orbit_len;
  assign latency = started ? latency_q : cfg_latency;
  assign window = started ? window_q : cfg_window;
  assign offset = started ? offset_q : cfg_offset;
  assign late_margin = started ? late_margin_q : cfg_late_margin;

  always_ff @(posedge clk) begin
    enable_xing_q <= enable_xing;
    orbit_len_q <= orbit_len;
    latency_q <= latency;
    window_q <= window;
    offset_q <= offset;
    late_margin_q <= late_margin;
  end

  assign cfg.run = 1'b1;
  assign cfg.active = 1'b1;
  assign cfg.enable_xing = enable_xing;
  assign cfg.orbit_len = orbit_len;
  assign cfg.orbit_len_written = 1'b0;
  assign cfg.latency = latency;
  assign cfg.window = window;
  assign cfg.offset = offset;
  assign cfg.late_margin = late_margin;
  assign cfg.spy_weight = '0;
  assign cfg.police_rate = '0;
  assign cfg.police_burst = '0;
  assign cfg.trig_busy_level = cfg_trig_busy_level;
  assign cfg.buf_busy_level = cfg_buf_busy_level;
  assign cfg.link_reserve = '0;
  assign cfg.link_cap = '0;
  assign cfg.resync = '0;
  assign quota.used_cells = used_cells;

  always_comb begin
    assume (window != '0);
    assume (orbit_len != '0);
  end

  // Time base. The current crossing starts at e or one short of it, and
  // steps on each strobe. As from the crossing counter, the strobe is high in
  // the first cycle that shows the new NOW.
  xing_t now;
  xing_t start_now;
  logic  strobe_q;

  assign start_now = enable_xing - XingW'(start_short);

  always_ff @(posedge clk) begin
    if (!started) begin
      now <= start_now;
      strobe_q <= 1'b0;
    end else begin
      now <= now + XingW'(strobe);
      strobe_q <= strobe;
    end
  end

  always_comb begin
    assume (now == start_now || started);
    assume (bcid < orbit_len);
  end

  assign xing.strobe = strobe_q;
  assign xing.loaded = loaded;
  assign xing.bcid = bcid;
  assign xing.orbit = orbit;
  assign xing.now = now;
  assign xing.horizon = now;

  // Bank closes, each inside the bank's record and once. A bank also closes
  // nothing SealSpan or more past S, as the directory takes the bank
  // frontiers as a few low bits ahead of S, and every close is taken to fall
  // inside the ring, short of g + RING_DEPTH.
  assign dir_wr.valid = close_valid;
  assign dir_wr.xing = close_xing;
  assign dir_wr.entry = close_entry;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    xing_low_t close_offset;
    xing_t close_full;

    assign close_offset = close_xing[bank] - u_directory.frontier[bank][XingLowW-1:0];
    assign close_full   = u_directory.frontier[bank] + XingW'(close_offset);

    always_comb begin
      if (close_valid[bank]) begin
        assume (close_offset < XingLowW'(SealSpan));
        assume (xing_low_t'(close_xing[bank] - xing.sealed[XingLowW-1:0]) < XingLowW'(SealSpan));
        assume ($signed(close_full - xing.collect) < RING_DEPTH);
        assume (!u_directory.closed[bank][close_offset[SpanW-1:0]]);
      end
    end
  end

  // Matcher reads name sealed crossings
  assign match_rd.req_valid = match_valid;
  assign match_rd.req_xing  = match_xing;

  always_comb begin
    if (match_valid) begin
      assume ($signed(match_xing - xing.sealed) < 0);
    end
  end

  assign splice.ready = splice_ready;

  // Units under proof
  akt_crossing_directory #(
      .NUM_BANKS (NUM_BANKS),
      .RING_DEPTH(RING_DEPTH)
  ) u_directory (
      .clk(clk),
      .rst(rst),
      .cfg(cfg),
      .xing(xing),
      .dir_wr(dir_wr),
      .match_rd(match_rd),
      .collect_rd(collect_rd),
      .pins(pins)
  );

  akt_garbage_collector #(
      .NUM_BANKS (NUM_BANKS),
      .RING_DEPTH(RING_DEPTH)
  ) u_collector (
      .clk(clk),
      .rst(rst),
      .cfg(cfg),
      .xing(xing),
      .dir_rd(collect_rd),
      .splice(splice),
      .quota(quota),
      .pins(pins)
  );

  // The closes do not depend on the trigger unit, so the writes task leaves
  // it out and takes any pins, admissions and holds.
`ifdef WRITES
  assign pins.inc_valid = free_inc_valid;
  assign pins.inc_slot = free_inc_slot;
  assign pins.dec_valid = free_dec_valid;
  assign pins.dec_slot = free_dec_slot;
  assign pins.admit_valid = free_admit_valid;
  assign pins.admit_first = free_admit_first;
  assign pins.hold = free_hold;
  assign trig.valid = '0;
`else
  logic cmd_tready;

  akt_trigger_unit #(
      .NUM_LINKS (NUM_BANKS),
      .RING_DEPTH(RING_DEPTH),
      .MAX_TRIG  (MAX_TRIG)
  ) u_trigger (
      .clk(clk),
      .rst(rst),
      .block_rst(rst),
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

  // Matcher and builder. A window is read once after its hand-off, and a
  // class completes its fragments in hand-off order once read.
  assign trig.ready = trig_ready;
  assign trig.read_done = read_done;
  assign trig.read_done_slot = read_done_slot;
  assign trig.frag_done = frag_done;

  logic [NumClasses-1:0] hand_fire;
  logic [MAX_TRIG-1:0] handed;
  logic [MAX_TRIG-1:0] read;
  logic [NumClasses-1:0][TrigCountW-1:0] outstanding;
  logic [NumClasses-1:0][IndexW-1:0] done_slot;

  assign hand_fire = trig.valid & trig_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      handed <= '0;
      read <= '0;
      outstanding <= '0;
    end else begin
      if (read_done) begin
        read[IndexW'(read_done_slot)] <= 1'b1;
      end
      for (int class_index = 0; class_index < NumClasses; class_index++) begin
        if (hand_fire[class_index]) begin
          handed[IndexW'(trig.rec[class_index].slot)] <= 1'b1;
        end
        if (frag_done[class_index]) begin
          handed[done_slot[class_index]] <= 1'b0;
          read[done_slot[class_index]]   <= 1'b0;
        end
        outstanding[class_index] <= outstanding[class_index] +
            TrigCountW'(hand_fire[class_index]) - TrigCountW'(frag_done[class_index]);
      end
    end
  end

  for (genvar class_index = 0; class_index < NumClasses; class_index++) begin : g_class
    assign done_slot[class_index] = u_trigger.done_slot[class_index];

    always_comb begin
      if (frag_done[class_index]) begin
        assume (outstanding[class_index] != '0 && read[done_slot[class_index]]);
      end
    end
  end

  always_comb begin
    if (read_done) begin
      assume (read_done_slot < trig_idx_t'(MAX_TRIG));
      assume (handed[IndexW'(read_done_slot)] && !read[IndexW'(read_done_slot)]);
    end
  end
`endif

  // Pin count of g and of the slots pinned and unpinned this cycle
  xing_t collect;
  logic [SlotW-1:0] collect_slot;
  logic [SlotW-1:0] inc_slot;
  logic [SlotW-1:0] dec_slot;
  logic [TrigCountW-1:0] collect_pins;
  logic [TrigCountW-1:0] inc_pins;
  logic [TrigCountW-1:0] dec_pins;
  logic same_slot;

  assign collect = xing.collect;
  assign collect_slot = collect[SlotW-1:0];
  assign inc_slot = pins.inc_slot[SlotW-1:0];
  assign dec_slot = pins.dec_slot[SlotW-1:0];
  assign collect_pins = u_directory.pin_count[collect_slot];
  assign inc_pins = u_directory.pin_count[inc_slot];
  assign dec_pins = u_directory.pin_count[dec_slot];
  assign same_slot = pins.inc_valid && pins.dec_valid && inc_slot == dec_slot;

  // Properties
  logic commit_unpinned;
  logic pin_no_wrap;
  logic [NUM_BANKS-1:0] write_ahead;

  assign commit_unpinned = !u_collector.commit ||
      (collect_pins == '0 && !(pins.inc_valid && inc_slot == collect_slot));
  assign pin_no_wrap = (!pins.inc_valid || same_slot || inc_pins != '1) &&
      (!pins.dec_valid || same_slot || dec_pins != '0);

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_write
    assign write_ahead[bank] = !dir_wr.valid[bank] || $signed(
        xing_low_t'(dir_wr.xing[bank] - collect[XingLowW-1:0])
    ) >= 0;
  end

  // Lemmas of the writes task. g trails every crossing read ahead, the reads
  // trail S, and S with each stage of its pipeline trails every bank
  // frontier, which runs at most SealSpan ahead of S.
  xing_t sealed;
  xing_t read_xing;
  logic [2:0] reserved;
  logic [2:0] ahead_count;
  logic [2:0] reads_pending;
  logic read_fired;
  logic [NUM_BANKS-1:0][9:0] lemma_bank;
  logic [5:0] lemma_collect;

  // Stage n of the S pipeline stays at or after g - n
  xing_t base[3];

  assign base[0] = xing.collect;
  assign base[1] = xing.collect - 1'b1;
  assign base[2] = xing.collect - 2'd2;
  assign sealed = xing.sealed;
  assign read_xing = u_collector.read_xing;
  assign reserved = u_collector.reserved;
  assign ahead_count = u_collector.ahead_count;
  assign read_fired = u_collector.read_fired;
  assign reads_pending = 3'(u_directory.read_valid_q && !u_directory.read_match_q) +
      3'(u_directory.rsp_collect_valid);

  assign lemma_collect[0] = read_xing == collect + XingW'(reserved);
  assign lemma_collect[1] = u_collector.read_next == read_xing + 1'b1;
  assign lemma_collect[2] = 4'(reserved) == 4'(ahead_count) + 4'(reads_pending) && reserved <= 3'd4;
  assign lemma_collect[3] = $signed(read_xing - sealed) <= 0;
  assign lemma_collect[4] = !u_collector.sealed_this || $signed(
      read_xing - XingW'(read_fired) - sealed
  ) < 0;
  assign lemma_collect[5] = !u_collector.sealed_next || $signed(
      u_collector.read_next - XingW'(read_fired) - sealed
  ) < 0;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_lemma
    xing_t frontier;
    logic [SpanW:0] room;
    logic [SpanW:0] ring_room;

    assign frontier = u_directory.frontier[bank];
    assign room = (SpanW + 1)'(SealSpan) - (SpanW + 1)'(frontier - sealed);
    assign ring_room = (SpanW + 1)'(RING_DEPTH) - (SpanW + 1)'(frontier - collect);

    assign lemma_bank[bank][0] = $signed(frontier - sealed) >= 0;
    assign lemma_bank[bank][1] = frontier - sealed <= XingW'(SealSpan);
    assign lemma_bank[bank][2] = (u_directory.closed[bank] >> room) == '0;
    assign lemma_bank[bank][3] = u_directory.candidate - base[2] <= frontier - base[2];
    assign lemma_bank[bank][4] =
        u_directory.nearest_base + XingW'(u_directory.nearest) - base[1] <= frontier - base[1];
    assign lemma_bank[bank][5] =
        u_directory.lead_base + XingW'(u_directory.lead[bank]) - base[0] <= frontier - base[0];
    assign lemma_bank[bank][6] = u_directory.lead_base - base[0] <= sealed - base[0];
    assign lemma_bank[bank][7] =
        u_directory.nearest_base - base[1] <= u_directory.lead_base - base[1];
    assign lemma_bank[bank][8] = frontier - collect <= XingW'(RING_DEPTH);
    assign lemma_bank[bank][9] = (u_directory.closed[bank] >> ring_room) == '0;
  end

  // Accepts in order. Each slot keeps the class, id and place in its class of
  // the accept it holds, and each class counts its accepts and hand-offs.
`ifdef ORDER_GHOST
  localparam int SeqW = 4;

  logic take_accept;
  logic [IndexW-1:0] free_slot;
  logic accept_class;
  logic [NumClasses-1:0][SeqW-1:0] accepted;
  logic [NumClasses-1:0][SeqW-1:0] passed;
  logic [MAX_TRIG-1:0] live;
  logic [MAX_TRIG-1:0] given;
  logic slot_class[MAX_TRIG];
  logic [SeqW-1:0] slot_seq[MAX_TRIG];
  logic [TrigIdW-1:0] slot_id[MAX_TRIG];
  logic [SeqW-1:0] accepted_all;
  logic [SeqW-1:0] slot_order[MAX_TRIG];
  logic [NumClasses-1:0] hand_right;

  // A region-of-interest accept is taken at its mask beat with the class and
  // id of its command word, which the ghost keeps from the port
  logic cmd_take;
  logic word_pending;
  logic word_class;
  logic [TrigIdW-1:0] word_id;
  logic [TrigIdW-1:0] accept_id;

  assign cmd_take = cmd_tvalid && cmd_tready;

  always_ff @(posedge clk) begin
    if (rst) begin
      word_pending <= 1'b0;
    end else if (cmd_take && !word_pending && cmd_tdata[CmdOpcodeLsb+:4] == CMD_ROI_ACCEPT) begin
      word_pending <= 1'b1;
      word_class <= cmd_tdata[CmdClassBit];
      word_id <= cmd_tdata[TrigIdW-1:0];
    end else if (cmd_take) begin
      word_pending <= 1'b0;
    end
  end

  assign take_accept = u_trigger.take_accept;
  assign free_slot = u_trigger.free_slot;
  assign accept_class = word_pending ? word_class : cmd_tdata[CmdClassBit];
  assign accept_id = word_pending ? word_id : cmd_tdata[TrigIdW-1:0];

  always_ff @(posedge clk) begin
    if (rst) begin
      accepted <= '0;
      accepted_all <= '0;
      passed <= '0;
      live <= '0;
      given <= '0;
    end else begin
      for (int class_index = 0; class_index < NumClasses; class_index++) begin
        if (hand_fire[class_index]) begin
          passed[class_index] <= passed[class_index] + 1'b1;
          given[IndexW'(trig.rec[class_index].slot)] <= 1'b1;
        end
        if (frag_done[class_index]) begin
          live[done_slot[class_index]] <= 1'b0;
        end
      end
      if (take_accept) begin
        accepted[accept_class] <= accepted[accept_class] + 1'b1;
        live[free_slot] <= 1'b1;
        given[free_slot] <= 1'b0;
        slot_class[free_slot] <= accept_class;
        slot_seq[free_slot] <= accepted[accept_class];
        slot_id[free_slot] <= accept_id;
        slot_order[free_slot] <= accepted_all;
        accepted_all <= accepted_all + 1'b1;
      end
    end
  end

  for (genvar class_index = 0; class_index < NumClasses; class_index++) begin : g_order
    logic [IndexW-1:0] rec_slot;

    assign rec_slot = IndexW'(trig.rec[class_index].slot);
    assign hand_right[class_index] = !hand_fire[class_index] ||
        (live[rec_slot] && !given[rec_slot] && slot_class[rec_slot] == 1'(class_index) &&
        slot_seq[rec_slot] == passed[class_index] && slot_id[rec_slot] == trig.rec[class_index].id);
  end
`endif

`ifdef PINS
  // The narrow package keeps LATE_MARGIN at full width, so the retention sum
  // must be kept from wrapping
  always_comb begin
    assume (int'(latency) + int'(window) + int'(late_margin) < (1 << (LatencyW + 1)));
  end

`endif

`ifdef LEMMAS
  // Lemmas of the trigger unit: slots, queues, pin counts and windows
  localparam int RingW = SlotW;

  // Queue pointers of the trigger unit wrap by their width, as MAX_TRIG is 2
  typedef logic [IndexW-1:0] index_t;

  // Pins that a run of length pins from base puts on a ring slot. A run
  // longer than the ring puts two on some slots.
  function automatic logic [2:0] covers(logic [RingW-1:0] slot, logic [RingW-1:0] base,
                                        logic [WindowW:0] length);
    logic [RingW:0] offset;
    offset = (RingW + 1)'(RingW'(slot - base));
    return 3'(length > (WindowW + 1)'(offset)) +
        3'(length > (WindowW + 1)'(offset) + (WindowW + 1)'(RING_DEPTH));
  endfunction

  function automatic logic [2:0] ones(logic [MAX_TRIG-1:0] bits);
    logic [2:0] total;
    total = '0;
    for (int index = 0; index < MAX_TRIG; index++) begin
      total = total + 3'(bits[index]);
    end
    return total;
  endfunction

  logic [WindowW-1:0] width;
  logic [MAX_TRIG-1:0] busy;
  logic [MAX_TRIG-1:0] decided;
  logic [MAX_TRIG-1:0] pinned;
  logic [MAX_TRIG-1:0] unpin_pending;
  logic [MAX_TRIG-1:0] pipe_mask;
  logic [MAX_TRIG-1:0] pinning;
  logic [MAX_TRIG-1:0] unpinning;
  logic [MAX_TRIG-1:0] order_mask;
  logic [MAX_TRIG-1:0] class_mask;
  logic [2:0] pipe_count;
  logic [NumClasses-1:0][TrigCountW:0] occupied;
  logic [NumClasses-1:0][1:0] hand_state;
  logic [NumClasses-1:0][IndexW-1:0] hand_slot;
  logic [NumClasses-1:0] hand_expired;
  xing_t hand_last[NumClasses];
  logic run;
  logic reach;
  logic [WindowW-1:0] pin_done;

  assign width = window;
  assign busy = u_trigger.slot_busy;
  assign decided = u_trigger.slot_decided;
  assign pinned = u_trigger.slot_pinned;
  assign unpin_pending = u_trigger.unpin_pending;
  assign run = u_trigger.pin_state == 2'd2;
  assign reach = u_trigger.pin_state == 2'd1;
  assign pin_done = width - 1'b1 - u_trigger.pin_left;
  assign hand_state[0] = u_trigger.g_class[0].hand_state;
  assign hand_state[1] = u_trigger.g_class[1].hand_state;
  assign hand_slot[0] = u_trigger.g_class[0].hand_slot;
  assign hand_slot[1] = u_trigger.g_class[1].hand_slot;
  assign hand_expired[0] = u_trigger.g_class[0].hand_expired;
  assign hand_expired[1] = u_trigger.g_class[1].hand_expired;
  assign hand_last[0] = u_trigger.g_class[0].hand_last;
  assign hand_last[1] = u_trigger.g_class[1].hand_last;
  assign pipe_count = 3'(u_trigger.u_intake.s1_valid) + 3'(u_trigger.u_intake.s2_valid) + 3'(u_trigger.s3_valid);

  always_comb begin
    pipe_mask = '0;
    if (u_trigger.u_intake.s1_valid) pipe_mask[u_trigger.u_intake.s1_slot] = 1'b1;
    if (u_trigger.u_intake.s2_valid) pipe_mask[u_trigger.u_intake.s2_slot] = 1'b1;
    if (u_trigger.s3_valid) pipe_mask[u_trigger.s3_slot] = 1'b1;
    pinning = '0;
    if (run) pinning[u_trigger.pin_slot] = 1'b1;
    unpinning = '0;
    if (u_trigger.unpin_active) unpinning[u_trigger.unpin_slot] = 1'b1;
    order_mask = '0;
    for (int k = 0; k < MAX_TRIG; k++) begin
      if (k < int'(u_trigger.order_count)) begin
        order_mask[u_trigger.order_fifo[index_t'(u_trigger.order_head+k)]] = 1'b1;
      end
    end
    class_mask = '0;
    for (int c = 0; c < NumClasses; c++) begin
      for (int k = 0; k < MAX_TRIG; k++) begin
        if (k < int'(occupied[c])) begin
          class_mask[u_trigger.class_fifo[c][index_t'(u_trigger.class_done[c]+k)]] = 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < NumClasses; c++) begin : g_occupied
    assign occupied[c] = (TrigCountW + 1)'(u_trigger.class_waiting[c]) +
        (TrigCountW + 1)'(outstanding[c]);
  end

  // NOW at the accept, carried beside stages 2 and 3, which keep only the
  // window ends taken from it
  xing_t s2_now;
  xing_t s3_now;
  logic [1:0] lemma_stage;

  always_ff @(posedge clk) begin
    if (u_trigger.u_intake.s1_valid) begin
      s2_now <= u_trigger.u_intake.s1_now;
    end
    if (u_trigger.u_intake.s2_valid) begin
      s3_now <= s2_now;
    end
  end

  assign lemma_stage[0] = !u_trigger.u_intake.s2_valid ||
      u_trigger.u_intake.s2_now_first == s2_now - XingW'(offset);
  assign lemma_stage[1] = !u_trigger.s3_valid ||
      (s3_now - XingW'(offset) - u_trigger.s3_first < XingW'(1 << BcidW) &&
      u_trigger.window_less_one == width - 1'b1);

  // Ring-space test: the registered distance is from g two cycles back, and g
  // steps by at most one crossing in two cycles
  logic [2:0] lemma_reach;

  assign lemma_reach[0] = !u_trigger.reach_ok || u_trigger.reach_known;
  assign lemma_reach[1] = !(reach && u_trigger.reach_known) ||
      u_trigger.reach_distance == u_trigger.pin_last - collect +
      XingW'(collect[0] != u_trigger.collect_low[1]);
  assign lemma_reach[2] = u_trigger.collect_copy + 1'b1 == u_trigger.collect_copy_next &&
      u_trigger.collect_low[0] == u_trigger.collect_copy[0] &&
      (collect == u_trigger.collect_copy ||
      (collect == u_trigger.collect_copy_next && !u_collector.pin_fresh)) &&
      (u_trigger.collect_low[1] == u_trigger.collect_low[0] || u_collector.pin_fresh);

  // Slots: each busy slot is in the extension pipeline or in its class queue,
  // and each undecided one past the pipeline is in the order queue
  logic [5:0] lemma_slot;
  logic [NumClasses-1:0][7:0] lemma_class;
  logic [MAX_TRIG-1:0][4:0] lemma_trigger;
  logic [MAX_TRIG-1:0] lemma_window;

  assign lemma_slot[0] = u_trigger.in_flight == TrigCountW'(ones(busy));
  assign lemma_slot[1] = (TrigCountW + 1)'(ones(
      busy
  )) == (TrigCountW + 1)'(pipe_count) + occupied[0] + occupied[1] && ones(
      pipe_mask
  ) == pipe_count && (TrigCountW + 1)'(ones(
      class_mask
  )) == occupied[0] + occupied[1] && (pipe_mask & class_mask) == '0;
  assign lemma_slot[2] = u_trigger.order_count <= TrigCountW'(MAX_TRIG) &&
      u_trigger.order_tail == index_t'(u_trigger.order_head + u_trigger.order_count) &&
      ones(
      order_mask
  ) == 3'(u_trigger.order_count);
  assign lemma_slot[3] = order_mask == (busy & ~decided & ~pipe_mask) &&
      (pipe_mask & decided) == '0 && ((pipe_mask | class_mask) & ~busy) == '0;
  assign lemma_slot[4] = u_trigger.pin_state == 2'd0 || (u_trigger.order_count != '0 &&
      u_trigger.pin_slot == u_trigger.order_fifo[u_trigger.order_head] &&
      u_trigger.pin_first == u_trigger.slot_first[u_trigger.pin_slot] &&
      u_trigger.pin_last == u_trigger.slot_last[u_trigger.pin_slot] &&
      u_trigger.pin_expired == u_trigger.slot_expired[u_trigger.pin_slot]);
  assign lemma_slot[5] = u_trigger.pin_state != 2'd3 && hand_state[0] != 2'd3 &&
      hand_state[1] != 2'd3;

  for (genvar c = 0; c < NumClasses; c++) begin : g_lemma_class
    index_t entry[MAX_TRIG];

    for (genvar k = 0; k < MAX_TRIG; k++) begin : g_entry
      assign entry[k] = u_trigger.class_fifo[c][index_t'(u_trigger.class_done[c]+k)];
    end

    assign lemma_class[c][0] = occupied[c] <= (TrigCountW + 1)'(MAX_TRIG) &&
        outstanding[c] <= TrigCountW'(MAX_TRIG) &&
        u_trigger.class_hand[c] == index_t'(u_trigger.class_done[c] + outstanding[c]) &&
        u_trigger.class_tail[c] == index_t'(u_trigger.class_hand[c] + u_trigger.class_waiting[c]);
    assign lemma_class[c][1] = outstanding[c] == '0 || (handed[entry[0]] && decided[entry[0]]);
    assign lemma_class[c][2] = outstanding[c] < TrigCountW'(2) || (handed[entry[1]] && decided[entry[1]]);
    assign lemma_class[c][3] = !(outstanding[c] == '0 && occupied[c] != '0) || !handed[entry[0]];
    assign lemma_class[c][4] = !(outstanding[c] < TrigCountW'(2) && occupied[c] == 2) ||
        !handed[entry[1]];
    assign lemma_class[c][5] = hand_state[c] == 2'd0 || (u_trigger.class_waiting[c] != '0 &&
        hand_slot[c] == u_trigger.class_fifo[c][u_trigger.class_hand[c]] &&
        decided[hand_slot[c]] && busy[hand_slot[c]]);
    assign lemma_class[c][6] = trig.valid[c] == (hand_state[c] == 2'd2) &&
        (!trig.valid[c] || (IndexW'(trig.rec[c].slot) == hand_slot[c] &&
        trig.rec[c].id == u_trigger.slot_id[hand_slot[c]]));
    assign lemma_class[c][7] = u_trigger.class_waiting[c] <= TrigCountW'(MAX_TRIG) &&
        (hand_state[c] == 2'd0 || (hand_expired[c] == u_trigger.slot_expired[hand_slot[c]] &&
        hand_last[c] == u_trigger.slot_last[hand_slot[c]]));
  end

  // Trigger slots: hand-off, read and pins
  for (genvar i = 0; i < MAX_TRIG; i++) begin : g_lemma_trigger
    assign lemma_trigger[i][0] = (!handed[i] || (busy[i] && decided[i] && class_mask[i])) &&
        (!read[i] || handed[i]);
    assign lemma_trigger[i][3] = !pinned[i] || (busy[i] && decided[i] && !unpin_pending[i]);
    assign lemma_trigger[i][4] = !pinning[i] || (!decided[i] && !pinned[i] && !unpin_pending[i]);
    assign lemma_trigger[i][1] = !(busy[i] && !pipe_mask[i]) ||
        u_trigger.slot_last[i] == u_trigger.slot_first[i] + XingW'(width) - 1'b1;
    assign lemma_window[i] = !(pinned[i] || unpin_pending[i] || pinning[i]) ||
        width <= WindowW'(RING_DEPTH);
    assign lemma_trigger[i][2] = !decided[i] || !order_mask[i];
  end

  // Unpin queue and the order queue's head
  index_t unpin_entry[MAX_TRIG];
  logic [MAX_TRIG-1:0] unpin_mask;

  always_comb begin
    unpin_mask = '0;
    for (int k = 0; k < MAX_TRIG; k++) begin
      unpin_entry[k] = u_trigger.unpin_fifo[index_t'(u_trigger.unpin_head+k)];
      if (k < int'(u_trigger.unpin_count)) begin
        unpin_mask[unpin_entry[k]] = 1'b1;
      end
    end
  end

  index_t head;
  index_t second;
  logic second_valid;
  logic [5:0] work[MAX_TRIG];
  logic [1:0] latency_left;
  logic [1:0] lemma_unpin;

  assign head = u_trigger.order_fifo[u_trigger.order_head];
  assign second = u_trigger.order_fifo[index_t'(u_trigger.order_head+1'b1)];
  assign second_valid = u_trigger.order_count == TrigCountW'(2);
  assign latency_left = u_trigger.pin_state == 2'd0 ? 2'd3 :
      (reach && !u_trigger.reach_known ? 2'd2 : (reach && !u_trigger.reach_ok ? 2'd1 : 2'd0));

  // Cycles until the unpin of a slot ends
  always_comb begin
    for (int i = 0; i < MAX_TRIG; i++) begin
      work[i] = '0;
      if (unpinning[i]) begin
        work[i] = 6'(u_trigger.unpin_left) + 1'b1;
      end else if (unpin_pending[i]) begin
        work[i] = u_trigger.unpin_active ? 6'(u_trigger.unpin_left) + 1'b1 : '0;
        for (int k = 0; k < MAX_TRIG; k++) begin
          if (k < int'(u_trigger.unpin_count) && (k == 0 || unpin_entry[0] != index_t'(i))) begin
            work[i] += 6'(width) + 1'b1;
          end
        end
      end
    end
  end

  assign lemma_unpin[0] = u_trigger.unpin_count <= TrigCountW'(MAX_TRIG) &&
      u_trigger.unpin_tail == index_t'(u_trigger.unpin_head + u_trigger.unpin_count) &&
      ones(
      unpin_mask
  ) == 3'(u_trigger.unpin_count) && (unpin_mask & unpinning) == '0 &&
      unpin_pending == (unpin_mask | unpinning);
  assign lemma_unpin[1] = (!u_trigger.unpin_active || u_trigger.unpin_left <= width - 1'b1) &&
      (!run || u_trigger.pin_left <= width - 1'b1);

`ifdef PINS
  // The collector's lag is NOW a cycle back less g, from -1 up to
  // CollectLagMax, where it stays. Its age test reads the lag a cycle old.
  collect_lag_t lag;
  logic lag_full;
  logic [1:0] lemma_age;
  logic [1:0] lemma_lag;

  assign lag = u_collector.lag;
  assign lag_full = lag == CollectLagMax;
  assign lemma_age[0] = (!lag[XingW] || &lag) &&
      (lag_full || lag[XingW-1:0] == now - XingW'(strobe_q) - collect) &&
      (u_collector.lag_fresh || u_collector.lag_up == lag + 1'b1) &&
      u_collector.lag_down == lag - 1'b1;
  assign lemma_age[1] = !u_collector.old_enough || !u_collector.pin_fresh ||
      (!lag[XingW] && lag[XingW-1:0] >= XingW'(u_collector.retention));

  // Stages of the extension pipeline, with NOW at the accept. A live accept
  // in stage 3 came at a lag below CollectLagFar, and g has not moved
  // since.
  assign lemma_lag[0] = (!u_trigger.u_intake.s1_valid || now - u_trigger.u_intake.s1_now <= XingW'(1)) &&
      (!u_trigger.u_intake.s2_valid || now - s2_now <= XingW'(2)) &&
      (!u_trigger.s3_valid || now - s3_now <= XingW'(3));
  assign lemma_lag[1] = !u_trigger.s3_valid || u_trigger.s3_expired || ($signed(
      s3_now - collect
  ) >= -1 && $signed(
      s3_now - collect
  ) < $signed(
      XingW'(CollectLagFar)
  ) && u_trigger.s3_ahead == u_trigger.s3_first - collect);

  // Triggers that g has passed. The guard keeps g off the first crossing of
  // every trigger waiting to be pinned, except while the oldest one waits for
  // ring space. A trigger passed then is expired at its admission, which
  // comes within the unpin work ahead of it. We bound how far g gets past
  // such a trigger, counted from NOW at its accept. A trigger is live only if
  // NOW at its accept was less than CollectLagFar ahead of g, and g only moves
  // on, so these distances never wrap, however far g lags NOW.
  localparam int PassLimit = 48;
  localparam int FarLimit = int'(CollectLagFar);

  xing_t accept_now[MAX_TRIG];

  always_ff @(posedge clk) begin
    if (u_trigger.take_accept) begin
      accept_now[u_trigger.free_slot] <= now;
    end
  end

  logic [MAX_TRIG-1:0] guarded;
  logic [MAX_TRIG-1:0] overtaken;
  logic [MAX_TRIG-1:0] ring_far;
  xing_t beyond[MAX_TRIG];
  logic [5:0] head_wait;
  logic [5:0] second_wait;

  assign guarded = u_trigger.slot_guard;

  assign head_wait = work[head] > 6'(latency_left) ? work[head] : 6'(latency_left);
  assign second_wait = work[second] > head_wait + 6'd4 ? work[second] : head_wait + 6'd4;

  for (genvar i = 0; i < MAX_TRIG; i++) begin : g_passed
    assign beyond[i] = collect - accept_now[i];
    assign overtaken[i] = $signed(u_trigger.slot_first[i] - collect) < 0;
    assign ring_far[i] = $signed(u_trigger.slot_last[i] - collect) >= RING_DEPTH - 1;
  end

  logic [5:0] lemma_accept;
  logic [MAX_TRIG-1:0][3:0] lemma_guard;

  // Accepts in the pipeline that will not be live: expired in their stage,
  // or taken at a lag of CollectLagFar or more
  logic [MAX_TRIG-1:0] pipe_dead;

  always_comb begin
    pipe_dead = '0;
    if (u_trigger.u_intake.s1_valid && (u_trigger.u_intake.s1_expired ||
        (!lag[XingW] && lag >= CollectLagFar))) begin
      pipe_dead[u_trigger.u_intake.s1_slot] = 1'b1;
    end
    if (u_trigger.u_intake.s2_valid && (u_trigger.u_intake.s2_expired ||
        u_trigger.u_intake.s2_error || u_trigger.u_intake.s2_far)) begin
      pipe_dead[u_trigger.u_intake.s2_slot] = 1'b1;
    end
    if (u_trigger.s3_valid && !u_trigger.s3_live) begin
      pipe_dead[u_trigger.s3_slot] = 1'b1;
    end
  end

  assign lemma_accept[0] = (!u_trigger.u_intake.s1_valid || accept_now[u_trigger.u_intake.s1_slot] == u_trigger.u_intake.s1_now) &&
      (!u_trigger.u_intake.s2_valid || accept_now[u_trigger.u_intake.s2_slot] == s2_now) &&
      (!u_trigger.s3_valid || accept_now[u_trigger.s3_slot] == s3_now);
  assign lemma_accept[1] = (guarded & ~order_mask) == '0 &&
      (order_mask & (guarded ^ ~u_trigger.slot_expired)) == '0;
  assign lemma_accept[2] = !(second_valid && guarded[second] && guarded[head]) || $signed(
      beyond[head]
  ) >= $signed(
      beyond[second]
  );
  assign lemma_accept[3] = !(u_trigger.order_count != '0 && guarded[head]) ||
      !overtaken[head] || ring_far[head] ||
      $signed(
      beyond[head]
  ) + $signed(
      XingW'(head_wait)
  ) <= PassLimit;
  assign lemma_accept[4] = !(second_valid && guarded[second] && overtaken[second]) ||
      guarded[head] && ((!overtaken[head] && $signed(
      beyond[head]
  ) <= 0) || ring_far[head] || $signed(
      beyond[second]
  ) + $signed(
      XingW'(second_wait)
  ) <= PassLimit);
  assign lemma_accept[5] = !(u_trigger.order_count != '0 && guarded[head]) ||
      (u_trigger.pin_state != 2'd3 && (!run || !overtaken[head]));

  for (genvar i = 0; i < MAX_TRIG; i++) begin : g_lemma_guard
    // Accept crossing, first and last crossings of a guarded trigger
    assign lemma_guard[i][0] = !guarded[i] || (accept_now[i] - u_trigger.slot_first[i] <= XingW'(30));
    assign lemma_guard[i][1] = !guarded[i] || ($signed(
        beyond[i]
    ) > -FarLimit && $signed(
        beyond[i]
    ) <= PassLimit && $signed(
        collect_lag_t'($signed(accept_now[i] - collect))
    ) <= $signed(
        lag
    ));
    assign lemma_guard[i][2] = !guarded[i] || overtaken[i] || $signed(beyond[i]) <= 0;
    assign lemma_guard[i][3] = !pipe_mask[i] || pipe_dead[i] || ($signed(
        beyond[i]
    ) > -FarLimit && $signed(
        beyond[i]
    ) <= 1 && (!(u_trigger.order_count != '0 && guarded[head]) || $signed(
        beyond[head]
    ) >= $signed(
        beyond[i]
    )) && (!(second_valid && guarded[second]) || $signed(
        beyond[second]
    ) >= $signed(
        beyond[i]
    )));
  end

  // Pin counts: each ring slot holds one pin for every window over it that
  // is pinned, being pinned up to the cursor, or still to be unpinned
  logic [5:2] lemma_pin;
  logic [RING_DEPTH-1:0] lemma_count;
  logic [TrigCountW-1:0] expected[RING_DEPTH];

  always_comb begin
    for (int slot = 0; slot < RING_DEPTH; slot++) begin
      expected[slot] = '0;
      for (int i = 0; i < MAX_TRIG; i++) begin
        if (pinned[i]) begin
          expected[slot] += TrigCountW
              '(covers(RingW'(slot), u_trigger.slot_first[i][RingW-1:0], (WindowW + 1)'(width)));
        end
        if (unpin_pending[i] && !unpinning[i]) begin
          expected[slot] +=
              TrigCountW'(covers(RingW'(slot), u_trigger.unpin_start[i], (WindowW + 1)'(width)));
        end
      end
      if (run) begin
        expected[slot] += TrigCountW
            '(covers(RingW'(slot), u_trigger.pin_first[RingW-1:0], (WindowW + 1)'(pin_done)));
      end
      if (u_trigger.unpin_active) begin
        expected[slot] += TrigCountW'(covers(RingW'(slot), u_trigger.unpin_cursor,
                                             (WindowW + 1)'(u_trigger.unpin_left) + 1'b1));
      end
    end
  end

  for (genvar slot = 0; slot < RING_DEPTH; slot++) begin : g_lemma_count
    assign lemma_count[slot] = u_directory.pin_count[slot] == expected[slot];
  end

  // The window being pinned lies in the ring from g, and g waits behind its
  // first pin until the count shows it
  assign lemma_pin[2] = !run || (!u_trigger.pin_expired && $signed(
      u_trigger.pin_first - collect
  ) >= 0 && $signed(
      u_trigger.pin_last - collect
  ) < RING_DEPTH && u_trigger.pin_left <= width - 1'b1 &&
      u_trigger.pin_cursor == u_trigger.pin_first[RingW-1:0] + RingW'(pin_done));
  assign lemma_pin[3] = !run || (pin_done != '0 || u_collector.settle == 2'd2) &&
      (pin_done != 4'd1 || u_collector.settle != '0);
  assign lemma_pin[4] = !u_collector.pin_fresh || u_directory.query_pinned ||
      collect_pins == '0 || u_collector.settle != '0;
  assign lemma_pin[5] = !(reach && u_trigger.reach_ok && !u_trigger.pin_expired && $signed(
      u_trigger.pin_first - collect
  ) >= 0) || $signed(
      u_trigger.pin_last - collect
  ) < RING_DEPTH;

`endif

`ifdef ORDER_GHOST
  // Order ghost: live slots are the busy ones, and each class queue holds its
  // slots in accept order, the handed ones first
  logic [4:0] lemma_ghost;
  logic [NumClasses-1:0][3:0] lemma_seq;
  logic [MAX_TRIG-1:0] lemma_id;

  assign lemma_ghost[0] = live == busy && ((given ^ handed) & busy) == '0;
  assign lemma_ghost[1] = !u_trigger.u_intake.s1_valid || (slot_id[u_trigger.u_intake.s1_slot] == u_trigger.u_intake.s1_id &&
      slot_class[u_trigger.u_intake.s1_slot] == u_trigger.u_intake.s1_class);
  assign lemma_ghost[2] = !u_trigger.u_intake.s2_valid || (slot_id[u_trigger.u_intake.s2_slot] == u_trigger.u_intake.s2_id &&
      slot_class[u_trigger.u_intake.s2_slot] == u_trigger.u_intake.s2_class);
  assign lemma_ghost[3] = !u_trigger.s3_valid || (slot_id[u_trigger.s3_slot] == u_trigger.s3_id &&
      slot_class[u_trigger.s3_slot] == u_trigger.s3_class);
  assign lemma_ghost[4] = word_pending == u_trigger.roi_pending && (!word_pending ||
      (word_class == u_trigger.u_intake.hold_class && word_id == u_trigger.u_intake.hold_id));

  for (genvar i = 0; i < MAX_TRIG; i++) begin : g_lemma_id
    assign lemma_id[i] = !(busy[i] && !pipe_mask[i]) || u_trigger.slot_id[i] == slot_id[i];
  end

  for (genvar c = 0; c < NumClasses; c++) begin : g_lemma_seq
    logic [SeqW-1:0] base;
    logic [SeqW-1:0] next;
    logic in3;
    logic in2;
    logic in1;

    assign base = passed[c] - SeqW'(outstanding[c]);
    assign next = base + SeqW'(occupied[c]);
    assign in3 = u_trigger.s3_valid && u_trigger.s3_class == 1'(c);
    assign in2 = u_trigger.u_intake.s2_valid && u_trigger.u_intake.s2_class == 1'(c);
    assign in1 = u_trigger.u_intake.s1_valid && u_trigger.u_intake.s1_class == 1'(c);

    assign lemma_seq[c][0] = occupied[c] == '0 || (slot_class[g_lemma_class[c].entry[0]] == 1'(c) &&
        slot_seq[g_lemma_class[c].entry[0]] == base);
    assign lemma_seq[c][1] = occupied[c] < 2 || (slot_class[g_lemma_class[c].entry[1]] == 1'(c) &&
        slot_seq[g_lemma_class[c].entry[1]] == base + 1'b1);
    assign lemma_seq[c][2] = (!in3 || slot_seq[u_trigger.s3_slot] == next) &&
        (!in2 || slot_seq[u_trigger.u_intake.s2_slot] == next + SeqW'(in3)) &&
        (!in1 || slot_seq[u_trigger.u_intake.s1_slot] == next + SeqW'(in3) + SeqW'(in2));
    assign lemma_seq[c][3] = accepted[c] == next + SeqW'(in3) + SeqW'(in2) + SeqW'(in1);
  end

  // Accept order over both classes: the order queue, then the pipeline
  // from stage 3 back
  logic [2:0] lemma_order;
  logic [SeqW-1:0] order_next;

  assign order_next = accepted_all - SeqW'(pipe_count);
  assign lemma_order[0] = u_trigger.order_count == '0 ||
      slot_order[head] == order_next - SeqW'(u_trigger.order_count);
  assign lemma_order[1] = !second_valid || slot_order[second] == order_next - 1'b1;
  assign lemma_order[2] = (!u_trigger.s3_valid || slot_order[u_trigger.s3_slot] == order_next) &&
      (!u_trigger.u_intake.s2_valid || slot_order[u_trigger.u_intake.s2_slot] ==
      order_next + SeqW'(u_trigger.s3_valid)) &&
      (!u_trigger.u_intake.s1_valid || slot_order[u_trigger.u_intake.s1_slot] ==
      order_next + SeqW'(u_trigger.s3_valid) + SeqW'(u_trigger.u_intake.s2_valid));

  always_comb begin
    if (started && !rst) begin
      a_lemma_ghost : assert (&lemma_ghost);
      a_lemma_order : assert (&lemma_order);
      a_lemma_seq : assert (&lemma_seq);
      a_lemma_id : assert (&lemma_id);
    end
  end
`endif

  always_comb begin
    if (started && !rst) begin
      a_lemma_slot : assert (&lemma_slot);
      a_lemma_class : assert (&lemma_class);
      a_lemma_trigger : assert (&lemma_trigger);
      a_lemma_unpin : assert (&lemma_unpin);
      a_lemma_stage : assert (&lemma_stage);
      a_lemma_reach : assert (&lemma_reach);
`ifdef PINS
      a_lemma_age : assert (&lemma_age);
      a_lemma_lag : assert (&lemma_lag);
      a_lemma_window : assert (&lemma_window);
      a_lemma_count : assert (&lemma_count);
      a_lemma_pin : assert (&lemma_pin);
      a_lemma_accept : assert (&lemma_accept);
      a_lemma_guard : assert (&lemma_guard);
`endif
    end
  end
`endif

`ifdef PROGRESS
  // Progress of hand-offs. The matcher must take a hand-off within
  // ReadyWithin cycles of its offer. An accept is then handed off within
  // HandWithin cycles of the first cycle in which the older accepts of its
  // class have been handed off, every older accept has been admitted or
  // expired, and it is expired or its window is complete and inside the
  // ring. HandWithin counts the unpin of up to two windows ahead of its
  // admission, its own pins and the hand-off steps.
  localparam int ReadyWithin = 4;

  logic [NumClasses-1:0][2:0] offer_wait;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumClasses; c++) begin
      if (rst || !trig.valid[c] || trig_ready[c]) begin
        offer_wait[c] <= '0;
      end else begin
        offer_wait[c] <= offer_wait[c] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      if (started && !rst && trig.valid[c] && offer_wait[c] >= 3'(ReadyWithin - 1)) begin
        assume (trig_ready[c]);
      end
    end
  end

  logic [7:0] hand_within;
  logic [NumClasses-1:0] due;
  logic [NumClasses-1:0][7:0] due_wait;
  logic [NumClasses-1:0][7:0] due_left;
  logic [NumClasses-1:0][IndexW-1:0] due_slot;

  assign hand_within = 8'd3 * 8'(width) + 8'd3 + 8'(ReadyWithin);

  for (genvar c = 0; c < NumClasses; c++) begin : g_due
    logic [MAX_TRIG-1:0] next;
    logic [MAX_TRIG-1:0] ready_slot;
    logic [7:0] decide_left;
    logic [7:0] admit_left;
    index_t slot;

    for (genvar i = 0; i < MAX_TRIG; i++) begin : g_slot
      index_t other;
      logic   older_open;

      assign other = index_t'(1 - i);
      assign older_open = busy[other] && !decided[other] &&
          slot_order[i] - slot_order[other] < SeqW'(MAX_TRIG + 1) &&
          slot_order[i] != slot_order[other];
      assign next[i] = busy[i] && !given[i] && slot_class[i] == 1'(c) && slot_seq[i] == passed[c];
      assign ready_slot[i] = next[i] && !pipe_mask[i] && !older_open &&
          (u_trigger.slot_expired[i] || ($signed(
          u_trigger.slot_last[i] - xing.sealed
      ) < 0 && $signed(
          u_trigger.slot_last[i] - collect
      ) < RING_DEPTH));
    end

    assign due[c] = |ready_slot;
    assign slot = ready_slot[1] ? index_t'(1) : index_t'(0);
    assign due_slot[c] = slot;

    // Upper bound of the cycles left until the hand-off
    assign admit_left = work[slot] > 6'(latency_left) ? 8'(work[slot]) : 8'(latency_left);
    assign decide_left = decided[slot] ? 8'd0 :
        (run ? 8'(u_trigger.pin_left) + 8'd1 : admit_left + 8'd1 + 8'(width));
    assign due_left[c] = decided[slot] ?
        (hand_state[c] == 2'd2 ? 8'(ReadyWithin - 1) - 8'(offer_wait[c]) :
        (hand_state[c] == 2'd1 ? 8'(ReadyWithin) : 8'(ReadyWithin) + 8'd1)) :
        decide_left + 8'(ReadyWithin) + 8'd1;

    always_ff @(posedge clk) begin
      if (rst || !due[c] || hand_fire[c]) begin
        due_wait[c] <= '0;
      end else begin
        due_wait[c] <= due_wait[c] + 1'b1;
      end
    end
  end

  logic [NumClasses-1:0][1:0] lemma_due;
  logic [NumClasses-1:0] handed_in_time;

  for (genvar c = 0; c < NumClasses; c++) begin : g_lemma_due
    assign lemma_due[c][0]   = !due[c] || hand_fire[c] || due_wait[c] + due_left[c] <= hand_within;
    assign lemma_due[c][1]   = offer_wait[c] < 3'(ReadyWithin);
    assign handed_in_time[c] = due_wait[c] <= hand_within;
  end

  always_comb begin
    if (started && !rst) begin
      a_lemma_due : assert (&lemma_due);
      a_hand_in_time : assert (&handed_in_time);
      c_due_waits : cover (due[0] && due_wait[0] >= 8'd6 && !decided[due_slot[0]]);
      c_due_handed : cover (due[1] && hand_fire[1] && due_wait[1] >= 8'd4);
    end
  end
`endif

  always_comb begin
    if (started && !rst) begin
`ifdef ORDER
      a_hand_in_order : assert (&hand_right);
`endif
`ifdef PINS
      a_commit_unpinned : assert (commit_unpinned);
      a_pin_no_wrap : assert (pin_no_wrap);
`endif
`ifdef WRITES
      a_write_ahead : assert (&write_ahead);
      a_lemma_bank : assert (&lemma_bank);
      a_lemma_collect : assert (&lemma_collect);
`endif
    end
  end

  // Reached: a window pinned, read, unpinned and collected
  logic [1:0] pinned_seen;

  always_ff @(posedge clk) begin
    if (rst) begin
      pinned_seen <= '0;
    end else if (pins.dec_valid && pinned_seen == 2'd0) begin
      pinned_seen <= 2'd1;
    end else if (u_collector.commit && pinned_seen == 2'd1) begin
      pinned_seen <= 2'd2;
    end
  end

  always_comb begin
    if (started && !rst) begin
      c_unpin_commit : cover (pinned_seen == 2'd2 && |dir_wr.valid);
    end
  end

endmodule
