// Hot-pixel candidates of one link. A nominated pixel takes the lowest free
// candidate, which then counts every tapped hit of that pixel until its end
// crossing. Once NOW passes the end, the lowest ended candidate is freed each
// cycle and, if its count reached the threshold, offered to the mask table.
// The settings that a hit meets are taken in its tap cycle and follow it
// through the map's two stages, beside the lane's word on whether the table
// held its pixel.
module akt_pixel_candidates
  import akt_pkg::*;
#(
    localparam int EndW = XingW < HotIntervalMax + 2 ? XingW : HotIntervalMax + 2
) (
    input logic clk,
    input logic rst,
    input logic datapath_rst,

    input logic  [HotIntervalW-1:0] hot_interval,
    input logic  [   HotLevelW-1:0] hot_threshold,
    input logic                     auto_link,
    input logic                     restart,
    // Only the low bits of NOW reach the end compare
    /* verilator lint_off UNUSEDSIGNAL */
    input xing_t                    now,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     tap_held,

    input logic   hit_valid,
    input pixel_t hit_pixel,
    input logic   hit_nominate,

    input mask_entry_t [MaskEntries-1:0] entry,

    output logic   insert_valid,
    output pixel_t insert_pixel,
    output logic   nominated,
    output logic   nomination_lost,

    output logic   [HotCandidates-1:0]                      candidate_valid,
    output pixel_t [HotCandidates-1:0]                      candidate_pixel,
    output logic   [HotCandidates-1:0][CandidateCountW-1:0] candidate_count,
    output logic   [HotCandidates-1:0][           EndW-1:0] candidate_end
);

  typedef logic [EndW-1:0] end_t;

  function automatic logic [HotCandidates-1:0] lowest_one(input logic [HotCandidates-1:0] bits);
    return bits & ~(bits - 1'b1);
  endfunction

  // Tap context, two cycles behind the tap like the map's hits. A mask
  // entry blocks a nomination as the table stood when the lane compared the
  // hit's word, which the lane reports with the tap.
  end_t now_tap;
  end_t now_hit;
  logic [HotIntervalW-1:0] interval_tap;
  logic [HotIntervalW-1:0] interval_hit;
  logic auto_tap;
  logic auto_hit;
  logic held_tap;
  logic held_hit;

  always_ff @(posedge clk) begin
    now_tap <= end_t'(now);
    now_hit <= now_tap;
    interval_tap <= hot_interval;
    interval_hit <= interval_tap;
    auto_tap <= auto_link;
    auto_hit <= auto_tap;
    held_tap <= tap_held;
    held_hit <= held_tap;
  end

  // Pixel compares
  logic [HotCandidates-1:0] match;
  logic [HotCandidates-1:0] ended;
  logic [  MaskEntries-1:0] inserted;
  logic                     pending_insert;

  for (genvar j = 0; j < HotCandidates; j++) begin : g_compare
    end_t remaining;

    assign remaining = candidate_end[j] - now_hit;
    assign match[j]  = candidate_valid[j] && candidate_pixel[j] == hit_pixel;
    assign ended[j]  = candidate_valid[j] && (remaining == '0 || remaining[EndW-1]);
  end

  // A pixel confirmed while its hit was in the map is held by then, although
  // the hit's own table did not have it
  for (genvar k = 0; k < MaskEntries; k++) begin : g_table
    assign inserted[k] = entry[k].valid && entry[k].automatic_entry && entry[k].pixel == hit_pixel;
  end

  assign pending_insert = insert_valid && insert_pixel == hit_pixel;

  // Nomination
  logic                     nominate;
  logic                     flush;
  logic [HotCandidates-1:0] free;
  logic [HotCandidates-1:0] take;

  // A restart frees a candidate that holds the pixel at the same edge, so
  // the hit behind it nominates afresh
  assign flush = restart || datapath_rst;
  assign nominate = hit_valid && hit_nominate && auto_hit && !datapath_rst &&
      (match == '0 || restart) && !held_hit && inserted == '0 && !pending_insert;
  assign free = restart ? '1 : ~candidate_valid;
  assign take = nominate ? lowest_one(free) : '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      nominated <= 1'b0;
      nomination_lost <= 1'b0;
    end else begin
      nominated <= take != '0;
      nomination_lost <= nominate && free == '0;
    end
  end

  // End of the interval
  logic   [HotCandidates-1:0] retire;
  logic                       confirm;
  pixel_t                     retire_pixel;

  assign retire = flush ? '0 : lowest_one(ended);

  always_comb begin
    confirm = 1'b0;
    retire_pixel = '0;
    for (int j = 0; j < HotCandidates; j++) begin
      if (retire[j]) begin
        confirm = candidate_count[j] >= hot_threshold;
        retire_pixel = candidate_pixel[j];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      insert_valid <= 1'b0;
    end else begin
      insert_valid <= confirm;
    end
  end

  always_ff @(posedge clk) begin
    insert_pixel <= retire_pixel;
  end

  // Candidate entries
  end_t end_xing;

  assign end_xing = now_hit + (end_t'(1) << interval_hit);

  always_ff @(posedge clk) begin
    if (rst) begin
      candidate_valid <= '0;
    end else begin
      candidate_valid <= (flush ? '0 : candidate_valid & ~retire) | take;
    end
  end

  for (genvar j = 0; j < HotCandidates; j++) begin : g_entry
    always_ff @(posedge clk) begin
      if (take[j]) begin
        candidate_pixel[j] <= hit_pixel;
        candidate_count[j] <= CandidateCountW'(1);
        candidate_end[j]   <= end_xing;
      end else if (hit_valid && match[j] && !ended[j] && !(&candidate_count[j])) begin
        candidate_count[j] <= candidate_count[j] + 1'b1;
      end
    end
  end

endmodule
