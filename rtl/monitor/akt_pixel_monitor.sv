// Pixel monitor of one link: its mask table, occupancy map and hot-pixel
// candidates.
module akt_pixel_monitor
  import akt_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic datapath_rst,

    input logic [HotIntervalW-1:0] hot_interval,
    input logic [   HotLevelW-1:0] hot_nominate,
    input logic [   HotLevelW-1:0] hot_threshold,
    input logic                    mask_link,
    input logic                    auto_link,
    input logic                    restart,
    input logic                    hot_clear,
    input logic                    map_clear,

    input  logic                write_valid,
    input  logic [MaskIdxW-1:0] write_entry,
    input  logic                write_set,
    input  pixel_t              write_pixel,
    output logic                write_done,
    output logic                write_refused,

    input  logic               read_valid,
    input  monitor_read_e      read_kind,
    input  logic [RegionW-1:0] read_index,
    output logic               read_done,
    output logic [       31:0] read_data,

    output logic                          mask_on,
    output mask_entry_t [MaskEntries-1:0] entry,
    input  logic                          masked,
    input  logic        [MaskEntries-1:0] masked_entry,
    input  logic                          tap_valid,
    input  hit_word_t                     tap_data,
    input  xing_t                         now,

    output logic [NumMonitorCounters-1:0] counter_step
);

endmodule
