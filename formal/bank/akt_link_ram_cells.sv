// Link RAM of a proof bank, one pointer per cell
//
// Stands in for akt_link_ram when the package is cut down to a few cells,
// where the four-lane row packing has no rows to pack into. At that size
// every cell has a row of its own, so the row clash that the allocator
// avoids cannot occur, and a read of the cell written in the same cycle
// returns the written pointer as in the real RAM.
module akt_link_ram
  import akt_pkg::*;
(
    input  logic  clk,
    input  logic  re,
    input  cell_t raddr,
    output cell_t rdata,
    input  logic  we,
    input  cell_t waddr,
    input  cell_t wdata
);

  localparam int IndexW = $clog2(BankCells);

  cell_t [BankCells-1:0] mem;

  for (genvar index = 0; index < BankCells; index++) begin : g_cell
    always_ff @(posedge clk) begin
      if (we && waddr == CellW'(index)) begin
        mem[index] <= wdata;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (re) begin
      rdata <= (we && waddr == raddr) ? wdata : mem[raddr[IndexW-1:0]];
    end
  end

endmodule
