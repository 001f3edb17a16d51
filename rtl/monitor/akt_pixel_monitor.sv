// Pixel monitor of one link. The mask table goes to the lane, which reports
// each masked hit and taps every other hit of a locked link. The taps feed
// the occupancy map, and the map's nominations feed the hot-pixel candidates,
// whose confirmed pixels come back into the table as automatic entries.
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

    input  logic                  write_valid,
    input  logic   [MaskIdxW-1:0] write_entry,
    input  logic                  write_set,
    input  pixel_t                write_pixel,
    output logic                  write_done,
    output logic                  write_refused,

    input  logic                        read_valid,
    input  monitor_read_e               read_kind,
    input  logic          [RegionW-1:0] read_index,
    output logic                        read_done,
    output logic          [       31:0] read_data,

    output logic                          mask_on,
    output mask_entry_t [MaskEntries-1:0] entry,
    input  logic                          masked,
    input  logic        [MaskEntries-1:0] masked_entry,
    input  logic                          tap_valid,
    input  hit_word_t                     tap_data,
    input  logic                          tap_held,
    input  xing_t                         now,

    output logic [NumMonitorCounters-1:0] counter_step
);

  localparam int EndW = XingW < HotIntervalMax + 2 ? XingW : HotIntervalMax + 2;

  // The register block presents a change in the cycle B in which the lane
  // first compares against it, but the lane taps that word three cycles
  // later. We hold the tap-side view of the settings and the map clear back
  // by three cycles (two for the clear, which acts at the end of its cycle),
  // so a tap sees the change exactly from the words of B on. The restart
  // waits for the nominations as well, which come two cycles after the tap,
  // so it frees the candidates at the end of B + 5, between the nomination
  // of the word of B - 1 and that of the word of B.
  localparam int TapLag = 3;
  localparam int RestartLag = 5;

  logic [    TapLag-1:0][HotIntervalW-1:0] hot_interval_q;
  logic [    TapLag-1:0][   HotLevelW-1:0] hot_nominate_q;
  logic [    TapLag-1:0][   HotLevelW-1:0] hot_threshold_q;
  logic [    TapLag-1:0]                   auto_link_q;
  logic [RestartLag-1:0]                   restart_q;
  logic [    TapLag-2:0]                   map_clear_q;

  always_ff @(posedge clk) begin
    hot_interval_q <= {hot_interval_q[TapLag-2:0], hot_interval};
    hot_nominate_q <= {hot_nominate_q[TapLag-2:0], hot_nominate};
    hot_threshold_q <= {hot_threshold_q[TapLag-2:0], hot_threshold};
    auto_link_q <= {auto_link_q[TapLag-2:0], auto_link};
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      restart_q   <= '0;
      map_clear_q <= '0;
    end else begin
      restart_q   <= {restart_q[RestartLag-2:0], restart};
      map_clear_q <= {map_clear_q[TapLag-3:0], map_clear};
    end
  end

  logic [HotIntervalW-1:0] tap_hot_interval;
  logic [   HotLevelW-1:0] tap_hot_nominate;
  logic [   HotLevelW-1:0] tap_hot_threshold;
  logic                    tap_auto_link;
  logic                    tap_restart;
  logic                    tap_map_clear;

  assign tap_hot_interval = hot_interval_q[TapLag-1];
  assign tap_hot_nominate = hot_nominate_q[TapLag-1];
  assign tap_hot_threshold = hot_threshold_q[TapLag-1];
  assign tap_auto_link = auto_link_q[TapLag-1];
  assign tap_restart = restart_q[RestartLag-1];
  assign tap_map_clear = map_clear_q[TapLag-2];

  // Mask table
  logic                                     insert_valid;
  pixel_t                                   insert_pixel;
  logic   [MaskEntries-1:0][MaskCountW-1:0] entry_count;
  logic                                     masked_hit;
  logic                                     hot_masked;
  logic                                     mask_full;

  akt_pixel_mask u_mask (
      .clk(clk),
      .rst(rst),
      .mask_link(mask_link),
      .hot_clear(hot_clear),
      .write_valid(write_valid),
      .write_entry(write_entry),
      .write_set(write_set),
      .write_pixel(write_pixel),
      .write_done(write_done),
      .write_refused(write_refused),
      .insert_valid(insert_valid),
      .insert_pixel(insert_pixel),
      .masked(masked),
      .masked_entry(masked_entry),
      .mask_on(mask_on),
      .entry(entry),
      .entry_count(entry_count),
      .masked_hit(masked_hit),
      .hot_masked(hot_masked),
      .mask_full(mask_full)
  );

  // Occupancy map. Only the pixel bits of a tapped hit are used.
  /* verilator lint_off UNUSEDSIGNAL */
  hit_word_t tap_word;
  /* verilator lint_on UNUSEDSIGNAL */
  pixel_t tap_pixel;
  logic map_read;
  logic map_read_done;
  logic [MapCountW-1:0] map_read_count;
  logic hit_valid;
  pixel_t hit_pixel;
  logic hit_nominate;
  logic missed;

  assign tap_word  = tap_data;
  assign tap_pixel = tap_word[HitW-1:PixelLsb];
  assign map_read  = read_valid && read_kind == MON_READ_MAP;

  akt_pixel_map u_map (
      .clk(clk),
      .rst(rst),
      .hot_interval(tap_hot_interval),
      .hot_nominate(tap_hot_nominate),
      .map_clear(tap_map_clear),
      .tap_valid(tap_valid),
      .tap_pixel(tap_pixel),
      .now(now),
      .read_valid(map_read),
      .read_region(read_index),
      .read_done(map_read_done),
      .read_count(map_read_count),
      .hit_valid(hit_valid),
      .hit_pixel(hit_pixel),
      .hit_nominate(hit_nominate),
      .missed(missed)
  );

  // Hot-pixel candidates. Their entries are read by the checker alone.
  logic                                            nominated;
  logic                                            nomination_lost;
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [HotCandidates-1:0]                      candidate_valid;
  pixel_t [HotCandidates-1:0]                      candidate_pixel;
  logic   [HotCandidates-1:0][CandidateCountW-1:0] candidate_count;
  logic   [HotCandidates-1:0][           EndW-1:0] candidate_end;
  /* verilator lint_on UNUSEDSIGNAL */

  akt_pixel_candidates u_candidates (
      .clk(clk),
      .rst(rst),
      .datapath_rst(datapath_rst),
      .hot_interval(tap_hot_interval),
      .hot_threshold(tap_hot_threshold),
      .auto_link(tap_auto_link),
      .restart(tap_restart),
      .now(now),
      .tap_held(tap_held),
      .hit_valid(hit_valid),
      .hit_pixel(hit_pixel),
      .hit_nominate(hit_nominate),
      .entry(entry),
      .insert_valid(insert_valid),
      .insert_pixel(insert_pixel),
      .nominated(nominated),
      .nomination_lost(nomination_lost),
      .candidate_valid(candidate_valid),
      .candidate_pixel(candidate_pixel),
      .candidate_count(candidate_count),
      .candidate_end(candidate_end)
  );

  // Table reads answer in the next cycle, map reads when the map does
  logic table_read_done;
  logic [31:0] table_read_data;
  logic [MaskIdxW-1:0] read_slot;
  mask_entry_t read_entry;

  assign read_slot  = read_index[MaskIdxW-1:0];
  assign read_entry = entry[read_slot];

  always_ff @(posedge clk) begin
    if (rst) begin
      table_read_done <= 1'b0;
    end else begin
      table_read_done <= read_valid && read_kind != MON_READ_MAP;
    end
  end

  always_ff @(posedge clk) begin
    if (read_kind == MON_READ_MASK_COUNT) begin
      table_read_data <= 32'(entry_count[read_slot]);
    end else begin
      table_read_data <= {
        read_entry.valid, read_entry.automatic_entry, {(30 - PixelW) {1'b0}}, read_entry.pixel
      };
    end
  end

  assign read_done = table_read_done || map_read_done;
  assign read_data = map_read_done ? map_read_count : table_read_data;

  // Counter steps
  logic missed_step;

  always_ff @(posedge clk) begin
    if (rst) begin
      missed_step <= 1'b0;
    end else begin
      missed_step <= missed;
    end
  end

  always_comb begin
    counter_step = '0;
    counter_step[MON_CNT_MASKED_HITS] = masked_hit;
    counter_step[MON_CNT_NOMINATIONS] = nominated;
    counter_step[MON_CNT_NOMINATIONS_LOST] = nomination_lost;
    counter_step[MON_CNT_HOT_MASKED] = hot_masked;
    counter_step[MON_CNT_MASK_FULL] = mask_full;
    counter_step[MON_CNT_MAP_MISSED] = missed_step;
  end

endmodule
