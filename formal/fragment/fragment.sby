# Fragment builder: beats leave once, in order, unchanged and on time
[tasks]
order
reach

[options]
order: mode prove
order: depth 4
reach: mode cover
reach: depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang akt_pkg.sv akt_frag_if.sv akt_trig_if.sv akt_stat_if.sv akt_fragment_builder.sv akt_fragment_formal.sv --top akt_fragment_formal
prep -top akt_fragment_formal

[files]
../../rtl/akt_pkg.sv
../../rtl/matcher/akt_frag_if.sv
../../rtl/if/akt_trig_if.sv
../../rtl/if/akt_stat_if.sv
../../rtl/matcher/akt_fragment_builder.sv
akt_fragment_formal.sv
