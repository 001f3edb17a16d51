// Link pointers of one bank, packed four to a 64-bit row of a 1R1W register
// file. Cell c sits in row c[8:0] and lane c[10:9], so cells allocated one
// after another land in different rows. The macro's read of a row that is
// written in the same cycle is undefined, so a read of the cell being written
// returns the written pointer, and the bank's port scheduler never issues a
// read of another cell of that row.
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

  localparam int Rows = 512;
  localparam int RowW = $clog2(Rows);
  localparam int Lanes = BankCells / Rows;
  localparam int LaneSelW = $clog2(Lanes);
  localparam int LaneW = 16;
  localparam int WordW = Lanes * LaneW;

  logic [RowW-1:0] read_row;
  logic [RowW-1:0] write_row;
  logic [LaneSelW-1:0] write_lane;
  logic [WordW-1:0] row_wdata;
  logic [WordW-1:0] row_wmask;
  logic [WordW-1:0] row_rdata;

  logic [LaneSelW-1:0] read_lane_q;
  logic bypass_q;
  cell_t bypass_data_q;

  assign read_row   = raddr[RowW-1:0];
  assign write_row  = waddr[RowW-1:0];
  assign write_lane = waddr[CellW-1:RowW];

  // Lane placement
  always_comb begin
    row_wdata = '0;
    row_wmask = '0;
    row_wdata[write_lane*LaneW+:CellW] = wdata;
    row_wmask[write_lane*LaneW+:CellW] = '1;
  end

  akt_ram_1r1w #(
      .DEPTH(Rows),
      .WIDTH(WordW)
  ) u_ram (
      .clk(clk),
      .re(re),
      .raddr(read_row),
      .rdata(row_rdata),
      .we(we),
      .waddr(write_row),
      .wdata(row_wdata),
      .wmask(row_wmask)
  );

  // Same-cell bypass
  always_ff @(posedge clk) begin
    if (re) begin
      read_lane_q <= raddr[CellW-1:RowW];
      bypass_q <= we && waddr == raddr;
      bypass_data_q <= wdata;
    end
  end

  assign rdata = bypass_q ? bypass_data_q : row_rdata[read_lane_q*LaneW+:CellW];

endmodule
