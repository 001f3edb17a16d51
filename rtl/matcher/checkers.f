akt_matcher_checker.sv
akt_fragment_builder_checker.sv
