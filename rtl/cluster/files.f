akt_cluster_finder.sv
akt_cluster_finders.sv
