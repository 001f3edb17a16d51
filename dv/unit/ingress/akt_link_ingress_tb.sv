// Link ingress with flat ports for the unit testbench
module akt_link_ingress_tb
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

    // Configuration
    input logic                     cfg_run,
    input logic                     cfg_active,
    input xing_t                    cfg_enable_xing,
    input bcid_t                    cfg_orbit_len,
    input logic                     cfg_orbit_len_written,
    input logic  [     MarginW-1:0] cfg_late_margin,
    input logic  [ PoliceRateW-1:0] cfg_police_rate,
    input logic  [PoliceBurstW-1:0] cfg_police_burst,
    input logic  [   NUM_LINKS-1:0] cfg_resync,

    // Frontiers from other units
    input xing_t xing_sealed,
    input xing_t xing_collect,

    // Mask tables, entries packed as mask_entry_t
    input logic [NUM_LINKS-1:0] mask_on,
    input logic [NUM_LINKS-1:0][MaskEntries-1:0][$bits(mask_entry_t)-1:0] mask_entry,

    // Mask outcome and map tap
    output logic [NUM_LINKS-1:0] masked,
    output logic [NUM_LINKS-1:0][MaskEntries-1:0] masked_entry,
    output logic [NUM_LINKS-1:0] tap_valid,
    output logic [NUM_LINKS-1:0][31:0] tap_data,
    output logic [NUM_LINKS-1:0] tap_held,
    output xing_t mask_now,

    // Time base
    output logic   xing_strobe_out,
    output logic   xing_loaded,
    output bcid_t  xing_bcid,
    output orbit_t xing_orbit,
    output xing_t  xing_now,
    output xing_t  xing_horizon,

    // Lane streams, entries packed as lane_entry_t
    output logic [NUM_LINKS-1:0]                          lane_valid,
    output logic [NUM_LINKS-1:0][$bits(lane_entry_t)-1:0] lane_entry,

    // Events
    output logic [NUM_LINKS-1:0] stat_late_hit,
    output logic [NUM_LINKS-1:0] stat_police_drop,
    output logic [NUM_LINKS-1:0] stat_unlocked_drop,
    output logic [NUM_LINKS-1:0] stat_link_error,
    output logic [NUM_LINKS-1:0] stat_locked,
    output logic                 stat_orbit_error
);

  akt_cfg_if #(.NUM_LINKS(NUM_LINKS)) cfg ();
  akt_xing_if xing ();
  akt_lane_if #(.NUM_LINKS(NUM_LINKS)) lanes ();
  akt_stat_if #(.NUM_LINKS(NUM_LINKS)) stat ();
  akt_mask_if #(.NUM_LINKS(NUM_LINKS)) mask_bus ();

  assign mask_bus.mask_on = mask_on;

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_mask
    for (genvar index = 0; index < MaskEntries; index++) begin : g_entry
      assign mask_bus.entry[link][index] = mask_entry_t'(mask_entry[link][index]);
    end
  end

  assign masked = mask_bus.masked;
  assign masked_entry = mask_bus.masked_entry;
  assign tap_valid = mask_bus.tap_valid;
  assign tap_data = mask_bus.tap_data;
  assign tap_held = mask_bus.tap_held;
  assign mask_now = mask_bus.now;

  // Configuration the ingress reads
  assign cfg.run = cfg_run;
  assign cfg.active = cfg_active;
  assign cfg.enable_xing = cfg_enable_xing;
  assign cfg.orbit_len = cfg_orbit_len;
  assign cfg.orbit_len_written = cfg_orbit_len_written;
  assign cfg.late_margin = cfg_late_margin;
  assign cfg.police_rate = cfg_police_rate;
  assign cfg.police_burst = cfg_police_burst;
  assign cfg.resync = cfg_resync;
  assign cfg.cluster_enable = '0;

  // Configuration of other units, held at reset values
  assign cfg.latency = LatencyW'(LatencyReset);
  assign cfg.window = WindowW'(WindowReset);
  assign cfg.offset = OffsetW'(OffsetReset);
  assign cfg.spy_weight = WeightW'(SpyWeightReset);
  assign cfg.trig_busy_level = '0;
  assign cfg.buf_busy_level = '0;
  assign cfg.link_reserve = '0;
  assign cfg.link_cap = '0;

  assign xing.sealed = xing_sealed;
  assign xing.collect = xing_collect;

  akt_link_ingress #(
      .NUM_LINKS(NUM_LINKS)
  ) dut (
      .clk         (clk),
      .rst         (rst),
      .datapath_rst(datapath_rst),
      .xing_strobe (xing_strobe),
      .xing_bc0    (xing_bc0),
      .link_valid  (link_valid),
      .link_header (link_header),
      .link_error  (link_error),
      .link_data   (link_data),
      .cfg         (cfg),
      .xing        (xing),
      .lanes       (lanes),
      .stat        (stat),
      .mask        (mask_bus)
  );

  assign xing_strobe_out = xing.strobe;
  assign xing_loaded = xing.loaded;
  assign xing_bcid = xing.bcid;
  assign xing_orbit = xing.orbit;
  assign xing_now = xing.now;
  assign xing_horizon = xing.horizon;

  assign lane_valid = lanes.valid;
  assign lane_entry = lanes.entry;

  assign stat_late_hit = stat.late_hit;
  assign stat_police_drop = stat.police_drop;
  assign stat_unlocked_drop = stat.unlocked_drop;
  assign stat_link_error = stat.link_error;
  assign stat_locked = stat.locked;
  assign stat_orbit_error = stat.orbit_error;

  // Signals of other units that the ingress leaves alone
  assign stat.overflow_drop = '0;
  assign stat.stored = '0;
  assign stat.stored_link = '0;
  assign stat.quota_drop = '0;
  assign stat.quota_drop_link = '0;
  assign stat.accept = 1'b0;
  assign stat.expired = 1'b0;
  assign stat.cmd_error = 1'b0;
  assign stat.cmd_unknown = 1'b0;
  assign stat.in_flight = '0;
  assign stat.busy = 1'b0;
  assign stat.fragment = '0;
  assign stat.port_idle = '0;

endmodule
