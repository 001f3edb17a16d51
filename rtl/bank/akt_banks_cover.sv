// Cover points of the banks, on their interfaces
module akt_banks_cover
  import akt_pkg::*;
#(
    parameter int NUM_BANKS = 16
) (
    input logic clk,
    input logic rst,

    input logic [NUM_BANKS-1:0] net_valid,
    input logic [NUM_BANKS-1:0] net_ready,

    input logic [NUM_BANKS-1:0] acquire_valid,
    input logic [NUM_BANKS-1:0] acquire_grant,
    input logic [NUM_BANKS-1:0] acquire_pair,

    input logic       [NUM_BANKS-1:0] dir_valid,
    input dir_entry_t [NUM_BANKS-1:0] dir_entry,

    input logic [NUM_BANKS-1:0] walk_valid,
    input logic [NUM_BANKS-1:0] walk_ready,

    input logic [NUM_BANKS-1:0] splice_valid,
    input logic [NUM_BANKS-1:0] splice_ready,

    input logic [NUM_BANKS-1:0] stored,
    input logic [NUM_BANKS-1:0] quota_drop,

    input logic [NUM_BANKS-1:0] rsp_valid,
    input logic [NUM_BANKS-1:0] rsp_void,
    input ecc_status_e [NUM_BANKS-1:0] data_status,
    input ecc_status_e [NUM_BANKS-1:0] pointer_status,
    input logic [NUM_BANKS-1:0][RetiredW-1:0] retired,
    input logic [NUM_BANKS-1:0] inject_used
);

  logic [NUM_BANKS-1:0] splice_fire;
  logic [NUM_BANKS-1:0] close_empty;
  logic [NUM_BANKS-1:0] close_flagged;
  logic [NUM_BANKS-1:0] close_long;

  logic [NUM_BANKS-1:0] data_clean;
  logic [NUM_BANKS-1:0] data_corrected;
  logic [NUM_BANKS-1:0] data_uncorrectable;
  logic [NUM_BANKS-1:0] pointer_corrected;
  logic [NUM_BANKS-1:0] pointer_uncorrectable;
  logic [NUM_BANKS-1:0] void_read;
  logic [NUM_BANKS-1:0] retire;
  logic [NUM_BANKS-1:0][RetiredW-1:0] retired_q;

  assign splice_fire = splice_valid & splice_ready;

  always_ff @(posedge clk) begin
    retired_q <= retired;
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign close_empty[bank] = dir_valid[bank] && dir_entry[bank].count == '0;
    assign close_flagged[bank] = dir_valid[bank] && dir_entry[bank].flags != '0
        && dir_entry[bank].count != '0;
    assign close_long[bank] = dir_valid[bank] && dir_entry[bank].count > ListCountW'(8);

    assign data_clean[bank] = rsp_valid[bank] && !rsp_void[bank] &&
        data_status[bank] == ECC_CLEAN;
    assign data_corrected[bank] = data_status[bank] == ECC_CORRECTED;
    assign data_uncorrectable[bank] = data_status[bank] == ECC_UNCORRECTABLE;
    assign pointer_corrected[bank] = pointer_status[bank] == ECC_CORRECTED;
    assign pointer_uncorrectable[bank] = pointer_status[bank] == ECC_UNCORRECTABLE;
    assign void_read[bank] = rsp_valid[bank] && rsp_void[bank];
    assign retire[bank] = retired[bank] > retired_q[bank];
  end

  // Storage and quota
  c_hit_stored :
  cover property (@(posedge clk) disable iff (rst) stored != '0);

  c_quota_drop :
  cover property (@(posedge clk) disable iff (rst) quota_drop != '0);

  c_acquire_refused :
  cover property (@(posedge clk) disable iff (rst) (acquire_valid & ~acquire_grant) != '0);

  // Cluster pairs
  c_pair_granted :
  cover property (@(posedge clk) disable iff (rst)
      (acquire_valid & acquire_pair & acquire_grant) != '0);

  c_pair_refused :
  cover property (@(posedge clk) disable iff (rst)
      (acquire_valid & acquire_pair & ~acquire_grant) != '0);

  c_net_held :
  cover property (@(posedge clk) disable iff (rst) (net_valid & ~net_ready) != '0);

  // List closes
  c_close_empty_list :
  cover property (@(posedge clk) disable iff (rst) close_empty != '0);

  c_close_flagged_list :
  cover property (@(posedge clk) disable iff (rst) close_flagged != '0);

  c_close_long_list :
  cover property (@(posedge clk) disable iff (rst) close_long != '0);

  // Reads and frees meeting stores
  c_walk_held :
  cover property (@(posedge clk) disable iff (rst) (walk_valid & ~walk_ready) != '0);


  c_splice_held :
  cover property (@(posedge clk) disable iff (rst) (splice_valid & ~splice_ready) != '0);

  c_store_with_splice :
  cover property (@(posedge clk) disable iff (rst) (stored & splice_fire) != '0);

  // Check outcomes. A clean pointer is every walk answer that is not void
  // and not flagged.
  c_ecc_data_clean :
  cover property (@(posedge clk) disable iff (rst) data_clean != '0);

  c_ecc_data_corrected :
  cover property (@(posedge clk) disable iff (rst) data_corrected != '0);

  c_ecc_data_uncorrectable :
  cover property (@(posedge clk) disable iff (rst) data_uncorrectable != '0);

  c_ecc_pointer_clean :
  cover property (@(posedge clk) disable iff (rst)
      (rsp_valid & ~rsp_void & ~pointer_corrected & ~pointer_uncorrectable) != '0);

  c_ecc_pointer_corrected :
  cover property (@(posedge clk) disable iff (rst) pointer_corrected != '0);

  c_ecc_pointer_uncorrectable :
  cover property (@(posedge clk) disable iff (rst) pointer_uncorrectable != '0);

  c_ecc_void_read :
  cover property (@(posedge clk) disable iff (rst) void_read != '0);

  c_ecc_retire :
  cover property (@(posedge clk) disable iff (rst) retire != '0);

  c_ecc_inject_used :
  cover property (@(posedge clk) inject_used != '0);

endmodule

bind akt_banks akt_banks_cover #(
    .NUM_BANKS(NUM_BANKS)
) u_cover (
    .clk          (clk),
    .rst          (rst),
    .net_valid    (net.valid),
    .net_ready    (net.ready),
    .acquire_valid(quota.acquire_valid),
    .acquire_grant(quota.acquire_grant),
    .acquire_pair (quota.acquire_pair),
    .dir_valid    (dir_wr.valid),
    .dir_entry    (dir_wr.entry),
    .walk_valid   (walk.req_valid),
    .walk_ready   (walk.req_ready),
    .splice_valid (splice.valid),
    .splice_ready (splice.ready),
    .stored       (stat.stored),
    .quota_drop   (stat.quota_drop),
    .rsp_valid    (walk.rsp_valid),
    .rsp_void     (walk.rsp_void),
    .data_status  (ecc.data_status),
    .pointer_status(ecc.pointer_status),
    .retired      (ecc.retired),
    .inject_used  (ecc.inject_used)
);
