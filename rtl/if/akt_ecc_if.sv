// Bank RAM error injection and check outcomes, between the register block
// and the banks
interface akt_ecc_if #(
    parameter int NUM_BANKS = 16
);
  // Names are taken from the package by scope, because data_syndrome is
  // also one of its functions.
  // Pending injection, a level. The pointer RAM takes mask bits 15:0.
  logic inject_valid;
  akt_pkg::link_idx_t inject_bank;
  akt_pkg::ecc_ram_e inject_ram;
  akt_pkg::data_code_t inject_mask;
  logic [NUM_BANKS-1:0] inject_used;

  // Outcome of each bank's walk read and link-RAM read, registered
  akt_pkg::ecc_status_e [NUM_BANKS-1:0] data_status;
  akt_pkg::cell_t [NUM_BANKS-1:0] data_cell;
  logic [NUM_BANKS-1:0][akt_pkg::DataCheckW-1:0] data_syndrome;
  akt_pkg::ecc_status_e [NUM_BANKS-1:0] pointer_status;
  akt_pkg::cell_t [NUM_BANKS-1:0] pointer_cell;
  logic [NUM_BANKS-1:0][akt_pkg::LinkCheckW-1:0] pointer_syndrome;

  logic [NUM_BANKS-1:0][akt_pkg::RetiredW-1:0] retired;

  modport regs(
      output inject_valid,
      output inject_bank,
      output inject_ram,
      output inject_mask,
      input inject_used,
      input data_status,
      input data_cell,
      input data_syndrome,
      input pointer_status,
      input pointer_cell,
      input pointer_syndrome,
      input retired
  );

  modport banks(
      input inject_valid,
      input inject_bank,
      input inject_ram,
      input inject_mask,
      output inject_used,
      output data_status,
      output data_cell,
      output data_syndrome,
      output pointer_status,
      output pointer_cell,
      output pointer_syndrome,
      output retired
  );
endinterface
