// SECDED check and correction over a column table. A syndrome equal to one
// column, or to a single check bit, flips that bit of the word. Any other
// non-zero syndrome is uncorrectable, and the word then goes out as read.
module akt_secded_decode
  import akt_pkg::*;
#(
    parameter int DATA_W = HitW,
    parameter int CHECK_W = DataCheckW,
    parameter logic [DATA_W-1:0][CHECK_W-1:0] COLUMNS = DataColumns,
    localparam int CodeW = DATA_W + CHECK_W
) (
    input  logic [  CodeW-1:0] code,
    output logic [  CodeW-1:0] fixed,
    output logic [CHECK_W-1:0] syndrome,
    output logic               corrected,
    output logic               uncorrectable
);

  // The data bits of the recomputed word are the input's own
  // verilator lint_off UNUSEDSIGNAL
  logic [CodeW-1:0] recoded;
  // verilator lint_on UNUSEDSIGNAL
  logic [CodeW-1:0] flip;

  akt_secded_encode #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W),
      .COLUMNS(COLUMNS)
  ) u_encode (
      .data(code[DATA_W-1:0]),
      .code(recoded)
  );

  assign syndrome = code[CodeW-1:DATA_W] ^ recoded[CodeW-1:DATA_W];

  always_comb begin
    for (int i = 0; i < DATA_W; i++) begin
      flip[i] = syndrome == COLUMNS[i];
    end
    for (int j = 0; j < CHECK_W; j++) begin
      flip[DATA_W+j] = syndrome == CHECK_W'(1 << j);
    end
  end

  assign fixed = code ^ flip;
  assign corrected = syndrome != '0 && flip != '0;
  assign uncorrectable = syndrome != '0 && flip == '0;

endmodule
