// Armed state of a bank's error injection, made visible to the proof of M39
module akt_inject_armed (
    input  logic match,
    input  logic used,
    (* keep *)
    output logic armed
);

  assign armed = match && !used;

endmodule

bind akt_bank_frontend akt_inject_armed u_inject_armed (
    .match(inject_match_q),
    .used (inject_used_q),
    .armed()
);
