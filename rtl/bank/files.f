akt_alloc_if.sv
akt_secded_encode.sv
akt_secded_decode.sv
akt_link_ram.sv
akt_cell_allocator.sv
akt_bank_frontend.sv
akt_banks.sv
akt_buffer_manager.sv
