akt_queue_candidates.sv
akt_ingress_queue.sv
akt_queue_pair_steer.sv
akt_ingress_queues.sv
