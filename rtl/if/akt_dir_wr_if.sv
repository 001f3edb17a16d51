// List closes from the bank front ends to the crossing directory
interface akt_dir_wr_if #(
    parameter int NUM_BANKS = 16
);
  import akt_pkg::*;

  logic [NUM_BANKS-1:0] valid;
  xing_low_t [NUM_BANKS-1:0] xing;
  dir_entry_t [NUM_BANKS-1:0] entry;

  modport bank(output valid, output xing, output entry);

  modport directory(input valid, input xing, input entry);
endinterface
