// Injection and capture rules of the bank error registers, with their cover
// points
module akt_ecc_regs_checker
  import akt_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic              inject_write,
    input logic              inject_write_ok,
    input logic              capture_clear,
    input logic              inject_used,
    input logic              inject_armed_q,
    input logic              inject_double_q,
    input data_code_t        inject_mask,
    input logic       [31:0] write_data,
    input logic              first_found,
    input logic              capture_valid_q,
    input logic       [31:0] capture_word
);

  localparam int ArmBit = 31;

  // Injection
  a_arm_refused_while_armed :
  assert property (@(posedge clk) disable iff (rst)
    inject_armed_q && inject_write && write_data[ArmBit] |-> !inject_write_ok);

  a_used_clears_arm :
  assert property (@(posedge clk) disable iff (rst)
    inject_used && !(inject_write && inject_write_ok) |=> !inject_armed_q);

  a_mask_weight :
  assert property (@(posedge clk) disable iff (rst) inject_armed_q |-> $countones(
      inject_mask
  ) == (inject_double_q ? 2 : 1));

  // Capture. A one-cycle reset clears the capture at the edge after the
  // antecedent, and the simulator can see rst low by then, so the
  // antecedent takes the sampled rst as well.
  a_capture_held :
  assert property (@(posedge clk) disable iff (rst)
    !rst && capture_valid_q && !capture_clear |=> capture_valid_q && $stable(
      capture_word
  ));

  a_capture_taken :
  assert property (@(posedge clk) disable iff (rst)
    !rst && first_found && (!capture_valid_q || capture_clear) |=> capture_valid_q);

  c_inject_used :
  cover property (@(posedge clk) disable iff (rst) inject_used && inject_armed_q);

  c_inject_double :
  cover property (@(posedge clk) disable iff (rst) inject_armed_q && inject_double_q);

  c_arm_refused :
  cover property (@(posedge clk) disable iff (rst)
    inject_armed_q && inject_write && write_data[ArmBit] && !inject_write_ok);

  c_capture_first :
  cover property (@(posedge clk) disable iff (rst) first_found && !capture_valid_q);

  c_capture_clear_with_error :
  cover property (@(posedge clk) disable iff (rst) capture_clear && first_found);

endmodule

bind akt_ecc_regs akt_ecc_regs_checker u_akt_ecc_regs_checker (
    .clk            (clk),
    .rst            (rst),
    .inject_write   (inject_write),
    .inject_write_ok(inject_write_ok),
    .capture_clear  (capture_clear),
    .inject_used    (inject_used),
    .inject_armed_q (inject_armed_q),
    .inject_double_q(inject_double_q),
    .inject_mask    (inject_mask),
    .write_data     (write_data),
    .first_found    (first_found),
    .capture_valid_q(capture_valid_q),
    .capture_word   (capture_word)
);
