// Settings, mask writes, map and mask reads and counter steps between the
// register block and the pixel monitors
interface akt_mon_if #(
    parameter int NUM_LINKS = 16
);
  import akt_pkg::*;

  // Settings and commands. restart, hot_clear and map_clear are one-cycle
  // pulses, one bit a link.
  logic [HotIntervalW-1:0] hot_interval;
  logic [HotLevelW-1:0] hot_nominate;
  logic [HotLevelW-1:0] hot_threshold;
  logic [NUM_LINKS-1:0] mask_links;
  logic [NUM_LINKS-1:0] auto_links;
  logic [NUM_LINKS-1:0] restart;
  logic [NUM_LINKS-1:0] hot_clear;
  logic [NUM_LINKS-1:0] map_clear;

  // Mask entry write and its answer, write_done or write_refused for one
  // cycle (the register block also takes both together as a refusal)
  logic write_valid;
  link_idx_t write_link;
  logic [MaskIdxW-1:0] write_entry;
  logic write_set;
  pixel_t write_pixel;
  logic write_done;
  logic write_refused;

  // One read at a time, answered by read_done with its data
  logic read_valid;
  monitor_read_e read_kind;
  link_idx_t read_link;
  logic [RegionW-1:0] read_index;
  logic read_done;
  logic [31:0] read_data;

  // Counter steps, at most one per counter and cycle
  logic [NUM_LINKS-1:0][NumMonitorCounters-1:0] counter_step;

  modport regs(
      output hot_interval,
      output hot_nominate,
      output hot_threshold,
      output mask_links,
      output auto_links,
      output restart,
      output hot_clear,
      output map_clear,
      output write_valid,
      output write_link,
      output write_entry,
      output write_set,
      output write_pixel,
      input write_done,
      input write_refused,
      output read_valid,
      output read_kind,
      output read_link,
      output read_index,
      input read_done,
      input read_data,
      input counter_step
  );

  modport monitor(
      input hot_interval,
      input hot_nominate,
      input hot_threshold,
      input mask_links,
      input auto_links,
      input restart,
      input hot_clear,
      input map_clear,
      input write_valid,
      input write_link,
      input write_entry,
      input write_set,
      input write_pixel,
      output write_done,
      output write_refused,
      input read_valid,
      input read_kind,
      input read_link,
      input read_index,
      output read_done,
      output read_data,
      output counter_step
  );
endinterface
