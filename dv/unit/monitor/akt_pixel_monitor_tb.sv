// One pixel monitor with the crossing counter and counter-step totals of the testbench
module akt_pixel_monitor_tb
  import akt_pkg::*;
#(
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
    input logic mask_link,
    input logic auto_link,
    input logic restart,
    input logic hot_clear,
    input logic map_clear,

    input logic write_valid,
    input logic [MaskIdxW-1:0] write_entry,
    input logic write_set,
    input logic [PixelW-1:0] write_pixel,
    output logic write_done,
    output logic write_refused,

    input logic read_valid,
    input logic [1:0] read_kind,
    input logic [RegionW-1:0] read_index,
    output logic read_done,
    output logic [31:0] read_data,

    output logic mask_on,
    output logic [MaskEntries*EntryW-1:0] entry,
    input logic masked,
    input logic [MaskEntries-1:0] masked_entry,
    input logic tap_valid,
    input logic [HitW-1:0] tap_data,
    input logic tap_held,

    output logic [NumMonitorCounters-1:0] counter_step,
    output logic [NumMonitorCounters*32-1:0] step_total
);

  mask_entry_t [MaskEntries-1:0] entry_struct;

  assign entry = entry_struct;

  // NOW steps by one at a strobe, as the crossing counter does
  always_ff @(posedge clk) begin
    if (now_load) begin
      now <= now_value;
    end else if (strobe) begin
      now <= now + 1'b1;
    end
  end

  // Totals let a long constant stretch run without a check every cycle
  for (genvar k = 0; k < NumMonitorCounters; k++) begin : g_total
    always_ff @(posedge clk) begin
      if (rst) begin
        step_total[k*32+:32] <= '0;
      end else if (counter_step[k]) begin
        step_total[k*32+:32] <= step_total[k*32+:32] + 1'b1;
      end
    end
  end

  akt_pixel_monitor u_monitor (
      .clk          (clk),
      .rst          (rst),
      .datapath_rst (datapath_rst),
      .hot_interval (hot_interval),
      .hot_nominate (hot_nominate),
      .hot_threshold(hot_threshold),
      .mask_link    (mask_link),
      .auto_link    (auto_link),
      .restart      (restart),
      .hot_clear    (hot_clear),
      .map_clear    (map_clear),
      .write_valid  (write_valid),
      .write_entry  (write_entry),
      .write_set    (write_set),
      .write_pixel  (write_pixel),
      .write_done   (write_done),
      .write_refused(write_refused),
      .read_valid   (read_valid),
      .read_kind    (monitor_read_e'(read_kind)),
      .read_index   (read_index),
      .read_done    (read_done),
      .read_data    (read_data),
      .mask_on      (mask_on),
      .entry        (entry_struct),
      .masked       (masked),
      .masked_entry (masked_entry),
      .tap_valid    (tap_valid),
      .tap_data     (tap_data),
      .tap_held     (tap_held),
      .now          (now),
      .counter_step (counter_step)
  );

endmodule
