akt_ingress_queue_checker.sv
akt_ingress_queues_checker.sv
akt_ingress_queues_cover.sv
