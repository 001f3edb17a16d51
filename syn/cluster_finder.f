../rtl/akt_pkg.sv
../rtl/cluster/akt_cluster_finder.sv
