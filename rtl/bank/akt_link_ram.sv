// Link pointers of one bank, packed four to a 64-bit row of a 1R1W register
// file. Cell c sits in row c[8:0] and lane c[10:9], so cells allocated one
// after another land in different rows. Each lane holds the pointer with its
// five check bits, encoded here for every write, and the injection mask is
// XORed in behind the encoder. The macro's read of a row that is written in
// the same cycle is undefined, so a read of the cell being written returns
// the stored word, and the bank's port scheduler never issues a read of
// another cell of that row except for a read that is later void.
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
    input  link_code_t winject
);

  localparam int Rows = 512;
  localparam int RowW = $clog2(Rows);
  localparam int Lanes = BankCells / Rows;
  localparam int LaneSelW = $clog2(Lanes);
  localparam int WordW = Lanes * LinkCodeW;

  logic [RowW-1:0] read_row;
  logic [RowW-1:0] write_row;
  logic [LaneSelW-1:0] write_lane;
  link_code_t write_code;
  link_code_t stored_code;
  logic [WordW-1:0] row_wdata;
  logic [WordW-1:0] row_wmask;
  logic [WordW-1:0] row_rdata;

  logic [LaneSelW-1:0] read_lane_q;
  logic bypass_q;
  link_code_t bypass_data_q;

  assign read_row   = raddr[RowW-1:0];
  assign write_row  = waddr[RowW-1:0];
  assign write_lane = waddr[CellW-1:RowW];

  // Encoder and injection
  akt_secded_encode #(
      .DATA_W (CellW),
      .CHECK_W(LinkCheckW),
      .COLUMNS(LinkColumns)
  ) u_encode (
      .data(wdata),
      .code(write_code)
  );

  assign stored_code = write_code ^ winject;

  // Lane placement
  always_comb begin
    row_wdata = '0;
    row_wmask = '0;
    row_wdata[write_lane*LinkCodeW+:LinkCodeW] = stored_code;
    row_wmask[write_lane*LinkCodeW+:LinkCodeW] = '1;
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
      bypass_data_q <= stored_code;
    end
  end

  assign rdata = bypass_q ? bypass_data_q : row_rdata[read_lane_q*LinkCodeW+:LinkCodeW];

endmodule
