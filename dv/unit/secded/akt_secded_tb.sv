// Flat-port wrapper of the bank RAM code functions for the cocotb testbench
module akt_secded_tb
  import akt_pkg::*;
(
    input  hit_word_t                 data_value,
    output logic      [DataCheckW-1:0] data_check_out,
    input  data_code_t                data_word,
    output logic      [DataCheckW-1:0] data_syndrome_out,
    output data_code_t                data_fixed,
    output logic                      data_corrected,
    output logic                      data_uncorrectable,

    input  cell_t                     pointer_value,
    output logic      [LinkCheckW-1:0] pointer_check_out,
    input  link_code_t                pointer_word,
    output logic      [LinkCheckW-1:0] pointer_syndrome_out,
    output link_code_t                pointer_fixed,
    output logic                      pointer_corrected,
    output logic                      pointer_uncorrectable
);

  ecc_status_e data_status;
  ecc_status_e pointer_status;

  always_comb begin
    data_check_out = data_check(data_value);
    data_syndrome_out = data_syndrome(data_word);
    data_status = data_correct(data_word, data_fixed);
  end

  always_comb begin
    pointer_check_out = link_check(pointer_value);
    pointer_syndrome_out = link_syndrome(pointer_word);
    pointer_status = link_correct(pointer_word, pointer_fixed);
  end

  assign data_corrected = data_status == ECC_CORRECTED;
  assign data_uncorrectable = data_status == ECC_UNCORRECTABLE;
  assign pointer_corrected = pointer_status == ECC_CORRECTED;
  assign pointer_uncorrectable = pointer_status == ECC_UNCORRECTABLE;

endmodule
