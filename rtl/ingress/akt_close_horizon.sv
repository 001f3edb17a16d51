// Close horizon. We take the earliest open crossing over the locked lanes
// in a two-stage minimum tree, floor it at now - LATE_MARGIN, and let the
// registered horizon, which starts at the enable crossing, only move
// forward. An unlocked lane, or every lane while the block is stopped or the
// counter is not loaded, stands at now - LATE_MARGIN.
module akt_close_horizon
  import akt_pkg::*;
#(
    parameter int NUM_LINKS = 16
) (
    input logic clk,
    input logic rst,

    input xing_t now,
    input xing_t word_now,
    input logic [MarginW-1:0] late_margin,
    input xing_t enable_xing,
    input logic run,
    input logic loaded,

    input logic  [NUM_LINKS-1:0] lane_locked,
    input xing_t [NUM_LINKS-1:0] lane_xing,

    output xing_t horizon,
    output xing_t horizon_last,
    output horizon_terms_t horizon_terms
);

  localparam int GroupSize = 4;
  localparam int NumGroups = NUM_LINKS / GroupSize;

  function automatic logic precedes(xing_t a, xing_t b);
    xing_t difference;
    difference = a - b;
    return difference[XingW-1];
  endfunction

  function automatic xing_t earliest(xing_t a, xing_t b);
    return precedes(a, b) ? a : b;
  endfunction

  // Margin floor
  xing_t margin_floor;

  always_ff @(posedge clk) begin
    margin_floor <= now - xing_t'(late_margin);
  end

  // An unlocked lane, or every lane while not counting, stands at the floor
  logic counting;

  assign counting = run && loaded;

  // First stage: the earliest of each group of four lanes. Every pair of
  // lane crossings, and each lane with the floor, is compared straight from
  // the registers, and the standings only pick the winner. A tree of
  // minimums would put two 32-bit compares and the lock bits in series.
  localparam int Candidates = GroupSize + 1;
  localparam int Floor = GroupSize;

  xing_t [NumGroups-1:0] group_min;
  xing_t floor_first;

  for (genvar group = 0; group < NumGroups; group++) begin : g_group
    xing_t [Candidates-1:0] value;
    logic [Candidates-1:0] present;
    logic [Candidates-1:0][Candidates-1:0] ahead;
    logic [Candidates-1:0] wins;
    xing_t earliest_value;

    for (genvar member = 0; member < GroupSize; member++) begin : g_member
      assign value[member]   = lane_xing[GroupSize*group+member];
      assign present[member] = counting && lane_locked[GroupSize*group+member];
    end
    assign value[Floor]   = margin_floor;
    assign present[Floor] = !(&present[GroupSize-1:0]);

    // ahead[j][i]: candidate j is strictly earlier than candidate i, for
    // j above i. Ties go to the lower index.
    for (genvar i = 0; i < Candidates; i++) begin : g_row
      for (genvar j = 0; j < Candidates; j++) begin : g_column
        if (j > i) begin : g_compare
          assign ahead[j][i] = precedes(value[j], value[i]);
        end else begin : g_none
          assign ahead[j][i] = 1'b0;
        end
      end
    end

    always_comb begin
      for (int i = 0; i < Candidates; i++) begin
        wins[i] = present[i];
        for (int j = 0; j < Candidates; j++) begin
          if (j > i) begin
            wins[i] = wins[i] && !(present[j] && ahead[j][i]);
          end else if (j < i) begin
            wins[i] = wins[i] && !(present[j] && !ahead[i][j]);
          end
        end
      end
      earliest_value = '0;
      for (int i = 0; i < Candidates; i++) begin
        earliest_value = earliest_value | (wins[i] ? value[i] : '0);
      end
    end

    always_ff @(posedge clk) begin
      group_min[group] <= earliest_value;
    end
  end

  // The floor leaves e out. The horizon starts at e and never moves back, so
  // e can never win the maximum, and a compare with e would alias once NOW
  // is half the crossing range past it.
  always_ff @(posedge clk) begin
    floor_first <= margin_floor;
  end

  // Second stage: up to four groups. Missing groups repeat group 0, which
  // leaves the minimum unchanged. As in the first stage, every pair is
  // compared straight from the registers and the standings pick the winner,
  // so only one 32-bit compare lies between group_min and lanes_min.
  // Each group's distance is summed in two halves, the upper one for either
  // carry. The halves are kept, because synthesis otherwise moves the
  // winner's select ahead of one shared subtract, which puts the subtract
  // back behind the compares.
  localparam int HalfW = XingW / 2;

  xing_t [GroupSize-1:0] group_pick;
  (* keep *) logic [GroupSize-1:0][HalfW:0] distance_lower;
  (* keep *) logic [GroupSize-1:0][XingW-HalfW-1:0] distance_upper;
  (* keep *) logic [GroupSize-1:0][XingW-HalfW-1:0] distance_upper_carried;
  xing_t [GroupSize-1:0] group_distance;
  logic [GroupSize-1:0][GroupSize-1:0] group_ahead;
  logic [GroupSize-1:0] group_wins;
  xing_t lanes_earliest;
  xing_t lanes_earliest_distance;
  xing_t lanes_min;
  xing_t floor_second;

  for (genvar group = 0; group < GroupSize; group++) begin : g_pick
    assign group_pick[group] = group_min[group%NumGroups];
    assign distance_lower[group] = {1'b0, now[HalfW-1:0]} +
        {1'b0, ~group_min[group%NumGroups][HalfW-1:0]} + 1'b1;
    assign distance_upper[group] = now[XingW-1:HalfW] + ~group_min[group%NumGroups][XingW-1:HalfW];
    assign distance_upper_carried[group] = now[XingW-1:HalfW] -
        group_min[group%NumGroups][XingW-1:HalfW];
    assign group_distance[group] = {
      distance_lower[group][HalfW] ? distance_upper_carried[group] : distance_upper[group],
      distance_lower[group][HalfW-1:0]
    };
  end

  // group_ahead[j][i]: group j is strictly earlier than group i, for j above
  // i. Ties go to the lower index.
  for (genvar i = 0; i < GroupSize; i++) begin : g_group_row
    for (genvar j = 0; j < GroupSize; j++) begin : g_group_column
      if (j > i) begin : g_compare
        assign group_ahead[j][i] = precedes(group_pick[j], group_pick[i]);
      end else begin : g_none
        assign group_ahead[j][i] = 1'b0;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < GroupSize; i++) begin
      group_wins[i] = 1'b1;
      for (int j = 0; j < GroupSize; j++) begin
        if (j > i) begin
          group_wins[i] = group_wins[i] && !group_ahead[j][i];
        end else if (j < i) begin
          group_wins[i] = group_wins[i] && group_ahead[i][j];
        end
      end
    end
    lanes_earliest = '0;
    lanes_earliest_distance = '0;
    for (int i = 0; i < GroupSize; i++) begin
      lanes_earliest = lanes_earliest | (group_wins[i] ? group_pick[i] : '0);
      lanes_earliest_distance = lanes_earliest_distance | (group_wins[i] ? group_distance[i] : '0);
    end
  end

  // Distances back from the count of the next cycle's word_now, registered
  // with the candidates, so that the horizon's own distance only selects
  // among registers after its compares. Each group's distance is taken
  // beside the compares and the winner's is picked.
  xing_t lanes_distance;
  xing_t floor_distance;

  always_ff @(posedge clk) begin
    lanes_min <= lanes_earliest;
    floor_second <= floor_first;
    lanes_distance <= lanes_earliest_distance;
    floor_distance <= now - floor_first;
  end

  // Stage valids, so that nothing from before the reset reaches the horizon
  logic first_valid;
  logic second_valid;

  always_ff @(posedge clk) begin
    if (rst) begin
      first_valid  <= 1'b0;
      second_valid <= 1'b0;
    end else begin
      first_valid  <= 1'b1;
      second_valid <= first_valid;
    end
  end

  // Registered horizon, the latest of itself, the floor and the lane
  // minimum. The three compares run side by side to keep this stage short.
  logic  horizon_below_floor;
  logic  horizon_below_lanes;
  logic  floor_below_lanes;
  xing_t raised;

  assign horizon_below_floor = precedes(horizon, floor_second);
  assign horizon_below_lanes = precedes(horizon, lanes_min);
  assign floor_below_lanes   = precedes(floor_second, lanes_min);

  always_comb begin
    if (!horizon_below_floor && !horizon_below_lanes) begin
      raised = horizon;
    end else if (floor_below_lanes) begin
      raised = lanes_min;
    end else begin
      raised = floor_second;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      horizon <= enable_xing;
    end else if (second_valid) begin
      horizon <= raised;
    end
  end

  assign horizon_last = horizon - 1'b1;

  // Terms for the lanes. A lane tests its lock and its open crossing
  // against h by distances back from now, so that the horizon's candidates
  // and selects never reach its decision. The distances are taken from the
  // count of the cycle before (word_now), because the lane extends and
  // checks each word against NOW as it stood when the word arrived.
  logic  raise;
  xing_t now_less_horizon;
  xing_t now_less_enable;
  xing_t horizon_distance;

  assign raise = second_valid && (horizon_below_floor || horizon_below_lanes);
  assign now_less_horizon = word_now - horizon;
  assign now_less_enable = word_now - enable_xing;

  assign horizon_terms.distance = horizon_distance;
  assign horizon_terms.reset_distance = now_less_enable;

  always_ff @(posedge clk) begin
    if (rst) begin
      horizon_distance <= now_less_enable;
    end else if (raise && floor_below_lanes) begin
      horizon_distance <= lanes_distance;
    end else if (raise) begin
      horizon_distance <= floor_distance;
    end else begin
      horizon_distance <= now_less_horizon;
    end
  end

  if (NUM_LINKS % GroupSize != 0 || NumGroups > GroupSize) begin : g_bad_links
    $error("akt_close_horizon supports NUM_LINKS of 4, 8 and 16");
  end

endmodule
