// Configuration from the register block
interface akt_cfg_if #(
    parameter int NUM_LINKS = 16
);
  import akt_pkg::*;

  logic run;
  logic active;
  logic [XingW-1:0] enable_xing;
  logic [BcidW-1:0] orbit_len;
  logic orbit_len_written;
  logic [LatencyW-1:0] latency;
  logic [WindowW-1:0] window;
  logic [OffsetW-1:0] offset;
  logic [MarginW-1:0] late_margin;
  logic [WeightW-1:0] spy_weight;
  logic [PoliceRateW-1:0] police_rate;
  logic [PoliceBurstW-1:0] police_burst;
  logic [TrigCountW-1:0] trig_busy_level;
  logic [UsedCellsW:0] buf_busy_level;
  logic [NUM_LINKS-1:0][QuotaW:0] link_reserve;
  logic [NUM_LINKS-1:0][QuotaW:0] link_cap;
  logic [NUM_LINKS-1:0] resync;
  logic [NUM_LINKS-1:0] cluster_enable;

  modport regs(
      output run,
      output active,
      output enable_xing,
      output orbit_len,
      output orbit_len_written,
      output latency,
      output window,
      output offset,
      output late_margin,
      output spy_weight,
      output police_rate,
      output police_burst,
      output trig_busy_level,
      output buf_busy_level,
      output link_reserve,
      output link_cap,
      output resync,
      output cluster_enable
  );

  modport unit(
      input run,
      input active,
      input enable_xing,
      input orbit_len,
      input orbit_len_written,
      input latency,
      input window,
      input offset,
      input late_margin,
      input spy_weight,
      input police_rate,
      input police_burst,
      input trig_busy_level,
      input buf_busy_level,
      input link_reserve,
      input link_cap,
      input resync,
      input cluster_enable
  );
endinterface
