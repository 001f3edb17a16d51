../rtl/akt_pkg.sv
../rtl/if/akt_cfg_if.sv
../rtl/if/akt_xing_if.sv
../rtl/if/akt_lane_if.sv
../rtl/if/akt_net_if.sv
../rtl/if/akt_stat_if.sv
../rtl/ram/akt_ram_1r1w.sv
../rtl/queues/akt_queue_candidates.sv
../rtl/queues/akt_ingress_queue.sv
../rtl/queues/akt_queue_pair_steer.sv
../rtl/queues/akt_ingress_queues.sv
-GNUM_LINKS=16
-GRING_DEPTH=512
