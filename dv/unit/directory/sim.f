-F ../../../rtl/akt_common.f
-F ../../../rtl/macro_models/models.f
-F ../../../rtl/directory/files.f
-F ../../../rtl/directory/checkers.f
tb_directory.sv
