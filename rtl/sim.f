-F macro_models/models.f
-F ingress/checkers.f
-F cluster/checkers.f
-F queues/checkers.f
-F network/checkers.f
-F bank/checkers.f
-F directory/checkers.f
-F matcher/checkers.f
-F regs/checkers.f
-F monitor/checkers.f
