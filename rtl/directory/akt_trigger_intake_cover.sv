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
    input logic [BcidW-1:0] stall,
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

  c_roi_word_after_long_stall :
  cover property (@(posedge clk) disable iff (rst) take_roi_word && stall >= stall_limit);

  c_roi_hold_count_at_limit :
  cover property (@(posedge clk) disable iff (rst)
      take_mask && hold_stall == stall_limit && !hold_stale);

  c_roi_hold_count_below_limit :
  cover property (@(posedge clk) disable iff (rst)
      take_mask && hold_stall == stall_limit - 1'b1 && !hold_stale);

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
    .stall      (stall),
    .stall_limit(stall_limit),
    .hold_stall (hold_stall),
    .hold_stale (hold_stale),
    .s2_valid   (s2_valid),
    .s2_expired (s2_expired),
    .s2_error   (s2_error),
    .s2_far     (s2_far)
);
