// Flat-port wrapper of the bank RAM codecs for the cocotb testbench
module akt_secded_tb
  import akt_pkg::*;
(
    input  hit_word_t                   data_value,
    output logic       [DataCheckW-1:0] data_check_out,
    input  data_code_t                  data_word,
    output logic       [DataCheckW-1:0] data_syndrome_out,
    output data_code_t                  data_fixed,
    output logic                        data_corrected,
    output logic                        data_uncorrectable,

    input  cell_t                       pointer_value,
    output logic       [LinkCheckW-1:0] pointer_check_out,
    input  link_code_t                  pointer_word,
    output logic       [LinkCheckW-1:0] pointer_syndrome_out,
    output link_code_t                  pointer_fixed,
    output logic                        pointer_corrected,
    output logic                        pointer_uncorrectable
);

  data_code_t data_code;
  link_code_t pointer_code;

  // Data code
  akt_secded_encode #(
      .DATA_W (HitW),
      .CHECK_W(DataCheckW),
      .COLUMNS(DataColumns)
  ) u_data_encode (
      .data(data_value),
      .code(data_code)
  );

  akt_secded_decode #(
      .DATA_W (HitW),
      .CHECK_W(DataCheckW),
      .COLUMNS(DataColumns)
  ) u_data_decode (
      .code(data_word),
      .fixed(data_fixed),
      .syndrome(data_syndrome_out),
      .corrected(data_corrected),
      .uncorrectable(data_uncorrectable)
  );

  assign data_check_out = data_code[DataCodeW-1:HitW];

  // Pointer code
  akt_secded_encode #(
      .DATA_W (CellW),
      .CHECK_W(LinkCheckW),
      .COLUMNS(LinkColumns)
  ) u_pointer_encode (
      .data(pointer_value),
      .code(pointer_code)
  );

  akt_secded_decode #(
      .DATA_W (CellW),
      .CHECK_W(LinkCheckW),
      .COLUMNS(LinkColumns)
  ) u_pointer_decode (
      .code(pointer_word),
      .fixed(pointer_fixed),
      .syndrome(pointer_syndrome_out),
      .corrected(pointer_corrected),
      .uncorrectable(pointer_uncorrectable)
  );

  assign pointer_check_out = pointer_code[LinkCodeW-1:CellW];

endmodule
