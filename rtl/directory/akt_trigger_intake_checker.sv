// Assertions for akt_trigger_intake
module akt_trigger_intake_checker
  import akt_pkg::*;
#(
    parameter int MAX_TRIG = 16
) (
    input logic clk,
    input logic rst,
    input logic block_rst,
    input logic run,
    input logic cmd_tvalid,
    input logic cmd_tready,
    input logic [63:0] cmd_tdata,
    input logic take_accept,
    input logic take_unknown,
    input logic roi_pending,
    input logic [TrigIdW-1:0] hold_id,
    input logic hold_class,
    input logic [BcidW-1:0] hold_bcid,
    input logic strobe,
    input logic loaded,
    input logic [BcidW-1:0] stall_limit,
    input logic [BcidW-1:0] hold_stall,
    input logic hold_stale,
    input logic s1_expired,
    input logic [TrigCountW-1:0] in_flight
);

  // Command stream
  a_tready_idle :
  assert property (@(posedge clk) rst || block_rst || !run |-> !cmd_tready);

  a_tready_full :
  assert property (@(posedge clk) disable iff (rst)
      in_flight >= TrigCountW'(MAX_TRIG) |-> !cmd_tready);

  a_take_only_ready :
  assert property (@(posedge clk) disable iff (rst) take_accept |-> cmd_tvalid && cmd_tready);

  // Two-beat commands. The beat after a region-of-interest command word is
  // its mask, taken as an accept whatever it holds.
  logic take;
  logic [3:0] opcode;

  assign take   = cmd_tvalid && cmd_tready;
  assign opcode = cmd_tdata[CmdOpcodeLsb+:4];

  a_mask_beat_completes :
  assert property (@(posedge clk) disable iff (rst) take && roi_pending |-> take_accept);

  a_mask_beat_not_decoded :
  assert property (@(posedge clk) disable iff (rst) take_unknown |-> !roi_pending);

  a_take_kind :
  assert property (@(posedge clk) disable iff (rst) take && !roi_pending |->
      take_accept == (opcode == CMD_ACCEPT) &&
      take_unknown == (opcode != CMD_ACCEPT && opcode != CMD_ROI_ACCEPT));

  logic [TrigIdW+BcidW:0] hold_word;
  logic [TrigIdW+BcidW:0] port_word;

  assign hold_word = {hold_class, hold_bcid, hold_id};
  assign port_word = {cmd_tdata[CmdClassBit], cmd_tdata[CmdBcidLsb+:BcidW], cmd_tdata[TrigIdW-1:0]};

  a_pending_after_word :
  assert property (@(posedge clk) disable iff (block_rst)
      !block_rst && take && !roi_pending && opcode == CMD_ROI_ACCEPT |=>
      roi_pending && hold_word == $past(
      port_word
  ));

  a_pending_ends_at_mask :
  assert property (@(posedge clk) disable iff (block_rst) take && roi_pending |=> !roi_pending);

  // The data-path reset of a drain keeps the word
  a_pending_holds :
  assert property (@(posedge clk) disable iff (block_rst)
      !block_rst && roi_pending && !take |=> roi_pending && $stable(
      hold_word
  ));

  a_pending_idle :
  assert property (@(posedge clk) disable iff (block_rst) !roi_pending && !(take && opcode == CMD_ROI_ACCEPT)
      |=> !roi_pending);

  a_block_reset_clears :
  assert property (@(posedge clk) block_rst |=> !roi_pending);

  // Stall rule, counted here without saturation. strobe is the port's strobe
  // a cycle late, so a strobe counts when cmd_tready was low, out of the
  // block reset, in the cycle before the one that shows it. low_count is the
  // count that a transfer in this cycle takes: the strobes of the run of such
  // cycles that ends in the cycle before. A held word adds every strobe from
  // its transfer's cycle to the cycle before its mask beat's.
  logic shut_before;
  logic [31:0] low_seen;
  logic [31:0] low_count;
  logic [31:0] held_seen;
  logic [31:0] held_count;
  logic [BcidW-1:0] low_capped;

  assign low_count  = shut_before ? low_seen + 32'(strobe) : '0;
  assign held_count = held_seen + 32'(strobe);
  assign low_capped = low_count > 32'(BcidW'('1)) ? '1 : BcidW'(low_count);

  always_ff @(posedge clk) begin
    shut_before <= !block_rst && !cmd_tready;
    low_seen <= block_rst ? '0 : low_count;
    held_seen <= take && !roi_pending && opcode == CMD_ROI_ACCEPT ? low_count : held_count;
  end

  // Age of the held word: the stall count at the word, then every strobe
  // until the mask beat, and a stale bit for a disable in between
  logic [BcidW-1:0] hold_stepped;
  logic mask_over;
  logic accept_over;

  assign hold_stepped = strobe && hold_stall != '1 ? hold_stall + 1'b1 : hold_stall;
  assign mask_over = !loaded || held_count >= 32'(stall_limit) || hold_stale;
  assign accept_over = !loaded || low_count >= 32'(stall_limit);

  a_hold_count_load :
  assert property (@(posedge clk) disable iff (block_rst)
      !block_rst && take && !roi_pending && opcode == CMD_ROI_ACCEPT |=> hold_stall == $past(
      low_capped
  ) && !hold_stale);

  a_hold_count_step :
  assert property (@(posedge clk) disable iff (block_rst)
      !block_rst && roi_pending && !take |=> hold_stall == $past(
      hold_stepped
  ));

  a_hold_stale_on_disable :
  assert property (@(posedge clk) disable iff (block_rst)
      !block_rst && roi_pending && !take && !run |=> hold_stale);

  a_hold_stale_cause :
  assert property (@(posedge clk) disable iff (block_rst)
      roi_pending && !hold_stale && run |=> !hold_stale);

  a_hold_block_reset :
  assert property (@(posedge clk) block_rst |=> hold_stall == '0 && !hold_stale);

  // Stall test at the command's last beat
  a_mask_stall_test :
  assert property (@(posedge clk) disable iff (rst)
      !rst && take && roi_pending |=> s1_expired == $past(
      mask_over
  ));

  a_accept_stall_test :
  assert property (@(posedge clk) disable iff (rst)
      !rst && take && !roi_pending && opcode == CMD_ACCEPT |=> s1_expired == $past(
      accept_over
  ));

  // No trigger enters between the two beats, so a full set never holds a
  // mask beat back
  a_mask_never_full :
  assert property (@(posedge clk) disable iff (rst) roi_pending |-> in_flight < TrigCountW'(MAX_TRIG));

  a_source_holds :
  assert property (@(posedge clk) disable iff (rst || block_rst)
      !rst && !block_rst && cmd_tvalid && !cmd_tready |=> cmd_tvalid && $stable(
      cmd_tdata
  ));


endmodule

bind akt_trigger_intake akt_trigger_intake_checker #(
    .MAX_TRIG(MAX_TRIG)
) u_checker (
    .clk(clk),
    .rst(rst),
    .block_rst(block_rst),
    .run(cfg.run),
    .cmd_tvalid(cmd_tvalid),
    .cmd_tready(cmd_tready),
    .cmd_tdata(cmd_tdata),
    .take_accept(take_accept),
    .take_unknown(take_unknown),
    .roi_pending(roi_pending),
    .hold_id(hold_id),
    .hold_class(hold_class),
    .hold_bcid(hold_bcid),
    .strobe(xing.strobe),
    .loaded(xing.loaded),
    .stall_limit(stall_limit),
    .hold_stall(hold_stall),
    .hold_stale(hold_stale),
    .s1_expired(s1_expired),
    .in_flight(in_flight)
);
