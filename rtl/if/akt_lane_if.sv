// Lane streams from the link ingress to the ingress queues
interface akt_lane_if #(
    parameter int NUM_LINKS = 16
);
  import akt_pkg::*;

  logic [NUM_LINKS-1:0] valid;
  lane_entry_t [NUM_LINKS-1:0] entry;

  modport source(output valid, output entry);

  modport sink(input valid, input entry);
endinterface
