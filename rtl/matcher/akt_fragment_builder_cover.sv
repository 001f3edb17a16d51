// Cover points of the fragment builder, on its ports
module akt_fragment_builder_cover
  import akt_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic [NumClasses-1:0] fragment,

    input logic       phys_tvalid,
    input logic       phys_tready,
    input logic [7:0] phys_tkeep,
    input logic       phys_tlast,

    input logic       spy_tvalid,
    input logic       spy_tready,
    input logic [7:0] spy_tkeep,
    input logic       spy_tlast
);

  logic phys_fire;
  logic spy_fire;

  assign phys_fire = phys_tvalid && phys_tready;
  assign spy_fire  = spy_tvalid && spy_tready;

  // Stalls
  c_physics_stalled :
  cover property (@(posedge clk) disable iff (rst) phys_tvalid && !phys_tready);

  c_spy_stalled :
  cover property (@(posedge clk) disable iff (rst) spy_tvalid && !spy_tready);

  c_spy_stalled_physics_moves :
  cover property (@(posedge clk) disable iff (rst) spy_tvalid && !spy_tready && phys_fire);

  c_both_ports_move :
  cover property (@(posedge clk) disable iff (rst) phys_fire && spy_fire);

  // Last beats
  c_physics_last_half_beat :
  cover property (@(posedge clk) disable iff (rst) phys_fire && phys_tlast && phys_tkeep == 8'h0F);

  c_physics_last_full_beat :
  cover property (@(posedge clk) disable iff (rst) phys_fire && phys_tlast && phys_tkeep == 8'hFF);

  c_spy_last_half_beat :
  cover property (@(posedge clk) disable iff (rst) spy_fire && spy_tlast && spy_tkeep == 8'h0F);

  c_spy_last_full_beat :
  cover property (@(posedge clk) disable iff (rst) spy_fire && spy_tlast && spy_tkeep == 8'hFF);

  c_fragments_in_one_cycle :
  cover property (@(posedge clk) disable iff (rst) &fragment);

endmodule

bind akt_fragment_builder akt_fragment_builder_cover u_cover (
    .clk        (clk),
    .rst        (rst),
    .fragment   (stat.fragment),
    .phys_tvalid(phys_tvalid),
    .phys_tready(phys_tready),
    .phys_tkeep (phys_tkeep),
    .phys_tlast (phys_tlast),
    .spy_tvalid (spy_tvalid),
    .spy_tready (spy_tready),
    .spy_tkeep  (spy_tkeep),
    .spy_tlast  (spy_tlast)
);
