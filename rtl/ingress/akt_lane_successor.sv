// Successor extension of a locked lane's header. We keep the open crossing
// and its distance back from NOW also as counted from the start of the open
// page and of the open orbit, and take each header's step from those starts
// a stage early. Each of the three cases (later in the open page, in the next
// page, in the next orbit) is then one add of two registers, and the lane's
// decision only picks among finished sums.
module akt_lane_successor
  import akt_pkg::*;
(
    input logic clk,

    // Word in the extension stage
    input logic  [HeaderBcidW-1:0] sample_low,
    input logic                    now_step,
    input bcid_t                   orbit_len,

    // Word in the check stage and the lane's open crossing
    input logic                    check_now_step,
    input logic  [HeaderBcidW-1:0] check_low,
    input bcid_t                   open_bcid,

    // Lock of the word in the check stage
    input bcid_t               lock_bcid,
    input xing_t               lock_xing,
    input logic  [XingStepW:0] lock_distance,

    input logic move_next,
    input logic move_lock,

    output logic  next_found,
    output logic  in_order,
    output bcid_t next_bcid,
    output xing_t next_xing,
    output xing_t next_last,
    output xing_t back_advanced
);

  localparam int StepW = XingStepW;
  localparam int PageSpan = 1 << HeaderBcidW;
  localparam int Cases = 3;

  typedef xing_high_t high_t;
  typedef logic [StepW-1:0] step_t;
  typedef xing_delta_t delta_t;
  typedef logic [StepW:0] near_t;
  typedef logic [StepW+1:0] near_sum_t;

  // Each step is below 2^StepW, so a sum adds it to the low bits alone and
  // lets the carry or borrow pick the high bits or their increment or
  // decrement
  function automatic xing_t step_up(xing_t base, high_t high_up, step_t step);
    logic [StepW:0] low;
    low = {1'b0, base[StepW-1:0]} + {1'b0, step};
    return {low[StepW] ? high_up : base[XingW-1:StepW], low[StepW-1:0]};
  endfunction

  function automatic xing_t step_down(xing_t base, high_t high_down, step_t step);
    logic [StepW:0] low;
    low = {1'b0, base[StepW-1:0]} - {1'b0, step};
    return {low[StepW] ? high_down : base[XingW-1:StepW], low[StepW-1:0]};
  endfunction


  // Word terms. Each case's step is counted from the start of the page or
  // orbit that it adds to, so it depends on the header alone.
  step_t [Cases-1:0] word_step;

  assign word_step[0] = step_t'(sample_low);
  assign word_step[1] = step_t'(sample_low) + step_t'(PageSpan);
  assign word_step[2] = step_t'(orbit_len) + step_t'(sample_low);

  step_t [Cases-1:0] check_step;
  step_t [Cases-1:0] check_span;
  delta_t [Cases-1:0] check_delta;
  bcid_t check_orbit_len;
  near_t check_orbit_delta;

  always_ff @(posedge clk) begin
    for (int index = 0; index < Cases; index++) begin
      check_step[index]  <= word_step[index];
      check_span[index]  <= word_step[index] - 1'b1;
      check_delta[index] <= delta_t'(now_step) - delta_t'(word_step[index]);
    end
    check_orbit_len   <= orbit_len;
    check_orbit_delta <= near_t'(now_step) - near_t'(orbit_len);
  end

  // Page and orbit starts of the open crossing, as crossings and as
  // distances back from NOW. They are loaded by a lock and only read while
  // the lane is locked, so they need no reset. A locked lane's open crossing
  // is never behind h, which trails NOW by LATE_MARGIN and the horizon's lag
  // at most, so the distances of the starts fit in the low bits.
  xing_t page_xing;
  xing_t orbit_xing;
  near_t page_back;
  near_t orbit_back;

  high_t page_xing_up;
  high_t orbit_xing_up;

  assign page_xing_up  = page_xing[XingW-1:StepW] + 1'b1;
  assign orbit_xing_up = orbit_xing[XingW-1:StepW] + 1'b1;

  // Case sums. A case is in order when its step from the start is within
  // the start's distance back from NOW, and its new distance is then the
  // start's distance less the step, moved by the word's strobe.
  xing_t [Cases-1:0] case_xing;
  xing_t [Cases-1:0] case_last;
  near_t [Cases-1:0] case_base;
  near_sum_t [Cases-1:0] case_back;
  logic [Cases-1:0] case_in_order;

  assign case_xing[0] = step_up(page_xing, page_xing_up, check_step[0]);
  assign case_xing[1] = step_up(page_xing, page_xing_up, check_step[1]);
  assign case_xing[2] = step_up(orbit_xing, orbit_xing_up, check_step[2]);
  assign case_last[0] = step_up(page_xing, page_xing_up, check_span[0]);
  assign case_last[1] = step_up(page_xing, page_xing_up, check_span[1]);
  assign case_last[2] = step_up(orbit_xing, orbit_xing_up, check_span[2]);

  assign case_base[0] = page_back;
  assign case_base[1] = page_back;
  assign case_base[2] = orbit_back;

  for (genvar index = 0; index < Cases; index++) begin : g_case
    assign case_back[index] = near_sum_t'(case_base[index]) + near_sum_t'(check_delta[index]);
  end

  // A step to the next orbit from a bcid at or past the orbit length, which
  // only an ORBIT_LEN write under a locked lane leaves, is never in order
  assign case_in_order[0] = near_t'(check_step[0]) <= page_back;
  assign case_in_order[1] = near_t'(check_step[1]) <= page_back;
  assign case_in_order[2] = check_step[2] >= step_t'(open_bcid) &&
      near_t'(check_step[2]) <= orbit_back;

  // Pick. The header lies later in the open page, in the next page, or in
  // the next orbit when the nearer page does not fit in it.
  page_t open_page;
  logic later_in_page;
  step_t [1:0] near_raw;
  logic [1:0] near_fits;
  logic [1:0] pick;

  assign open_page = open_bcid[BcidW-1:HeaderBcidW];
  assign later_in_page = check_low > open_bcid[HeaderBcidW-1:0];
  assign near_raw[0] = {1'b0, open_page, check_low};
  assign near_raw[1] = {{1'b0, open_page} + 1'b1, check_low};

  for (genvar near = 0; near < 2; near++) begin : g_near
    assign near_fits[near] = near_raw[near] < step_t'(orbit_len);
  end

  always_comb begin
    if (later_in_page) begin
      pick = near_fits[0] ? 2'd0 : 2'd2;
    end else begin
      pick = near_fits[1] ? 2'd1 : 2'd2;
    end
    next_found = pick != 2'd2 || bcid_t'(check_low) < orbit_len;
    next_bcid  = pick == 2'd2 ? bcid_t'(check_low) : near_raw[pick[0]][BcidW-1:0];
    next_xing  = case_xing[pick];
    next_last  = case_last[pick];
    in_order   = next_found && case_in_order[pick];
  end

  assign back_advanced = xing_t'(case_back[pick]);

  // Starts after a header. The page start moves a page in the next-page
  // case, and both move to the next orbit's start in the next-orbit case.
  xing_t next_orbit_xing;
  near_t page_back_held;
  near_t orbit_back_held;

  assign next_orbit_xing = step_up(orbit_xing, orbit_xing_up, step_t'(check_orbit_len));
  assign page_back_held  = page_back + near_t'(check_now_step);
  assign orbit_back_held = orbit_back + near_t'(check_now_step);

  // Starts of a lock, from the lock's crossing and distance
  high_t lock_xing_down;
  logic [HeaderBcidW-1:0] lock_low;

  assign lock_xing_down = lock_xing[XingW-1:StepW] - 1'b1;
  assign lock_low = lock_bcid[HeaderBcidW-1:0];

  always_ff @(posedge clk) begin
    if (move_lock) begin
      page_xing  <= step_down(lock_xing, lock_xing_down, step_t'(lock_low));
      orbit_xing <= step_down(lock_xing, lock_xing_down, step_t'(lock_bcid));
      page_back  <= near_t'(lock_distance) + near_t'(lock_low);
      orbit_back <= near_t'(lock_distance) + near_t'(lock_bcid);
    end else if (move_next && pick == 2'd2) begin
      page_xing  <= next_orbit_xing;
      orbit_xing <= next_orbit_xing;
      page_back  <= orbit_back + check_orbit_delta;
      orbit_back <= orbit_back + check_orbit_delta;
    end else if (move_next && pick == 2'd1) begin
      page_xing  <= step_up(page_xing, page_xing_up, step_t'(PageSpan));
      page_back  <= page_back_held - near_t'(PageSpan);
      orbit_back <= orbit_back_held;
    end else begin
      page_back  <= page_back_held;
      orbit_back <= orbit_back_held;
    end
  end

endmodule
