// Link lane invariants: the registered operands of the check stage's tests
module akt_link_lane_checker
  import akt_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic check_valid,
    input logic check_now_step,
    input logic [XingStepW-1:0] check_lock_back,
    input xing_t open_back,
    input xing_t open_xing,
    input xing_t horizon,
    input xing_t horizon_distance,
    input logic behind,

    input logic [AliasStepW-1:0] alias_step,

    input logic [XingStepW:0] check_alias_back,
    input logic [XingStepW:0] check_lock_distance,

    input bcid_t orbit_len,
    input logic [HeaderBcidW-1:0] check_low,
    input logic locked,
    input logic word_header,
    input bcid_t open_bcid,
    input logic next_found,
    input logic in_order,
    input xing_t next_xing,
    input xing_t next_last,
    input xing_t back_advanced,

    input logic move_next,
    input logic move_step,
    input logic move_lock,
    input logic move_horizon
);

  localparam int StepW = XingStepW;

  default clocking @(posedge clk);
  endclocking

  // Alias step of the word now in the check stage, which the lane no
  // longer keeps
  logic [AliasStepW-1:0] word_alias_step;

  always_ff @(posedge clk) begin
    word_alias_step <= alias_step;
  end

  // Lock operands against the sums they replace
  a_alias_back :
  assert property (disable iff (rst)
      check_valid |-> check_alias_back == (StepW + 1)'(check_lock_back) + (StepW + 1)'(word_alias_step));

  a_lock_distance :
  assert property (disable iff (rst)
      check_valid |-> check_lock_distance == (StepW + 1)'(check_lock_back) + (StepW + 1)'(check_now_step));

  // Successor against the plain sums. The step is the header's low bits
  // less the open bcid's within the page, a page more into the next page,
  // and the orbit length more into the next orbit, from the open crossing.
  logic [StepW-1:0] page_step;
  logic [StepW-1:0] orbit_step;
  logic [StepW-1:0] next_step;
  bcid_t word_orbit_len;

  always_ff @(posedge clk) begin
    word_orbit_len <= orbit_len;
  end

  assign page_step  = StepW'(check_low) - StepW'(open_bcid[HeaderBcidW-1:0]);
  assign orbit_step = StepW'(word_orbit_len) + StepW'(check_low) - StepW'(open_bcid);

  always_comb begin
    if (check_low > open_bcid[HeaderBcidW-1:0]
        && {1'b0, open_bcid[BcidW-1:HeaderBcidW], check_low} < StepW'(orbit_len)) begin
      next_step = page_step;
    end else if (check_low <= open_bcid[HeaderBcidW-1:0]
        && StepW'({open_bcid[BcidW-1:HeaderBcidW], check_low}) + StepW'(1 << HeaderBcidW)
        < StepW'(orbit_len)) begin
      next_step = page_step + StepW'(1 << HeaderBcidW);
    end else begin
      next_step = orbit_step;
    end
  end

  // A move takes the sums of the picked case
  a_next_xing :
  assert property (disable iff (rst) move_next |-> next_xing == open_xing + xing_t'(next_step));

  a_next_last :
  assert property (disable iff (rst)
      move_next |-> next_last == open_xing + xing_t'(next_step) - 1'b1);

  a_back_advanced :
  assert property (disable iff (rst)
      move_next |-> back_advanced == open_back + xing_t'(check_now_step) - xing_t'(next_step));

  // The order test of every header of a locked lane. A locked lane's
  // distance stays below 2^(StepW-1), because h trails NOW by LATE_MARGIN
  // and the horizon's lag at most, which is what lets the successor keep
  // the distances of its starts in the low bits.
  a_locked_distance :
  assert property (disable iff (rst) locked |-> open_back < xing_t'(1 << (StepW - 1)));

  a_in_order :
  assert property (disable iff (rst)
      locked && word_header |-> in_order == (next_found && xing_t'(next_step) <= open_back));

  // The horizon test by distances against the plain modular compare of the
  // open crossing with h, which the lane registered a cycle ahead before
  xing_t open_less_horizon;

  assign open_less_horizon = open_xing - horizon;

  // open_back and the open crossing add up to the NOW of the word in the
  // check stage, which moves by the strobe of that word's cycle
  xing_t now_seen;
  logic  now_seen_valid;

  assign now_seen = open_back + open_xing;

  always_ff @(posedge clk) begin
    now_seen_valid <= !rst;
  end

  a_open_back :
  assert property (disable iff (rst) now_seen_valid |-> now_seen == $past(
      now_seen
  ) + xing_t'($past(
      check_now_step
  )));

  // h's registered distance is taken from the same NOW
  a_horizon_distance :
  assert property (disable iff (rst) horizon_distance + horizon == now_seen);

  a_behind :
  assert property (disable iff (rst) behind == open_less_horizon[XingW-1]);

  // The open crossing takes one move at most
  a_one_move :
  assert property (disable iff (rst) $onehot0({move_next, move_step, move_lock, move_horizon}));

endmodule

bind akt_link_lane akt_link_lane_checker u_lane_checker (
    .clk                (clk),
    .rst                (rst),
    .check_valid        (check_valid),
    .check_now_step     (check_now_step),
    .check_lock_back    (check_lock_back),
    .open_back          (open_back),
    .open_xing          (open_xing),
    .horizon            (horizon),
    .horizon_distance   (horizon_terms.distance),
    .behind             (behind),
    .alias_step         (alias_step),
    .check_alias_back   (check_alias_back),
    .check_lock_distance(check_lock_distance),
    .orbit_len          (orbit_len),
    .check_low          (check_low),
    .locked             (locked),
    .word_header        (word_header),
    .open_bcid          (open_bcid),
    .next_found         (next_found),
    .in_order           (in_order),
    .next_xing          (next_xing),
    .next_last          (next_last),
    .back_advanced      (back_advanced),
    .move_next          (move_next),
    .move_step          (move_step),
    .move_lock          (move_lock),
    .move_horizon       (move_horizon)
);
