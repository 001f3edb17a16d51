// Proof harness of one monitor's mask table and candidates. The map is cut
// away, so the taps and the hits it hands on, with their nominations, are
// free.
module akt_monitor_table_formal
  import akt_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic datapath_rst,

    input logic  [HotIntervalW-1:0] hot_interval,
    input logic  [   HotLevelW-1:0] hot_threshold,
    input logic                     mask_link,
    input logic                     auto_link,
    input logic                     restart,
    input logic                     hot_clear,
    input xing_t                    now,

    input logic                  write_valid,
    input logic   [MaskIdxW-1:0] write_entry,
    input logic                  write_set,
    input pixel_t                write_pixel,

    input logic                   masked,
    input logic [MaskEntries-1:0] masked_entry,

    input logic   tap_held,
    input logic   hit_valid,
    input pixel_t hit_pixel,
    input logic   hit_nominate
);

  localparam int EndW = XingW < HotIntervalMax + 2 ? XingW : HotIntervalMax + 2;

  logic                                                 write_done;
  logic                                                 write_refused;
  logic                                                 insert_valid;
  pixel_t                                               insert_pixel;
  logic                                                 mask_on;
  mask_entry_t [  MaskEntries-1:0]                      entry;
  logic        [  MaskEntries-1:0][     MaskCountW-1:0] entry_count;
  logic                                                 masked_hit;
  logic                                                 hot_masked;
  logic                                                 mask_full;
  logic                                                 nominated;
  logic                                                 nomination_lost;
  logic        [HotCandidates-1:0]                      candidate_valid;
  pixel_t      [HotCandidates-1:0]                      candidate_pixel;
  logic        [HotCandidates-1:0][CandidateCountW-1:0] candidate_count;
  logic        [HotCandidates-1:0][           EndW-1:0] candidate_end;

  akt_pixel_mask u_mask (
      .clk(clk),
      .rst(rst),
      .mask_link(mask_link),
      .hot_clear(hot_clear),
      .write_valid(write_valid),
      .write_entry(write_entry),
      .write_set(write_set),
      .write_pixel(write_pixel),
      .write_done(write_done),
      .write_refused(write_refused),
      .insert_valid(insert_valid),
      .insert_pixel(insert_pixel),
      .masked(masked),
      .masked_entry(masked_entry),
      .mask_on(mask_on),
      .entry(entry),
      .entry_count(entry_count),
      .masked_hit(masked_hit),
      .hot_masked(hot_masked),
      .mask_full(mask_full)
  );

  akt_pixel_candidates u_candidates (
      .clk(clk),
      .rst(rst),
      .datapath_rst(datapath_rst),
      .hot_interval(hot_interval),
      .hot_threshold(hot_threshold),
      .auto_link(auto_link),
      .restart(restart),
      .now(now),
      .tap_held(tap_held),
      .hit_valid(hit_valid),
      .hit_pixel(hit_pixel),
      .hit_nominate(hit_nominate),
      .entry(entry),
      .insert_valid(insert_valid),
      .insert_pixel(insert_pixel),
      .nominated(nominated),
      .nomination_lost(nomination_lost),
      .candidate_valid(candidate_valid),
      .candidate_pixel(candidate_pixel),
      .candidate_count(candidate_count),
      .candidate_end(candidate_end)
  );

  // The run opens with a reset, and a reset can come at any time after it
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // Writes come at least two cycles apart, as the register block sends them
  logic write_last;

  always_ff @(posedge clk) begin
    if (rst) begin
      write_last <= 1'b0;
    end else begin
      write_last <= write_valid;
    end
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end
    assume (!(write_valid && write_last));
    assume (int'(hot_interval) >= HotIntervalMin && int'(hot_interval) <= HotIntervalMax);
    assume (hot_threshold != '0);
  end

  // Uniqueness of the table and of the candidates, and the lemmas of the
  // write in flight: its request register follows the request, an accepted
  // write is applied before the next is checked, and no other entry holds
  // the pixel that it is about to set
  logic mask_unique;
  logic candidates_unique;
  logic apply_alone;

  always_comb begin
    mask_unique = 1'b1;
    apply_alone = 1'b1;
    for (int i = 0; i < MaskEntries; i++) begin
      for (int j = i + 1; j < MaskEntries; j++) begin
        if (entry[i].valid && entry[j].valid && entry[i].pixel == entry[j].pixel) begin
          mask_unique = 1'b0;
        end
      end
      if (u_mask.apply_valid && u_mask.apply_set && !u_mask.apply_slot[i] && entry[i].valid &&
          entry[i].pixel == u_mask.apply_pixel) begin
        apply_alone = 1'b0;
      end
    end
    candidates_unique = 1'b1;
    for (int i = 0; i < HotCandidates; i++) begin
      for (int j = i + 1; j < HotCandidates; j++) begin
        if (candidate_valid[i] && candidate_valid[j] && candidate_pixel[i] == candidate_pixel[j]) begin
          candidates_unique = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (started && !rst) begin
`ifdef UNIQUE
      a_mask_unique : assert (mask_unique);
      a_candidates_unique : assert (candidates_unique);
      a_write_last : assert (u_mask.write_pending == write_last);
      a_write_apart : assert (!(u_mask.write_pending && u_mask.apply_valid));
      a_apply_alone : assert (apply_alone);
`endif
`ifdef REACH
      c_insert_meets_write : cover (u_mask.apply_valid && insert_valid && u_mask.take != '0);
      c_insert_dropped_by_write : cover (u_mask.write_done && insert_valid && u_mask.insert_seen);
      c_hot_masked : cover (hot_masked);
      c_duplicate_refused : cover (write_refused && u_mask.write_set_q);
      c_nomination_lost : cover (nomination_lost);
`endif
    end
  end

endmodule
