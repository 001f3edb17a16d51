// Directory read of one crossing across every bank
interface akt_dir_rd_if #(
    parameter int NUM_BANKS = 16
);
  import akt_pkg::*;

  logic req_valid;
  logic req_ready;
  xing_t req_xing;
  logic rsp_valid;
  xing_t rsp_xing;
  dir_entry_t [NUM_BANKS-1:0] rsp_entry;

  modport client(
      output req_valid,
      output req_xing,
      input req_ready,
      input rsp_valid,
      input rsp_xing,
      input rsp_entry
  );

  modport directory(
      input req_valid,
      input req_xing,
      output req_ready,
      output rsp_valid,
      output rsp_xing,
      output rsp_entry
  );
endinterface
