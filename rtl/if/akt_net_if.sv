// Network word ports with registered ready
interface akt_net_if #(
    parameter int NUM_PORTS = 16
);
  import akt_pkg::*;

  logic [NUM_PORTS-1:0] valid;
  logic [NUM_PORTS-1:0] ready;
  net_word_t [NUM_PORTS-1:0] word;

  modport source(output valid, output word, input ready);

  modport sink(input valid, input word, output ready);
endinterface
