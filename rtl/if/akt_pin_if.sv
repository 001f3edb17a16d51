// Pin counts per ring slot and the collector's admission test
interface akt_pin_if;
  import akt_pkg::*;

  // Trigger unit pins and unpins one slot a cycle each
  logic inc_valid;
  slot_t inc_slot;
  logic dec_valid;
  slot_t dec_slot;

  // Collector asks whether a slot is pinned
  slot_t query_slot;
  logic query_pinned;

  // Admission, decided by the collector in the cycle it is asked
  logic admit_valid;
  xing_t admit_first;
  logic admit_expired;

  // Collector is held by a pin past the retention age
  logic held;

  // NOW - g, from the collector
  collect_lag_t lag;

  // A trigger past its expiry test and not yet pinned guards g
  logic hold;

  modport trigger(
      output inc_valid,
      output inc_slot,
      output dec_valid,
      output dec_slot,
      output admit_valid,
      output admit_first,
      input admit_expired,
      input held,
      input lag,
      output hold
  );

  modport directory(
      input inc_valid,
      input inc_slot,
      input dec_valid,
      input dec_slot,
      input query_slot,
      output query_pinned
  );

  modport collector(
      output query_slot,
      input query_pinned,
      input admit_valid,
      input admit_first,
      output admit_expired,
      output held,
      output lag,
      input hold
  );
endinterface
