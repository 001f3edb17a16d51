// One-read one-write RAM wrapper with a bit write mask. Read data comes one
// cycle after the read. A read of the word written in the same cycle returns
// undefined data, so users that need it must bypass.
module akt_ram_1r1w #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64,
    localparam int AddrW = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             re,
    input  logic [AddrW-1:0] raddr,
    output logic [WIDTH-1:0] rdata,
    input  logic             we,
    input  logic [AddrW-1:0] waddr,
    input  logic [WIDTH-1:0] wdata,
    input  logic [WIDTH-1:0] wmask
);

  localparam int FlopBitsMax = 4096;
  localparam int TileDepth = 128;
  localparam int TileWidth = 64;
  localparam int TileAddrW = 7;

  if (DEPTH * WIDTH <= FlopBitsMax) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= (mem[waddr] & ~wmask) | (wdata & wmask);
      end
    end

    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= mem[raddr];
`ifndef SYNTHESIS
        if (we && waddr == raddr) begin
          rdata <= 'x;
        end
`endif
      end
    end

  end else if (WIDTH <= TileWidth && DEPTH % TileDepth == 0) begin : g_tiles
    localparam int NumTiles = DEPTH / TileDepth;
    localparam int SelectW = NumTiles > 1 ? $clog2(NumTiles) : 1;

    localparam int SelectSlots = 2 ** SelectW;

    // Padded to a power of two, so the read select never passes the end
    logic [SelectSlots-1:0][TileWidth-1:0] tile_rdata;
    logic [SelectW-1:0] read_select;

    for (genvar spare = NumTiles; spare < SelectSlots; spare++) begin : g_spare
      assign tile_rdata[spare] = '0;
    end

    always_ff @(posedge clk) begin
      if (re) begin
        read_select <= NumTiles > 1 ? SelectW'(raddr >> TileAddrW) : '0;
      end
    end

    assign rdata = tile_rdata[read_select][WIDTH-1:0];

    for (genvar tile = 0; tile < NumTiles; tile++) begin : g_tile
      logic tile_re;
      logic tile_we;

      if (NumTiles > 1) begin : g_select
        assign tile_re = re && (raddr >> TileAddrW) == tile;
        assign tile_we = we && (waddr >> TileAddrW) == tile;
      end else begin : g_single
        assign tile_re = re;
        assign tile_we = we;
      end

      fakeregfile_128x64 u_macro (
          .rclk(clk),
          .wclk(clk),
          .ren_in(tile_re),
          .raddr_in(raddr[TileAddrW-1:0]),
          .rdata_out(tile_rdata[tile]),
          .wen_in(tile_we),
          .waddr_in(waddr[TileAddrW-1:0]),
          .wdata_in(TileWidth'(wdata)),
          .wmask_in(TileWidth'(wmask))
      );
    end

  end else begin : g_unmapped
    $error("akt_ram_1r1w: no mapping for %0d x %0d", DEPTH, WIDTH);
  end

endmodule
