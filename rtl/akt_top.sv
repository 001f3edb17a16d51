// akeley-tm trigger matcher. Link hits are tagged with their crossing,
// deskewed, carried through the banyan to the banks and kept for the last
// RING_DEPTH crossings. Each accept on the command stream reads its window
// out as one fragment on the physics or the spy stream.
module akt_top #(
    parameter int NUM_LINKS  = 16,
    parameter int RING_DEPTH = 512,
    parameter int MAX_TRIG   = 16
) (
    input logic clk,
    input logic rst,

    // Crossing strobe
    input logic xing_strobe,
    input logic xing_bc0,

    // Links
    input logic [NUM_LINKS-1:0]       link_valid,
    input logic [NUM_LINKS-1:0]       link_header,
    input logic [NUM_LINKS-1:0]       link_error,
    input logic [NUM_LINKS-1:0][31:0] link_data,

    // Command stream
    input  logic        cmd_tvalid,
    output logic        cmd_tready,
    input  logic [63:0] cmd_tdata,

    // Register access
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [11:0] s_axil_awaddr,
    input  logic [ 2:0] s_axil_awprot,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    output logic [ 1:0] s_axil_bresp,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    input  logic [11:0] s_axil_araddr,
    input  logic [ 2:0] s_axil_arprot,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,

    // Physics fragments
    output logic        phys_tvalid,
    input  logic        phys_tready,
    output logic [63:0] phys_tdata,
    output logic [ 7:0] phys_tkeep,
    output logic        phys_tlast,

    // Spy fragments
    output logic        spy_tvalid,
    input  logic        spy_tready,
    output logic [63:0] spy_tdata,
    output logic [ 7:0] spy_tkeep,
    output logic        spy_tlast,

    output logic busy
);

endmodule
