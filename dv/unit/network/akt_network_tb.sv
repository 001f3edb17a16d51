// Flat-port wrapper of the network for the unit testbench
module akt_network_tb
  import akt_pkg::*;
#(
    parameter int NUM_PORTS = 16,
    localparam int WordW = $bits(net_word_t)
) (
    input logic clk,
    input logic rst,

    input  logic [      NUM_PORTS-1:0] in_valid,
    input  logic [NUM_PORTS*WordW-1:0] in_word,
    output logic [      NUM_PORTS-1:0] in_ready,

    output logic [      NUM_PORTS-1:0] out_valid,
    output logic [NUM_PORTS*WordW-1:0] out_word,
    input  logic [      NUM_PORTS-1:0] out_ready
);

  akt_net_if #(.NUM_PORTS(NUM_PORTS)) lanes ();
  akt_net_if #(.NUM_PORTS(NUM_PORTS)) banks ();

  assign lanes.valid = in_valid;
  assign lanes.word = in_word;
  assign in_ready = lanes.ready;

  assign out_valid = banks.valid;
  assign out_word = banks.word;
  assign banks.ready = out_ready;

  akt_network #(
      .NUM_PORTS(NUM_PORTS)
  ) u_network (
      .clk(clk),
      .rst(rst),
      .in_ports(lanes.sink),
      .out_ports(banks.source)
  );

endmodule
