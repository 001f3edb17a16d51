// Fragment words from the matcher contexts to the fragment builder
interface akt_frag_if;
  import akt_pkg::*;

  // One stream a class. A transfer carries two words (word 0 in bits 31:0),
  // or one word when it ends the fragment.
  logic [NumClasses-1:0] valid;
  logic [NumClasses-1:0] ready;
  logic [NumClasses-1:0][2*HitW-1:0] data;
  logic [NumClasses-1:0] pair;
  logic [NumClasses-1:0] last;

  // Context still holds a trigger of that class
  logic [NumClasses-1:0] busy;

  modport matcher(output valid, output data, output pair, output last, output busy, input ready);

  modport builder(input valid, input data, input pair, input last, input busy, output ready);
endinterface
