// Cover points of the link ingress, on its ports and interfaces
module akt_link_ingress_cover
  import akt_pkg::*;
#(
    parameter int NUM_LINKS = 16
) (
    input logic clk,
    input logic rst,
    input logic datapath_rst,

    input logic                 xing_strobe,
    input logic                 xing_bc0,
    input logic [NUM_LINKS-1:0] link_valid,
    input logic [NUM_LINKS-1:0] link_header,
    input logic [NUM_LINKS-1:0] link_error,

    input logic                  run,
    input bcid_t                 orbit_len,
    input logic                  orbit_len_written,
    input logic  [  MarginW-1:0] late_margin,
    input logic  [NUM_LINKS-1:0] resync,

    input logic  loaded,
    input bcid_t bcid,
    input xing_t now,
    input xing_t horizon,

    input logic        [NUM_LINKS-1:0] lane_valid,
    input lane_entry_t [NUM_LINKS-1:0] lane_entry,

    input logic [NUM_LINKS-1:0] locked,
    input logic [NUM_LINKS-1:0] late_hit,
    input logic [NUM_LINKS-1:0] police_drop,
    input logic [NUM_LINKS-1:0] unlocked_drop,
    input logic [NUM_LINKS-1:0] error_event,
    input logic                 orbit_error
);

  localparam int CloseInfoW = $bits(close_info_t);

  logic  [NUM_LINKS-1:0] locked_last;
  logic  [NUM_LINKS-1:0] close_seen;
  logic  [NUM_LINKS-1:0] close_skip;
  logic  [NUM_LINKS-1:0] close_dropped;
  xing_t [NUM_LINKS-1:0] close_last;

  always_ff @(posedge clk) begin
    locked_last <= locked;
  end

  // Lane closes
  for (genvar lane = 0; lane < NUM_LINKS; lane++) begin : g_lane
    logic entry_close;
    // The masked flag has no cover point here
    /* verilator lint_off UNUSEDSIGNAL */
    close_info_t entry_info;
    /* verilator lint_on UNUSEDSIGNAL */

    assign entry_close = lane_valid[lane] && lane_entry[lane].kind == LANE_CLOSE;
    assign entry_info = close_info_t'(lane_entry[lane].data[CloseInfoW-1:0]);
    assign close_dropped[lane] = entry_close && entry_info.dropped != '0 && !entry_info.flags.error;
    assign close_skip[lane] = entry_close && !entry_info.run_flagged
        && close_seen[lane] && lane_entry[lane].xing != close_last[lane] + 1'b1
        && entry_info.flags == '0;

    always_ff @(posedge clk) begin
      if (datapath_rst) begin
        close_seen[lane] <= 1'b0;
      end else if (entry_close) begin
        close_seen[lane] <= 1'b1;
      end
      if (entry_close) begin
        close_last[lane] <= lane_entry[lane].xing;
      end
    end
  end

  // Crossing counter
  c_bc0_first_load :
  cover property (@(posedge clk) disable iff (rst) xing_strobe && xing_bc0 && !loaded);

  c_bc0_reload_while_disabled :
  cover property (@(posedge clk) disable iff (rst) xing_strobe && xing_bc0 && loaded && !run);

  c_bc0_misplaced :
  cover property (@(posedge clk) disable iff (rst) orbit_error);

  c_orbit_wrap :
  cover property (@(posedge clk) disable iff (rst)
      xing_strobe && loaded && run && bcid == orbit_len - 1'b1);

  c_orbit_len_write_unloads :
  cover property (@(posedge clk) disable iff (rst) orbit_len_written && loaded);

  c_orbit_below_256 :
  cover property (@(posedge clk) disable iff (rst) run && loaded && orbit_len < 12'd256);

  // Lock and unlock
  c_link_locks :
  cover property (@(posedge clk) disable iff (datapath_rst) (locked & ~locked_last) != '0);

  c_link_unlocks_running :
  cover property (@(posedge clk) disable iff (datapath_rst) run && (locked_last & ~locked) != '0);

  c_resync_locked_link :
  cover property (@(posedge clk) disable iff (datapath_rst) (resync & locked) != '0);

  c_link_error_word :
  cover property (@(posedge clk) disable iff (datapath_rst) error_event != '0);

  c_error_on_header :
  cover property (@(posedge clk) disable iff (datapath_rst)
      run && (link_valid & link_header & link_error & locked) != '0);

  c_unlocked_drop :
  cover property (@(posedge clk) disable iff (datapath_rst) unlocked_drop != '0);

  // Drops and late hits
  c_police_drop :
  cover property (@(posedge clk) disable iff (datapath_rst) police_drop != '0);

  c_late_hit :
  cover property (@(posedge clk) disable iff (datapath_rst) late_hit != '0);

  c_hit_with_strobe :
  cover property (@(posedge clk) disable iff (datapath_rst)
      run && xing_strobe && (link_valid & ~link_header & locked) != '0);

  // Closes

  c_close_skips_crossings :
  cover property (@(posedge clk) disable iff (datapath_rst) close_skip != '0);

  c_close_truncated_with_count :
  cover property (@(posedge clk) disable iff (datapath_rst) close_dropped != '0);

  // The horizon held by a silent or unlocked link
  c_horizon_at_margin :
  cover property (@(posedge clk) disable iff (datapath_rst)
      run && loaded && horizon == now - xing_t'(late_margin) && locked != '0);

endmodule

bind akt_link_ingress akt_link_ingress_cover #(
    .NUM_LINKS(NUM_LINKS)
) u_cover (
    .clk              (clk),
    .rst              (rst),
    .datapath_rst     (datapath_rst),
    .xing_strobe      (xing_strobe),
    .xing_bc0         (xing_bc0),
    .link_valid       (link_valid),
    .link_header      (link_header),
    .link_error       (link_error),
    .run              (cfg.run),
    .orbit_len        (cfg.orbit_len),
    .orbit_len_written(cfg.orbit_len_written),
    .late_margin      (cfg.late_margin),
    .resync           (cfg.resync),
    .loaded           (xing.loaded),
    .bcid             (xing.bcid),
    .now              (xing.now),
    .horizon          (xing.horizon),
    .lane_valid       (lanes.valid),
    .lane_entry       (lanes.entry),
    .locked           (stat.locked),
    .late_hit         (stat.late_hit),
    .police_drop      (stat.police_drop),
    .unlocked_drop    (stat.unlocked_drop),
    .error_event      (stat.link_error),
    .orbit_error      (stat.orbit_error)
);
