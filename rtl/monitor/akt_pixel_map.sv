// Occupancy map of one link. Every tapped hit reads its region's row in the
// tap cycle, adds one in the next and writes the row back in the third. A hit
// whose region is still in flight takes the row from the older hit's
// registers instead of the register file, and a valid vector stands for the
// rows not written since the last clear. A map read borrows the read port and
// rides the same pipeline, so it sees every hit tapped before it.
module akt_pixel_map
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

    input  logic                    read_valid,
    input  region_t                 read_region,
    output logic                    read_done,
    output logic    [MapCountW-1:0] read_count,

    output logic   hit_valid,
    output pixel_t hit_pixel,
    output logic   hit_nominate,
    output logic   missed
);

  localparam int WaitW = $clog2(READ_WAIT + 1);

  typedef logic [IntervalNumberW-1:0] interval_number_t;
  typedef logic [IntervalCountW-1:0] interval_count_t;

  // Read waiting for the port
  logic read_pending;
  logic [WaitW-1:0] read_wait;
  region_t read_region_q;
  logic port_read;

  assign port_read = read_pending && (!tap_valid || read_wait == WaitW'(READ_WAIT));
  assign missed = port_read && tap_valid;

  always_ff @(posedge clk) begin
    if (rst) begin
      read_pending <= 1'b0;
      read_wait <= '0;
    end else if (read_valid) begin
      read_pending <= 1'b1;
      read_wait <= '0;
    end else if (port_read) begin
      read_pending <= 1'b0;
    end else if (read_pending) begin
      read_wait <= read_wait + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      read_region_q <= read_region;
    end
  end

  // Tap stage: read port and valid vector
  logic [MapRegions-1:0] row_valid;
  region_t tap_region;
  region_t port_region;
  interval_number_t tap_number;
  map_row_t ram_row;

  assign tap_region  = pixel_region(tap_pixel);
  assign port_region = port_read ? read_region_q : tap_region;
  assign tap_number  = interval_number_t'(now >> hot_interval);

  // Add stage
  logic b_tap;
  logic b_hit;
  logic b_count;
  logic b_read;
  logic b_fresh;
  logic b_near_c;
  logic b_near_d;
  logic b_row_valid;
  region_t b_region;
  pixel_t b_pixel;
  interval_number_t b_number;
  interval_count_t nominate_less;

  // Write stage, and the row written one cycle before
  logic c_tap;
  logic c_forward;
  logic c_count;
  logic c_nominate;
  region_t c_region;
  pixel_t c_pixel;
  map_row_t c_row;
  logic d_forward;
  map_row_t d_row;

  always_ff @(posedge clk) begin
    if (rst) begin
      b_tap   <= 1'b0;
      b_hit   <= 1'b0;
      b_count <= 1'b0;
      b_read  <= 1'b0;
    end else begin
      b_tap   <= tap_valid;
      b_hit   <= tap_valid && !missed;
      b_count <= tap_valid && !missed && !map_clear;
      b_read  <= port_read;
    end
  end

  always_ff @(posedge clk) begin
    b_fresh <= !map_clear;
    b_near_c <= port_region == b_region;
    b_near_d <= port_region == c_region;
    b_row_valid <= row_valid[port_region];
    b_region <= port_region;
    b_pixel <= tap_pixel;
    b_number <= tap_number;
    nominate_less <= hot_nominate - 1'b1;
  end

  // Row before this hit, newest source first. The spare bits are never used.
  /* verilator lint_off UNUSEDSIGNAL */
  map_row_t old_row;
  /* verilator lint_on UNUSEDSIGNAL */
  map_row_t new_row;
  interval_count_t interval_old;
  logic interval_reached;

  always_comb begin
    if (b_near_c && c_forward) begin
      old_row = c_row;
    end else if (b_near_d && d_forward) begin
      old_row = d_row;
    end else if (b_row_valid) begin
      old_row = ram_row;
    end else begin
      old_row = '0;
    end
  end

  assign interval_old = old_row.interval_number == b_number ? old_row.interval_count : '0;
  assign interval_reached = interval_old >= nominate_less;

  always_comb begin
    new_row = '0;
    new_row.count = &old_row.count ? old_row.count : old_row.count + 1'b1;
    new_row.interval_number = b_number;
    new_row.interval_count = interval_reached ? '0 : interval_old + 1'b1;
  end

  // A clear keeps every hit tapped up to its cycle out of the register file,
  // but those hits still add to their old interval counts and may nominate.
  // So a row in flight is forwarded only to hits tapped no later than the
  // first clear at or after its own tap.
  always_ff @(posedge clk) begin
    if (rst) begin
      c_tap     <= 1'b0;
      c_forward <= 1'b0;
      c_count   <= 1'b0;
      d_forward <= 1'b0;
    end else begin
      c_tap     <= b_tap;
      c_forward <= b_count;
      c_count   <= b_count && !map_clear;
      d_forward <= c_count;
    end
  end

  always_ff @(posedge clk) begin
    c_nominate <= b_hit && interval_reached;
    c_region <= b_region;
    c_pixel <= b_pixel;
    c_row <= new_row;
    d_row <= c_row;
  end

  always_ff @(posedge clk) begin
    if (rst || map_clear) begin
      row_valid <= '0;
    end else if (c_count) begin
      row_valid[c_region] <= 1'b1;
    end
  end

  akt_ram_1r1w #(
      .DEPTH(MapRegions),
      .WIDTH($bits(map_row_t))
  ) u_rows (
      .clk(clk),
      .re(tap_valid || port_read),
      .raddr(port_region),
      .rdata(ram_row),
      .we(c_count && !map_clear),
      .waddr(c_region),
      .wdata(c_row),
      .wmask('1)
  );

  // Read answer, a cleared read gives zero
  always_ff @(posedge clk) begin
    if (rst) begin
      read_done <= 1'b0;
    end else begin
      read_done <= b_read;
    end
  end

  always_ff @(posedge clk) begin
    read_count <= b_fresh ? old_row.count : '0;
  end

  assign hit_valid = c_tap;
  assign hit_pixel = c_pixel;
  assign hit_nominate = c_nominate;

endmodule
