// Cell pointer to its stored 16-bit code word
module akt_secded_link_encode
  import akt_pkg::*;
(
    input  cell_t      pointer,
    output link_code_t code
);

  assign code = {link_check(pointer), pointer};

endmodule
