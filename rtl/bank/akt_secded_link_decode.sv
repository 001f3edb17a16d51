// Check and correction of a 16-bit pointer code word, as for the data code
module akt_secded_link_decode
  import akt_pkg::*;
(
    input  link_code_t                  code,
    output cell_t                       pointer,
    output logic       [LinkCheckW-1:0] syndrome,
    output logic                        corrected,
    output logic                        uncorrectable
);

  // Only the data bits of the corrected word go out
  // verilator lint_off UNUSEDSIGNAL
  link_code_t  fixed;
  // verilator lint_on UNUSEDSIGNAL
  ecc_status_e status;

  always_comb begin
    status = link_correct(code, fixed);
  end

  assign pointer = fixed[CellW-1:0];
  assign syndrome = link_syndrome(code);
  assign corrected = status == ECC_CORRECTED;
  assign uncorrectable = status == ECC_UNCORRECTABLE;

endmodule
