// Pixel monitors of every link, with the decode of the register block's
// writes and reads
module akt_pixel_monitors
  import akt_pkg::*;
#(
    parameter int NUM_LINKS = 16
) (
    input logic clk,
    input logic rst,
    input logic datapath_rst,

    akt_mon_if.monitor  mon,
    akt_mask_if.monitor mask
);

  logic [NUM_LINKS-1:0] write_done;
  logic [NUM_LINKS-1:0] write_refused;
  logic [NUM_LINKS-1:0] read_done;
  logic [NUM_LINKS-1:0][31:0] read_data;

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    logic write_here;
    logic read_here;

    assign write_here = mon.write_valid && mon.write_link == link_idx_t'(link);
    assign read_here  = mon.read_valid && mon.read_link == link_idx_t'(link);

    akt_pixel_monitor u_monitor (
        .clk(clk),
        .rst(rst),
        .datapath_rst(datapath_rst),
        .hot_interval(mon.hot_interval),
        .hot_nominate(mon.hot_nominate),
        .hot_threshold(mon.hot_threshold),
        .mask_link(mon.mask_links[link]),
        .auto_link(mon.auto_links[link]),
        .restart(mon.restart[link]),
        .hot_clear(mon.hot_clear[link]),
        .map_clear(mon.map_clear[link]),
        .write_valid(write_here),
        .write_entry(mon.write_entry),
        .write_set(mon.write_set),
        .write_pixel(mon.write_pixel),
        .write_done(write_done[link]),
        .write_refused(write_refused[link]),
        .read_valid(read_here),
        .read_kind(mon.read_kind),
        .read_index(mon.read_index),
        .read_done(read_done[link]),
        .read_data(read_data[link]),
        .mask_on(mask.mask_on[link]),
        .entry(mask.entry[link]),
        .masked(mask.masked[link]),
        .masked_entry(mask.masked_entry[link]),
        .tap_valid(mask.tap_valid[link]),
        .tap_data(mask.tap_data[link]),
        .tap_held(mask.tap_held[link]),
        .now(mask.now),
        .counter_step(mon.counter_step[link])
    );
  end

  // One request at a time, so the answers merge by OR
  logic [31:0] data_merged;

  always_comb begin
    data_merged = '0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      data_merged = data_merged | (read_done[link] ? read_data[link] : '0);
    end
  end

  assign mon.write_done = write_done != '0;
  assign mon.write_refused = write_refused != '0;
  assign mon.read_done = read_done != '0;
  assign mon.read_data = data_merged;

endmodule
