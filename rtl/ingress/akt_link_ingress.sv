// Link ingress. The crossing counter keeps the time base, one lane per link
// tags its words with full crossing numbers and decides every close, and the
// close horizon tells the lanes and the queues which crossings are over.
// The counter runs on `rst` alone. The lanes and the horizon sit in reset
// while `datapath_rst` is high.
module akt_link_ingress
  import akt_pkg::*;
#(
    parameter int NUM_LINKS = 16
) (
    input logic clk,
    input logic rst,
    input logic datapath_rst,

    input logic xing_strobe,
    input logic xing_bc0,

    input logic [NUM_LINKS-1:0]       link_valid,
    input logic [NUM_LINKS-1:0]       link_header,
    input logic [NUM_LINKS-1:0]       link_error,
    input logic [NUM_LINKS-1:0][31:0] link_data,

    akt_cfg_if.unit     cfg,
    akt_xing_if.ingress xing,
    akt_lane_if.source  lanes,
    akt_stat_if.ingress stat,
    akt_mask_if.lane    mask
);

  // ORBIT_LEN changes only while the block is idle, so we register its last
  // bcid once here and keep the decrement off the extension paths.
  bcid_t orbit_last;

  always_ff @(posedge clk) begin
    if (rst) begin
      orbit_last <= '0;
    end else begin
      orbit_last <= cfg.orbit_len - 1'b1;
    end
  end

  // Time base
  logic now_step;
  logic loaded;
  bcid_t bcid;
  xing_t now;
  logic word_loaded;
  bcid_t word_bcid;
  xing_t word_now;
  logic [XingW-XingStepW-1:0] word_now_high_down;
  page_terms_t page_terms;
  wrap_terms_t wrap_terms;

  akt_crossing_counter u_counter (
      .clk               (clk),
      .rst               (rst),
      .xing_strobe       (xing_strobe),
      .xing_bc0          (xing_bc0),
      .run               (cfg.run),
      .orbit_last        (orbit_last),
      .orbit_len_written (cfg.orbit_len_written),
      .strobe            (now_step),
      .loaded            (loaded),
      .bcid              (bcid),
      .orbit             (xing.orbit),
      .now               (now),
      .orbit_error       (stat.orbit_error),
      .word_loaded       (word_loaded),
      .word_bcid         (word_bcid),
      .word_now          (word_now),
      .word_now_high_down(word_now_high_down),
      .page_terms        (page_terms),
      .wrap_terms        (wrap_terms)
  );

  // NOW of each word, in the cycle of its mask outcome and tap
  xing_t tap_now_check;
  xing_t tap_now;

  always_ff @(posedge clk) begin
    tap_now_check <= word_now;
    tap_now <= tap_now_check;
  end

  assign mask.now = tap_now;

  assign xing.strobe = now_step;
  assign xing.loaded = loaded;
  assign xing.bcid   = bcid;
  assign xing.now    = now;

  // Horizon
  xing_t horizon;
  xing_t horizon_last;
  horizon_terms_t horizon_terms;
  logic [NUM_LINKS-1:0] lane_locked;
  xing_t [NUM_LINKS-1:0] lane_xing;

  akt_close_horizon #(
      .NUM_LINKS(NUM_LINKS)
  ) u_horizon (
      .clk          (clk),
      .rst          (datapath_rst),
      .now          (now),
      .word_now     (word_now),
      .late_margin  (cfg.late_margin),
      .enable_xing  (cfg.enable_xing),
      .run          (cfg.run),
      .loaded       (loaded),
      .lane_locked  (lane_locked),
      .lane_xing    (lane_xing),
      .horizon      (horizon),
      .horizon_last (horizon_last),
      .horizon_terms(horizon_terms)
  );

  assign xing.horizon = horizon;
  assign stat.locked  = lane_locked;

  // Lanes
  for (genvar lane = 0; lane < NUM_LINKS; lane++) begin : g_lane
    akt_link_lane u_lane (
        .clk               (clk),
        .rst               (datapath_rst),
        .link_valid        (link_valid[lane]),
        .link_header       (link_header[lane]),
        .link_error        (link_error[lane]),
        .link_data         (link_data[lane]),
        .resync            (cfg.resync[lane]),
        .run               (cfg.run),
        .now_step          (now_step),
        .word_loaded       (word_loaded),
        .word_bcid         (word_bcid),
        .word_now_high     (word_now[XingW-1:XingStepW]),
        .word_now_high_down(word_now_high_down),
        .page_terms        (page_terms),
        .orbit_len         (cfg.orbit_len),
        .wrap_terms        (wrap_terms),
        .late_margin       (cfg.late_margin),
        .horizon           (horizon),
        .horizon_last      (horizon_last),
        .horizon_terms     (horizon_terms),
        .enable_xing       (cfg.enable_xing),
        .police_rate       (cfg.police_rate),
        .police_burst      (cfg.police_burst),
        .locked            (lane_locked[lane]),
        .open_xing         (lane_xing[lane]),
        .entry_valid       (lanes.valid[lane]),
        .entry             (lanes.entry[lane]),
        .late_hit          (stat.late_hit[lane]),
        .police_drop       (stat.police_drop[lane]),
        .unlocked_drop     (stat.unlocked_drop[lane]),
        .link_fault        (stat.link_error[lane]),
        .mask_on           (mask.mask_on[lane]),
        .mask_entry        (mask.entry[lane]),
        .masked            (mask.masked[lane]),
        .masked_entry      (mask.masked_entry[lane]),
        .tap_valid         (mask.tap_valid[lane]),
        .tap_data          (mask.tap_data[lane]),
        .tap_held          (mask.tap_held[lane])
    );
  end

endmodule
