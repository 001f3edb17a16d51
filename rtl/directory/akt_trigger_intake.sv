// Command side of the trigger unit. Commands are decoded at the port, and
// the word of a region-of-interest accept is held with its age until its
// mask beat. Each accept then runs three stages that work out its window
// relative to the crossing count, and leaves stage 3 as one record for the
// expiry test and the slot of the trigger unit.
module akt_trigger_intake
  import akt_pkg::*;
#(
    parameter  int NUM_LINKS = 16,
    parameter  int MAX_TRIG  = 16,
    localparam int IndexW    = $clog2(MAX_TRIG)
) (
    input logic clk,
    input logic rst,
    input logic block_rst,
    akt_cfg_if.unit cfg,
    akt_xing_if.reader xing,
    input logic cmd_tvalid,
    output logic cmd_tready,
    input logic [63:0] cmd_tdata,
    input collect_lag_t lag,
    input logic [TrigCountW-1:0] in_flight,
    input logic [IndexW-1:0] free_slot,
    output logic take_accept,
    output logic take_mask,
    output logic take_unknown,
    output logic roi_pending,
    output logic cmd_error,
    output logic pipe_hold,
    output logic s3_valid,
    output logic [IndexW-1:0] s3_slot,
    output logic [TrigIdW-1:0] s3_id,
    output trig_class_e s3_class,
    output bcid_t s3_bcid,
    output logic s3_expired,
    output logic s3_error,
    output logic s3_roi,
    output logic [MaxLinks-1:0] s3_links,
    output xing_t s3_first,
    output xing_t s3_ahead,
    output orbit_t s3_orbit
);

  typedef logic [IndexW-1:0] index_t;

  // Command decode
  logic [3:0] opcode;
  logic take;
  logic take_word;
  logic take_roi_word;

  // rst is the data-path reset, a cycle behind block_rst. The port must be
  // shut in every cycle of the block reset, the first one included.
  assign cmd_tready = !block_rst && !rst && cfg.run && in_flight < TrigCountW'(MAX_TRIG);
  assign opcode = cmd_tdata[CmdOpcodeLsb+:4];
  assign take = cmd_tvalid && cmd_tready;
  assign take_word = take && !roi_pending;
  assign take_mask = take && roi_pending;
  assign take_roi_word = take_word && opcode == CMD_ROI_ACCEPT;
  assign take_accept = (take_word && opcode == CMD_ACCEPT) || take_mask;
  assign take_unknown = take_word && opcode != CMD_ACCEPT && opcode != CMD_ROI_ACCEPT;

  // Strobes while the command stream is held off, each judged with
  // cmd_tready of its own cycle. xing.strobe comes a cycle late, so shut_q
  // delays cmd_tready to match, and a transfer takes stall_next, which adds
  // the strobe of the cycle before. The test picks between compares with two
  // registered limits to keep the add off its path. Only block_rst clears the
  // count, so it runs on through a disable.
  logic shut_q;
  logic [BcidW-1:0] stall;
  logic [BcidW-1:0] stall_next;
  logic [BcidW-1:0] stall_limit;
  logic [BcidW-1:0] stall_limit_less;
  logic stall_limit_zero;
  logic stall_over;

  assign stall_next = !shut_q ? '0 : xing.strobe && stall != '1 ? stall + 1'b1 : stall;
  assign stall_over = stall_limit_zero ||
      (shut_q && (xing.strobe ? stall >= stall_limit_less : stall >= stall_limit));

  always_ff @(posedge clk) begin
    stall_limit <= cfg.orbit_len - BcidW'(cfg.latency);
    stall_limit_less <= cfg.orbit_len + ~BcidW'(cfg.latency);
    stall_limit_zero <= cfg.orbit_len == BcidW'(cfg.latency);
  end

  always_ff @(posedge clk) begin
    shut_q <= !block_rst && !cmd_tready;
    if (block_rst) begin
      stall <= '0;
    end else begin
      stall <= stall_next;
    end
  end

  // Command word of a region-of-interest accept, until its mask beat. Only
  // the block reset clears it, so the word survives the drain of a disable.
  logic [TrigIdW-1:0] hold_id;
  trig_class_e hold_class;
  bcid_t hold_bcid;

  always_ff @(posedge clk) begin
    if (block_rst) begin
      roi_pending <= 1'b0;
      hold_id <= '0;
      hold_class <= CLASS_PHYS;
      hold_bcid <= '0;
    end else if (take_roi_word) begin
      roi_pending <= 1'b1;
      hold_id <= cmd_tdata[TrigIdW-1:0];
      hold_class <= trig_class_e'(cmd_tdata[CmdClassBit]);
      hold_bcid <= cmd_tdata[CmdBcidLsb+:BcidW];
    end else if (take_mask) begin
      roi_pending <= 1'b0;
    end
  end

  // Age of the held word: the stall count at its transfer plus every strobe
  // up to the cycle before the mask beat, tested as the stall count is. It
  // is kept apart because a word held back by full slots clears the stall
  // count when it goes in. The stale bit marks a word kept through a
  // disable, where a BC0 or an ORBIT_LEN write can move every bcid.
  logic [BcidW-1:0] hold_stall;
  logic hold_stale;
  logic hold_over;

  assign hold_over = stall_limit_zero || hold_stale ||
      (xing.strobe ? hold_stall >= stall_limit_less : hold_stall >= stall_limit);

  always_ff @(posedge clk) begin
    if (block_rst) begin
      hold_stall <= '0;
      hold_stale <= 1'b0;
    end else if (take_roi_word) begin
      hold_stall <= stall_next;
      hold_stale <= 1'b0;
    end else if (roi_pending) begin
      if (xing.strobe && hold_stall != '1) begin
        hold_stall <= hold_stall + 1'b1;
      end
      if (!cfg.run) begin
        hold_stale <= 1'b1;
      end
    end
  end

  // Mask check of the beat on the port, used only at a mask beat's transfer
  localparam logic [MaxLinks-1:0] AllLinks = MaxLinks'((1 << NUM_LINKS) - 1);

  logic [NUM_LINKS-1:0] mask_links;
  logic mask_error;

  assign mask_links = cmd_tdata[NUM_LINKS-1:0];
  assign mask_error = |cmd_tdata[63:NUM_LINKS] || mask_links == '0;

  // Extension, stage 1: command and time base
  logic s1_valid;
  index_t s1_slot;
  logic [TrigIdW-1:0] s1_id;
  trig_class_e s1_class;
  bcid_t s1_bcid;
  logic s1_expired;
  logic s1_unloaded;
  logic s1_roi;
  logic [MaxLinks-1:0] s1_links;
  logic s1_mask_error;
  xing_t s1_now;
  bcid_t s1_bcid_now;
  orbit_t s1_orbit_now;

  always_ff @(posedge clk) begin
    if (rst) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= take_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (take_accept) begin
      s1_slot <= free_slot;
      s1_id <= roi_pending ? hold_id : cmd_tdata[TrigIdW-1:0];
      s1_class <= roi_pending ? hold_class : trig_class_e'(cmd_tdata[CmdClassBit]);
      s1_bcid <= roi_pending ? hold_bcid : cmd_tdata[CmdBcidLsb+:BcidW];
      s1_expired <= !xing.loaded || (roi_pending ? hold_over : stall_over);
      s1_unloaded <= !xing.loaded;
      s1_roi <= roi_pending;
      s1_links <= roi_pending ? MaxLinks'(mask_links) : AllLinks;
      s1_mask_error <= roi_pending && mask_error;
      s1_now <= xing.now;
      s1_bcid_now <= xing.bcid;
      s1_orbit_now <= xing.orbit;
    end
  end

  // Stage 2: distance back to the trigger crossing, modulo ORBIT_LEN. The
  // window's distance from g is taken from the collector's lag, which in this
  // cycle is NOW at the transfer less g right after it. At a lag of
  // CollectLagFar or more the trigger is expired, as the distances from g of
  // its window could pass 2^(XingW-1).
  logic s2_valid;
  index_t s2_slot;
  logic [TrigIdW-1:0] s2_id;
  trig_class_e s2_class;
  bcid_t s2_bcid;
  logic s2_expired;
  logic s2_unloaded;
  logic s2_bcid_error;
  logic s2_error;
  logic s2_roi;
  logic [MaxLinks-1:0] s2_links;
  logic s2_far;
  logic s2_wrapped;
  bcid_t s2_back;
  xing_t s2_now_first;
  xing_t s2_span;
  orbit_t s2_orbit_now;
  logic s1_wrapped;
  bcid_t s1_diff;

  assign s1_wrapped = s1_bcid > s1_bcid_now;
  assign s1_diff = s1_bcid_now - s1_bcid;

  always_ff @(posedge clk) begin
    if (rst) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_slot <= s1_slot;
      s2_id <= s1_id;
      s2_class <= s1_class;
      s2_bcid <= s1_bcid;
      s2_expired <= s1_expired;
      s2_unloaded <= s1_unloaded;
      s2_bcid_error <= s1_bcid >= cfg.orbit_len;
      s2_error <= s1_bcid >= cfg.orbit_len || s1_mask_error;
      s2_roi <= s1_roi;
      s2_links <= s1_links;
      s2_far <= !lag[CollectLagW-1] && lag >= CollectLagFar;
      s2_wrapped <= s1_wrapped;
      s2_back <= s1_wrapped ? s1_diff + cfg.orbit_len : s1_diff;
      s2_now_first <= s1_now - XingW'(cfg.offset);
      s2_span <= lag[XingW-1:0] - XingW'(cfg.offset);
      s2_orbit_now <= s1_orbit_now;
    end
  end

  // Stage 3: distance back to the window's first crossing, and from g
  always_ff @(posedge clk) begin
    if (rst) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_slot <= s2_slot;
      s3_id <= s2_id;
      s3_class <= s2_class;
      s3_bcid <= s2_bcid;
      s3_expired <= s2_expired || s2_error || s2_far;
      s3_error <= s2_error;
      s3_roi <= s2_roi;
      s3_links <= s2_links;
      s3_first <= s2_now_first - XingW'(s2_back);
      s3_ahead <= s2_span - XingW'(s2_back);
      s3_orbit <= s2_unloaded || s2_bcid_error ? '0 : s2_orbit_now - OrbitW'(s2_wrapped);
    end
  end

  // Live accepts of stages 1 and 2 hold the collector, and an erroneous
  // command found in stage 2 is counted at once
  assign pipe_hold = (s1_valid && !s1_expired) || (s2_valid && !s2_expired && !s2_error);
  assign cmd_error = s2_valid && s2_error;

endmodule
