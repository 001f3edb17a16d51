// SECDED encoder over a column table. The data bits keep their places and
// the check bits sit above them.
module akt_secded_encode
  import akt_pkg::*;
#(
    parameter int DATA_W = HitW,
    parameter int CHECK_W = DataCheckW,
    parameter logic [DATA_W-1:0][CHECK_W-1:0] COLUMNS = DataColumns
) (
    input  logic [        DATA_W-1:0] data,
    output logic [DATA_W+CHECK_W-1:0] code
);

  logic [CHECK_W-1:0] check;

  always_comb begin
    check = '0;
    for (int i = 0; i < DATA_W; i++) begin
      check ^= data[i] ? COLUMNS[i] : '0;
    end
  end

  assign code = {check, data};

endmodule
