// Cover points of the network, on its ports
module akt_network_cover
  import akt_pkg::*;
#(
    parameter int NUM_PORTS = 16
) (
    input logic clk,
    input logic rst,

    input logic      [NUM_PORTS-1:0] in_valid,
    input logic      [NUM_PORTS-1:0] in_ready,
    input logic      [NUM_PORTS-1:0] out_valid,
    input logic      [NUM_PORTS-1:0] out_ready,
    input net_word_t [NUM_PORTS-1:0] out_word
);

  logic [NUM_PORTS-1:0] out_fire;
  logic [NUM_PORTS-1:0] out_waited;
  logic [NUM_PORTS-1:0] out_marker;

  assign out_fire = out_valid & out_ready;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign out_waited[port] = out_fire[port] && out_word[port].blocked == '1;
    assign out_marker[port] = out_fire[port] && out_word[port].kind == NET_MARKER;
  end

  c_input_held :
  cover property (@(posedge clk) disable iff (rst) (in_valid & ~in_ready) != '0);


  c_output_held :
  cover property (@(posedge clk) disable iff (rst) (out_valid & ~out_ready) != '0);

  c_every_output_moves :
  cover property (@(posedge clk) disable iff (rst) &out_fire);

  c_blocked_count_saturated :
  cover property (@(posedge clk) disable iff (rst) out_waited != '0);

  c_marker_delivered :
  cover property (@(posedge clk) disable iff (rst) out_marker != '0);

endmodule

bind akt_network akt_network_cover #(
    .NUM_PORTS(NUM_PORTS)
) u_cover (
    .clk      (clk),
    .rst      (rst),
    .in_valid (in_ports.valid),
    .in_ready (in_ports.ready),
    .out_valid(out_ports.valid),
    .out_ready(out_ports.ready),
    .out_word (out_ports.word)
);
