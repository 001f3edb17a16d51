../rtl/akt_pkg.sv
../rtl/if/akt_cfg_if.sv
../rtl/if/akt_trig_if.sv
../rtl/if/akt_dir_rd_if.sv
../rtl/if/akt_walk_if.sv
../rtl/ram/akt_ram_1r1w.sv
../rtl/matcher/akt_frag_if.sv
../rtl/matcher/akt_match_frontend.sv
../rtl/matcher/akt_match_walker.sv
../rtl/matcher/akt_match_patch.sv
../rtl/matcher/akt_match_output.sv
../rtl/matcher/akt_matcher.sv
-GNUM_LINKS=16
-GRING_DEPTH=512
