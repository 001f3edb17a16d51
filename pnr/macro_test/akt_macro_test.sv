// Layout test of the register-file macros: one 512 x 64 array of the
// 1r1w wrapper, four macros, fed and read through a chain of flops.
module akt_macro_test (
    input  logic clk,
    input  logic din,
    output logic dout
);

  localparam int Depth = 512;
  localparam int Width = 64;
  localparam int AddrW = $clog2(Depth);
  localparam int ChainW = 2 + 2 * AddrW + 2 * Width;

  logic [ChainW-1:0] chain;
  logic [ Width-1:0] rdata;
  logic [ Width-1:0] captured;

  always_ff @(posedge clk) begin
    chain <= {chain[ChainW-2:0], din};
  end

  akt_ram_1r1w #(
      .DEPTH(Depth),
      .WIDTH(Width)
  ) u_ram (
      .clk(clk),
      .re(chain[0]),
      .raddr(chain[AddrW:1]),
      .rdata(rdata),
      .we(chain[AddrW+1]),
      .waddr(chain[2*AddrW+1:AddrW+2]),
      .wdata(chain[2*AddrW+Width+1:2*AddrW+2]),
      .wmask(chain[ChainW-1:2*AddrW+Width+2])
  );

  always_ff @(posedge clk) begin
    captured <= rdata ^ {captured[Width-2:0], captured[Width-1]};
    dout <= ^captured;
  end

endmodule
