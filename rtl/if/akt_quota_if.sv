// Cell accounting between the banks, the collector and the buffer manager
interface akt_quota_if #(
    parameter int NUM_BANKS = 16
);
  import akt_pkg::*;

  // Bank asks for one cell, or two with acquire_pair, answered in the same
  // cycle
  logic [NUM_BANKS-1:0] acquire_valid;
  logic [NUM_BANKS-1:0] acquire_pair;
  link_idx_t [NUM_BANKS-1:0] acquire_link;
  logic [NUM_BANKS-1:0] acquire_grant;

  // Collector returns a freed list's cells
  logic [NUM_BANKS-1:0] release_valid;
  link_idx_t [NUM_BANKS-1:0] release_link;
  logic [NUM_BANKS-1:0][ListCountW-1:0] release_count;

  logic [UsedCellsW:0] used_cells;

  modport bank(
      output acquire_valid,
      output acquire_pair,
      output acquire_link,
      input acquire_grant
  );

  modport collector(
      output release_valid,
      output release_link,
      output release_count
  );

  modport manager(
      input acquire_valid,
      input acquire_pair,
      input acquire_link,
      output acquire_grant,
      input release_valid,
      input release_link,
      input release_count,
      output used_cells
  );

  modport reader(input used_cells);
endinterface
