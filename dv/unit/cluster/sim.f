-F ../../../rtl/akt_common.f
-F ../../../rtl/cluster/files.f
-F ../../../rtl/cluster/checkers.f
akt_cluster_finder_tb.sv
akt_cluster_finders_tb.sv
