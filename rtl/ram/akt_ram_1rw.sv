// One-port RAM wrapper, read data one cycle after the access
module akt_ram_1rw #(
    parameter int DEPTH = 2048,
    parameter int WIDTH = 32,
    localparam int AddrW = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  localparam int FlopBitsMax = 4096;
  localparam int MacroDepth = 2048;
  localparam int MacroWidth = 39;

  if (DEPTH * WIDTH <= FlopBitsMax) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end

  end else if (DEPTH == MacroDepth && WIDTH <= MacroWidth) begin : g_macro
    logic [MacroWidth-1:0] macro_wdata;
    logic [MacroWidth-1:0] macro_rdata;

    assign macro_wdata = MacroWidth'(wdata);
    assign rdata = macro_rdata[WIDTH-1:0];

    fakeram7_2048x39 u_macro (
        .clk(clk),
        .ce_in(en),
        .we_in(we),
        .addr_in(addr),
        .wd_in(macro_wdata),
        .rd_out(macro_rdata)
    );

  end else begin : g_unmapped
    $error("akt_ram_1rw: no mapping for %0d x %0d", DEPTH, WIDTH);
  end

endmodule
