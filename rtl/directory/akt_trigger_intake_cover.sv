// Cover points of the held command word and the stall count
module akt_trigger_intake_cover
  import akt_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic             cmd_tvalid,
    input logic             cmd_tready,
    input logic [      3:0] opcode,
    input logic             roi_pending,
    input logic             block_rst,
    input logic             strobe,
    input logic             shut_q,
    input logic [BcidW-1:0] stall,
    input logic [BcidW-1:0] stall_next,
    input logic [BcidW-1:0] stall_limit,
    input logic [BcidW-1:0] hold_stall,
    input logic             hold_stale,
    input logic             s2_valid,
    input logic             s2_expired,
    input logic             s2_error,
    input logic             s2_far
);

  logic take;
  logic take_roi_word;
  logic take_mask;

  assign take = cmd_tvalid && cmd_tready;
  assign take_roi_word = take && !roi_pending && opcode == CMD_ROI_ACCEPT;
  assign take_mask = take && roi_pending;

  // The count at a transfer is stall_next, and the held count at the mask
  // beat is hold_stall with the strobe that the mask beat's cycle shows
  logic [BcidW:0] hold_at_mask;

  assign hold_at_mask = {1'b0, hold_stall} + (BcidW + 1)'(strobe);

  c_roi_word_after_long_stall :
  cover property (@(posedge clk) disable iff (rst) take_roi_word && stall_next >= stall_limit);

  c_roi_hold_count_at_limit :
  cover property (@(posedge clk) disable iff (rst)
      take_mask && hold_at_mask == {1'b0, stall_limit} && !hold_stale);

  c_roi_hold_count_below_limit :
  cover property (@(posedge clk) disable iff (rst)
      take_mask && hold_at_mask == {1'b0, stall_limit} - 1'b1 && !hold_stale);

  // A transfer whose count reaches the limit with the strobe of the cycle
  // before it, and a strobe of the last cycle with cmd_tready high, left out
  // of the run that follows
  c_limit_by_the_last_strobe :
  cover property (@(posedge clk) disable iff (rst)
      take && !roi_pending && shut_q && strobe && stall == stall_limit - 1'b1);

  c_strobe_before_the_run :
  cover property (@(posedge clk) disable iff (rst) strobe && !shut_q && !cmd_tready && !block_rst);

  c_roi_stale_word :
  cover property (@(posedge clk) disable iff (rst) take_mask && hold_stale);

  c_expired_by_lag :
  cover property (@(posedge clk) disable iff (rst) s2_valid && s2_far && !s2_expired && !s2_error);

endmodule

bind akt_trigger_intake akt_trigger_intake_cover u_cover (
    .clk        (clk),
    .rst        (rst),
    .cmd_tvalid (cmd_tvalid),
    .cmd_tready (cmd_tready),
    .opcode     (cmd_tdata[CmdOpcodeLsb+:4]),
    .roi_pending(roi_pending),
    .block_rst  (block_rst),
    .strobe     (xing.strobe),
    .shut_q     (shut_q),
    .stall      (stall),
    .stall_next (stall_next),
    .stall_limit(stall_limit),
    .hold_stall (hold_stall),
    .hold_stale (hold_stale),
    .s2_valid   (s2_valid),
    .s2_expired (s2_expired),
    .s2_error   (s2_error),
    .s2_far     (s2_far)
);
