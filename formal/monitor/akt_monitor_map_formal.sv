// Proof harness of one monitor's occupancy map
module akt_monitor_map_formal
  import akt_pkg::*;
#(
    parameter int READ_WAIT = MapReadWait
) (
    input logic clk,
    input logic rst,

    input logic [HotIntervalW-1:0] hot_interval,
    input logic [   HotLevelW-1:0] hot_nominate,
    input logic                    map_clear,

    input logic   tap_valid,
    input pixel_t tap_pixel,
    input xing_t  now,

    input logic    read_valid,
    input region_t read_region,

    input region_t tracked
);

  logic                   read_done;
  logic   [MapCountW-1:0] read_count;
  logic                   hit_valid;
  pixel_t                 hit_pixel;
  logic                   hit_nominate;
  logic                   missed;

  akt_pixel_map #(
      .READ_WAIT(READ_WAIT)
  ) u_map (
      .clk(clk),
      .rst(rst),
      .hot_interval(hot_interval),
      .hot_nominate(hot_nominate),
      .map_clear(map_clear),
      .tap_valid(tap_valid),
      .tap_pixel(tap_pixel),
      .now(now),
      .read_valid(read_valid),
      .read_region(read_region),
      .read_done(read_done),
      .read_count(read_count),
      .hit_valid(hit_valid),
      .hit_pixel(hit_pixel),
      .hit_nominate(hit_nominate),
      .missed(missed)
  );

  // The run opens with a reset, and a reset can come at any time after it
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // One read at a time, the tracked region held for the run, and taps,
  // regions, clears and NOW otherwise free
  logic read_open;
  region_t tracked_first;

  always_ff @(posedge clk) begin
    if (rst) begin
      read_open <= 1'b0;
    end else if (read_valid) begin
      read_open <= 1'b1;
    end else if (read_done) begin
      read_open <= 1'b0;
    end
    tracked_first <= tracked;
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end else begin
      assume (tracked == tracked_first);
    end
    assume (!(read_valid && read_open && !read_done));
    assume (hot_nominate != '0);
  end

  // Conservation for the tracked region. The hits tapped since the last
  // clear less those missed, up to the cycle before, are in tapped - lost.
  // Each write of the region's row carries them up to its own hit, which is
  // all but the hit in the add stage, and each read returns them up to the
  // cycle in which it took the port.
  logic tap_tracked;
  logic b_tracked;
  logic c_tracked;
  logic [MapCountW-1:0] tapped;
  logic [MapCountW-1:0] lost;
  logic [MapCountW-1:0] counted;
  logic [1:0] read_expect_valid;
  logic [1:0][MapCountW-1:0] read_expect;
  logic write_right;
  logic read_right;

  assign tap_tracked = tap_valid && pixel_region(tap_pixel) == tracked;
  assign b_tracked = u_map.b_count && u_map.b_region == tracked;
  assign c_tracked = u_map.c_count && u_map.c_region == tracked;
  assign counted = tapped - lost;

  always_ff @(posedge clk) begin
    if (rst) begin
      tapped <= '0;
      lost <= '0;
      read_expect_valid <= '0;
    end else begin
      if (map_clear) begin
        tapped <= '0;
        lost   <= '0;
      end else if (tap_tracked) begin
        tapped <= tapped + 1'b1;
        lost   <= lost + MapCountW'(missed);
      end
      read_expect_valid <= {read_expect_valid[0], u_map.port_read && u_map.port_region == tracked};
    end
    read_expect[0] <= map_clear ? '0 : counted;
    read_expect[1] <= read_expect[0];
  end

  // Saturation is left out: the count stays below 2^32 - 2 hits
  always_comb begin
    assume (tapped < '1 - 1'b1);
  end

  assign write_right = !c_tracked || u_map.c_row.count == counted - MapCountW'(b_tracked);
  assign read_right  = !(read_expect_valid[1] && read_done) || read_count == read_expect[1];

  // Row written to the register file a cycle before
  logic d_written;

  assign d_written = u_map.d_forward && u_map.b_fresh;

`ifdef LEMMAS
  // Lemmas of the pipeline: the register file's row (zero while its valid bit
  // is clear) holds every counted hit not in the add or write stage, the row
  // written a cycle before is the register file's row, the registered region
  // compares match the regions, and a hit or read in the add stage read the
  // valid bit and the row that still stand unless the last write changed
  // them
  region_t d_region;
  map_row_t stored;
  logic stored_right;
  logic last_write_right;
  logic near_right;
  logic b_source_right;
  logic read_expect_right;
  logic b_reads;

  always_ff @(posedge clk) begin
    d_region <= u_map.c_region;
  end

  assign stored = u_map.u_rows.g_tiles.g_tile[0].u_macro.mem[tracked];
  assign stored_right = (u_map.row_valid[tracked] ? stored.count : '0) ==
      counted - MapCountW'(b_tracked) - MapCountW'(c_tracked);
  assign last_write_right = !(d_written && d_region == tracked) ||
      (u_map.row_valid[tracked] && u_map.d_row == stored);
  assign near_right = u_map.b_near_c == (u_map.b_region == u_map.c_region) &&
      u_map.b_near_d == (u_map.b_region == d_region);
  assign b_reads = (b_tracked || (u_map.b_read && u_map.b_fresh && u_map.b_region == tracked)) &&
      !(u_map.b_near_d && d_written);
  assign b_source_right = !b_reads || (u_map.b_row_valid == u_map.row_valid[tracked] &&
      (!u_map.b_row_valid || u_map.ram_row == stored));
  assign read_expect_right = read_expect_valid[0] == (u_map.b_read && u_map.b_region == tracked) &&
      (!read_expect_valid[0] || read_expect[0] == counted) &&
      (!read_expect_valid[1] || read_done);
`endif

  always_comb begin
    if (started && !rst) begin
`ifdef CONSERVE
      a_write_conserved : assert (write_right);
      a_read_conserved : assert (read_right);
`endif
`ifdef LEMMAS
      a_lost_within : assert (lost <= tapped);
      a_stored : assert (stored_right);
      a_last_write : assert (last_write_right);
      a_near : assert (near_right);
      a_b_source : assert (b_source_right);
      a_read_expect : assert (read_expect_right);
`endif
`ifdef REACH
      c_forward_one : cover (u_map.b_count && u_map.b_near_c && u_map.c_count);
      c_forward_two : cover (u_map.b_count && u_map.b_near_d && d_written);
      c_from_ram : cover (u_map.b_count && u_map.b_row_valid && !u_map.b_near_c && !u_map.b_near_d);
      c_clear_in_write : cover (map_clear && u_map.c_count);
      c_read_tracked : cover (read_expect_valid[1] && read_done && read_expect[1] > 2);
      c_missed : cover (missed);
`endif
    end
  end

endmodule
