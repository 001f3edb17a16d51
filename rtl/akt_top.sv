// akeley-tm trigger matcher. Link hits are tagged with their crossing,
// deskewed, carried through the banyan to the banks and kept for the last
// RING_DEPTH crossings. Each accept on the command stream reads its window
// out as one fragment on the physics or the spy stream.
module akt_top #(
    parameter int NUM_LINKS  = 16,
    parameter int RING_DEPTH = 512,
    parameter int MAX_TRIG   = 16
) (
    input logic clk,
    input logic rst,

    // Crossing strobe
    input logic xing_strobe,
    input logic xing_bc0,

    // Links
    input logic [NUM_LINKS-1:0]       link_valid,
    input logic [NUM_LINKS-1:0]       link_header,
    input logic [NUM_LINKS-1:0]       link_error,
    input logic [NUM_LINKS-1:0][31:0] link_data,

    // Command stream
    input  logic        cmd_tvalid,
    output logic        cmd_tready,
    input  logic [63:0] cmd_tdata,

    // Register access
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [15:0] s_axil_awaddr,
    input  logic [ 2:0] s_axil_awprot,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    output logic [ 1:0] s_axil_bresp,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    input  logic [15:0] s_axil_araddr,
    input  logic [ 2:0] s_axil_arprot,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,

    // Physics fragments
    output logic        phys_tvalid,
    input  logic        phys_tready,
    output logic [63:0] phys_tdata,
    output logic [ 7:0] phys_tkeep,
    output logic        phys_tlast,

    // Spy fragments
    output logic        spy_tvalid,
    input  logic        spy_tready,
    output logic [63:0] spy_tdata,
    output logic [ 7:0] spy_tkeep,
    output logic        spy_tlast,

    output logic busy
);

  import akt_pkg::*;

  // Data-path reset, registered so that it leaves a flop
  logic datapath_rst;

  // Port gating. The data path enters reset a cycle after rst rises, so the
  // ports are shut on rst itself, and also on datapath_rst so that a one-cycle
  // rst does not let old state out in the cycle after it.
  logic ports_off;
  logic [NUM_LINKS-1:0] link_valid_in;
  logic phys_valid;
  logic phys_ready;
  logic spy_valid;
  logic spy_ready;

  assign ports_off = rst || datapath_rst;
  assign link_valid_in = rst ? '0 : link_valid;
  assign phys_tvalid = phys_valid && !ports_off;
  assign phys_ready = phys_tready && !ports_off;
  assign spy_tvalid = spy_valid && !ports_off;
  assign spy_ready = spy_tready && !ports_off;
  assign busy = stat.busy && !ports_off;

  // Unit interfaces
  akt_cfg_if #(.NUM_LINKS(NUM_LINKS)) cfg ();
  akt_xing_if xing ();
  akt_stat_if #(.NUM_LINKS(NUM_LINKS)) stat ();
  akt_lane_if #(.NUM_LINKS(NUM_LINKS)) ingress_lanes ();
  akt_lane_if #(.NUM_LINKS(NUM_LINKS)) queue_lanes ();
  akt_net_if #(.NUM_PORTS(NUM_LINKS)) queue_net ();
  akt_net_if #(.NUM_PORTS(NUM_LINKS)) bank_net ();
  akt_quota_if #(.NUM_BANKS(NUM_LINKS)) quota ();
  akt_dir_wr_if #(.NUM_BANKS(NUM_LINKS)) dir_wr ();
  akt_dir_rd_if #(.NUM_BANKS(NUM_LINKS)) match_rd ();
  akt_dir_rd_if #(.NUM_BANKS(NUM_LINKS)) collect_rd ();
  akt_walk_if #(.NUM_BANKS(NUM_LINKS)) walk ();
  akt_ecc_if #(.NUM_BANKS(NUM_LINKS)) ecc ();
  akt_splice_if #(.NUM_BANKS(NUM_LINKS)) splice ();
  akt_pin_if pins ();
  akt_trig_if trig ();
  akt_frag_if frag ();
  akt_mon_if #(.NUM_LINKS(NUM_LINKS)) mon_bus ();
  akt_mask_if #(.NUM_LINKS(NUM_LINKS)) mask_bus ();

  always_ff @(posedge clk) begin
    datapath_rst <= rst || !cfg.active;
  end

  // Registers and counters
  akt_regs #(
      .NUM_LINKS (NUM_LINKS),
      .RING_DEPTH(RING_DEPTH),
      .MAX_TRIG  (MAX_TRIG)
  ) u_regs (
      .clk(clk),
      .rst(rst),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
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
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .cfg(cfg.regs),
      .xing(xing.reader),
      .stat(stat.regs),
      .quota(quota.reader),
      .ecc(ecc.regs),
      .mon(mon_bus.regs)
  );

  // Pixel monitors
  akt_pixel_monitors #(
      .NUM_LINKS(NUM_LINKS)
  ) u_pixel_monitors (
      .clk(clk),
      .rst(rst),
      .datapath_rst(datapath_rst),
      .mon(mon_bus.monitor),
      .mask(mask_bus.monitor)
  );

  // Link ingress
  akt_link_ingress #(
      .NUM_LINKS(NUM_LINKS)
  ) u_link_ingress (
      .clk(clk),
      .rst(rst),
      .datapath_rst(datapath_rst),
      .xing_strobe(xing_strobe),
      .xing_bc0(xing_bc0),
      .link_valid(link_valid_in),
      .link_header(link_header),
      .link_error(link_error),
      .link_data(link_data),
      .cfg(cfg.unit),
      .xing(xing.ingress),
      .lanes(ingress_lanes.source),
      .stat(stat.ingress),
      .mask(mask_bus.lane)
  );

  // Cluster finders, bypassed on links that are not clustered
  akt_cluster_finders #(
      .NUM_LINKS(NUM_LINKS)
  ) u_cluster_finders (
      .clk(clk),
      .rst(datapath_rst),
      .cfg(cfg.unit),
      .lane_in(ingress_lanes.sink),
      .lane_out(queue_lanes.source),
      .stat(stat.clusters)
  );

  // Ingress queues and steering
  akt_ingress_queues #(
      .NUM_LINKS (NUM_LINKS),
      .RING_DEPTH(RING_DEPTH)
  ) u_ingress_queues (
      .clk  (clk),
      .rst  (datapath_rst),
      .cfg  (cfg.unit),
      .xing (xing.reader),
      .lanes(queue_lanes.sink),
      .net  (queue_net.source),
      .stat (stat.queues)
  );

  // Distribution network
  akt_network #(
      .NUM_PORTS(NUM_LINKS)
  ) u_network (
      .clk(clk),
      .rst(datapath_rst),
      .in_ports(queue_net.sink),
      .out_ports(bank_net.source)
  );

  // The matcher does not read the walk's error outputs yet
  // verilator lint_off UNUSEDSIGNAL
  logic unused_walk_errors;
  assign unused_walk_errors = ^{walk.rsp_void, walk.rsp_hit_error, walk.rsp_next_status};
  // verilator lint_on UNUSEDSIGNAL

  // Banks
  akt_banks #(
      .NUM_BANKS (NUM_LINKS),
      .RING_DEPTH(RING_DEPTH)
  ) u_banks (
      .clk(clk),
      .rst(datapath_rst),
      .block_rst(rst),
      .cfg(cfg.unit),
      .net(bank_net.sink),
      .quota(quota.bank),
      .dir_wr(dir_wr.bank),
      .walk(walk.bank),
      .splice(splice.bank),
      .stat(stat.banks),
      .ecc(ecc.banks)
  );

  akt_buffer_manager #(
      .NUM_BANKS(NUM_LINKS)
  ) u_buffer_manager (
      .clk  (clk),
      .rst  (datapath_rst),
      .cfg  (cfg.unit),
      .quota(quota.manager)
  );

  // Crossing directory and collector
  akt_crossing_directory #(
      .NUM_BANKS (NUM_LINKS),
      .RING_DEPTH(RING_DEPTH)
  ) u_crossing_directory (
      .clk(clk),
      .rst(datapath_rst),
      .cfg(cfg.unit),
      .xing(xing.directory),
      .dir_wr(dir_wr.directory),
      .match_rd(match_rd.directory),
      .collect_rd(collect_rd.directory),
      .pins(pins.directory)
  );

  akt_garbage_collector #(
      .NUM_BANKS (NUM_LINKS),
      .RING_DEPTH(RING_DEPTH)
  ) u_garbage_collector (
      .clk(clk),
      .rst(datapath_rst),
      .cfg(cfg.unit),
      .xing(xing.collector),
      .dir_rd(collect_rd.client),
      .splice(splice.collector),
      .quota(quota.collector),
      .pins(pins.collector)
  );

  // Triggers
  akt_trigger_unit #(
      .NUM_LINKS (NUM_LINKS),
      .RING_DEPTH(RING_DEPTH),
      .MAX_TRIG  (MAX_TRIG)
  ) u_trigger_unit (
      .clk(clk),
      .rst(datapath_rst),
      .block_rst(rst),
      .cfg(cfg.unit),
      .xing(xing.reader),
      .cmd_tvalid(cmd_tvalid),
      .cmd_tready(cmd_tready),
      .cmd_tdata(cmd_tdata),
      .pins(pins.trigger),
      .quota(quota.reader),
      .trig(trig.trigger),
      .stat(stat.trigger)
  );

  // Matcher and fragment builder
  akt_matcher #(
      .NUM_LINKS (NUM_LINKS),
      .RING_DEPTH(RING_DEPTH)
  ) u_matcher (
      .clk(clk),
      .rst(datapath_rst),
      .cfg(cfg.unit),
      .trig(trig.matcher),
      .dir_rd(match_rd.client),
      .walk(walk.matcher),
      .frag(frag.matcher)
  );

  akt_fragment_builder u_fragment_builder (
      .clk(clk),
      .rst(datapath_rst),
      .frag(frag.builder),
      .trig(trig.builder),
      .stat(stat.builder),
      .phys_tvalid(phys_valid),
      .phys_tready(phys_ready),
      .phys_tdata(phys_tdata),
      .phys_tkeep(phys_tkeep),
      .phys_tlast(phys_tlast),
      .spy_tvalid(spy_valid),
      .spy_tready(spy_ready),
      .spy_tdata(spy_tdata),
      .spy_tkeep(spy_tkeep),
      .spy_tlast(spy_tlast)
  );

endmodule
