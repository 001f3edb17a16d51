// Bank front end to cell allocator
interface akt_alloc_if;
  import akt_pkg::*;

  // Open-list table, looked up and updated for the word in the decide stage.
  // Builds with fewer links leave the top bits of the link index unused.
  // verilator lint_off UNUSEDSIGNAL
  link_idx_t link;
  // verilator lint_on UNUSEDSIGNAL
  dir_entry_t entry;
  logic append;
  logic drop;
  logic close;

  // Cluster pairs. An append_pair takes the second prefetched cell into the
  // link's pair register, and append_size puts the size word in that cell.
  logic append_pair;
  logic append_size;
  logic pair_valid;
  cell_t pair_cell;

  // Prefetched free cells
  logic free_valid;
  logic free_valid_pair;
  cell_t free_cell;
  logic free_pending;
  logic free_pending_pair;

  // Splice handed on from the collector
  logic splice_valid;
  logic splice_ready;
  cell_t splice_head;
  cell_t splice_tail;
  logic [ListCountW-1:0] splice_count;

  // Link RAM ports taken by the front end in this cycle
  logic front_read;
  cell_t front_read_cell;
  logic front_write;
  cell_t front_write_cell;

  // Link RAM ports asked for by the allocator, granted by construction
  logic link_re;
  cell_t link_raddr;
  logic link_we;
  cell_t link_waddr;
  cell_t link_wdata;
  cell_t link_rdata;

  // Check of the read whose raw data was on link_rdata in the cycle before
  cell_t link_fixed;
  ecc_status_e link_status;

  // The pop read whose data is on link_rdata now was chased from a bad pointer
  logic link_read_void;

  logic [RetiredW-1:0] retired;

  // Free-list reads need the read port ahead of walks
  logic pop_urgent;

  modport frontend(
      output link,
      input entry,
      output append,
      output drop,
      output close,
      output append_pair,
      output append_size,
      input pair_valid,
      input pair_cell,
      input free_valid,
      input free_valid_pair,
      input free_cell,
      input free_pending,
      input free_pending_pair,
      output splice_valid,
      input splice_ready,
      output splice_head,
      output splice_tail,
      output splice_count,
      output front_read,
      output front_read_cell,
      output front_write,
      output front_write_cell,
      input link_re,
      input link_raddr,
      input link_we,
      input link_waddr,
      input link_wdata,
      output link_rdata,
      output link_fixed,
      output link_status,
      input link_read_void,
      input retired,
      input pop_urgent
  );

  modport allocator(
      input link,
      output entry,
      input append,
      input drop,
      input close,
      input append_pair,
      input append_size,
      output pair_valid,
      output pair_cell,
      output free_valid,
      output free_valid_pair,
      output free_cell,
      output free_pending,
      output free_pending_pair,
      input splice_valid,
      output splice_ready,
      input splice_head,
      input splice_tail,
      input splice_count,
      input front_read,
      input front_read_cell,
      input front_write,
      input front_write_cell,
      output link_re,
      output link_raddr,
      output link_we,
      output link_waddr,
      output link_wdata,
      input link_rdata,
      input link_fixed,
      input link_status,
      output link_read_void,
      output retired,
      output pop_urgent
  );
endinterface
