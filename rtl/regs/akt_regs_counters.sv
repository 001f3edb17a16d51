// Event counters, 32-bit saturating. We register the events first and add
// them a cycle later, so a read that samples the counters in cycle S shows
// the stat inputs of cycles up to S - 2. A clear drops the staged events
// too, so nothing sampled at or before the clear edge survives it. The event
// reset covers rst and the cycle after it, whose events the data path makes
// from its state before the reset.
module akt_regs_counters
  import akt_pkg::*;
#(
    parameter  int NUM_LINKS = 16,
    localparam int CounterW  = 32
) (
    input logic clk,
    input logic event_rst,
    input logic clear,

    akt_stat_if.regs stat,

    output logic [NumGlobalCounters-1:0][CounterW-1:0] global_count,
    output logic [NUM_LINKS-1:0][NumLinkCounters-1:0][CounterW-1:0] link_count,
    output logic [NUM_LINKS-1:0][NumClusterCounters-1:0][CounterW-1:0] cluster_count
);

  // Several banks can report the same link in one cycle
  localparam int IncW = $clog2(NUM_LINKS + 1);

  logic [NUM_LINKS-1:0][NUM_LINKS-1:0] stored_match;
  logic [NUM_LINKS-1:0][NUM_LINKS-1:0] quota_match;
  logic [NumGlobalCounters-1:0] global_event;
  logic [NUM_LINKS-1:0][NumLinkCounters-1:0][IncW-1:0] link_event;
  logic [NumGlobalCounters-1:0] global_inc_q;
  logic [NUM_LINKS-1:0][NumLinkCounters-1:0][IncW-1:0] link_inc_q;
  logic [NUM_LINKS-1:0][NumClusterCounters-1:0] cluster_event;
  logic [NUM_LINKS-1:0][NumClusterCounters-1:0] cluster_inc_q;

  function automatic logic [CounterW-1:0] saturate_add(logic [CounterW-1:0] count,
                                                       logic [IncW-1:0] inc);
    logic [CounterW:0] sum;
    sum = {1'b0, count} + (CounterW + 1)'(inc);
    return sum[CounterW] ? '1 : sum[CounterW-1:0];
  endfunction

  // Global events
  always_comb begin
    global_event = '0;
    global_event[GLB_CNT_ACCEPT] = stat.accept;
    global_event[GLB_CNT_FRAG_PHYS] = stat.fragment[CLASS_PHYS];
    global_event[GLB_CNT_FRAG_SPY] = stat.fragment[CLASS_SPY];
    global_event[GLB_CNT_EXPIRED] = stat.expired;
    global_event[GLB_CNT_CMD_ERROR] = stat.cmd_error;
    global_event[GLB_CNT_CMD_UNKNOWN] = stat.cmd_unknown;
    global_event[GLB_CNT_ORBIT_ERROR] = stat.orbit_error;
    global_event[GLB_CNT_ROI_ACCEPT] = stat.roi_accept;
  end

  // Per-link events, bank events counted by link
  always_comb begin
    link_event = '0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      for (int bank = 0; bank < NUM_LINKS; bank++) begin
        stored_match[link][bank] = stat.stored[bank] && stat.stored_link[bank] == LinkIdxW'(link);
        quota_match[link][bank] = stat.quota_drop[bank]
            && stat.quota_drop_link[bank] == LinkIdxW'(link);
      end
      link_event[link][LINK_CNT_STORED] = IncW'($countones(stored_match[link]));
      link_event[link][LINK_CNT_QUOTA_DROP] = IncW'($countones(quota_match[link]));
      link_event[link][LINK_CNT_POLICE_DROP] = IncW'(stat.police_drop[link]);
      link_event[link][LINK_CNT_OVERFLOW_DROP] = IncW'(stat.overflow_drop[link]);
      link_event[link][LINK_CNT_LATE] = IncW'(stat.late_hit[link]);
      link_event[link][LINK_CNT_ERROR] = IncW'(stat.link_error[link]);
      link_event[link][LINK_CNT_UNLOCKED_DROP] = IncW'(stat.unlocked_drop[link]);
    end
  end

  // Cluster events, one a link and counter
  always_comb begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      cluster_event[link][CLU_CNT_SENT] = stat.cluster_sent[link];
      cluster_event[link][CLU_CNT_SPLIT_FULL] = stat.split_full[link];
      cluster_event[link][CLU_CNT_SPLIT_SIZE] = stat.split_size[link];
    end
  end

  // Stage and count
  always_ff @(posedge clk) begin
    if (event_rst || clear) begin
      global_inc_q  <= '0;
      link_inc_q    <= '0;
      cluster_inc_q <= '0;
      global_count  <= '0;
      link_count    <= '0;
      cluster_count <= '0;
    end else begin
      global_inc_q  <= global_event;
      link_inc_q    <= link_event;
      cluster_inc_q <= cluster_event;
      for (int index = 0; index < NumGlobalCounters; index++) begin
        global_count[index] <= saturate_add(global_count[index], IncW'(global_inc_q[index]));
      end
      for (int link = 0; link < NUM_LINKS; link++) begin
        for (int index = 0; index < NumLinkCounters; index++) begin
          link_count[link][index] <= saturate_add(link_count[link][index], link_inc_q[link][index]);
        end
        for (int index = 0; index < NumClusterCounters; index++) begin
          cluster_count[link][index] <=
              saturate_add(cluster_count[link][index], IncW'(cluster_inc_q[link][index]));
        end
      end
    end
  end

endmodule
