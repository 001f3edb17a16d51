// Cover points of one pixel monitor
module akt_pixel_monitor_cover
  import akt_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic                          write_refused,
    input logic                          hot_clear,
    input logic                          restart,
    input logic                          map_clear,
    input logic                          tap_valid,
    input logic                          automatic_held,
    input logic [NumMonitorCounters-1:0] counter_step,

    input logic b_count,
    input logic b_read,
    input logic c_count,
    input logic d_written,
    input logic forward_c,
    input logic forward_d,
    input logic from_ram,
    input logic interval_restart,
    input logic cleared_hit,
    input logic interval_reached,
    input logic port_read,
    input logic port_forced,

    input logic                                   apply_valid,
    input logic                                   insert_valid,
    input logic                                   insert_seen,
    input logic [MaskEntries-1:0]                 claim_slot,
    input logic [MaskEntries-1:0]                 insert_take,
    input logic [MaskEntries-1:0][MaskCountW-1:0] entry_count,

    input logic [HotCandidates-1:0] candidate_valid,
    input logic [HotCandidates-1:0][CandidateCountW-1:0] candidate_count,
    input logic nomination_blocked
);

  // Saturated counts, in any entry or candidate
  logic entry_count_full;
  logic candidate_count_full;

  always_comb begin
    entry_count_full = 1'b0;
    for (int k = 0; k < MaskEntries; k++) begin
      entry_count_full = entry_count_full || entry_count[k] == '1;
    end
    candidate_count_full = 1'b0;
    for (int j = 0; j < HotCandidates; j++) begin
      candidate_count_full = candidate_count_full || (candidate_valid[j] && candidate_count[j] == '1);
    end
  end

  default clocking @(posedge clk);
  endclocking

  // Counters
  c_masked_hit :
  cover property (disable iff (rst) counter_step[MON_CNT_MASKED_HITS]);

  c_map_missed :
  cover property (disable iff (rst) counter_step[MON_CNT_MAP_MISSED]);

  // Detection
  c_nomination :
  cover property (disable iff (rst) counter_step[MON_CNT_NOMINATIONS]);

  c_nomination_lost :
  cover property (disable iff (rst) counter_step[MON_CNT_NOMINATIONS_LOST]);

  c_nomination_blocked :
  cover property (disable iff (rst) nomination_blocked);

  c_confirmation :
  cover property (disable iff (rst) counter_step[MON_CNT_HOT_MASKED]);

  c_mask_full :
  cover property (disable iff (rst) counter_step[MON_CNT_MASK_FULL]);

  c_restart_held :
  cover property (disable iff (rst) restart && candidate_valid != '0);

  c_candidate_saturated :
  cover property (disable iff (rst) candidate_count_full);

  c_interval_restart :
  cover property (disable iff (rst) interval_restart);

  // Table
  c_write_refused :
  cover property (disable iff (rst) write_refused);

  c_write_meets_insert :
  cover property (disable iff (rst) apply_valid && insert_valid);

  c_insert_beside_claim :
  cover property (disable iff (rst) insert_take != '0 && claim_slot != '0);

  c_insert_dropped :
  cover property (disable iff (rst) insert_valid && insert_seen);

  c_hot_clear_meets_insert :
  cover property (disable iff (rst) hot_clear && insert_valid);

  c_hot_clear_automatic :
  cover property (disable iff (rst) hot_clear && automatic_held);

  c_entry_count_saturated :
  cover property (disable iff (rst) entry_count_full);

  // Map clear at each phase of a hit in flight
  c_clear_at_tap :
  cover property (disable iff (rst) map_clear && tap_valid);

  c_clear_in_add :
  cover property (disable iff (rst) map_clear && b_count);

  c_clear_in_write :
  cover property (disable iff (rst) map_clear && c_count);

  c_clear_after_write :
  cover property (disable iff (rst) map_clear && d_written);

  c_clear_meets_read :
  cover property (disable iff (rst) map_clear && (port_read || b_read));

  // A hit tapped in the clear's cycle, on its old interval count
  c_clear_at_tap_forward :
  cover property (disable iff (rst) cleared_hit && (forward_c || forward_d));

  c_clear_at_tap_nominates :
  cover property (disable iff (rst) cleared_hit && interval_reached);

  // Where the row of each hit comes from
  c_forward_one :
  cover property (disable iff (rst) b_count && forward_c);

  c_forward_two :
  cover property (disable iff (rst) b_count && forward_d);

  c_forward_ram :
  cover property (disable iff (rst) b_count && from_ram);

  c_read_forward :
  cover property (disable iff (rst) b_read && (forward_c || forward_d));

  // Map reads
  c_read_free_port :
  cover property (disable iff (rst) port_read && !tap_valid && !port_forced);

  c_read_bound :
  cover property (disable iff (rst) port_forced && tap_valid);

  c_read_bound_idle :
  cover property (disable iff (rst) port_forced && !tap_valid);

endmodule

bind akt_pixel_monitor akt_pixel_monitor_cover u_cover (
    .clk(clk),
    .rst(rst),
    .write_refused(write_refused),
    .hot_clear(hot_clear),
    .restart(tap_restart),
    .map_clear(tap_map_clear),
    .tap_valid(tap_valid),
    .automatic_held(entry[0].automatic_entry || entry[MaskEntries-1].automatic_entry),
    .counter_step(counter_step),
    .b_count(u_map.b_count),
    .b_read(u_map.b_read),
    .c_count(u_map.c_count),
    .d_written(u_map.d_forward && u_map.b_fresh),
    .forward_c(u_map.b_near_c && u_map.c_forward),
    .forward_d(u_map.b_near_d && u_map.d_forward && !(u_map.b_near_c && u_map.c_forward)),
    .from_ram(u_map.b_row_valid && !(u_map.b_near_c && u_map.c_forward) &&
        !(u_map.b_near_d && u_map.d_forward)),
    .interval_restart(u_map.b_count && u_map.interval_reached),
    .cleared_hit(u_map.b_hit && !u_map.b_count),
    .interval_reached(u_map.interval_reached),
    .port_read(u_map.port_read),
    .port_forced(u_map.port_read && int'(u_map.read_wait) == akt_pkg::MapReadWait),
    .apply_valid(u_mask.apply_valid),
    .insert_valid(u_mask.insert_valid),
    .insert_seen(u_mask.insert_seen),
    .claim_slot(u_mask.claim_slot),
    .insert_take(u_mask.take),
    .entry_count(u_mask.entry_count),
    .candidate_valid(candidate_valid),
    .candidate_count(candidate_count),
    .nomination_blocked(hit_valid && hit_nominate && u_candidates.auto_hit &&
        (u_candidates.match != '0 || u_candidates.held_hit || u_candidates.inserted != '0))
);
