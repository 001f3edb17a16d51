akt_matcher_checker.sv
akt_match_walker_checker.sv
akt_match_output_checker.sv
akt_fragment_builder_checker.sv
