// Events and status gathered by the register block
interface akt_stat_if #(
    parameter int NUM_LINKS = 16
);
  import akt_pkg::*;

  // Link ingress
  logic [NUM_LINKS-1:0] late_hit;
  logic [NUM_LINKS-1:0] police_drop;
  logic [NUM_LINKS-1:0] unlocked_drop;
  logic [NUM_LINKS-1:0] link_error;
  logic [NUM_LINKS-1:0] locked;
  logic orbit_error;

  // Cluster finders
  logic [NUM_LINKS-1:0] cluster_sent;
  logic [NUM_LINKS-1:0] split_full;
  logic [NUM_LINKS-1:0] split_size;

  // Ingress queues
  logic [NUM_LINKS-1:0] overflow_drop;

  // Bank front ends, one event a bank
  logic [NUM_LINKS-1:0] stored;
  link_idx_t [NUM_LINKS-1:0] stored_link;
  logic [NUM_LINKS-1:0] quota_drop;
  link_idx_t [NUM_LINKS-1:0] quota_drop_link;

  // Trigger unit
  logic accept;
  logic roi_accept;
  logic expired;
  logic cmd_error;
  logic cmd_unknown;
  logic [TrigCountW-1:0] in_flight;
  logic busy;
  logic cmd_held;

  // Fragment builder
  logic [NumClasses-1:0] fragment;
  logic [NumClasses-1:0] port_idle;

  modport ingress(
      output late_hit,
      output police_drop,
      output unlocked_drop,
      output link_error,
      output locked,
      output orbit_error
  );

  modport clusters(output cluster_sent, output split_full, output split_size);

  modport queues(output overflow_drop);

  modport banks(output stored, output stored_link, output quota_drop, output quota_drop_link);

  modport trigger(
      output accept,
      output roi_accept,
      output expired,
      output cmd_error,
      output cmd_unknown,
      output in_flight,
      output busy,
      output cmd_held
  );

  modport builder(output fragment, output port_idle);

  modport regs(
      input late_hit,
      input police_drop,
      input unlocked_drop,
      input link_error,
      input locked,
      input orbit_error,
      input cluster_sent,
      input split_full,
      input split_size,
      input overflow_drop,
      input stored,
      input stored_link,
      input quota_drop,
      input quota_drop_link,
      input accept,
      input roi_accept,
      input expired,
      input cmd_error,
      input cmd_unknown,
      input in_flight,
      input busy,
      input cmd_held,
      input fragment,
      input port_idle
  );
endinterface
