// Mask tables and hit taps between the pixel monitors and the link lanes
interface akt_mask_if #(
    parameter int NUM_LINKS = 16
);
  import akt_pkg::*;

  // Tables, from the monitors
  logic [NUM_LINKS-1:0] mask_on;
  mask_entry_t [NUM_LINKS-1:0][MaskEntries-1:0] entry;

  // Compare outcome of each hit of a locked link, from the lanes. A masked
  // hit names its entry one-hot. An unmasked hit is tapped for the map, with
  // tap_held set if a valid entry held its pixel when the lane compared it.
  logic [NUM_LINKS-1:0] masked;
  logic [NUM_LINKS-1:0][MaskEntries-1:0] masked_entry;
  logic [NUM_LINKS-1:0] tap_valid;
  hit_word_t [NUM_LINKS-1:0] tap_data;
  logic [NUM_LINKS-1:0] tap_held;

  // Current crossing, from the crossing counter
  xing_t now;

  modport monitor(
      output mask_on,
      output entry,
      input masked,
      input masked_entry,
      input tap_valid,
      input tap_data,
      input tap_held,
      input now
  );

  modport lane(
      input mask_on,
      input entry,
      output masked,
      output masked_entry,
      output tap_valid,
      output tap_data,
      output tap_held,
      output now
  );
endinterface
