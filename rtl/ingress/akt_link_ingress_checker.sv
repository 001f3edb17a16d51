// Link ingress invariants
module akt_link_ingress_checker
  import akt_pkg::*;
#(
    parameter int NUM_LINKS = 16
) (
    input logic clk,
    input logic rst,
    input logic datapath_rst,

    input logic xing_strobe,
    input logic xing_bc0,

    input logic [NUM_LINKS-1:0] link_valid,
    input logic [NUM_LINKS-1:0] link_header,
    input logic [NUM_LINKS-1:0] link_error,
    input logic [NUM_LINKS-1:0][31:0] link_data,

    input logic  run,
    input bcid_t orbit_len,
    input logic  orbit_len_written,
    input xing_t enable_xing,

    input logic strobe,
    input logic loaded,
    input bcid_t bcid,
    input xing_t now,
    input logic word_loaded,
    input bcid_t word_bcid,
    input xing_t word_now,
    input logic [XingW-XingStepW-1:0] word_now_high_down,
    input page_terms_t page_terms,
    input wrap_terms_t wrap_terms,
    input xing_t horizon,
    input logic orbit_error,

    input logic        [NUM_LINKS-1:0] lane_valid,
    input lane_entry_t [NUM_LINKS-1:0] lane_entry,

    input logic [NUM_LINKS-1:0] locked,
    input logic [NUM_LINKS-1:0] late_hit,
    input logic [NUM_LINKS-1:0] police_drop,
    input logic [NUM_LINKS-1:0] unlocked_drop,
    input logic [NUM_LINKS-1:0] link_error_event,

    // Mask tables and what the lanes did with each hit
    input logic [NUM_LINKS-1:0] mask_on,
    input mask_entry_t [NUM_LINKS-1:0][MaskEntries-1:0] mask_entry,
    input logic [NUM_LINKS-1:0] masked,
    input logic [NUM_LINKS-1:0][MaskEntries-1:0] masked_entry,
    input logic [NUM_LINKS-1:0] tap_valid
);

  // A lane may stay behind the horizon while a run of headers walks it
  // forward, one crossing a cycle at least. This bounds that run.
  localparam int BehindLimit = 128;
  localparam int BehindW = 8;
  localparam int CloseInfoW = $bits(close_info_t);
  localparam int WordDelay = 3;

  function automatic logic precedes(xing_t a, xing_t b);
    xing_t difference;
    difference = a - b;
    return difference[XingW-1];
  endfunction

  function automatic logic [DropW-1:0] drop_add(logic [DropW-1:0] a, logic [DropW-1:0] b);
    logic [DropW:0] sum;
    sum = a + b;
    return sum[DropW] ? '1 : sum[DropW-1:0];
  endfunction

  default clocking @(posedge clk);
  endclocking

  // Values of the cycle before
  xing_t now_last;
  bcid_t bcid_last;
  logic loaded_last;
  xing_t horizon_last;
  bcid_t orbit_len_last;
  bcid_t orbit_len_before;
  logic [1:0] rst_history;
  logic horizon_seen;
  logic [NUM_LINKS-1:0] locked_last;
  logic [WordDelay-1:0] run_history;
  logic [WordDelay-1:0][NUM_LINKS-1:0] header_history;
  logic [WordDelay-1:0][NUM_LINKS-1:0] hit_history;

  always_ff @(posedge clk) begin
    header_history <= {header_history[WordDelay-2:0], link_header};
    hit_history <= {hit_history[WordDelay-2:0], link_valid & ~link_header & ~link_error};
    now_last <= now;
    bcid_last <= bcid;
    loaded_last <= loaded;
    horizon_last <= horizon;
    orbit_len_last <= orbit_len;
    orbit_len_before <= orbit_len_last;
    rst_history <= {rst_history[0], rst};
    horizon_seen <= !datapath_rst;
    locked_last <= locked;
    run_history <= {run_history[WordDelay-2:0], run};
  end

  // Crossing counter
  logic orbit_error_cause;
  logic bcid_checked;
  logic horizon_ahead;

  always_ff @(posedge clk) begin
    orbit_error_cause <= xing_strobe && xing_bc0 && loaded && run;
  end

  // NOW and h counted from e on twice the crossing width, so that the floor
  // and the ceiling hold however far NOW runs past e. The horizon is at e in
  // the first cycle out of reset, and after that each count takes the step
  // from the cycle before.
  localparam int WideW = 2 * XingW;

  logic signed [WideW-1:0] now_gap;
  logic signed [WideW-1:0] now_gap_last;
  logic signed [WideW-1:0] horizon_gap;
  logic signed [WideW-1:0] horizon_gap_last;

  always_comb begin
    if (horizon_seen) begin
      now_gap = now_gap_last + WideW'($signed(now - now_last));
      horizon_gap = horizon_gap_last + WideW'($signed(horizon - horizon_last));
    end else begin
      now_gap = WideW'($signed(now - enable_xing));
      horizon_gap = WideW'($signed(horizon - enable_xing));
    end
  end

  always_ff @(posedge clk) begin
    now_gap_last <= now_gap;
    horizon_gap_last <= horizon_gap;
  end

  assign bcid_checked  = loaded && !orbit_len_written && orbit_len == orbit_len_last;
  assign horizon_ahead = horizon_gap > now_gap && horizon_gap > 0;

  // The edge that samples rst clears the count, and the testbench may
  // release rst in that step, so the antecedents take the sampled rst.
  a_now_step :
  assert property (disable iff (rst) !rst && xing_strobe |=> now == now_last + 1'b1);

  a_now_hold :
  assert property (disable iff (rst) !rst && !xing_strobe |=> now == now_last);

  // The lanes' copy of the count, a cycle late. From the second cycle after
  // a reset, so that a testbench may set now in the first.
  a_word_now :
  assert property (disable iff (rst) !rst_history[0] |-> word_now == now_last);

  a_word_bcid :
  assert property (disable iff (rst) !rst_history[0] |-> word_bcid == bcid_last);

  a_word_loaded :
  assert property (disable iff (rst) !rst_history[0] |-> word_loaded == loaded_last);

  a_word_now_high_down :
  assert property (disable iff (rst)
      !rst_history[0] |-> word_now_high_down == word_now[XingW-1:XingStepW] - 1'b1);

  // Extension terms, from their definitions and the count of the cycle
  // before. Both sets take ORBIT_LEN two cycles late, or its reset value.
  page_terms_t page_expected;
  wrap_terms_t wrap_expected;

  always_comb begin
    int low;
    int page;
    int last;
    int span;

    low  = int'(bcid_last[HeaderBcidW-1:0]);
    page = int'(bcid_last[BcidW-1:HeaderBcidW]);
    last = rst_history[1] ? 0 : (int'(orbit_len_before) + 4095) % 4096;
    span = last % 256 + 1;
    for (int step = 0; step < PageSteps; step++) begin
      page_expected.start[step] = PageOffsetW'(int'(now_last[XingStepW-1:0]) - low - 256 * step);
      page_expected.wrap_start[step] = PageOffsetW'(int'(now_last[XingStepW-1:0]) - low
          - 256 * step - span);
      page_expected.wrap_back[step] = PageBackW'(low + 256 * step + span);
    end
    page_expected.page_down = page_t'(page + 15);
    page_expected.page_zero = page == 0;
    page_expected.page_above_one = page >= 2;

    wrap_expected.last_low = HeaderBcidW'(last % 256);
    wrap_expected.last_page = page_t'(last / 256);
    wrap_expected.last_page_down = page_t'(last / 256 + 15);
    wrap_expected.last_page_zero = last < 256;
    wrap_expected.last_page_above_one = last >= 512;
    wrap_expected.remainder = HeaderBcidW'(span % 256);
  end

  a_page_terms :
  assert property (disable iff (rst) !rst_history[0] |-> page_terms == page_expected);

  a_wrap_terms :
  assert property (disable iff (rst) wrap_terms == wrap_expected);

  a_strobe_follows :
  assert property (disable iff (rst) !rst && xing_strobe |=> strobe);

  a_strobe_alone :
  assert property (disable iff (rst) !xing_strobe |=> !strobe);

  a_bcid_range :
  assert property (disable iff (rst) bcid_checked |-> bcid < orbit_len);

  a_orbit_error_cause :
  assert property (disable iff (rst) orbit_error |-> orbit_error_cause);

  // Horizon
  a_horizon_forward :
  assert property (disable iff (datapath_rst) horizon_seen |-> !precedes(horizon, horizon_last));

  // The disable condition is not sampled, so the first edge after the reset
  // would see the horizon from before it; horizon_seen skips that edge.
  // The antecedent also needs datapath_rst low, as the disable condition is
  // not sampled and misses the last cycle of a reset, where e may be new.
  a_horizon_start :
  assert property (disable iff (datapath_rst)
      !datapath_rst && !horizon_seen |-> horizon == enable_xing);

  a_horizon_floor :
  assert property (disable iff (datapath_rst) horizon_seen |-> horizon_gap >= 0);

  a_horizon_ceiling :
  assert property (disable iff (datapath_rst) !horizon_ahead);

  // Nothing leaves a lane in reset
  a_reset_quiet :
  assert property (datapath_rst |-> lane_valid == '0);

  for (genvar lane = 0; lane < NUM_LINKS; lane++) begin : g_lane
    logic entry_close;
    logic entry_hit;
    xing_t entry_xing;
    // The masked flag is not checked here
    /* verilator lint_off UNUSEDSIGNAL */
    close_info_t entry_info;
    /* verilator lint_on UNUSEDSIGNAL */
    logic info_clear;
    logic [3:0] events;
    xing_t open_xing;
    logic [BehindW-1:0] behind_cycles;
    logic hit_unlocked;
    logic [DropW-1:0] police_outstanding;
    logic [DropW-1:0] unlocked_outstanding;
    logic carries;
    logic lock_clears;
    logic [DropW-1:0] expected_dropped;

    assign entry_close = lane_valid[lane] && lane_entry[lane].kind == LANE_CLOSE;
    assign entry_hit = lane_valid[lane] && lane_entry[lane].kind == LANE_HIT;
    assign entry_xing = lane_entry[lane].xing;
    assign entry_info = close_info_t'(lane_entry[lane].data[CloseInfoW-1:0]);
    assign info_clear = lane_entry[lane].data[HitW-1:CloseInfoW] == '0;
    assign events = {
      late_hit[lane], police_drop[lane], unlocked_drop[lane], link_error_event[lane]
    };

    // First crossing the lane has not closed, seen from its stream
    always_ff @(posedge clk) begin
      if (datapath_rst) begin
        open_xing <= enable_xing;
      end else if (entry_close) begin
        open_xing <= entry_xing + 1'b1;
      end
    end

    // Hits dropped by the policer or while unlocked and not yet counted by a
    // close. A drop in the cycle of a close belongs to the close after it.
    // The lane's first lock since the enable clears the unlocked drops when
    // it closes nothing, as they belong to crossings before e. Once the lane
    // has locked or closed a crossing, every lock carries them.
    assign hit_unlocked = unlocked_drop[lane] && !header_history[WordDelay-1][lane];
    assign lock_clears  = locked[lane] && !locked_last[lane] && !entry_close && !carries;

    always_ff @(posedge clk) begin
      if (datapath_rst) begin
        police_outstanding   <= '0;
        unlocked_outstanding <= '0;
        carries              <= 1'b0;
      end else begin
        police_outstanding <= drop_add(
            entry_close ? '0 : police_outstanding, DropW'(police_drop[lane])
        );
        unlocked_outstanding <= drop_add(
            entry_close || lock_clears ? '0 : unlocked_outstanding, DropW'(hit_unlocked)
        );
        carries <= carries || entry_close || locked[lane];
      end
    end

    always_ff @(posedge clk) begin
      if (datapath_rst || !precedes(open_xing, horizon)) begin
        behind_cycles <= '0;
      end else if (behind_cycles != '1) begin
        behind_cycles <= behind_cycles + 1'b1;
      end
    end

    // Closes run in crossing order, each from the one after the last
    a_close_order :
    assert property (disable iff (datapath_rst) entry_close |-> !precedes(entry_xing, open_xing));

    a_close_format :
    assert property (disable iff (datapath_rst) entry_close |-> info_clear);

    a_close_run_flagged :
    assert property (disable iff (datapath_rst)
        entry_close && entry_info.run_flagged |-> entry_info.flags.error);

    // Every dropped hit is counted by the next close, unless a lock cleared it
    assign expected_dropped = drop_add(police_outstanding, unlocked_outstanding);

    a_close_takes_drops :
    assert property (disable iff (datapath_rst) entry_close |-> entry_info.dropped == expected_dropped);

    // Hits belong to the open crossing and were not late when decided
    a_hit_open :
    assert property (disable iff (datapath_rst) entry_hit |-> entry_xing == open_xing);

    a_hit_not_late :
    assert property (disable iff (datapath_rst) entry_hit |-> !precedes(entry_xing, horizon_last));

    a_hit_locked :
    assert property (disable iff (datapath_rst) entry_hit |-> locked_last[lane]);

    // Every crossing below the horizon gets closed
    a_close_catches_up :
    assert property (disable iff (datapath_rst) behind_cycles < BehindW'(BehindLimit));

    a_locked_loaded :
    assert property (disable iff (datapath_rst) locked[lane] |-> loaded);

    // One event a word, and only for words taken while running
    a_one_event :
    assert property (disable iff (datapath_rst) $onehot0(events));

    a_event_run :
    assert property (disable iff (datapath_rst) events != '0 |-> run_history[WordDelay-1]);

    // Mask. A word presented in cycle P is compared with the table of cycle
    // P + 1, and its outcome leaves in cycle P + 3 with the lane's entry.
    pixel_t pixel_sampled;
    logic [MaskEntries-1:0] table_match;
    logic [WordDelay-2:0][MaskEntries-1:0] match_history;
    logic masked_outstanding;

    always_ff @(posedge clk) begin
      pixel_sampled <= link_data[lane][HitW-1:PixelLsb];
    end

    for (genvar index = 0; index < MaskEntries; index++) begin : g_entry
      assign table_match[index] = mask_on[lane] && mask_entry[lane][index].valid
          && mask_entry[lane][index].pixel == pixel_sampled;
    end

    always_ff @(posedge clk) begin
      match_history <= {match_history[WordDelay-3:0], table_match};
    end

    always_ff @(posedge clk) begin
      if (datapath_rst || entry_close) begin
        masked_outstanding <= 1'b0;
      end else if (masked[lane]) begin
        masked_outstanding <= 1'b1;
      end
    end

    // No hit whose pixel the table held for it passes the lane
    a_mask_holds_back :
    assert property (disable iff (datapath_rst)
        entry_hit || tap_valid[lane] |-> match_history[WordDelay-2] == '0);

    // A masked word was a hit of a locked link that the table held, and its
    // outcome names the entry
    a_masked_hit :
    assert property (disable iff (datapath_rst)
        masked[lane] |-> hit_history[WordDelay-1][lane] && locked_last[lane]);

    a_masked_entry :
    assert property (disable iff (datapath_rst) masked[lane] |-> $onehot(
        masked_entry[lane]
    ) && masked_entry[lane] == match_history[WordDelay-2]);

    a_masked_quiet :
    assert property (disable iff (datapath_rst) !masked[lane] |-> masked_entry[lane] == '0);

    a_masked_not_tapped :
    assert property (disable iff (datapath_rst) !(masked[lane] && (tap_valid[lane] || entry_hit)));

    // A close carries the masked flag when its list lost a hit to the mask
    a_close_masked :
    assert property (disable iff (datapath_rst)
        entry_close |-> entry_info.masked == (masked_outstanding || masked[lane]));

    c_late_close :
    cover property (entry_close && entry_info.flags.late);

    c_relock_run :
    cover property (entry_close && entry_info.run_flagged && entry_info.flags.truncated);

    c_forced_run :
    cover property (entry_close && entry_info.run_flagged && !entry_info.flags.truncated);

    c_run_dropped :
    cover property (entry_close && entry_info.run_flagged && entry_info.dropped != '0);

    c_carried_drops :
    cover property (entry_close && !entry_info.run_flagged && !entry_info.flags.late
        && entry_info.flags.error && entry_info.dropped != '0);

    c_lock_clears_drops :
    cover property (lock_clears && unlocked_outstanding != '0);

    c_police_truncated :
    cover property (entry_close && !entry_info.run_flagged && entry_info.flags.truncated);
  end

endmodule

bind akt_link_ingress akt_link_ingress_checker #(
    .NUM_LINKS(NUM_LINKS)
) u_checker (
    .clk               (clk),
    .rst               (rst),
    .datapath_rst      (datapath_rst),
    .xing_strobe       (xing_strobe),
    .xing_bc0          (xing_bc0),
    .link_valid        (link_valid),
    .link_header       (link_header),
    .link_error        (link_error),
    .link_data         (link_data),
    .run               (cfg.run),
    .orbit_len         (cfg.orbit_len),
    .orbit_len_written (cfg.orbit_len_written),
    .enable_xing       (cfg.enable_xing),
    .strobe            (xing.strobe),
    .loaded            (xing.loaded),
    .bcid              (xing.bcid),
    .now               (xing.now),
    .word_loaded       (word_loaded),
    .word_bcid         (word_bcid),
    .word_now          (word_now),
    .word_now_high_down(word_now_high_down),
    .page_terms        (page_terms),
    .wrap_terms        (wrap_terms),
    .horizon           (xing.horizon),
    .orbit_error       (stat.orbit_error),
    .lane_valid        (lanes.valid),
    .lane_entry        (lanes.entry),
    .locked            (stat.locked),
    .late_hit          (stat.late_hit),
    .police_drop       (stat.police_drop),
    .unlocked_drop     (stat.unlocked_drop),
    .link_error_event  (stat.link_error),
    .mask_on           (mask.mask_on),
    .mask_entry        (mask.entry),
    .masked            (mask.masked),
    .masked_entry      (mask.masked_entry),
    .tap_valid         (mask.tap_valid)
);
