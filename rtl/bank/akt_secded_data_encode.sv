// Hit word to its stored 39-bit code word
module akt_secded_data_encode
  import akt_pkg::*;
(
    input  hit_word_t  data,
    output data_code_t code
);

  assign code = {data_check(data), data};

endmodule
