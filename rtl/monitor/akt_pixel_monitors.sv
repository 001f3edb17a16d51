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

endmodule
