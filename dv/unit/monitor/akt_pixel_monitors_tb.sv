// The pixel monitors of every link, with the crossing counter of the testbench
module akt_pixel_monitors_tb
  import akt_pkg::*;
#(
    parameter int NUM_LINKS = 4,
    localparam int EntryW = $bits(mask_entry_t)
) (
    input logic clk,
    input logic rst,
    input logic datapath_rst,

    // Crossing counter
    input logic strobe,
    input logic now_load,
    input logic [XingW-1:0] now_value,
    output logic [XingW-1:0] now,

    input logic [HotIntervalW-1:0] hot_interval,
    input logic [HotLevelW-1:0] hot_nominate,
    input logic [HotLevelW-1:0] hot_threshold,
    input logic [NUM_LINKS-1:0] mask_links,
    input logic [NUM_LINKS-1:0] auto_links,
    input logic [NUM_LINKS-1:0] restart,
    input logic [NUM_LINKS-1:0] hot_clear,
    input logic [NUM_LINKS-1:0] map_clear,

    input logic write_valid,
    input logic [LinkIdxW-1:0] write_link,
    input logic [MaskIdxW-1:0] write_entry,
    input logic write_set,
    input logic [PixelW-1:0] write_pixel,
    output logic write_done,
    output logic write_refused,

    input logic read_valid,
    input logic [1:0] read_kind,
    input logic [LinkIdxW-1:0] read_link,
    input logic [RegionW-1:0] read_index,
    output logic read_done,
    output logic [31:0] read_data,

    output logic [NUM_LINKS-1:0] mask_on,
    output logic [NUM_LINKS*MaskEntries*EntryW-1:0] entry,
    input logic [NUM_LINKS-1:0] masked,
    input logic [NUM_LINKS*MaskEntries-1:0] masked_entry,
    input logic [NUM_LINKS-1:0] tap_valid,
    input logic [NUM_LINKS*HitW-1:0] tap_data,
    input logic [NUM_LINKS-1:0] tap_held,

    output logic [NUM_LINKS*NumMonitorCounters-1:0] counter_step
);

  akt_mon_if #(.NUM_LINKS(NUM_LINKS)) mon ();
  akt_mask_if #(.NUM_LINKS(NUM_LINKS)) mask ();

  always_ff @(posedge clk) begin
    if (now_load) begin
      now <= now_value;
    end else if (strobe) begin
      now <= now + 1'b1;
    end
  end

  assign mon.hot_interval = hot_interval;
  assign mon.hot_nominate = hot_nominate;
  assign mon.hot_threshold = hot_threshold;
  assign mon.mask_links = mask_links;
  assign mon.auto_links = auto_links;
  assign mon.restart = restart;
  assign mon.hot_clear = hot_clear;
  assign mon.map_clear = map_clear;
  assign mon.write_valid = write_valid;
  assign mon.write_link = write_link;
  assign mon.write_entry = write_entry;
  assign mon.write_set = write_set;
  assign mon.write_pixel = write_pixel;
  assign write_done = mon.write_done;
  assign write_refused = mon.write_refused;
  assign mon.read_valid = read_valid;
  assign mon.read_kind = monitor_read_e'(read_kind);
  assign mon.read_link = read_link;
  assign mon.read_index = read_index;
  assign read_done = mon.read_done;
  assign read_data = mon.read_data;
  assign counter_step = mon.counter_step;

  assign mask_on = mask.mask_on;
  assign entry = mask.entry;
  assign mask.masked = masked;
  assign mask.masked_entry = masked_entry;
  assign mask.tap_valid = tap_valid;
  assign mask.tap_data = tap_data;
  assign mask.tap_held = tap_held;
  assign mask.now = now;

  akt_pixel_monitors #(
      .NUM_LINKS(NUM_LINKS)
  ) u_monitors (
      .clk         (clk),
      .rst         (rst),
      .datapath_rst(datapath_rst),
      .mon         (mon.monitor),
      .mask        (mask.monitor)
  );

endmodule
