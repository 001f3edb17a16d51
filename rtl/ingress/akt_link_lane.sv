// One ingress lane. A link word is sampled, its header is extended in the
// next cycle against NOW as it stood when the word arrived, and in the cycle
// after that the late-check stage decides everything about it with the
// registered horizon: lock and unlock, the successor extension, the policer,
// and every close of the lane. The extension stage also forms the header's
// terms for the lock tests and the successor cases, so the deciding cycle
// holds single adds, compares and selects. The closes and the stored hits
// leave on one registered entry per cycle, in the order decided here.
module akt_link_lane
  import akt_pkg::*;
(
    input logic clk,
    input logic rst,

    // Link port
    input logic      link_valid,
    input logic      link_header,
    input logic      link_error,
    input hit_word_t link_data,
    input logic      resync,
    input logic      run,

    // Time base. now_step is the strobe of the cycle before, and the word
    // terms are the count as it stood then.
    input logic now_step,
    input logic word_loaded,
    input bcid_t word_bcid,
    input logic [XingW-XingStepW-1:0] word_now_high,
    input logic [XingW-XingStepW-1:0] word_now_high_down,
    input page_terms_t page_terms,
    input bcid_t orbit_len,
    input wrap_terms_t wrap_terms,
    input xing_t horizon,
    input xing_t horizon_last,
    input horizon_terms_t horizon_terms,
    input xing_t enable_xing,

    // Policer
    input logic [     MarginW-1:0] late_margin,
    input logic [ PoliceRateW-1:0] police_rate,
    input logic [PoliceBurstW-1:0] police_burst,

    output logic  locked,
    output xing_t open_xing,

    output logic        entry_valid,
    output lane_entry_t entry,

    output logic late_hit,
    output logic police_drop,
    output logic unlocked_drop,
    output logic link_fault,

    // Mask table of the link, and what became of each hit of a locked link
    input logic mask_on,
    input mask_entry_t [MaskEntries-1:0] mask_entry,
    output logic masked,
    output logic [MaskEntries-1:0] masked_entry,
    output logic tap_valid,
    output hit_word_t tap_data,
    output logic tap_held
);

  localparam int StepW = XingStepW;
  localparam int TokenFracW = 8;
  localparam int TokenW = PoliceBurstW + TokenFracW;
  localparam int PageSpan = 1 << HeaderBcidW;

  typedef logic [HeaderBcidW-1:0] low_t;
  typedef logic [XingW-StepW-1:0] high_t;
  typedef logic [StepW-1:0] step_t;
  typedef logic [DropW-1:0] drop_t;

  // Whether the crossing `back` steps before now precedes the one `distance`
  // steps before it. back is below 2^(StepW+2), so only the low bits of the
  // distance are compared, and its high bits decide what a borrow does.
  typedef logic [StepW+1:0] back_t;

  // The bits between the compared low bits and the sign, none at a 16-bit
  // crossing count
  localparam xing_t MiddleBits = ((xing_t'(1) << (XingW - 1)) - 1'b1) &
      ~((xing_t'(1) << (StepW + 2)) - 1'b1);

  function automatic logic further_back(back_t back, xing_t distance);
    logic borrow;
    borrow = distance[StepW+1:0] < back;
    return distance[XingW-1] ^ (borrow && (distance & MiddleBits) == '0);
  endfunction

  function automatic drop_t drop_add(drop_t a, drop_t b);
    logic [DropW:0] sum;
    sum = a + b;
    return sum[DropW] ? '1 : sum[DropW-1:0];
  endfunction

  // Sample stage. The header's compares with the wrap terms, which only a
  // disable changes, are taken as the word arrives.
  logic sample_valid;
  logic sample_header;
  logic sample_error;
  logic sample_resync;
  logic sample_run;
  hit_word_t sample_data;
  logic sample_above_last;
  logic sample_below_remainder;

  always_ff @(posedge clk) begin
    if (rst) begin
      sample_valid  <= 1'b0;
      sample_resync <= 1'b0;
      sample_run    <= 1'b0;
    end else begin
      sample_valid  <= link_valid && run;
      sample_resync <= resync;
      sample_run    <= run;
    end
  end

  always_ff @(posedge clk) begin
    sample_header <= link_header;
    sample_error <= link_error;
    sample_data <= link_data;
    sample_above_last <= link_data[HeaderBcidW-1:0] > wrap_terms.last_low;
    sample_below_remainder <= link_data[HeaderBcidW-1:0] < wrap_terms.remainder;
  end

  // Locking extension. The bcid compare and the selects come before the one
  // add in this stage, because the next stage decides on the result and the
  // word cannot wait a cycle.
  logic lock_found;
  bcid_t lock_bcid;
  step_t lock_back;
  xing_t lock_xing;
  xing_t lock_last;
  logic [AliasStepW-1:0] alias_step;

  akt_lock_extension u_lock (
      .header_low            (sample_data[HeaderBcidW-1:0]),
      .header_above_last     (sample_above_last),
      .header_below_remainder(sample_below_remainder),
      .loaded                (word_loaded),
      .bcid                  (word_bcid),
      .now_high              (word_now_high),
      .now_high_down         (word_now_high_down),
      .page_terms            (page_terms),
      .last_page             (wrap_terms.last_page),
      .last_page_down        (wrap_terms.last_page_down),
      .last_page_zero        (wrap_terms.last_page_zero),
      .last_page_above_one   (wrap_terms.last_page_above_one),
      .remainder             (wrap_terms.remainder),
      .found                 (lock_found),
      .lock_bcid             (lock_bcid),
      .back                  (lock_back),
      .lock_xing             (lock_xing),
      .lock_last             (lock_last),
      .alias_step            (alias_step)
  );

  // Mask compare against the table as it stands in this cycle, the one
  // after the word's own. A hit has nothing else to do in this stage, so
  // the compare adds no cycle to any word.
  logic [MaskEntries-1:0] mask_match;

  for (genvar index = 0; index < MaskEntries; index++) begin : g_mask
    assign mask_match[index] = mask_entry[index].valid &&
        mask_entry[index].pixel == sample_data[HitW-1:PixelLsb];
  end

  // Late-check stage inputs. check_now_step is the strobe of the cycle the
  // word arrived in, which moves NOW as the check stage sees it.
  logic check_now_step;
  logic check_valid;
  logic check_header;
  logic check_error;
  logic check_resync;
  logic check_run;
  hit_word_t check_data;
  logic check_lock_found;
  bcid_t check_lock_bcid;
  step_t check_lock_back;
  xing_t check_lock_xing;
  xing_t check_lock_last;
  logic [StepW:0] check_alias_back;
  logic [StepW:0] check_lock_distance;
  logic [MaskEntries-1:0] check_mask_match;
  logic check_mask_held;

  always_ff @(posedge clk) begin
    if (rst) begin
      check_valid  <= 1'b0;
      check_resync <= 1'b0;
      check_run    <= 1'b0;
    end else begin
      check_valid  <= sample_valid;
      check_resync <= sample_resync;
      check_run    <= sample_run;
    end
  end

  always_ff @(posedge clk) begin
    check_now_step   <= now_step;
    check_header     <= sample_header;
    check_error      <= sample_error;
    check_data       <= sample_data;
    check_lock_found <= lock_found;
    check_lock_bcid  <= lock_bcid;
    check_lock_back  <= lock_back;
    check_lock_xing  <= lock_xing;
    check_lock_last  <= lock_last;
    check_mask_match <= mask_on ? mask_match : '0;
    check_mask_held  <= mask_match != '0;
  end

  // Lane state. open_back is the open crossing's distance back from the NOW
  // that the word in this stage was extended against, at full width and in
  // every state, for the lock and horizon tests.
  logic late_mode;
  xing_t open_back;
  bcid_t open_bcid;
  drop_t list_dropped;
  list_flags_t list_flags;
  logic list_masked;
  logic truncated;
  drop_t unlocked_dropped;
  logic carry_drops;
  logic [TokenW-1:0] tokens;

  logic locked_next;
  logic late_mode_next;
  xing_t open_back_next;
  xing_t open_xing_next;
  bcid_t open_bcid_next;
  drop_t list_dropped_next;
  list_flags_t list_flags_next;
  logic list_masked_next;
  logic truncated_next;
  drop_t unlocked_dropped_next;

  // Word classes
  low_t check_low;
  logic word_error;
  logic word_header;
  logic word_hit;

  assign check_low   = check_data[HeaderBcidW-1:0];
  assign word_error  = check_valid && check_error;
  assign word_header = check_valid && !check_error && check_header;
  assign word_hit    = check_valid && !check_error && !check_header;

  // Successor rule: the first crossing after the open one with the header's
  // low bcid bits, stepping into the next orbit at the orbit length
  logic  next_found;
  bcid_t next_bcid;
  xing_t next_xing;
  xing_t next_last;
  xing_t back_advanced;
  logic  in_order;
  logic  move_next;
  logic  move_lock;

  akt_lane_successor u_successor (
      .clk           (clk),
      .sample_low    (sample_data[HeaderBcidW-1:0]),
      .now_step      (now_step),
      .orbit_len     (orbit_len),
      .check_now_step(check_now_step),
      .check_low     (check_low),
      .open_bcid     (open_bcid),
      .lock_bcid     (check_lock_bcid),
      .lock_xing     (check_lock_xing),
      .lock_distance (check_lock_distance),
      .move_next     (move_next),
      .move_lock     (move_lock),
      .next_found    (next_found),
      .in_order      (in_order),
      .next_bcid     (next_bcid),
      .next_xing     (next_xing),
      .next_last     (next_last),
      .back_advanced (back_advanced)
  );

  // The open crossing's own moves: a held distance follows NOW, and a late
  // close steps to the next crossing
  high_t open_high;
  high_t open_high_up;
  high_t back_high;
  high_t back_high_up;
  high_t back_high_down;
  xing_t back_held;
  xing_t back_stepped;

  assign open_high = open_xing[XingW-1:StepW];
  assign open_high_up = open_high + 1'b1;
  assign back_high = open_back[XingW-1:StepW];
  assign back_high_up = back_high + 1'b1;
  assign back_high_down = back_high - 1'b1;
  assign back_held = xing_moved(
      open_back, back_high_up, back_high_down, xing_delta_t'(check_now_step)
  );
  assign back_stepped = xing_moved(
      open_back, back_high_up, back_high_down, xing_delta_t'(check_now_step) - xing_delta_t'(1)
  );

  // Horizon test. h's distance back from the same NOW comes registered from
  // the close horizon, and a - b equals (NOW - b) - (NOW - a) in modular
  // arithmetic, so the open crossing is before h exactly when the sign of
  // the distances' difference is set. One 32-bit compare of two registers
  // thus stands where a registered test worked out a cycle ahead used to.
  xing_t horizon_gap;
  logic  behind;

  assign horizon_gap = horizon_terms.distance - open_back;
  assign behind = horizon_gap[XingW-1];

  // The crossing after the open one, for the late close
  xing_t open_step;
  logic [StepW:0] open_low_step;

  assign open_low_step = {1'b0, open_xing[StepW-1:0]} + 1'b1;
  assign open_step = {open_low_step[StepW] ? open_high_up : open_high, open_low_step[StepW-1:0]};

  // Lock tests. The locking crossing lies check_lock_back steps before the
  // now it was extended against, so each test compares that step with the
  // other crossing's distance back from the same now. Every operand is a
  // register, and the sums behind them were formed a cycle before, so this
  // stage holds the compares alone.
  logic lock_recent;
  logic lock_unclosed;
  logic alias_far;
  logic lock_unique;
  logic lock_ok;
  logic lock_run;

  // A lock at or after h is never before e, because h starts at e and only
  // moves forward. We leave out a test against e, which would alias once NOW
  // is half the crossing range past it.
  assign lock_recent = !further_back(back_t'(check_lock_back), horizon_terms.distance);
  assign lock_unclosed = !further_back(back_t'(check_lock_back), open_back);
  // The alias must also lie beyond the late margin, because h sits at e just
  // after enable and would let a late link's old header lock one orbit ahead.
  assign alias_far = check_alias_back > (StepW + 1)'(late_margin);
  assign lock_unique = further_back(back_t'(check_alias_back), horizon_terms.distance) && alias_far;
  assign lock_ok = check_lock_found && lock_recent && lock_unclosed && lock_unique;
  assign lock_run = open_back != xing_t'(check_lock_back);

  // Policer
  logic [TokenW:0] token_cap;
  logic [TokenW:0] token_gain;
  logic [TokenW:0] token_spend;
  logic token_full;
  logic token_take;
  logic [TokenW-1:0] tokens_next;

  assign token_cap   = {1'b0, police_burst, TokenFracW'(0)};
  assign token_gain  = (TokenW + 1)'(tokens) + (TokenW + 1)'(police_rate);
  assign token_spend = token_gain - (TokenW + 1)'(PageSpan);
  assign token_full  = tokens[TokenW-1:TokenFracW] != '0;

  always_comb begin
    if (token_take) begin
      tokens_next = token_spend > token_cap ? token_cap[TokenW-1:0] : token_spend[TokenW-1:0];
    end else begin
      tokens_next = token_gain > token_cap ? token_cap[TokenW-1:0] : token_gain[TokenW-1:0];
    end
  end

  // Moves of the open crossing, one enable each and none for a hold. They
  // are decoded here once and drive the selects of the open crossing, its
  // distance and the pending step directly.
  logic abort;
  logic held;
  logic move_step;
  logic move_horizon;

  assign abort = locked && (check_resync || !check_run);
  assign held = locked && !abort;
  assign move_next = held && word_header && in_order;
  assign move_step = held && !word_error && !word_header && behind;
  assign move_lock = !held && word_header && lock_ok;
  assign move_horizon = !held && !(word_header && lock_ok) && behind;

  // A hit of a locked link that its mask holds goes no further. It comes
  // ahead of the late check and the policer.
  logic mask_hit;

  assign mask_hit = held && word_hit && check_mask_match != '0;

  // Decision
  logic late_now;
  list_flags_t flags_now;
  drop_t run_dropped;
  logic close_valid;
  xing_t close_last;
  close_info_t close_info;
  logic store_hit;
  logic late_hit_next;
  logic police_drop_next;
  logic unlocked_drop_next;
  logic link_fault_next;

  assign late_now = late_mode && !check_resync && check_run;

  // A stored hit is decided apart from the header cases above it, so that
  // the policer's update does not wait for the successor's order test
  assign store_hit = held && word_hit && !mask_hit && !behind && !truncated && token_full;
  assign token_take = store_hit;
  assign run_dropped = drop_add(list_dropped, unlocked_dropped);

  always_comb begin
    flags_now = list_flags;
    flags_now.error = list_flags.error || abort;
  end

  always_comb begin
    locked_next = held;
    late_mode_next = late_now;
    open_bcid_next = open_bcid;
    list_dropped_next = list_dropped;
    list_flags_next = flags_now;
    list_masked_next = list_masked;
    truncated_next = truncated;
    unlocked_dropped_next = unlocked_dropped;
    close_valid = 1'b0;
    close_last = open_xing;
    close_info = '0;
    late_hit_next = 1'b0;
    police_drop_next = 1'b0;
    unlocked_drop_next = 1'b0;
    link_fault_next = 1'b0;

    if (held) begin
      if (word_error || (word_header && !in_order)) begin
        // Link error word or order error
        link_fault_next = 1'b1;
        locked_next = 1'b0;
        list_flags_next.error = 1'b1;
      end else if (word_header) begin
        // Normal close up to the new crossing. A header wins over a late
        // close in the same cycle: no hit of the open crossing was stored
        // after the horizon passed it, and this close covers it anyway.
        close_valid = 1'b1;
        close_last = next_last;
        close_info.masked = list_masked;
        close_info.flags = flags_now;
        close_info.dropped = list_dropped;
        open_bcid_next = next_bcid;
        list_dropped_next = '0;
        list_flags_next = '0;
        list_masked_next = 1'b0;
        truncated_next = 1'b0;
      end else if (behind) begin
        // Late close of the open crossing
        close_valid = 1'b1;
        close_info.masked = list_masked || mask_hit;
        close_info.flags = flags_now;
        close_info.flags.late = 1'b1;
        close_info.dropped = list_dropped;
        locked_next = 1'b0;
        late_mode_next = 1'b1;
        list_dropped_next = '0;
        list_flags_next = '0;
        list_masked_next = 1'b0;
        truncated_next = 1'b0;
        late_hit_next = word_hit && !mask_hit;
      end else if (mask_hit) begin
        list_masked_next = 1'b1;
      end else if (word_hit && !store_hit) begin
        // Truncation is sticky for the rest of the list
        police_drop_next = 1'b1;
        list_dropped_next = drop_add(list_dropped, drop_t'(1));
        list_flags_next.truncated = 1'b1;
        truncated_next = 1'b1;
      end
    end else if (word_header && lock_ok) begin
      // Lock, closing what the lane missed below the new crossing
      locked_next = 1'b1;
      late_mode_next = 1'b0;
      open_bcid_next = check_lock_bcid;
      unlocked_dropped_next = '0;
      if (lock_run) begin
        close_valid = 1'b1;
        close_last = check_lock_last;
        close_info.masked = list_masked;
        close_info.run_flagged = 1'b1;
        close_info.flags = flags_now;
        close_info.flags.error = 1'b1;
        close_info.flags.truncated = 1'b1;
        close_info.dropped = run_dropped;
        list_dropped_next = '0;
        list_flags_next = '0;
        list_masked_next = 1'b0;
        truncated_next = 1'b0;
      end else if (unlocked_dropped != '0 && carry_drops) begin
        // A lock on h, or on the crossing the lane unlocked in, closes
        // nothing, so the list of L takes the drops. Its own hits are still
        // stored, so truncated_next stays as it is. The lane's first lock
        // since the enable clears them instead when it closes nothing,
        // because they belong to crossings before e.
        list_dropped_next = run_dropped;
        list_flags_next.error = 1'b1;
        list_flags_next.truncated = 1'b1;
      end
    end else begin
      if (word_error) begin
        link_fault_next = 1'b1;
        late_mode_next  = 1'b0;
      end else if (word_header) begin
        unlocked_drop_next = 1'b1;
        late_mode_next = 1'b0;
      end else if (word_hit && late_now) begin
        late_hit_next = 1'b1;
      end else if (word_hit) begin
        unlocked_drop_next = 1'b1;
        unlocked_dropped_next = drop_add(unlocked_dropped, drop_t'(1));
      end

      // Forced close of every crossing older than the horizon. A hit dropped
      // in this cycle counts toward the next run.
      if (behind) begin
        close_valid = 1'b1;
        close_last = horizon_last;
        close_info.masked = list_masked;
        close_info.run_flagged = 1'b1;
        close_info.flags = flags_now;
        close_info.flags.error = 1'b1;
        close_info.dropped = run_dropped;
        list_dropped_next = '0;
        list_flags_next = '0;
        list_masked_next = 1'b0;
        truncated_next = 1'b0;
        unlocked_dropped_next = drop_t'(word_hit && !late_now);
      end
    end
  end

  // A forced close moves the open crossing to h. h's registered distance
  // counts from the NOW of the word in this stage, so the word's strobe moves
  // it to the next word's NOW, and no subtract of h from NOW reaches the lane.
  high_t horizon_high;
  high_t horizon_high_up;
  logic [StepW:0] horizon_low;
  xing_t horizon_back;

  assign horizon_high = horizon_terms.distance[XingW-1:StepW];
  assign horizon_high_up = horizon_high + 1'b1;
  assign horizon_low = {1'b0, horizon_terms.distance[StepW-1:0]} + (StepW + 1)'(check_now_step);
  assign horizon_back = {
    horizon_low[StepW] ? horizon_high_up : horizon_high, horizon_low[StepW-1:0]
  };

  // Open crossing and its distance. At most one enable is set, so each
  // select is an AND-OR of its cases.
  always_comb begin
    open_xing_next = ({XingW{move_next}} & next_xing)
        | ({XingW{move_step}} & open_step)
        | ({XingW{move_lock}} & check_lock_xing)
        | ({XingW{move_horizon}} & horizon)
        | ({XingW{!(move_next || move_step || move_lock || move_horizon)}} & open_xing);
    open_back_next = ({XingW{move_next}} & back_advanced)
        | ({XingW{move_step}} & back_stepped)
        | ({XingW{move_lock}} & xing_t'(check_lock_distance))
        | ({XingW{move_horizon}} & horizon_back)
        | ({XingW{!(move_next || move_step || move_lock || move_horizon)}} & back_held);
  end

  // Lock operands of the word now in the extension stage. The steps back of
  // a lock and of its alias, and the distance that a lock loads, depend on
  // the header alone.
  always_ff @(posedge clk) begin
    check_alias_back <= (StepW + 1)'(lock_back) + (StepW + 1)'(alias_step);
    check_lock_distance <= (StepW + 1)'(lock_back) + (StepW + 1)'(now_step);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      locked <= 1'b0;
      late_mode <= 1'b0;
      open_back <= horizon_terms.reset_distance;
      open_xing <= enable_xing;
      open_bcid <= '0;
      list_dropped <= '0;
      list_flags <= '0;
      list_masked <= 1'b0;
      truncated <= 1'b0;
      unlocked_dropped <= '0;
      carry_drops <= 1'b0;
      tokens <= token_cap[TokenW-1:0];
    end else begin
      locked <= locked_next;
      late_mode <= late_mode_next;
      open_back <= open_back_next;
      open_xing <= open_xing_next;
      open_bcid <= open_bcid_next;
      list_dropped <= list_dropped_next;
      list_flags <= list_flags_next;
      list_masked <= list_masked_next;
      truncated <= truncated_next;
      unlocked_dropped <= unlocked_dropped_next;
      carry_drops <= carry_drops || close_valid || locked_next;
      tokens <= tokens_next;
    end
  end

  // Lane entry and events
  logic entry_valid_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      entry_valid_q <= 1'b0;
      late_hit <= 1'b0;
      police_drop <= 1'b0;
      unlocked_drop <= 1'b0;
      link_fault <= 1'b0;
    end else begin
      entry_valid_q <= close_valid || store_hit;
      late_hit <= late_hit_next;
      police_drop <= police_drop_next;
      unlocked_drop <= unlocked_drop_next;
      link_fault <= link_fault_next;
    end
  end

  always_ff @(posedge clk) begin
    if (close_valid) begin
      entry.kind <= LANE_CLOSE;
      entry.xing <= close_last;
      entry.data <= HitW'(close_info);
    end else begin
      entry.kind <= LANE_HIT;
      entry.xing <= open_xing;
      entry.data <= check_data;
    end
  end

  // The entry register lags the reset by a cycle, so we mask it here
  assign entry_valid = entry_valid_q && !rst;

  // Mask outcome and map tap, in the cycle of the entry
  logic masked_q;
  logic tap_valid_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      masked_q <= 1'b0;
      tap_valid_q <= 1'b0;
    end else begin
      masked_q <= mask_hit;
      tap_valid_q <= held && word_hit && !mask_hit;
    end
  end

  always_ff @(posedge clk) begin
    masked_entry <= mask_hit ? check_mask_match : '0;
    tap_data <= check_data;
    tap_held <= check_mask_held;
  end

  assign masked = masked_q && !rst;
  assign tap_valid = tap_valid_q && !rst;

endmodule
