// Pixel monitor invariants
module akt_pixel_monitor_checker
  import akt_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic datapath_rst,

    input logic                 write_valid,
    input logic                 write_done,
    input logic                 write_refused,
    input logic                 read_valid,
    input monitor_read_e        read_kind,
    input logic                 read_done,
    input logic          [31:0] read_data,

    input logic                          mask_on,
    input mask_entry_t [MaskEntries-1:0] entry,
    input logic                          masked,
    input logic        [MaskEntries-1:0] masked_entry,
    input logic                          tap_valid,
    input pixel_t                        tap_pixel,
    input logic                          map_clear,

    input logic   [HotCandidates-1:0] candidate_valid,
    input pixel_t [HotCandidates-1:0] candidate_pixel,

    input logic [NumMonitorCounters-1:0] counter_step,

    input logic                    port_read,
    input region_t                 port_region,
    input logic                    missed,
    input logic                    ram_write,
    input region_t                 ram_write_region,
    input logic    [MapCountW-1:0] ram_write_count,
    input logic                    map_read_done,
    input logic    [MapCountW-1:0] map_read_count
);

  localparam int ReadLatencyMax = MapReadWait + 3;
  localparam int AgeW = 6;

  default clocking @(posedge clk);
  endclocking

  // Uniqueness of the table and of the candidates
  logic mask_unique;
  logic candidates_unique;
  logic free_clear;

  always_comb begin
    mask_unique = 1'b1;
    free_clear  = 1'b1;
    for (int i = 0; i < MaskEntries; i++) begin
      for (int j = i + 1; j < MaskEntries; j++) begin
        if (entry[i].valid && entry[j].valid && entry[i].pixel == entry[j].pixel) begin
          mask_unique = 1'b0;
        end
      end
      free_clear = free_clear && (entry[i].valid || entry[i] == '0);
    end
    candidates_unique = 1'b1;
    for (int i = 0; i < HotCandidates; i++) begin
      for (int j = i + 1; j < HotCandidates; j++) begin
        if (candidate_valid[i] && candidate_valid[j] && candidate_pixel[i] == candidate_pixel[j]) begin
          candidates_unique = 1'b0;
        end
      end
    end
  end

  a_mask_unique :
  assert property (disable iff (rst) mask_unique);

  a_candidates_unique :
  assert property (disable iff (rst) candidates_unique);

  // A free entry holds no pixel, so a read of it gives zero
  a_free_entry_clear :
  assert property (disable iff (rst) free_clear);

  // Write handshake: one answer, in the cycle after the request
  a_write_spaced :
  assert property (disable iff (rst) write_valid |=> !write_valid);

  a_write_answer :
  assert property (disable iff (rst) !rst && write_valid |=> write_done != write_refused);

  a_write_answer_asked :
  assert property (disable iff (rst) write_done || write_refused |-> $past(write_valid));

  // Reads: one at a time, each answered once within its bound
  logic read_open;
  logic [AgeW-1:0] read_age;

  always_ff @(posedge clk) begin
    if (rst) begin
      read_open <= 1'b0;
      read_age  <= '0;
    end else if (read_valid) begin
      read_open <= 1'b1;
      read_age  <= '0;
    end else if (read_done) begin
      read_open <= 1'b0;
    end else if (read_open) begin
      read_age <= read_age + 1'b1;
    end
  end

  a_read_one_at_a_time :
  assert property (disable iff (rst) read_valid |-> !read_open || read_done);

  a_read_answer_asked :
  assert property (disable iff (rst) read_done |-> read_open);

  a_read_bound :
  assert property (disable iff (rst) read_open |-> int'(read_age) < ReadLatencyMax);

  a_table_read_next :
  assert property (disable iff (rst) !rst && read_valid && read_kind != MON_READ_MAP |=> read_done);

  a_read_known :
  assert property (disable iff (rst) read_done |-> !$isunknown(read_data));

  // Lane side. The lane's entry register has no reset, while masked is low
  // all through the lane's reset. The entry keeps its last compare in the
  // cycle datapath_rst rises and takes one more at that edge, so we leave
  // just that cycle and the next unchecked.
  logic [1:0] datapath_rst_last;
  logic entry_stale;

  always_ff @(posedge clk) begin
    datapath_rst_last <= {datapath_rst_last[0], datapath_rst};
  end

  assign entry_stale = (datapath_rst || datapath_rst_last[0]) && !datapath_rst_last[1];

  a_masked_one_entry :
  assert property (disable iff (rst) !entry_stale |-> masked ? $onehot(
      masked_entry
  ) : masked_entry == '0);

  a_masked_or_tapped :
  assert property (disable iff (rst) !(masked && tap_valid));

  a_known_outputs :
  assert property (disable iff (rst) !$isunknown(
      {write_done, write_refused, read_done, counter_step, mask_on}
  ));

  a_table_known :
  assert property (disable iff (rst) !$isunknown(entry));

  a_missed_forced :
  assert property (disable iff (rst) missed |-> port_read && tap_valid);

  // Conservation for one region, the region of the first tap after reset.
  // Hits tapped since the last clear less those missed must equal the count
  // that each write of the row carries, and that a read of it returns. The
  // hit written in a cycle was tapped two cycles before.
  logic tracking;
  region_t tracked;
  region_t tap_region;
  logic tap_tracked;
  logic [MapCountW-1:0] tapped;
  logic [MapCountW-1:0] lost;
  logic [MapCountW-1:0] tapped_last;
  logic [MapCountW-1:0] lost_last;
  logic read_tracked;
  logic [1:0] read_expect_valid;
  logic [1:0][MapCountW-1:0] read_expect;
  logic write_right;
  logic read_right;

  assign tap_region   = pixel_region(tap_pixel);
  assign tap_tracked  = tap_valid && (!tracking || tap_region == tracked);
  assign read_tracked = tracking && port_read && port_region == tracked;

  always_ff @(posedge clk) begin
    if (rst) begin
      tracking <= 1'b0;
      tapped <= '0;
      lost <= '0;
      read_expect_valid <= '0;
    end else begin
      if (!tracking && tap_valid) begin
        tracking <= 1'b1;
        tracked  <= tap_region;
      end
      if (map_clear) begin
        tapped <= '0;
        lost   <= '0;
      end else if (tap_tracked) begin
        tapped <= tapped + 1'b1;
        lost   <= lost + MapCountW'(missed);
      end
      read_expect_valid <= {read_expect_valid[0], read_tracked};
    end
    tapped_last <= tapped;
    lost_last <= lost;
    read_expect[0] <= map_clear ? '0 : tapped - lost;
    read_expect[1] <= read_expect[0];
  end

  assign write_right = !(tracking && ram_write && ram_write_region == tracked) ||
      &tapped_last || {1'b0, ram_write_count} + {1'b0, lost_last} == {1'b0, tapped_last};
  assign read_right = !(read_expect_valid[1] && map_read_done) ||
      &tapped_last || map_read_count == read_expect[1];

  a_map_write_conserved :
  assert property (disable iff (rst) write_right);

  a_map_read_conserved :
  assert property (disable iff (rst) read_right);

endmodule

bind akt_pixel_monitor akt_pixel_monitor_checker u_checker (
    .clk(clk),
    .rst(rst),
    .datapath_rst(datapath_rst),
    .write_valid(write_valid),
    .write_done(write_done),
    .write_refused(write_refused),
    .read_valid(read_valid),
    .read_kind(read_kind),
    .read_done(read_done),
    .read_data(read_data),
    .mask_on(mask_on),
    .entry(entry),
    .masked(masked),
    .masked_entry(masked_entry),
    .tap_valid(tap_valid),
    .tap_pixel(tap_pixel),
    .map_clear(tap_map_clear),
    .candidate_valid(candidate_valid),
    .candidate_pixel(candidate_pixel),
    .counter_step(counter_step),
    .port_read(u_map.port_read),
    .port_region(u_map.port_region),
    .missed(missed),
    .ram_write(u_map.c_count && !tap_map_clear),
    .ram_write_region(u_map.c_region),
    .ram_write_count(u_map.c_row.count),
    .map_read_done(map_read_done),
    .map_read_count(map_read_count)
);
