-F ../../../rtl/akt_common.f
-F ../../../rtl/macro_models/models.f
-F ../../../rtl/matcher/files.f
-F ../../../rtl/matcher/checkers.f
tb_matcher.sv
