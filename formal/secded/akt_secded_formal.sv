// Proof harness of the bank codes: every word, every single and double error
module akt_secded_formal
  import akt_pkg::*;
(
    input hit_word_t        data,
    input logic      [ 5:0] data_bit0,
    input logic      [ 5:0] data_bit1,
    input cell_t            pointer,
    input logic      [ 3:0] link_bit0,
    input logic      [ 3:0] link_bit1
);

  data_code_t data_code;
  data_code_t data_single;
  data_code_t data_double;
  data_code_t data_out[3];
  logic [DataCheckW-1:0] data_syndrome_out[3];
  logic data_corrected[3];
  logic data_uncorrectable[3];

  link_code_t link_code;
  link_code_t link_single;
  link_code_t link_double;
  link_code_t link_out[3];
  logic [LinkCheckW-1:0] link_syndrome_out[3];
  logic link_corrected[3];
  logic link_uncorrectable[3];

  akt_secded_encode #(
      .DATA_W (HitW),
      .CHECK_W(DataCheckW),
      .COLUMNS(DataColumns)
  ) u_data_encode (
      .data(data),
      .code(data_code)
  );

  assign data_single = data_code ^ (DataCodeW'(1) << data_bit0);
  assign data_double = data_single ^ (DataCodeW'(1) << data_bit1);

  akt_secded_encode #(
      .DATA_W (CellW),
      .CHECK_W(LinkCheckW),
      .COLUMNS(LinkColumns)
  ) u_link_encode (
      .data(pointer),
      .code(link_code)
  );

  assign link_single = link_code ^ (LinkCodeW'(1) << link_bit0);
  assign link_double = link_single ^ (LinkCodeW'(1) << link_bit1);

  // Decoders of the clean, single and double word of each code
  for (genvar i = 0; i < 3; i++) begin : g_decode
    akt_secded_decode #(
        .DATA_W (HitW),
        .CHECK_W(DataCheckW),
        .COLUMNS(DataColumns)
    ) u_data_decode (
        .code(i == 0 ? data_code : i == 1 ? data_single : data_double),
        .fixed(data_out[i]),
        .syndrome(data_syndrome_out[i]),
        .corrected(data_corrected[i]),
        .uncorrectable(data_uncorrectable[i])
    );

    akt_secded_decode #(
        .DATA_W (CellW),
        .CHECK_W(LinkCheckW),
        .COLUMNS(LinkColumns)
    ) u_link_decode (
        .code(i == 0 ? link_code : i == 1 ? link_single : link_double),
        .fixed(link_out[i]),
        .syndrome(link_syndrome_out[i]),
        .corrected(link_corrected[i]),
        .uncorrectable(link_uncorrectable[i])
    );
  end

  always_comb begin
    assume (data_bit0 < 6'(DataCodeW));
    assume (data_bit1 < 6'(DataCodeW));
    assume (data_bit0 != data_bit1);
    assume (link_bit0 != link_bit1);

    // Clean words pass unchanged
    assert (data_code[HitW-1:0] == data);
    assert (data_out[0] == data_code && !data_corrected[0] && !data_uncorrectable[0]);
    assert (data_syndrome_out[0] == '0);
    assert (link_code[CellW-1:0] == pointer);
    assert (link_out[0] == link_code && !link_corrected[0] && !link_uncorrectable[0]);
    assert (link_syndrome_out[0] == '0);

    // Every single-bit error is corrected, check bits included
    assert (data_out[1] == data_code && data_corrected[1] && !data_uncorrectable[1]);
    assert (link_out[1] == link_code && link_corrected[1] && !link_uncorrectable[1]);

    // Every double-bit error is flagged, and the word goes out as read
    assert (data_uncorrectable[2] && !data_corrected[2]);
    assert (data_out[2] == data_double);
    assert (link_uncorrectable[2] && !link_corrected[2]);
    assert (link_out[2] == link_double);
  end

endmodule
