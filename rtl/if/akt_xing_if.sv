// Crossing time base and the frontiers every unit orders against
interface akt_xing_if;
  import akt_pkg::*;

  // From the link ingress
  logic strobe;
  logic loaded;
  bcid_t bcid;
  orbit_t orbit;
  xing_t now;
  xing_t horizon;

  // From the crossing directory
  xing_t sealed;

  // From the garbage collector
  xing_t collect;

  modport ingress(
      output strobe,
      output loaded,
      output bcid,
      output orbit,
      output now,
      output horizon,
      input sealed,
      input collect
  );

  modport directory(
      input strobe,
      input loaded,
      input bcid,
      input orbit,
      input now,
      input horizon,
      output sealed,
      input collect
  );

  modport collector(
      input strobe,
      input loaded,
      input bcid,
      input orbit,
      input now,
      input horizon,
      input sealed,
      output collect
  );

  modport reader(
      input strobe,
      input loaded,
      input bcid,
      input orbit,
      input now,
      input horizon,
      input sealed,
      input collect
  );
endinterface
