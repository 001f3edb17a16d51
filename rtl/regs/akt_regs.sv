// Register block on AXI4-Lite: configuration, the run and drain control,
// status reads from every unit, the event counters and the pixel monitors'
// registers. A write waits in holding registers until both its address and
// its data are in, is checked and performed in one cycle, and raises BVALID
// at the same edge. A mask entry write is passed on to the monitors instead,
// and BVALID rises at the edge after their answer. The enable crossing comes from NOW in the
// cycle the write was taken, which can be a few cycles earlier. Reads are
// answered by akt_regs_read.
module akt_regs
  import akt_pkg::*;
#(
    parameter int NUM_LINKS  = 16,
    parameter int RING_DEPTH = 512,
    parameter int MAX_TRIG   = 16
) (
    input logic clk,
    input logic rst,

    input  logic                s_axil_awvalid,
    output logic                s_axil_awready,
    input  logic [RegAddrW-1:0] s_axil_awaddr,
    input  logic [         2:0] s_axil_awprot,
    input  logic                s_axil_wvalid,
    output logic                s_axil_wready,
    input  logic [        31:0] s_axil_wdata,
    input  logic [         3:0] s_axil_wstrb,
    output logic                s_axil_bvalid,
    input  logic                s_axil_bready,
    output logic [         1:0] s_axil_bresp,
    input  logic                s_axil_arvalid,
    output logic                s_axil_arready,
    input  logic [RegAddrW-1:0] s_axil_araddr,
    input  logic [         2:0] s_axil_arprot,
    output logic                s_axil_rvalid,
    input  logic                s_axil_rready,
    output logic [        31:0] s_axil_rdata,
    output logic [         1:0] s_axil_rresp,

    akt_cfg_if.regs     cfg,
    akt_xing_if.reader  xing,
    akt_stat_if.regs    stat,
    akt_quota_if.reader quota,
    akt_ecc_if.regs     ecc,
    akt_mon_if.regs     mon
);

  localparam int DataW = 32;
  localparam int WordW = RegAddrW - RegWordLsb;
  localparam int CounterW = 32;

  // Build figures
  localparam int TotalCells = NUM_LINKS * BankCells;
  localparam int BufBusyLevelReset = TotalCells * 3 / 4;
  localparam int RetentionMax = RING_DEPTH - RingGuardSlack;
  localparam int LatencyMax = 2 ** LatencyW - 1;
  localparam int PoliceBurstMax = 2 ** PoliceBurstW - 1;
  localparam int QuotaMax = MaxLinks * BankCells;
  localparam int LinkReserveReset = 1024;
  localparam int LinkCapReset = 4096;

  // Consistency check pipeline
  localparam int CheckDepth = 3;
  localparam int CheckWaitW = $clog2(CheckDepth + 1);
  localparam int GroupSize = 4;
  localparam int NumGroups = NUM_LINKS / GroupSize;
  localparam int MaxGroups = MaxLinks / GroupSize;
  localparam int RetentionW = LatencyW + 2;
  localparam int ReserveSumW = QuotaW + 1 + LinkIdxW + 1;

  // Cycles after run falls before the drain condition is trusted, so that an
  // accept taken in the last cycle of run has reached in_flight
  localparam int DrainSettle = 4;
  localparam int DrainAgeW = $clog2(DrainSettle + 1);

  // Write channel state
  logic aw_held_q;
  logic [WordW-1:0] aw_word_q;
  logic w_held_q;
  logic [DataW-1:0] w_data_q;
  logic [3:0] w_strb_q;
  logic b_valid_q;
  logic [1:0] b_resp_q;
  xing_t write_now_q;

  // Configuration
  logic run_q;
  logic active_q;
  xing_t enable_xing_q;
  logic [BcidW-1:0] orbit_len_q;
  logic [LatencyW-1:0] latency_q;
  logic [WindowW-1:0] window_q;
  logic [OffsetW-1:0] offset_q;
  logic [MarginW-1:0] late_margin_q;
  logic [WeightW-1:0] spy_weight_q;
  logic [PoliceRateW-1:0] police_rate_q;
  logic [PoliceBurstW-1:0] police_burst_q;
  logic [TrigCountW-1:0] trig_busy_level_q;
  logic [UsedCellsW:0] buf_busy_level_q;
  logic [NUM_LINKS-1:0][QuotaW:0] link_reserve_q;
  logic [NUM_LINKS-1:0][QuotaW:0] link_cap_q;
  logic [NUM_LINKS-1:0] resync_q;
  logic [NUM_LINKS-1:0] cluster_enable_q;
  logic orbit_len_written_q;

  // Consistency check
  logic [CheckWaitW-1:0] check_wait_q;
  logic offset_bad_q;
  logic latency_bad_q;
  logic [RetentionW-1:0] retention_q;
  logic [MaxGroups-1:0][ReserveSumW-1:0] reserve_part;
  logic [MaxGroups-1:0][ReserveSumW-1:0] reserve_part_q;
  logic retention_bad_q;
  logic orbit_bad_q;
  logic order_bad_q;
  logic [ReserveSumW-1:0] reserve_sum;
  logic [ReserveSumW-1:0] reserve_sum_q;
  logic consistent_q;

  // Drain
  logic drain_ready_q;
  logic [DrainAgeW-1:0] drain_age_q;

  // Counters
  logic counter_clear;
  logic [NumGlobalCounters-1:0][CounterW-1:0] global_count;
  logic [NUM_LINKS-1:0][NumLinkCounters-1:0][CounterW-1:0] link_count;
  logic [NUM_LINKS-1:0][NumClusterCounters-1:0][CounterW-1:0] cluster_count;
  logic [NUM_LINKS-1:0][NumBankCounters-1:0][CounterW-1:0] bank_count;
  logic [NUM_LINKS-1:0][RetiredW-1:0] retired;

  // Bank error registers
  logic sel_ecc_inject;
  logic sel_ecc_capture;
  logic ecc_inject_ok;
  logic ecc_capture_ok;
  logic [DataW-1:0] ecc_inject_word;
  logic [DataW-1:0] ecc_capture_word;

  // Pixel monitor registers
  logic sel_monitor;
  logic monitor_value_ok;
  logic monitor_mask;
  logic monitor_pending;
  logic monitor_answer;
  logic monitor_refused;
  logic monitor_read_valid;
  monitor_read_e monitor_read_kind;
  link_idx_t monitor_read_link;
  logic [RegionW-1:0] monitor_read_index;
  logic monitor_read_done;
  logic [DataW-1:0] monitor_read_data;
  logic [HotIntervalW-1:0] hot_interval;
  logic [HotLevelW-1:0] hot_nominate;
  logic [HotLevelW-1:0] hot_threshold;
  logic [NUM_LINKS-1:0] mask_links;
  logic [NUM_LINKS-1:0] auto_links;
  logic [NUM_LINKS-1:0][NumMonitorCounters-1:0][CounterW-1:0] monitor_count;

  if (NUM_LINKS % GroupSize != 0 || NUM_LINKS > MaxLinks) begin : g_bad_links
    $error("akt_regs: NUM_LINKS must be 4, 8 or 16");
  end

  function automatic logic in_range(logic [DataW-1:0] value, int unsigned low, int unsigned high);
    return value >= low && value <= high;
  endfunction

  // Protection and the byte lanes of the address are not decoded
  logic unused_axil;
  assign unused_axil = ^{s_axil_awprot, s_axil_arprot, s_axil_awaddr[RegWordLsb-1:0]};

  // AXI4-Lite write outputs, all held off while in reset
  assign s_axil_awready = !rst && !aw_held_q;
  assign s_axil_wready = !rst && !w_held_q;
  assign s_axil_bvalid = !rst && b_valid_q;
  assign s_axil_bresp = b_resp_q;

  // Write decode
  logic [RegAddrW-1:0] write_addr;
  logic [RegArrayLsb-RegWordLsb-1:0] write_index;
  logic write_index_ok;
  logic sel_ctrl;
  logic sel_resync;
  logic sel_orbit_len;
  logic sel_latency;
  logic sel_window;
  logic sel_late_margin;
  logic sel_spy_weight;
  logic sel_police_rate;
  logic sel_police_burst;
  logic sel_trig_busy_level;
  logic sel_buf_busy_level;
  logic sel_link_reserve;
  logic sel_link_cap;
  logic sel_cluster_enable;
  logic write_geometry;
  logic write_value_ok;
  logic write_enable;
  logic write_ok;
  logic write_go;

  assign write_addr = {aw_word_q, RegWordLsb'(0)};
  assign write_index = write_addr[RegArrayLsb-1:RegWordLsb];
  assign write_index_ok = 32'(write_index) < NUM_LINKS;
  assign sel_ctrl = write_addr == RegCtrl;
  assign sel_resync = write_addr == RegResync;
  assign sel_orbit_len = write_addr == RegOrbitLen;
  assign sel_latency = write_addr == RegLatency;
  assign sel_window = write_addr == RegWindow;
  assign sel_late_margin = write_addr == RegLateMargin;
  assign sel_spy_weight = write_addr == RegSpyWeight;
  assign sel_police_rate = write_addr == RegPoliceRate;
  assign sel_police_burst = write_addr == RegPoliceBurst;
  assign sel_trig_busy_level = write_addr == RegTrigBusyLevel;
  assign sel_buf_busy_level = write_addr == RegBufBusyLevel;
  assign sel_ecc_inject = write_addr == RegEccInject;
  assign sel_ecc_capture = write_addr == RegEccCapture;
  assign sel_cluster_enable = write_addr == RegClusterEnable;
  assign sel_link_reserve = write_addr[RegAddrW-1:RegArrayLsb]
      == RegLinkReserveBase[RegAddrW-1:RegArrayLsb] && write_index_ok;
  assign sel_link_cap = write_addr[RegAddrW-1:RegArrayLsb] == RegLinkCapBase[RegAddrW-1:RegArrayLsb]
      && write_index_ok;
  assign write_geometry = sel_orbit_len || sel_latency || sel_window || sel_late_margin
      || sel_link_reserve || sel_link_cap || sel_cluster_enable;
  assign write_enable = w_data_q[CtrlEnableBit];

  // Value and state checks; anything not matched here is read-only or unmapped
  always_comb begin
    write_value_ok = 1'b0;
    if (sel_ctrl) begin
      write_value_ok = w_data_q[DataW-1:CtrlW] == '0;
      if (write_enable && !active_q && !consistent_q) begin
        write_value_ok = 1'b0;
      end
      if (write_enable && active_q && !run_q) begin
        write_value_ok = 1'b0;
      end
    end else if (sel_resync || sel_cluster_enable) begin
      write_value_ok = (w_data_q >> NUM_LINKS) == '0;
    end else if (sel_orbit_len) begin
      write_value_ok = in_range(w_data_q, 1, OrbitLenMax);
    end else if (sel_latency) begin
      write_value_ok = in_range(w_data_q, 1, LatencyMax);
    end else if (sel_window) begin
      write_value_ok = in_range(32'(w_data_q[WindowW-1:0]), 1, WindowMax) && w_data_q[
          WindowOffsetLsb-1:WindowW] == '0 && w_data_q[DataW-1:WindowOffsetLsb+OffsetW] == '0;
    end else if (sel_late_margin) begin
      write_value_ok = in_range(w_data_q, 0, LateMarginMax);
    end else if (sel_spy_weight) begin
      write_value_ok = in_range(w_data_q, 0, SpyWeightMax);
    end else if (sel_police_rate) begin
      write_value_ok = in_range(w_data_q, 0, PoliceRateMax);
    end else if (sel_police_burst) begin
      write_value_ok = in_range(w_data_q, 1, PoliceBurstMax);
    end else if (sel_trig_busy_level) begin
      write_value_ok = in_range(w_data_q, 0, MAX_TRIG);
    end else if (sel_buf_busy_level) begin
      write_value_ok = in_range(w_data_q, 0, TotalCells);
    end else if (sel_link_reserve || sel_link_cap) begin
      write_value_ok = in_range(w_data_q, 0, QuotaMax);
    end else if (sel_ecc_inject) begin
      write_value_ok = ecc_inject_ok;
    end else if (sel_ecc_capture) begin
      write_value_ok = ecc_capture_ok;
    end else if (sel_monitor) begin
      write_value_ok = monitor_value_ok;
    end
  end

  assign write_ok = write_value_ok && w_strb_q == '1 && !(write_geometry && active_q);

  // A CTRL write waits until the consistency check has seen the latest geometry
  assign write_go = aw_held_q && w_held_q && !b_valid_q && !monitor_pending
      && !(sel_ctrl && check_wait_q != '0);
  assign counter_clear = write_go && write_ok && sel_ctrl && w_data_q[CtrlClearBit];

  // Write channel
  always_ff @(posedge clk) begin
    if (rst) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      b_valid_q <= 1'b0;
      b_resp_q  <= AxiRespOkay;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held_q <= 1'b1;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held_q <= 1'b1;
      end
      if (s_axil_bvalid && s_axil_bready) begin
        b_valid_q <= 1'b0;
      end
      // The monitor answers a mask write in cycle W + 1 and changes its table
      // at the end of W + 2, and a lane compares a word presented in cycle T
      // in T + 1. BVALID therefore rises in the cycle after the answer, W + 2.
      // Every other monitor setting and pulse changes at the edge that sets
      // b_valid_q, so it is seen from its BVALID cycle too.
      if (monitor_answer) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= monitor_refused ? AxiRespSlvErr : AxiRespOkay;
      end
      if (write_go) begin
        aw_held_q <= 1'b0;
        w_held_q  <= 1'b0;
        b_valid_q <= !(write_ok && monitor_mask);
        b_resp_q  <= write_ok ? AxiRespOkay : AxiRespSlvErr;
      end
    end
  end

  // NOW in the cycle that completes the write's address and data. The
  // consistency check or a pending response can hold the write itself back,
  // and the enable crossing must not depend on that.
  logic aw_in;
  logic w_in;

  assign aw_in = aw_held_q || (s_axil_awvalid && s_axil_awready);
  assign w_in  = w_held_q || (s_axil_wvalid && s_axil_wready);

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      aw_word_q <= s_axil_awaddr[RegAddrW-1:RegWordLsb];
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
    if (aw_in && w_in && !(aw_held_q && w_held_q)) begin
      write_now_q <= xing.now;
    end
  end

  // Configuration registers
  always_ff @(posedge clk) begin
    if (rst) begin
      orbit_len_q <= BcidW'(OrbitLenReset);
      latency_q <= LatencyW'(LatencyReset);
      window_q <= WindowW'(WindowReset);
      offset_q <= OffsetW'(OffsetReset);
      late_margin_q <= MarginW'(LateMarginReset);
      spy_weight_q <= WeightW'(SpyWeightReset);
      police_rate_q <= PoliceRateW'(PoliceRateReset);
      police_burst_q <= PoliceBurstW'(PoliceBurstReset);
      trig_busy_level_q <= TrigCountW'(MAX_TRIG);
      buf_busy_level_q <= (UsedCellsW + 1)'(BufBusyLevelReset);
      link_reserve_q <= {NUM_LINKS{(QuotaW + 1)'(LinkReserveReset)}};
      link_cap_q <= {NUM_LINKS{(QuotaW + 1)'(LinkCapReset)}};
      resync_q <= '0;
      cluster_enable_q <= ClusterEnableReset[NUM_LINKS-1:0];
      orbit_len_written_q <= 1'b0;
    end else begin
      resync_q <= '0;
      orbit_len_written_q <= 1'b0;
      if (write_go && write_ok) begin
        if (sel_resync) begin
          resync_q <= w_data_q[NUM_LINKS-1:0];
        end
        if (sel_orbit_len) begin
          orbit_len_q <= w_data_q[BcidW-1:0];
          orbit_len_written_q <= 1'b1;
        end
        if (sel_latency) begin
          latency_q <= w_data_q[LatencyW-1:0];
        end
        if (sel_cluster_enable) begin
          cluster_enable_q <= w_data_q[NUM_LINKS-1:0];
        end
        if (sel_window) begin
          window_q <= w_data_q[WindowW-1:0];
          offset_q <= w_data_q[WindowOffsetLsb+:OffsetW];
        end
        if (sel_late_margin) begin
          late_margin_q <= w_data_q[MarginW-1:0];
        end
        if (sel_spy_weight) begin
          spy_weight_q <= w_data_q[WeightW-1:0];
        end
        if (sel_police_rate) begin
          police_rate_q <= w_data_q[PoliceRateW-1:0];
        end
        if (sel_police_burst) begin
          police_burst_q <= w_data_q[PoliceBurstW-1:0];
        end
        if (sel_trig_busy_level) begin
          trig_busy_level_q <= w_data_q[TrigCountW-1:0];
        end
        if (sel_buf_busy_level) begin
          buf_busy_level_q <= w_data_q[UsedCellsW:0];
        end
        for (int link = 0; link < NUM_LINKS; link++) begin
          if (32'(write_index) == link) begin
            if (sel_link_reserve) begin
              link_reserve_q[link] <= w_data_q[QuotaW:0];
            end
            if (sel_link_cap) begin
              link_cap_q[link] <= w_data_q[QuotaW:0];
            end
          end
        end
      end
    end
  end

  // Run, active and the disable drain
  always_ff @(posedge clk) begin
    if (rst) begin
      run_q <= 1'b0;
      active_q <= 1'b0;
      enable_xing_q <= '0;
      drain_ready_q <= 1'b0;
      drain_age_q <= '0;
    end else begin
      drain_ready_q <= stat.in_flight == '0 && &stat.port_idle;
      if (run_q || !active_q) begin
        drain_age_q <= '0;
      end else if (drain_age_q != DrainAgeW'(DrainSettle)) begin
        drain_age_q <= drain_age_q + 1'b1;
      end

      if (write_go && write_ok && sel_ctrl) begin
        if (write_enable && !active_q) begin
          run_q <= 1'b1;
          active_q <= 1'b1;
          enable_xing_q <= write_now_q + 1'b1;
        end else if (!write_enable) begin
          run_q <= 1'b0;
        end
      end else if (active_q && !run_q && drain_ready_q && drain_age_q == DrainAgeW'(DrainSettle)) begin
        active_q <= 1'b0;
      end
    end
  end

  // Consistency check, refreshed after every geometry write
  always_ff @(posedge clk) begin
    if (rst) begin
      check_wait_q <= CheckWaitW'(CheckDepth);
    end else if (write_go && write_ok && write_geometry) begin
      check_wait_q <= CheckWaitW'(CheckDepth);
    end else if (check_wait_q != '0) begin
      check_wait_q <= check_wait_q - 1'b1;
    end
  end

  // Reserve sum as two levels of two-input adds in each stage
  always_comb begin
    reserve_part = '0;
    for (int group = 0; group < NumGroups; group++) begin
      reserve_part[group] = (ReserveSumW'(link_reserve_q[GroupSize*group])
          + ReserveSumW'(link_reserve_q[GroupSize*group+1]))
          + (ReserveSumW'(link_reserve_q[GroupSize*group+2])
          + ReserveSumW'(link_reserve_q[GroupSize*group+3]));
    end
    reserve_sum = (reserve_part_q[0] + reserve_part_q[1]) + (reserve_part_q[2] + reserve_part_q[3]);
  end

  always_ff @(posedge clk) begin
    offset_bad_q <= offset_q >= window_q;
    latency_bad_q <= latency_q < LatencyW'(window_q);
    retention_q <= RetentionW'(latency_q) + RetentionW'(window_q) + RetentionW'(late_margin_q);
    reserve_part_q <= reserve_part;

    retention_bad_q <= 32'(retention_q) > RetentionMax;
    orbit_bad_q <= RetentionW'(orbit_len_q) <= retention_q;
    order_bad_q <= offset_bad_q || latency_bad_q;
    reserve_sum_q <= reserve_sum;

    consistent_q <= !(order_bad_q || retention_bad_q || orbit_bad_q
        || 32'(reserve_sum_q) > TotalCells);
  end

  // Event reset. The data path enters its reset a cycle after rst, so the
  // events of that cycle still come from before the reset. Every event stage
  // drops them with those of rst itself.
  logic rst_q;
  logic event_rst;

  always_ff @(posedge clk) begin
    rst_q <= rst;
  end

  assign event_rst = rst || rst_q;

  akt_regs_counters #(
      .NUM_LINKS(NUM_LINKS)
  ) u_counters (
      .clk(clk),
      .event_rst(event_rst),
      .clear(counter_clear),
      .stat(stat),
      .global_count(global_count),
      .link_count(link_count),
      .cluster_count(cluster_count)
  );

  akt_ecc_regs #(
      .NUM_LINKS(NUM_LINKS)
  ) u_ecc_regs (
      .clk(clk),
      .rst(rst),
      .event_rst(event_rst),
      .counter_clear(counter_clear),
      .inject_write(write_go && sel_ecc_inject && w_strb_q == '1),
      .capture_write(write_go && sel_ecc_capture && w_strb_q == '1),
      .write_data(w_data_q),
      .inject_write_ok(ecc_inject_ok),
      .capture_write_ok(ecc_capture_ok),
      .inject_word(ecc_inject_word),
      .capture_word(ecc_capture_word),
      .bank_count(bank_count),
      .retired(retired),
      .ecc(ecc)
  );

  akt_regs_monitor #(
      .NUM_LINKS(NUM_LINKS)
  ) u_monitor_regs (
      .clk(clk),
      .rst(rst),
      .event_rst(event_rst),
      .counter_clear(counter_clear),
      .write_addr(write_addr),
      .write_data(w_data_q),
      .write_apply(write_go && write_ok),
      .write_hit(sel_monitor),
      .write_value_ok(monitor_value_ok),
      .write_mask(monitor_mask),
      .write_pending(monitor_pending),
      .write_answer(monitor_answer),
      .write_refused(monitor_refused),
      .read_valid(monitor_read_valid),
      .read_kind(monitor_read_kind),
      .read_link(monitor_read_link),
      .read_index(monitor_read_index),
      .read_done(monitor_read_done),
      .read_data(monitor_read_data),
      .hot_interval(hot_interval),
      .hot_nominate(hot_nominate),
      .hot_threshold(hot_threshold),
      .mask_links(mask_links),
      .auto_links(auto_links),
      .monitor_count(monitor_count),
      .mon(mon)
  );

  akt_regs_read #(
      .NUM_LINKS (NUM_LINKS),
      .RING_DEPTH(RING_DEPTH),
      .MAX_TRIG  (MAX_TRIG)
  ) u_read (
      .clk(clk),
      .rst(rst),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .run(run_q),
      .active(active_q),
      .enable_xing(enable_xing_q),
      .orbit_len(orbit_len_q),
      .latency(latency_q),
      .window(window_q),
      .offset(offset_q),
      .late_margin(late_margin_q),
      .spy_weight(spy_weight_q),
      .police_rate(police_rate_q),
      .police_burst(police_burst_q),
      .trig_busy_level(trig_busy_level_q),
      .buf_busy_level(buf_busy_level_q),
      .link_reserve(link_reserve_q),
      .link_cap(link_cap_q),
      .cluster_enable(cluster_enable_q),
      .global_count(global_count),
      .link_count(link_count),
      .cluster_count(cluster_count),
      .bank_count(bank_count),
      .retired(retired),
      .ecc_inject_word(ecc_inject_word),
      .ecc_capture_word(ecc_capture_word),
      .hot_interval(hot_interval),
      .hot_nominate(hot_nominate),
      .hot_threshold(hot_threshold),
      .mask_links(mask_links),
      .auto_links(auto_links),
      .monitor_count(monitor_count),
      .monitor_read_valid(monitor_read_valid),
      .monitor_read_kind(monitor_read_kind),
      .monitor_read_link(monitor_read_link),
      .monitor_read_index(monitor_read_index),
      .monitor_read_done(monitor_read_done),
      .monitor_read_data(monitor_read_data),
      .xing(xing),
      .stat(stat),
      .quota(quota)
  );

  // Configuration outputs
  assign cfg.run = run_q;
  assign cfg.active = active_q;
  assign cfg.enable_xing = enable_xing_q;
  assign cfg.orbit_len = orbit_len_q;
  assign cfg.orbit_len_written = orbit_len_written_q;
  assign cfg.latency = latency_q;
  assign cfg.window = window_q;
  assign cfg.offset = offset_q;
  assign cfg.late_margin = late_margin_q;
  assign cfg.spy_weight = spy_weight_q;
  assign cfg.police_rate = police_rate_q;
  assign cfg.police_burst = police_burst_q;
  assign cfg.trig_busy_level = trig_busy_level_q;
  assign cfg.buf_busy_level = buf_busy_level_q;
  assign cfg.link_reserve = link_reserve_q;
  assign cfg.link_cap = link_cap_q;
  assign cfg.resync = resync_q;
  assign cfg.cluster_enable = cluster_enable_q;

endmodule
