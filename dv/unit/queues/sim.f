-F ../../../rtl/akt_common.f
-F ../../../rtl/macro_models/models.f
-F ../../../rtl/queues/files.f
-F ../../../rtl/queues/checkers.f
akt_ingress_queues_tb.sv
