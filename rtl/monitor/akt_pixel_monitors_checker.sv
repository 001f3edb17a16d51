// Pixel monitors invariants
module akt_pixel_monitors_checker
  import akt_pkg::*;
#(
    parameter int NUM_LINKS = 16
) (
    input logic clk,
    input logic rst,

    input logic                      write_valid,
    input link_idx_t                 write_link,
    input logic                      read_valid,
    input link_idx_t                 read_link,
    input logic      [NUM_LINKS-1:0] write_done,
    input logic      [NUM_LINKS-1:0] write_refused,
    input logic      [NUM_LINKS-1:0] read_done
);

  default clocking @(posedge clk);
  endclocking

  // Requests name a link of the build, and one link answers at a time
  a_write_link :
  assert property (disable iff (rst) write_valid |-> int'(write_link) < NUM_LINKS);

  a_read_link :
  assert property (disable iff (rst) read_valid |-> int'(read_link) < NUM_LINKS);

  a_one_write_answer :
  assert property (disable iff (rst) $onehot0(write_done | write_refused));

  a_one_read_answer :
  assert property (disable iff (rst) $onehot0(read_done));

endmodule

bind akt_pixel_monitors akt_pixel_monitors_checker #(
    .NUM_LINKS(NUM_LINKS)
) u_checker (
    .clk(clk),
    .rst(rst),
    .write_valid(mon.write_valid),
    .write_link(mon.write_link),
    .read_valid(mon.read_valid),
    .read_link(mon.read_link),
    .write_done(write_done),
    .write_refused(write_refused),
    .read_done(read_done)
);
