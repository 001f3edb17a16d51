// Window-complete triggers to the matcher, and their completion
interface akt_trig_if;
  import akt_pkg::*;

  // One stream a class, each in trigger order
  logic [NumClasses-1:0] valid;
  logic [NumClasses-1:0] ready;
  trig_rec_t [NumClasses-1:0] rec;

  // Matcher has read every list of a trigger. The trigger unit ignores it,
  // and the checker uses it to check the order against frag_done.
  logic read_done;
  trig_idx_t read_done_slot;

  // Last beat of a fragment left its port, so its slot and pins can go
  logic [NumClasses-1:0] frag_done;

  modport trigger(
      output valid,
      output rec,
      input ready,
      input read_done,
      input read_done_slot,
      input frag_done
  );

  modport matcher(
      input valid,
      input rec,
      output ready,
      output read_done,
      output read_done_slot
  );

  modport builder(output frag_done);
endinterface
