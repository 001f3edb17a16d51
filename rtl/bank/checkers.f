akt_secded_checker.sv
akt_bank_frontend_checker.sv
akt_cell_allocator_checker.sv
akt_buffer_manager_checker.sv
akt_banks_cover.sv
