akt_matcher_checker.sv
akt_match_frontend_checker.sv
akt_match_walker_checker.sv
akt_match_output_checker.sv
akt_match_patch_checker.sv
akt_fragment_builder_checker.sv
akt_matcher_cover.sv
akt_fragment_builder_cover.sv
