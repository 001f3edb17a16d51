// Port rules of akt_top that hold whatever the traffic
module akt_top_port_checker #(
    parameter int NUM_LINKS = 16
) (
    input logic clk,
    input logic rst,

    input logic cmd_tready,

    input logic        s_axil_awready,
    input logic        s_axil_wready,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arready,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,

    input logic        phys_tvalid,
    input logic        phys_tready,
    input logic [63:0] phys_tdata,
    input logic [ 7:0] phys_tkeep,
    input logic        phys_tlast,

    input logic        spy_tvalid,
    input logic        spy_tready,
    input logic [63:0] spy_tdata,
    input logic [ 7:0] spy_tkeep,
    input logic        spy_tlast,

    input logic busy
);

  // Quiet while in reset
  assert property (@(posedge clk) rst |-> !cmd_tready && !s_axil_awready && !s_axil_wready)
  else $error("a ready output is high in reset");

  assert property (@(posedge clk) rst |-> !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid)
  else $error("a register port output is high in reset");

  assert property (@(posedge clk) rst |-> !phys_tvalid)
  else $error("phys_tvalid is high in reset");

  assert property (@(posedge clk) rst |-> !spy_tvalid)
  else $error("spy_tvalid is high in reset");

  assert property (@(posedge clk) rst |-> !busy)
  else $error("busy is high in reset");

  // Known control outputs
  assert property (@(posedge clk) !rst |-> !$isunknown(
      {cmd_tready, s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid}
  ))
  else $error("a control output of the register port or command stream is unknown");

  assert property (@(posedge clk) !rst |-> !$isunknown({phys_tvalid, spy_tvalid, busy}))
  else $error("a stream valid or busy is unknown");

  // Physics stream
  assert property (@(posedge clk) disable iff (rst) phys_tvalid |-> !$isunknown(
      {phys_tdata, phys_tkeep, phys_tlast}
  ))
  else $error("physics beat has unknown bits");

  assert property (@(posedge clk) disable iff (rst)
      phys_tvalid && !phys_tready |=> phys_tvalid && $stable(
      phys_tdata
  ) && $stable(
      phys_tkeep
  ) && $stable(
      phys_tlast
  ))
  else $error("physics beat changed while stalled");

  assert property (@(posedge clk) disable iff (rst)
      phys_tvalid |-> phys_tkeep == 8'hFF || (phys_tkeep == 8'h0F && phys_tlast))
  else $error("physics tkeep %h with tlast %b", phys_tkeep, phys_tlast);

  // Spy stream
  assert property (@(posedge clk) disable iff (rst) spy_tvalid |-> !$isunknown(
      {spy_tdata, spy_tkeep, spy_tlast}
  ))
  else $error("spy beat has unknown bits");

  assert property (@(posedge clk) disable iff (rst)
      spy_tvalid && !spy_tready |=> spy_tvalid && $stable(
      spy_tdata
  ) && $stable(
      spy_tkeep
  ) && $stable(
      spy_tlast
  ))
  else $error("spy beat changed while stalled");

  assert property (@(posedge clk) disable iff (rst)
      spy_tvalid |-> spy_tkeep == 8'hFF || (spy_tkeep == 8'h0F && spy_tlast))
  else $error("spy tkeep %h with tlast %b", spy_tkeep, spy_tlast);

  // Register responses hold until taken
  assert property (@(posedge clk) disable iff (rst)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("write response changed before it was taken");

  assert property (@(posedge clk) disable iff (rst)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("read response changed before it was taken");

endmodule

bind akt_top akt_top_port_checker #(.NUM_LINKS(NUM_LINKS)) u_port_checker (.*);
