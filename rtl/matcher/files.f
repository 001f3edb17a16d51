akt_frag_if.sv
akt_match_frontend.sv
akt_match_walker.sv
akt_match_patch.sv
akt_match_output.sv
akt_matcher.sv
akt_fragment_builder.sv
