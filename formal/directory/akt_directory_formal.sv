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
    input logic  free_hold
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

  // Time base. The current crossing starts at e and steps on each strobe.
  xing_t now;

  always_ff @(posedge clk) begin
    if (!started) begin
      now <= enable_xing;
    end else begin
      now <= now + XingW'(strobe);
    end
  end

  always_comb begin
    assume (now == enable_xing || started);
    assume (bcid < orbit_len);
  end

  assign xing.strobe = strobe;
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
      .cmd_tready(),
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
`ifdef ORDER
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
  logic [NumClasses-1:0] hand_right;

  assign take_accept = u_trigger.take_accept;
  assign free_slot = u_trigger.free_slot;
  assign accept_class = cmd_tdata[CmdClassBit];

  always_ff @(posedge clk) begin
    if (rst) begin
      accepted <= '0;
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
        slot_id[free_slot] <= cmd_tdata[TrigIdW-1:0];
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
