// Read side of the register block. A read samples its sources in the cycle
// after its address is taken, or, if the read ahead of it still holds the
// second stage then, in the first cycle of that read's RVALID. Its RVALID
// rises two cycles after sampling, or later while the response ahead waits
// for RREADY. The sampling cycle registers one word per group of sources
// (link and cluster counters, bank counters, monitor counters, the rest),
// and the next merges the words into RDATA. A mask or map read is passed on
// to the monitors instead and holds the second stage until their answer, so
// its RVALID can come later and the reads behind it wait.
module akt_regs_read
  import akt_pkg::*;
#(
    parameter  int NUM_LINKS  = 16,
    parameter  int RING_DEPTH = 512,
    parameter  int MAX_TRIG   = 16,
    localparam int CounterW   = 32
) (
    input logic clk,
    input logic rst,

    input  logic                s_axil_arvalid,
    output logic                s_axil_arready,
    input  logic [RegAddrW-1:0] s_axil_araddr,
    output logic                s_axil_rvalid,
    input  logic                s_axil_rready,
    output logic [        31:0] s_axil_rdata,
    output logic [         1:0] s_axil_rresp,

    input logic                               run,
    input logic                               active,
    input xing_t                              enable_xing,
    input logic  [       BcidW-1:0]           orbit_len,
    input logic  [    LatencyW-1:0]           latency,
    input logic  [     WindowW-1:0]           window,
    input logic  [     OffsetW-1:0]           offset,
    input logic  [     MarginW-1:0]           late_margin,
    input logic  [     WeightW-1:0]           spy_weight,
    input logic  [ PoliceRateW-1:0]           police_rate,
    input logic  [PoliceBurstW-1:0]           police_burst,
    input logic  [  TrigCountW-1:0]           trig_busy_level,
    input logic  [    UsedCellsW:0]           buf_busy_level,
    input logic  [   NUM_LINKS-1:0][QuotaW:0] link_reserve,
    input logic  [   NUM_LINKS-1:0][QuotaW:0] link_cap,
    input logic  [   NUM_LINKS-1:0]           cluster_enable,

    input logic [NumGlobalCounters-1:0][CounterW-1:0] global_count,
    input logic [NUM_LINKS-1:0][NumLinkCounters-1:0][CounterW-1:0] link_count,
    input logic [NUM_LINKS-1:0][NumClusterCounters-1:0][CounterW-1:0] cluster_count,
    input logic [NUM_LINKS-1:0][NumBankCounters-1:0][CounterW-1:0] bank_count,
    input logic [NUM_LINKS-1:0][RetiredW-1:0] retired,
    input logic [31:0] ecc_inject_word,
    input logic [31:0] ecc_capture_word,
    input logic [HotIntervalW-1:0] hot_interval,
    input logic [HotLevelW-1:0] hot_nominate,
    input logic [HotLevelW-1:0] hot_threshold,
    input logic [NUM_LINKS-1:0] mask_links,
    input logic [NUM_LINKS-1:0] auto_links,
    input logic [NUM_LINKS-1:0][NumMonitorCounters-1:0][CounterW-1:0] monitor_count,

    // Reads answered by the monitors, one at a time
    output logic                         monitor_read_valid,
    output monitor_read_e                monitor_read_kind,
    output link_idx_t                    monitor_read_link,
    output logic          [ RegionW-1:0] monitor_read_index,
    input  logic                         monitor_read_done,
    input  logic          [CounterW-1:0] monitor_read_data,

    akt_xing_if.reader  xing,
    akt_stat_if.regs    stat,
    akt_quota_if.reader quota
);

  localparam int DataW = 32;
  localparam int WordW = RegAddrW - RegWordLsb;

  // Status and build fields
  localparam int StatusIdleBit = 0;
  localparam int StatusLoadedBit = 1;
  localparam int StatusBusyBit = 2;
  localparam int StatusDrainingBit = 3;
  localparam int StatusCmdHeldBit = 4;
  localparam int BuildTrigLsb = 8;
  localparam int BuildRingLsb = 16;

  // Address blocks of the counters
  localparam int GlobalLsb = $clog2(LinkCounterStride);
  localparam int LinkBlockLsb = $clog2(MaxLinks * LinkCounterStride);
  localparam int BankLsb = $clog2(BankCounterStride);
  localparam int BankBlockLsb = $clog2(MaxLinks * BankCounterStride);
  localparam int BankRetiredWord = NumBankCounters;
  localparam int MonitorBlockLsb = $clog2(MaxLinks * MonitorCounterStride);
  localparam int MaskBlockLsb = $clog2(MaxLinks * MaskLinkStride);
  localparam int MaskLinkLsb = $clog2(MaskLinkStride);
  localparam int MaskEntryLsb = $clog2(MaskEntryStride);
  localparam int OccBlockLsb = $clog2(MaxLinks * OccLinkStride);
  localparam int OccLinkLsb = $clog2(OccLinkStride);

  logic ar_held_q;
  logic [WordW-1:0] ar_word_q;
  logic read_stage_q;
  logic [DataW-1:0] link_word_q;
  logic [DataW-1:0] bank_word_q;
  logic [DataW-1:0] other_word_q;
  logic [DataW-1:0] monitor_word_q;
  logic [DataW-1:0] answer_word_q;
  logic monitor_wait_q;
  logic monitor_read_valid_q;
  monitor_read_e monitor_read_kind_q;
  link_idx_t monitor_read_link_q;
  logic [RegionW-1:0] monitor_read_index_q;
  logic read_error_q;
  logic r_valid_q;
  logic [DataW-1:0] r_data_q;
  logic [1:0] r_resp_q;

  // The byte lanes of the address are not decoded
  logic unused_byte_lanes;
  assign unused_byte_lanes = ^s_axil_araddr[RegWordLsb-1:0];

  // AXI4-Lite outputs, held off while in reset
  assign s_axil_arready = !rst && !ar_held_q;
  assign s_axil_rvalid = !rst && r_valid_q;
  assign s_axil_rdata = r_data_q;
  assign s_axil_rresp = r_resp_q;

  // Read decode
  logic [RegAddrW-1:0] read_addr;
  logic [RegArrayLsb-RegWordLsb-1:0] read_index;
  logic [LinkIdxW-1:0] read_link;
  logic [GlobalLsb-RegWordLsb-1:0] read_counter;
  logic [BankBlockLsb-BankLsb-1:0] read_bank;
  logic [BankLsb-RegWordLsb-1:0] read_bank_word;
  logic read_link_block;
  logic read_cluster_block;
  logic read_bank_block;
  logic read_global_block;
  logic read_reserve_block;
  logic read_cap_block;
  logic read_monitor_block;
  logic read_mask_block;
  logic read_occ_block;
  link_idx_t read_mask_link;
  link_idx_t read_occ_link;
  logic read_forward;
  monitor_read_e read_kind;
  link_idx_t read_target_link;
  logic [RegionW-1:0] read_region;
  logic [DataW-1:0] monitor_word;
  logic [DataW-1:0] answer_word;
  logic read_take;
  logic read_move;
  logic [DataW-1:0] link_word;
  logic [DataW-1:0] bank_word;
  logic [DataW-1:0] other_word;
  logic [DataW-1:0] plain_word;
  logic plain_hit;
  logic read_error;
  logic [DataW-1:0] status_word;
  logic [DataW-1:0] build_word;

  assign read_addr = {ar_word_q, RegWordLsb'(0)};
  assign read_index = read_addr[RegArrayLsb-1:RegWordLsb];
  assign read_link = read_addr[LinkBlockLsb-1:GlobalLsb];
  assign read_counter = read_addr[GlobalLsb-1:RegWordLsb];
  assign read_bank = read_addr[BankBlockLsb-1:BankLsb];
  assign read_bank_word = read_addr[BankLsb-1:RegWordLsb];
  assign read_link_block = read_addr[RegAddrW-1:LinkBlockLsb]
      == RegLinkCounterBase[RegAddrW-1:LinkBlockLsb];
  assign read_cluster_block = read_addr[RegAddrW-1:LinkBlockLsb]
      == RegClusterCounterBase[RegAddrW-1:LinkBlockLsb];
  assign read_bank_block = read_addr[RegAddrW-1:BankBlockLsb]
      == RegBankCounterBase[RegAddrW-1:BankBlockLsb];
  assign read_global_block = read_addr[RegAddrW-1:GlobalLsb]
      == RegGlobalCounterBase[RegAddrW-1:GlobalLsb];
  assign read_reserve_block = read_addr[RegAddrW-1:RegArrayLsb]
      == RegLinkReserveBase[RegAddrW-1:RegArrayLsb];
  assign read_cap_block = read_addr[RegAddrW-1:RegArrayLsb]
      == RegLinkCapBase[RegAddrW-1:RegArrayLsb];
  assign read_monitor_block = read_addr[RegAddrW-1:MonitorBlockLsb]
      == RegMonitorCounterBase[RegAddrW-1:MonitorBlockLsb];
  assign read_mask_block = read_addr[RegAddrW-1:MaskBlockLsb]
      == RegMaskBase[RegAddrW-1:MaskBlockLsb];
  assign read_occ_block = read_addr[RegAddrW-1:OccBlockLsb] == RegOccBase[RegAddrW-1:OccBlockLsb];
  assign read_mask_link = read_addr[MaskBlockLsb-1:MaskLinkLsb];
  assign read_occ_link = read_addr[OccBlockLsb-1:OccLinkLsb];

  // Mask and map words are held by the monitors
  always_comb begin
    read_forward = 1'b0;
    read_kind = MON_READ_MAP;
    read_target_link = read_occ_link;
    read_region = read_addr[OccLinkLsb-1:RegWordLsb];
    if (read_mask_block) begin
      read_forward = 32'(read_mask_link) < NUM_LINKS;
      read_target_link = read_mask_link;
      read_kind = read_addr[MaskCountBit] ? MON_READ_MASK_COUNT : MON_READ_MASK;
      read_region = RegionW'(read_addr[MaskLinkLsb-1:MaskEntryLsb]);
    end else if (read_occ_block) begin
      read_forward = 32'(read_occ_link) < NUM_LINKS;
    end
  end

  always_comb begin
    status_word = '0;
    status_word[StatusIdleBit] = !active;
    status_word[StatusLoadedBit] = xing.loaded;
    status_word[StatusBusyBit] = stat.busy;
    status_word[StatusDrainingBit] = active && !run;
    status_word[StatusCmdHeldBit] = stat.cmd_held;
  end

  assign build_word = (DataW'(RING_DEPTH) << BuildRingLsb) | (DataW'(MAX_TRIG) << BuildTrigLsb)
      | DataW'(NUM_LINKS);

  // Link and bank counters. These are AND-OR trees on one-hot selects,
  // because a priority chain through every counter missed the cycle.
  always_comb begin
    link_word = '0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      for (int index = 0; index < NumLinkCounters; index++) begin
        link_word |= {DataW{read_link_block && 32'(read_link) == link && 32'(read_counter) == index}}
            & link_count[link][index];
      end
      for (int index = 0; index < NumClusterCounters; index++) begin
        link_word |= {DataW{read_cluster_block && 32'(read_link) == link
            && 32'(read_counter) == index}} & cluster_count[link][index];
      end
    end
  end

  always_comb begin
    bank_word = '0;
    for (int bank = 0; bank < NUM_LINKS; bank++) begin
      for (int index = 0; index < NumBankCounters; index++) begin
        bank_word |= {DataW{read_bank_block && 32'(read_bank) == bank && 32'(read_bank_word) == index}}
            & bank_count[bank][index];
      end
      bank_word |= {DataW{read_bank_block && 32'(read_bank) == bank
          && 32'(read_bank_word) == BankRetiredWord}} & DataW'(retired[bank]);
    end
  end

  // Monitor counters, a block of their own
  always_comb begin
    monitor_word = '0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      for (int index = 0; index < NumMonitorCounters; index++) begin
        monitor_word |= {DataW{read_monitor_block && 32'(read_link) == link
            && 32'(read_counter) == index}} & monitor_count[link][index];
      end
    end
  end

  // Global counters, the per-link arrays and the plain registers
  always_comb begin
    other_word = '0;
    for (int index = 0; index < NumGlobalCounters; index++) begin
      other_word |= {DataW{read_global_block && 32'(read_counter) == index}} & global_count[index];
    end
    for (int link = 0; link < NUM_LINKS; link++) begin
      other_word |= {DataW{read_reserve_block && 32'(read_index) == link}}
          & DataW'(link_reserve[link]);
      other_word |= {DataW{read_cap_block && 32'(read_index) == link}} & DataW'(link_cap[link]);
    end
    other_word |= plain_word;
  end

  always_comb begin
    plain_word = '0;
    plain_hit  = 1'b1;
    case (read_addr)
      RegId: plain_word = BlockId;
      RegBuild: plain_word = build_word;
      RegCtrl: plain_word = DataW'(run) << CtrlEnableBit;
      RegResync: plain_word = '0;
      RegStatus: plain_word = status_word;
      RegLocked: plain_word = DataW'(stat.locked);
      RegBcid: plain_word = DataW'(xing.bcid);
      RegOrbit: plain_word = DataW'(xing.orbit);
      RegNow: plain_word = DataW'(xing.now);
      RegHorizon: plain_word = DataW'(xing.horizon);
      RegSealed: plain_word = DataW'(xing.sealed);
      RegCollect: plain_word = DataW'(xing.collect);
      RegUsedCells: plain_word = DataW'(quota.used_cells);
      RegInFlight: plain_word = DataW'(stat.in_flight);
      RegEnableXing: plain_word = DataW'(enable_xing);
      RegOrbitLen: plain_word = DataW'(orbit_len);
      RegLatency: plain_word = DataW'(latency);
      RegWindow: plain_word = DataW'(window) | (DataW'(offset) << WindowOffsetLsb);
      RegLateMargin: plain_word = DataW'(late_margin);
      RegSpyWeight: plain_word = DataW'(spy_weight);
      RegPoliceRate: plain_word = DataW'(police_rate);
      RegPoliceBurst: plain_word = DataW'(police_burst);
      RegTrigBusyLevel: plain_word = DataW'(trig_busy_level);
      RegBufBusyLevel: plain_word = DataW'(buf_busy_level);
      RegEccInject: plain_word = ecc_inject_word;
      RegEccCapture: plain_word = ecc_capture_word;
      RegClusterEnable: plain_word = DataW'(cluster_enable);
      RegHotInterval: plain_word = DataW'(hot_interval);
      RegHotNominate: plain_word = DataW'(hot_nominate);
      RegHotThreshold: plain_word = DataW'(hot_threshold);
      RegMaskLinks: plain_word = DataW'(mask_links);
      RegAutoLinks: plain_word = DataW'(auto_links);
      RegHotClear: plain_word = '0;
      RegMapClear: plain_word = '0;
      default: plain_hit = 1'b0;
    endcase
  end

  // SLVERR for an unmapped word, which also reads 0
  always_comb begin
    if (read_link_block) begin
      read_error = 32'(read_link) >= NUM_LINKS || 32'(read_counter) >= NumLinkCounters;
    end else if (read_cluster_block) begin
      read_error = 32'(read_link) >= NUM_LINKS || 32'(read_counter) >= NumClusterCounters;
    end else if (read_bank_block) begin
      read_error = 32'(read_bank) >= NUM_LINKS || 32'(read_bank_word) > BankRetiredWord;
    end else if (read_global_block) begin
      read_error = 32'(read_counter) >= NumGlobalCounters;
    end else if (read_reserve_block || read_cap_block) begin
      read_error = 32'(read_index) >= NUM_LINKS;
    end else if (read_monitor_block) begin
      read_error = 32'(read_link) >= NUM_LINKS || 32'(read_counter) >= NumMonitorCounters;
    end else if (read_mask_block || read_occ_block) begin
      read_error = !read_forward;
    end else begin
      read_error = !plain_hit;
    end
  end

  // Read channel. The words are zero outside their own blocks, so the
  // second stage only ORs them. A forwarded read leaves the stage in the
  // cycle of its answer, or later if RREADY holds the previous response.
  assign read_take   = ar_held_q && !read_stage_q;
  assign read_move   = read_stage_q && !r_valid_q && (!monitor_wait_q || monitor_read_done);
  assign answer_word = monitor_wait_q ? monitor_read_data : answer_word_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      ar_held_q <= 1'b0;
      read_stage_q <= 1'b0;
      r_valid_q <= 1'b0;
      r_resp_q <= AxiRespOkay;
      r_data_q <= '0;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        ar_held_q <= 1'b1;
      end
      if (s_axil_rvalid && s_axil_rready) begin
        r_valid_q <= 1'b0;
      end
      if (read_take) begin
        ar_held_q <= 1'b0;
        read_stage_q <= 1'b1;
      end else if (read_move) begin
        read_stage_q <= 1'b0;
      end
      if (read_move) begin
        r_valid_q <= 1'b1;
        r_data_q  <= link_word_q | bank_word_q | other_word_q | monitor_word_q | answer_word;
        r_resp_q  <= read_error_q ? AxiRespSlvErr : AxiRespOkay;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_take) begin
      link_word_q <= link_word;
      bank_word_q <= bank_word;
      other_word_q <= other_word;
      monitor_word_q <= monitor_word;
      read_error_q <= read_error;
    end
  end

  // Monitor read request and its answer
  always_ff @(posedge clk) begin
    if (rst) begin
      monitor_wait_q <= 1'b0;
      monitor_read_valid_q <= 1'b0;
    end else begin
      monitor_read_valid_q <= read_take && read_forward;
      if (read_take && read_forward) begin
        monitor_wait_q <= 1'b1;
      end else if (monitor_read_done) begin
        monitor_wait_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_take) begin
      answer_word_q <= '0;
      monitor_read_kind_q <= read_kind;
      monitor_read_link_q <= read_target_link;
      monitor_read_index_q <= read_region;
    end else if (monitor_wait_q && monitor_read_done) begin
      answer_word_q <= monitor_read_data;
    end
  end

  assign monitor_read_valid = monitor_read_valid_q;
  assign monitor_read_kind  = monitor_read_kind_q;
  assign monitor_read_link  = monitor_read_link_q;
  assign monitor_read_index = monitor_read_index_q;

  always_ff @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) begin
      ar_word_q <= s_axil_araddr[RegAddrW-1:RegWordLsb];
    end
  end

endmodule
