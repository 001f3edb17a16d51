// AXI4-Lite handshakes and run control of the register block
module akt_regs_checker
  import akt_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic                s_axil_awvalid,
    input logic                s_axil_awready,
    input logic [RegAddrW-1:0] s_axil_awaddr,
    input logic                s_axil_wvalid,
    input logic                s_axil_wready,
    input logic [        31:0] s_axil_wdata,
    input logic [         3:0] s_axil_wstrb,
    input logic                s_axil_bvalid,
    input logic                s_axil_bready,
    input logic [         1:0] s_axil_bresp,
    input logic                s_axil_arvalid,
    input logic                s_axil_arready,
    input logic [RegAddrW-1:0] s_axil_araddr,
    input logic                s_axil_rvalid,
    input logic                s_axil_rready,
    input logic [        31:0] s_axil_rdata,
    input logic [         1:0] s_axil_rresp,

    input logic                   run,
    input logic                   active,
    input xing_t                  enable_xing,
    input logic  [TrigCountW-1:0] in_flight,
    input logic  [NumClasses-1:0] port_idle,
    input logic  [  MaxLinks-1:0] cluster_enable,
    input logic                   monitor_pending,

    input logic counted_event,
    input logic counts_zero,
    input logic capture_valid
);

  // A write answer can wait for the consistency check, and a mask write also
  // for the monitor's answer, which is not counted here. A read waits for its
  // two pipeline stages, or for a monitor read, which takes at most
  // MapReadWait + 8 cycles from its address.
  localparam int WriteWaitMax = 8;
  localparam int ReadWaitMax = MapReadWait + 8;
  localparam int OpenW = 3;
  localparam int WaitW = 6;

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;
  logic [OpenW-1:0] aw_open;
  logic [OpenW-1:0] w_open;
  logic [OpenW-1:0] ar_open;
  logic [WaitW-1:0] write_wait;
  logic [WaitW-1:0] read_wait;

  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire  = s_axil_wvalid && s_axil_wready;
  assign b_fire  = s_axil_bvalid && s_axil_bready;
  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign r_fire  = s_axil_rvalid && s_axil_rready;

  // Requests taken and not yet answered
  always_ff @(posedge clk) begin
    if (rst) begin
      aw_open <= '0;
      w_open <= '0;
      ar_open <= '0;
      write_wait <= '0;
      read_wait <= '0;
    end else begin
      aw_open <= aw_open + OpenW'(aw_fire) - OpenW'(b_fire);
      w_open <= w_open + OpenW'(w_fire) - OpenW'(b_fire);
      ar_open <= ar_open + OpenW'(ar_fire) - OpenW'(r_fire);
      write_wait <= (aw_open != '0 && w_open != '0 && !s_axil_bvalid && !monitor_pending) ?
          write_wait + 1'b1 : '0;
      read_wait <= (ar_open != '0 && !s_axil_rvalid) ? read_wait + 1'b1 : '0;
    end
  end

  // Nothing moves in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) rst |-> !s_axil_awready && !s_axil_wready && !s_axil_arready
      && !s_axil_bvalid && !s_axil_rvalid);

  a_known_handshakes :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(
      {s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid, s_axil_rvalid}
  ));

  // Master side holds its requests
  a_aw_held :
  assert property (@(posedge clk) disable iff (rst) !rst && s_axil_awvalid && !s_axil_awready |=>
      s_axil_awvalid && $stable(
      s_axil_awaddr
  ));

  a_w_held :
  assert property (@(posedge clk) disable iff (rst) !rst && s_axil_wvalid && !s_axil_wready |=>
      s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));

  a_ar_held :
  assert property (@(posedge clk) disable iff (rst) !rst && s_axil_arvalid && !s_axil_arready |=>
      s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // Responses hold until taken
  a_b_held :
  assert property (@(posedge clk) disable iff (rst) !rst && s_axil_bvalid && !s_axil_bready |=>
      s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_held :
  assert property (@(posedge clk) disable iff (rst) !rst && s_axil_rvalid && !s_axil_rready |=>
      s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  a_b_known :
  assert property (@(posedge clk) disable iff (rst) s_axil_bvalid |-> !$isunknown(
      s_axil_bresp
  ) && s_axil_bresp inside {AxiRespOkay, AxiRespSlvErr});

  a_r_known :
  assert property (@(posedge clk) disable iff (rst) s_axil_rvalid |-> !$isunknown(
      {s_axil_rdata, s_axil_rresp}
  ) && s_axil_rresp inside {AxiRespOkay, AxiRespSlvErr});

  // Every answer has its request, and no request waits for ever
  a_b_has_request :
  assert property (@(posedge clk) disable iff (rst) s_axil_bvalid |-> aw_open != '0 && w_open != '0);

  a_r_has_request :
  assert property (@(posedge clk) disable iff (rst) s_axil_rvalid |-> ar_open != '0);

  // A read can be open in each of the address, stage and response registers
  a_open_bounded :
  assert property (@(posedge clk) disable iff (rst) aw_open <= 2 && w_open <= 2 && ar_open <= 3);

  a_write_answered :
  assert property (@(posedge clk) disable iff (rst) write_wait <= WaitW'(WriteWaitMax));

  a_read_answered :
  assert property (@(posedge clk) disable iff (rst) read_wait <= WaitW'(ReadWaitMax));

  // A read of the block's own registers taken with nothing else open raises
  // RVALID exactly three cycles after its address is taken. Mask and map
  // words are read from the monitors.
  localparam int MaskWindowLsb = 11;
  localparam int MapWindowLsb = 13;

  logic ar_monitor;

  assign ar_monitor = s_axil_araddr[RegAddrW-1:MaskWindowLsb] == RegMaskBase[RegAddrW-1:MaskWindowLsb]
      || s_axil_araddr[RegAddrW-1:MapWindowLsb] == RegOccBase[RegAddrW-1:MapWindowLsb];

  a_read_latency :
  assert property (@(posedge clk) disable iff (rst)
      !rst && ar_fire && ar_open == '0 && !ar_monitor |=> !s_axil_rvalid [* 2] ##1 s_axil_rvalid);

  // Run control. The drain condition is registered, so it is checked two
  // cycles before active falls. A fall caused by reset is told apart by the
  // sampled reset, because the testbench may release rst in the same step.
  a_run_in_active :
  assert property (@(posedge clk) disable iff (rst) run |-> active);

  a_active_ends_drained :
  assert property (@(posedge clk) disable iff (rst) $fell(
      active
  ) && !$past(
      rst
  ) |-> $past(
      in_flight == '0 && &port_idle && !run, 2
  ));

  a_no_enable_in_drain :
  assert property (@(posedge clk) disable iff (rst) active && !run |=> !run);

  a_enable_xing_stable :
  assert property (@(posedge clk) disable iff (rst) active && $past(
      active
  ) |-> $stable(
      enable_xing
  ));

  c_drain :
  cover property (@(posedge clk) disable iff (rst) $fell(active));

  // The cluster enable holds from an enable to the end of its drain
  logic [MaxLinks-1:0] cluster_enable_last;
  logic active_last;

  always_ff @(posedge clk) begin
    cluster_enable_last <= cluster_enable;
    active_last <= !rst && active;
  end

  a_cluster_enable_held :
  assert property (@(posedge clk) disable iff (rst)
      active_last && active |-> cluster_enable == cluster_enable_last);

  // Counters and the capture after the event reset, which drops the events
  // of rst and of the cycle after it. An event reaches a count or the
  // capture two cycles after it is made, so each reads zero until two cycles
  // after the first counted event that follows. The event reset is derived
  // here rather than taken from the block, so that a wrong one fails the check.
  logic rst_last;
  logic event_rst;
  logic quiet;
  logic quiet_last;

  assign event_rst = rst || rst_last;

  always_ff @(posedge clk) begin
    rst_last <= rst;
    if (event_rst) begin
      quiet <= 1'b1;
    end else if (counted_event) begin
      quiet <= 1'b0;
    end
    quiet_last <= quiet;
  end

  a_zero_after_reset :
  assert property (@(posedge clk) !event_rst && quiet_last |-> counts_zero && !capture_valid);

endmodule

bind akt_regs akt_regs_checker u_akt_regs_checker (
    .clk(clk),
    .rst(rst),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr(s_axil_awaddr),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_wdata(s_axil_wdata),
    .s_axil_wstrb(s_axil_wstrb),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_bresp(s_axil_bresp),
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
    .in_flight(stat.in_flight),
    .port_idle(stat.port_idle),
    .cluster_enable(MaxLinks'(cluster_enable_q)),
    .monitor_pending(monitor_pending),
    .counted_event(stat.accept || stat.roi_accept || stat.expired || stat.cmd_error ||
        stat.cmd_unknown || stat.orbit_error || stat.fragment != '0 || stat.late_hit != '0 ||
        stat.police_drop != '0 || stat.unlocked_drop != '0 || stat.link_error != '0 ||
        stat.overflow_drop != '0 || stat.cluster_sent != '0 || stat.split_full != '0 ||
        stat.split_size != '0 || stat.stored != '0 || stat.quota_drop != '0 ||
        mon.counter_step != '0 || ecc.data_status != '0 || ecc.pointer_status != '0),
    .counts_zero(global_count == '0 && link_count == '0 && cluster_count == '0 &&
        bank_count == '0 && monitor_count == '0),
    .capture_valid(u_ecc_regs.capture_valid_q)
);
