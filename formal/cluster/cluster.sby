# One cluster finder with two open clusters and a size limit of three
# pixels, with every coordinate, ToT, flag and close free and a reset at any
# time. The conserve task proves by induction at depth 1, with lemmas of the
# finder's ring, that the pixels of every crossing's clusters add up to its
# hits (in 16-bit counts), and the order task that every cluster word leaves
# after the closes before its crossing and before its own close. The reach
# task shows a full table, a size-limit split and a close after both.
[tasks]
conserve
order
reach

[options]
~reach: mode prove
~reach: depth 1
reach: mode cover
reach: depth 20

[engines]
~reach: smtbmc bitwuzla
reach: smtbmc yices

[script]
conserve: read_slang -D CONSERVE -D LEMMAS akt_pkg.sv akt_cluster_finder.sv akt_cluster_formal.sv --top akt_cluster_formal
order: read_slang -D ORDER -D LEMMAS akt_pkg.sv akt_cluster_finder.sv akt_cluster_formal.sv --top akt_cluster_formal
reach: read_slang -D REACH akt_pkg.sv akt_cluster_finder.sv akt_cluster_formal.sv --top akt_cluster_formal
prep -top akt_cluster_formal
memory_map
opt_clean

[files]
../../rtl/akt_pkg.sv
../../rtl/cluster/akt_cluster_finder.sv
akt_cluster_formal.sv
