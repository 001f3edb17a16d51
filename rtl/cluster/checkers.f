akt_cluster_finder_checker.sv
akt_cluster_finder_cover.sv
akt_cluster_finders_checker.sv
