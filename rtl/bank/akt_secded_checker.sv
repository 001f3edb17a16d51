// Code properties checked in simulation on every word a bank writes: the
// clean word passes, one flipped bit is corrected and two are flagged. The
// flipped positions step through the word from cycle to cycle.
module akt_secded_checker
  import akt_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic data_we,
    input hit_word_t data,
    input logic link_we,
    input cell_t pointer
);

  logic [5:0] data_bit0_q;
  logic [5:0] data_bit1_q;
  logic [3:0] link_bit0_q;
  logic [3:0] link_bit1_q;

  data_code_t data_code;
  data_code_t data_word[3];
  data_code_t data_out[3];
  logic data_corrected[3];
  logic data_uncorrectable[3];
  logic [DataCheckW-1:0] data_syndrome_out[3];

  link_code_t link_code;
  link_code_t link_word[3];
  link_code_t link_out[3];
  logic link_corrected[3];
  logic link_uncorrectable[3];
  logic [LinkCheckW-1:0] link_syndrome_out[3];

  // Error positions, two apart from each other
  always_ff @(posedge clk) begin
    if (rst) begin
      data_bit0_q <= '0;
      data_bit1_q <= 6'd1;
      link_bit0_q <= '0;
      link_bit1_q <= 4'd1;
    end else begin
      data_bit0_q <= data_bit0_q == 6'(DataCodeW - 1) ? '0 : data_bit0_q + 1'b1;
      if (data_bit0_q == 6'(DataCodeW - 1)) begin
        data_bit1_q <= data_bit1_q == 6'(DataCodeW - 1) ? 6'd1 : data_bit1_q + 1'b1;
      end
      link_bit0_q <= link_bit0_q + 1'b1;
      if (link_bit0_q == 4'hF) begin
        link_bit1_q <= link_bit1_q == 4'hF ? 4'd1 : link_bit1_q + 1'b1;
      end
    end
  end

  akt_secded_encode #(
      .DATA_W (HitW),
      .CHECK_W(DataCheckW),
      .COLUMNS(DataColumns)
  ) u_data_encode (
      .data(data),
      .code(data_code)
  );

  akt_secded_encode #(
      .DATA_W (CellW),
      .CHECK_W(LinkCheckW),
      .COLUMNS(LinkColumns)
  ) u_link_encode (
      .data(pointer),
      .code(link_code)
  );

  assign data_word[0] = data_code;
  assign data_word[1] = data_code ^ (DataCodeW'(1) << data_bit0_q);
  assign data_word[2] = data_word[1] ^ (DataCodeW'(1) << data_bit1_q);
  assign link_word[0] = link_code;
  assign link_word[1] = link_code ^ (LinkCodeW'(1) << link_bit0_q);
  assign link_word[2] = link_word[1] ^ (LinkCodeW'(1) << link_bit1_q);

  for (genvar i = 0; i < 3; i++) begin : g_decode
    akt_secded_decode #(
        .DATA_W (HitW),
        .CHECK_W(DataCheckW),
        .COLUMNS(DataColumns)
    ) u_data_decode (
        .code(data_word[i]),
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
        .code(link_word[i]),
        .fixed(link_out[i]),
        .syndrome(link_syndrome_out[i]),
        .corrected(link_corrected[i]),
        .uncorrectable(link_uncorrectable[i])
    );
  end

  a_data_clean :
  assert property (@(posedge clk) disable iff (rst)
      data_we |-> data_out[0] == data_code && data_code[HitW-1:0] == data &&
      data_syndrome_out[0] == '0 &&
      !data_corrected[0] && !data_uncorrectable[0]);
  a_data_single_corrected :
  assert property (@(posedge clk) disable iff (rst)
      data_we && data_bit0_q != data_bit1_q |-> data_out[1] == data_code && data_corrected[1] &&
      !data_uncorrectable[1]);
  a_data_double_flagged :
  assert property (@(posedge clk) disable iff (rst)
      data_we && data_bit0_q != data_bit1_q |-> data_uncorrectable[2] && !data_corrected[2] &&
      data_out[2] == data_word[2]);
  a_link_clean :
  assert property (@(posedge clk) disable iff (rst)
      link_we |-> link_out[0] == link_code && link_code[CellW-1:0] == pointer &&
      link_syndrome_out[0] == '0 &&
      !link_corrected[0] && !link_uncorrectable[0]);
  a_link_single_corrected :
  assert property (@(posedge clk) disable iff (rst)
      link_we && link_bit0_q != link_bit1_q |-> link_out[1] == link_code && link_corrected[1] &&
      !link_uncorrectable[1]);
  a_link_double_flagged :
  assert property (@(posedge clk) disable iff (rst)
      link_we && link_bit0_q != link_bit1_q |-> link_uncorrectable[2] && !link_corrected[2] &&
      link_out[2] == link_word[2]);

endmodule

bind akt_bank_frontend akt_secded_checker u_secded_checker (
    .clk(clk),
    .rst(rst),
    .data_we(data_we_q),
    .data(data_hit_q),
    .link_we(link_we),
    .pointer(link_wdata)
);
