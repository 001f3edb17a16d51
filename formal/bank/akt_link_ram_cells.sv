// Link RAM of a proof bank, one pointer per cell
//
// Stands in for akt_link_ram when the package is cut down to a few cells,
// where the four-lane row packing has no rows to pack into. At that size
// every cell has a row of its own, so the row clash that the allocator
// avoids cannot occur, and a read of the cell written in the same cycle
// returns the written pointer as in the real RAM. The proof injects no
// errors (the harness proves the mask is never armed), so only the pointer
// is kept and every read returns its code word.
module akt_link_ram
  import akt_pkg::*;
(
    input  logic       clk,
    input  logic       re,
    input  cell_t      raddr,
    output link_code_t rdata,
    input  logic       we,
    input  cell_t      waddr,
    input  cell_t      wdata,
    // verilator lint_off UNUSEDSIGNAL
    input  link_code_t winject
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int IndexW = $clog2(BankCells);

  cell_t [BankCells-1:0] mem;
  cell_t read_pointer;
  link_code_t read_code;

  for (genvar index = 0; index < BankCells; index++) begin : g_cell
    always_ff @(posedge clk) begin
      if (we && waddr == CellW'(index)) begin
        mem[index] <= wdata;
      end
    end
  end

  assign read_pointer = (we && waddr == raddr) ? wdata : mem[raddr[IndexW-1:0]];

  akt_secded_encode #(
      .DATA_W (CellW),
      .CHECK_W(LinkCheckW),
      .COLUMNS(LinkColumns)
  ) u_encode (
      .data(read_pointer),
      .code(read_code)
  );

  always_ff @(posedge clk) begin
    if (re) begin
      rdata <= read_code;
    end
  end

endmodule
