// Check and correction of a 39-bit data code word. A syndrome equal to one
// column is a single error and is corrected, any other non-zero syndrome is
// uncorrectable and the data bits go out as read.
module akt_secded_data_decode
  import akt_pkg::*;
(
    input  data_code_t                  code,
    output hit_word_t                   data,
    output logic       [DataCheckW-1:0] syndrome,
    output logic                        corrected,
    output logic                        uncorrectable
);

  // Only the data bits of the corrected word go out
  // verilator lint_off UNUSEDSIGNAL
  data_code_t  fixed;
  // verilator lint_on UNUSEDSIGNAL
  ecc_status_e status;

  always_comb begin
    status = data_correct(code, fixed);
  end

  assign data = fixed[HitW-1:0];
  assign syndrome = data_syndrome(code);
  assign corrected = status == ECC_CORRECTED;
  assign uncorrectable = status == ECC_UNCORRECTABLE;

endmodule
