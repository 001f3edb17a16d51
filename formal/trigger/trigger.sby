# Trigger unit at 4 links (16 in the links16 task), an 8-slot ring and 4
# triggers, on a package with narrow crossings, bcids, orbits and ids, with
# every input free. The framing and links16 tasks prove by k-induction, with
# lemmas of the unit, that each class hands off one trigger per command of
# that class, in order, with the class, bcid and id of its command word and
# the links of its mask beat, that an erroneous mask is a command error and
# expired, that a mask beat is never an unknown command, and that the held
# command word survives the data-path reset but not the block reset. The
# held task adds the expiry of a trigger taken past the stall limit, counting
# the strobes a held command word waited, and of one whose command word was
# held through a disable, and that the first stage's expired flag is the
# stall rule exactly, each port strobe taken with cmd_tready of its own
# cycle. The reach task shows the cases that matter.
[tasks]
framing
links16
held
reach

[options]
framing: mode prove
framing: depth 4
links16: mode prove
links16: depth 4
held: mode prove
held: depth 4
reach: mode cover
reach: depth 16

[engines]
smtbmc yices

[script]
!sed -e 's/XingW = 32;/XingW = 12;/' -e 's/XingLowW = 16;/XingLowW = 10;/' -e 's/OrbitW = 32;/OrbitW = 2;/' -e 's/TrigIdW = 32;/TrigIdW = 4;/' -e 's/BcidW = 12;/BcidW = 4;/' -e 's/LatencyW = 12;/LatencyW = 4;/' akt_pkg.sv > akt_pkg_narrow.sv
!grep -c -E ' (XingW = 12|XingLowW = 10|OrbitW = 2|TrigIdW = 4|BcidW = 4|LatencyW = 4);' akt_pkg_narrow.sv | grep -qx 6
framing: read_slang -D LEMMAS akt_pkg_narrow.sv akt_cfg_if.sv akt_xing_if.sv akt_pin_if.sv akt_quota_if.sv akt_trig_if.sv akt_stat_if.sv akt_trigger_intake.sv akt_trigger_unit.sv akt_trigger_formal.sv --top akt_trigger_formal
links16: read_slang -G NUM_LINKS=16 -D LEMMAS akt_pkg_narrow.sv akt_cfg_if.sv akt_xing_if.sv akt_pin_if.sv akt_quota_if.sv akt_trig_if.sv akt_stat_if.sv akt_trigger_intake.sv akt_trigger_unit.sv akt_trigger_formal.sv --top akt_trigger_formal
held: read_slang -D LEMMAS -D HELD akt_pkg_narrow.sv akt_cfg_if.sv akt_xing_if.sv akt_pin_if.sv akt_quota_if.sv akt_trig_if.sv akt_stat_if.sv akt_trigger_intake.sv akt_trigger_unit.sv akt_trigger_formal.sv --top akt_trigger_formal
reach: read_slang akt_pkg_narrow.sv akt_cfg_if.sv akt_xing_if.sv akt_pin_if.sv akt_quota_if.sv akt_trig_if.sv akt_stat_if.sv akt_trigger_intake.sv akt_trigger_unit.sv akt_trigger_formal.sv --top akt_trigger_formal
prep -top akt_trigger_formal
memory_map
opt_clean

[files]
../../rtl/akt_pkg.sv
../../rtl/if/akt_cfg_if.sv
../../rtl/if/akt_xing_if.sv
../../rtl/if/akt_pin_if.sv
../../rtl/if/akt_quota_if.sv
../../rtl/if/akt_trig_if.sv
../../rtl/if/akt_stat_if.sv
../../rtl/directory/akt_trigger_intake.sv
../../rtl/directory/akt_trigger_unit.sv
akt_trigger_formal.sv
