// Cover points of the trigger unit and the collector, on the command
// stream and the unit interfaces
module akt_trigger_unit_cover
  import akt_pkg::*;
#(
    parameter int NUM_LINKS = 16,
    parameter int MAX_TRIG  = 16
) (
    input logic clk,
    input logic rst,

    input logic        cmd_tvalid,
    input logic        cmd_tready,
    input logic [63:0] cmd_tdata,
    input logic        roi_pending,

    input logic                  run,
    input logic                  active,
    input logic [TrigCountW-1:0] trig_busy_level,
    input logic [  UsedCellsW:0] buf_busy_level,
    input logic [  UsedCellsW:0] used_cells,
    input logic                  loaded,

    input logic admit_valid,
    input logic admit_expired,
    input logic pin_valid,
    input logic unpin_valid,
    input logic held,
    input logic hold,

    input logic [NumClasses-1:0] trig_valid,
    input logic [NumClasses-1:0] trig_ready,
    input logic [NumClasses-1:0] frag_done,

    input logic                  accept,
    input logic                  roi_accept,
    input logic                  expired,
    input logic                  cmd_error,
    input logic                  cmd_unknown,
    input logic [TrigCountW-1:0] in_flight,
    input logic                  busy
);

  logic take;
  logic take_accept;
  logic take_roi_word;
  logic take_mask;

  assign take = cmd_tvalid && cmd_tready;
  assign take_accept = take && !roi_pending && cmd_tdata[CmdOpcodeLsb+:4] == CMD_ACCEPT;
  assign take_roi_word = take && !roi_pending && cmd_tdata[CmdOpcodeLsb+:4] == CMD_ROI_ACCEPT;
  assign take_mask = take && roi_pending;

  // Cycles the mask beat has waited, and a disable seen while it waited
  localparam int WaitW = 3;
  localparam int MaskWaitLong = 4;

  logic [WaitW-1:0] mask_wait;
  logic disabled_in_wait;

  always_ff @(posedge clk) begin
    if (!roi_pending || take) begin
      mask_wait <= '0;
      disabled_in_wait <= 1'b0;
    end else begin
      if (mask_wait != '1) begin
        mask_wait <= mask_wait + 1'b1;
      end
      if (!run) begin
        disabled_in_wait <= 1'b1;
      end
    end
  end

  // Commands
  c_accept_physics :
  cover property (@(posedge clk) disable iff (rst) take_accept && !cmd_tdata[CmdClassBit]);

  c_accept_spy :
  cover property (@(posedge clk) disable iff (rst) take_accept && cmd_tdata[CmdClassBit]);

  c_accept_counted :
  cover property (@(posedge clk) disable iff (rst) accept);

  c_cmd_unknown :
  cover property (@(posedge clk) disable iff (rst) cmd_unknown);

  c_cmd_error :
  cover property (@(posedge clk) disable iff (rst) cmd_error);

  c_accept_unloaded :
  cover property (@(posedge clk) disable iff (rst) take_accept && !loaded);

  c_cmd_held_while_full :
  cover property (@(posedge clk) disable iff (rst)
      cmd_tvalid && !cmd_tready && run && in_flight == TrigCountW'(MAX_TRIG));

  c_accept_in_last_enabled_cycle :
  cover property (@(posedge clk) disable iff (rst) take ##1 !run && active);

  // Region-of-interest accepts
  c_roi_accept :
  cover property (@(posedge clk) disable iff (rst) take_mask && cmd_tdata[63:NUM_LINKS] == '0 &&
      cmd_tdata[NUM_LINKS-1:0] != '0);

  c_roi_accept_counted :
  cover property (@(posedge clk) disable iff (rst) roi_accept);

  c_roi_mask_empty :
  cover property (@(posedge clk) disable iff (rst) take_mask && cmd_tdata[NUM_LINKS-1:0] == '0);

  c_roi_mask_beyond_links :
  cover property (@(posedge clk) disable iff (rst) take_mask && cmd_tdata[63:NUM_LINKS] != '0);

  c_roi_mask_held_back :
  cover property (@(posedge clk) disable iff (rst) take_mask && 32'(mask_wait) >= MaskWaitLong);

  c_roi_disable_between_beats :
  cover property (@(posedge clk) disable iff (rst) take_mask && disabled_in_wait);

  c_roi_word_near_full :
  cover property (@(posedge clk) disable iff (rst)
      take_roi_word && in_flight == TrigCountW'(MAX_TRIG - 1));

  c_roi_word_held_through_drain :
  cover property (@(posedge clk) disable iff (rst) roi_pending && active && !run);

  // Expiry and admission
  c_expired :
  cover property (@(posedge clk) disable iff (rst) expired);

  c_expired_at_admission :
  cover property (@(posedge clk) disable iff (rst) admit_valid && admit_expired);

  c_admitted :
  cover property (@(posedge clk) disable iff (rst) admit_valid && !admit_expired);

  c_guard_hold :
  cover property (@(posedge clk) disable iff (rst) hold);

  c_pin_and_unpin :
  cover property (@(posedge clk) disable iff (rst) pin_valid && unpin_valid);

  // Unpins queued on fragment ends
  c_fragments_end_together :
  cover property (@(posedge clk) disable iff (rst) &frag_done);

  c_fragment_ends_during_unpin :
  cover property (@(posedge clk) disable iff (rst) frag_done != '0 && unpin_valid);

  // Both classes waiting for the matcher
  c_both_classes_ready :
  cover property (@(posedge clk) disable iff (rst) &trig_valid);

  c_trigger_waits_for_matcher :
  cover property (@(posedge clk) disable iff (rst) (trig_valid & ~trig_ready) != '0);

  // busy and the drain
  c_busy_triggers :
  cover property (@(posedge clk) disable iff (rst) busy && in_flight >= trig_busy_level);

  c_busy_cells :
  cover property (@(posedge clk) disable iff (rst) busy && used_cells >= buf_busy_level);

  c_busy_held :
  cover property (@(posedge clk) disable iff (rst) held);

  c_drain_with_triggers :
  cover property (@(posedge clk) disable iff (rst) active && !run && in_flight != '0);

endmodule

bind akt_trigger_unit akt_trigger_unit_cover #(
    .NUM_LINKS(NUM_LINKS),
    .MAX_TRIG (MAX_TRIG)
) u_cover (
    .clk            (clk),
    .rst            (rst),
    .cmd_tvalid     (cmd_tvalid),
    .cmd_tready     (cmd_tready),
    .cmd_tdata      (cmd_tdata),
    .roi_pending    (roi_pending),
    .run            (cfg.run),
    .active         (cfg.active),
    .trig_busy_level(cfg.trig_busy_level),
    .buf_busy_level (cfg.buf_busy_level),
    .used_cells     (quota.used_cells),
    .loaded         (xing.loaded),
    .admit_valid    (pins.admit_valid),
    .admit_expired  (pins.admit_expired),
    .pin_valid      (pins.inc_valid),
    .unpin_valid    (pins.dec_valid),
    .held           (pins.held),
    .hold           (pins.hold),
    .trig_valid     (trig.valid),
    .trig_ready     (trig.ready),
    .frag_done      (trig.frag_done),
    .accept         (stat.accept),
    .roi_accept     (stat.roi_accept),
    .expired        (stat.expired),
    .cmd_error      (stat.cmd_error),
    .cmd_unknown    (stat.cmd_unknown),
    .in_flight      (stat.in_flight),
    .busy           (stat.busy)
);
