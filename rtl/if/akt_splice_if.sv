// Collector returns a list to a bank's free list
interface akt_splice_if #(
    parameter int NUM_BANKS = 16
);
  import akt_pkg::*;

  logic [NUM_BANKS-1:0] valid;
  logic [NUM_BANKS-1:0] ready;
  cell_t [NUM_BANKS-1:0] head;
  cell_t [NUM_BANKS-1:0] tail;
  logic [NUM_BANKS-1:0][ListCountW-1:0] count;

  modport collector(
      output valid,
      output head,
      output tail,
      output count,
      input ready
  );

  modport bank(
      input valid,
      input head,
      input tail,
      input count,
      output ready
  );
endinterface
