-F akt_common.f
-F ingress/files.f
-F cluster/files.f
-F queues/files.f
-F network/files.f
-F bank/files.f
-F directory/files.f
-F matcher/files.f
-F regs/files.f
-F monitor/files.f
akt_top.sv
