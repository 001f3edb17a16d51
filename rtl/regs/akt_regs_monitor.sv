// Pixel monitor registers: the detection settings, the mask and detection
// link selects, the clear and restart pulses, the forwarding of mask entry
// writes and the six counters of every link. The register block decodes the
// write's strobes and hands us the held write in the cycle it is performed.
// A mask write is passed on as a write_valid pulse in the next cycle, and
// its response waits for the monitor's answer.
module akt_regs_monitor
  import akt_pkg::*;
#(
    parameter  int NUM_LINKS = 16,
    localparam int DataW     = 32,
    localparam int CounterW  = 32
) (
    input logic clk,
    input logic rst,
    input logic event_rst,
    input logic counter_clear,

    // Register writes, held until performed
    input  logic [RegAddrW-1:0] write_addr,
    input  logic [   DataW-1:0] write_data,
    input  logic                write_apply,
    output logic                write_hit,
    output logic                write_value_ok,
    output logic                write_mask,
    output logic                write_pending,
    output logic                write_answer,
    output logic                write_refused,

    // Reads forwarded by the read side
    input  logic                        read_valid,
    input  monitor_read_e               read_kind,
    input  link_idx_t                   read_link,
    input  logic          [RegionW-1:0] read_index,
    output logic                        read_done,
    output logic          [  DataW-1:0] read_data,

    // Read values
    output logic [HotIntervalW-1:0] hot_interval,
    output logic [HotLevelW-1:0] hot_nominate,
    output logic [HotLevelW-1:0] hot_threshold,
    output logic [NUM_LINKS-1:0] mask_links,
    output logic [NUM_LINKS-1:0] auto_links,
    output logic [NUM_LINKS-1:0][NumMonitorCounters-1:0][CounterW-1:0] monitor_count,

    akt_mon_if.regs mon
);

  localparam int HotLevelMax = 2 ** HotLevelW - 1;
  localparam int MaskBlockLsb = $clog2(MaxLinks * MaskLinkStride);
  localparam int MaskLinkLsb = $clog2(MaskLinkStride);
  localparam int MaskEntryLsb = $clog2(MaskEntryStride);
  localparam int MaskReservedW = MaskAutomaticBit - MaskReservedLsb;

  function automatic logic in_range(logic [DataW-1:0] value, int unsigned low, int unsigned high);
    return value >= low && value <= high;
  endfunction

  // Write decode
  logic sel_hot_interval;
  logic sel_hot_nominate;
  logic sel_hot_threshold;
  logic sel_mask_links;
  logic sel_auto_links;
  logic sel_hot_clear;
  logic sel_map_clear;
  logic sel_link_mask;
  logic mask_block;
  link_idx_t mask_link;
  logic [MaskIdxW-1:0] mask_entry;
  logic links_ok;
  logic mask_value_ok;

  assign sel_hot_interval = write_addr == RegHotInterval;
  assign sel_hot_nominate = write_addr == RegHotNominate;
  assign sel_hot_threshold = write_addr == RegHotThreshold;
  assign sel_mask_links = write_addr == RegMaskLinks;
  assign sel_auto_links = write_addr == RegAutoLinks;
  assign sel_hot_clear = write_addr == RegHotClear;
  assign sel_map_clear = write_addr == RegMapClear;
  assign mask_block = write_addr[RegAddrW-1:MaskBlockLsb] == RegMaskBase[RegAddrW-1:MaskBlockLsb];
  assign mask_link = write_addr[MaskBlockLsb-1:MaskLinkLsb];
  assign mask_entry = write_addr[MaskLinkLsb-1:MaskEntryLsb];
  assign sel_link_mask = mask_block && !write_addr[MaskCountBit] && 32'(mask_link) < NUM_LINKS;

  assign write_hit = sel_hot_interval || sel_hot_nominate || sel_hot_threshold || sel_mask_links
      || sel_auto_links || sel_hot_clear || sel_map_clear || sel_link_mask;
  assign write_mask = sel_link_mask;

  // Value checks. AUTOMATIC is read-only and ignored on a write, and a free
  // entry carries no pixel.
  assign links_ok = (write_data >> NUM_LINKS) == '0;
  assign mask_value_ok = write_data[MaskReservedLsb+:MaskReservedW] == '0
      && (write_data[MaskValidBit] || write_data[PixelW-1:0] == '0);

  // The register block reads this only for the monitor's own addresses
  always_comb begin
    if (sel_hot_interval) begin
      write_value_ok = in_range(write_data, HotIntervalMin, HotIntervalMax);
    end else if (sel_hot_nominate || sel_hot_threshold) begin
      write_value_ok = in_range(write_data, 1, HotLevelMax);
    end else if (sel_mask_links || sel_auto_links || sel_hot_clear || sel_map_clear) begin
      write_value_ok = links_ok;
    end else begin
      write_value_ok = mask_value_ok;
    end
  end

  // Settings and pulses
  logic [HotIntervalW-1:0] hot_interval_q;
  logic [HotLevelW-1:0] hot_nominate_q;
  logic [HotLevelW-1:0] hot_threshold_q;
  logic [NUM_LINKS-1:0] mask_links_q;
  logic [NUM_LINKS-1:0] auto_links_q;
  logic [NUM_LINKS-1:0] restart_q;
  logic [NUM_LINKS-1:0] hot_clear_q;
  logic [NUM_LINKS-1:0] map_clear_q;
  logic [NUM_LINKS-1:0] write_links;

  assign write_links = write_data[NUM_LINKS-1:0];

  always_ff @(posedge clk) begin
    if (rst) begin
      hot_interval_q <= HotIntervalW'(HotIntervalReset);
      hot_nominate_q <= HotLevelW'(HotNominateReset);
      hot_threshold_q <= HotLevelW'(HotThresholdReset);
      mask_links_q <= '0;
      auto_links_q <= '0;
      restart_q <= '0;
      hot_clear_q <= '0;
      map_clear_q <= '0;
    end else begin
      restart_q   <= '0;
      hot_clear_q <= '0;
      map_clear_q <= '0;
      if (write_apply) begin
        if (sel_hot_interval) begin
          hot_interval_q <= write_data[HotIntervalW-1:0];
        end
        if (sel_hot_nominate) begin
          hot_nominate_q <= write_data[HotLevelW-1:0];
        end
        if (sel_hot_threshold) begin
          hot_threshold_q <= write_data[HotLevelW-1:0];
        end
        if (sel_hot_interval || sel_hot_nominate || sel_hot_threshold) begin
          restart_q <= '1;
        end
        if (sel_mask_links) begin
          mask_links_q <= write_links;
          restart_q <= mask_links_q ^ write_links;
        end
        if (sel_auto_links) begin
          auto_links_q <= write_links;
          restart_q <= auto_links_q ^ write_links;
        end
        if (sel_hot_clear) begin
          hot_clear_q <= write_links;
        end
        if (sel_map_clear) begin
          map_clear_q <= write_links;
        end
      end
    end
  end

  // Mask entry write, one at a time
  logic write_valid_q;
  logic write_pending_q;
  link_idx_t write_link_q;
  logic [MaskIdxW-1:0] write_entry_q;
  logic write_set_q;
  pixel_t write_pixel_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      write_valid_q   <= 1'b0;
      write_pending_q <= 1'b0;
    end else begin
      write_valid_q <= write_apply && sel_link_mask;
      if (write_apply && sel_link_mask) begin
        write_pending_q <= 1'b1;
      end else if (mon.write_done || mon.write_refused) begin
        write_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_apply && sel_link_mask) begin
      write_link_q  <= mask_link;
      write_entry_q <= mask_entry;
      write_set_q   <= write_data[MaskValidBit];
      write_pixel_q <= write_data[PixelW-1:0];
    end
  end

  assign write_pending = write_pending_q;
  assign write_answer  = write_pending_q && (mon.write_done || mon.write_refused);
  assign write_refused = mon.write_refused;

  // Monitor counters, staged like the other counters so that a clear or the
  // event reset also drops the steps taken at its edge
  logic [NUM_LINKS-1:0][NumMonitorCounters-1:0] step_q;

  function automatic logic [CounterW-1:0] saturate_step(logic [CounterW-1:0] count, logic step);
    return (step && count != '1) ? count + CounterW'(1) : count;
  endfunction

  always_ff @(posedge clk) begin
    if (event_rst || counter_clear) begin
      step_q <= '0;
      monitor_count <= '0;
    end else begin
      step_q <= mon.counter_step;
      for (int link = 0; link < NUM_LINKS; link++) begin
        for (int index = 0; index < NumMonitorCounters; index++) begin
          monitor_count[link][index] <=
              saturate_step(monitor_count[link][index], step_q[link][index]);
        end
      end
    end
  end

  // Interface to the monitors
  assign mon.hot_interval = hot_interval_q;
  assign mon.hot_nominate = hot_nominate_q;
  assign mon.hot_threshold = hot_threshold_q;
  assign mon.mask_links = mask_links_q;
  assign mon.auto_links = auto_links_q;
  assign mon.restart = restart_q;
  assign mon.hot_clear = hot_clear_q;
  assign mon.map_clear = map_clear_q;
  assign mon.write_valid = write_valid_q;
  assign mon.write_link = write_link_q;
  assign mon.write_entry = write_entry_q;
  assign mon.write_set = write_set_q;
  assign mon.write_pixel = write_pixel_q;
  assign mon.read_valid = read_valid;
  assign mon.read_kind = read_kind;
  assign mon.read_link = read_link;
  assign mon.read_index = read_index;
  assign read_done = mon.read_done;
  assign read_data = mon.read_data;

  // Read values
  assign hot_interval = hot_interval_q;
  assign hot_nominate = hot_nominate_q;
  assign hot_threshold = hot_threshold_q;
  assign mask_links = mask_links_q;
  assign auto_links = auto_links_q;

endmodule
