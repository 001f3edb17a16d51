// Matcher walk reads of list cells. The hit and the next cell are answered two
// cycles after acceptance, and the next cell also one cycle after on rsp_link,
// raw and before its check. rsp_next is the corrected pointer.
interface akt_walk_if #(
    parameter int NUM_BANKS = 16
);
  import akt_pkg::*;

  logic [NUM_BANKS-1:0] req_valid;
  logic [NUM_BANKS-1:0] req_ready;
  cell_t [NUM_BANKS-1:0] req_cell;
  logic [NUM_BANKS-1:0][WalkTagW-1:0] req_tag;
  walk_source_e [NUM_BANKS-1:0] req_source;
  logic [NUM_BANKS-1:0] rsp_valid;
  hit_word_t [NUM_BANKS-1:0] rsp_hit;
  cell_t [NUM_BANKS-1:0] rsp_next;
  cell_t [NUM_BANKS-1:0] rsp_link;
  logic [NUM_BANKS-1:0][WalkTagW-1:0] rsp_tag;
  logic [NUM_BANKS-1:0] rsp_void;
  logic [NUM_BANKS-1:0] rsp_hit_error;
  ecc_status_e [NUM_BANKS-1:0] rsp_next_status;

  modport matcher(
      output req_valid,
      output req_cell,
      output req_tag,
      output req_source,
      input req_ready,
      input rsp_valid,
      input rsp_hit,
      input rsp_next,
      input rsp_link,
      input rsp_tag,
      input rsp_void,
      input rsp_hit_error,
      input rsp_next_status
  );

  modport bank(
      input req_valid,
      input req_cell,
      input req_tag,
      input req_source,
      output req_ready,
      output rsp_valid,
      output rsp_hit,
      output rsp_next,
      output rsp_link,
      output rsp_tag,
      output rsp_void,
      output rsp_hit_error,
      output rsp_next_status
  );
endinterface
