// Flat-port wrapper of akt_regs for the cocotb testbench. The monitor side
// of akt_mon_if is driven by the testbench's own responder.
module akt_regs_tb
  import akt_pkg::*;
#(
    parameter int NUM_LINKS  = 16,
    parameter int RING_DEPTH = 512,
    parameter int MAX_TRIG   = 16
) (
    input logic clk,
    input logic rst,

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

    // Crossing time base
    input logic        xing_loaded,
    input logic [11:0] xing_bcid,
    input logic [31:0] xing_orbit,
    input logic [31:0] xing_now,
    input logic [31:0] xing_horizon,
    input logic [31:0] xing_sealed,
    input logic [31:0] xing_collect,

    // Unit events and status
    input logic [         NUM_LINKS-1:0] stat_late_hit,
    input logic [         NUM_LINKS-1:0] stat_police_drop,
    input logic [         NUM_LINKS-1:0] stat_unlocked_drop,
    input logic [         NUM_LINKS-1:0] stat_link_error,
    input logic [         NUM_LINKS-1:0] stat_locked,
    input logic                          stat_orbit_error,
    input logic [         NUM_LINKS-1:0] stat_overflow_drop,
    input logic [         NUM_LINKS-1:0] stat_cluster_sent,
    input logic [         NUM_LINKS-1:0] stat_split_full,
    input logic [         NUM_LINKS-1:0] stat_split_size,
    input logic [         NUM_LINKS-1:0] stat_stored,
    input logic [NUM_LINKS*LinkIdxW-1:0] stat_stored_link,
    input logic [         NUM_LINKS-1:0] stat_quota_drop,
    input logic [NUM_LINKS*LinkIdxW-1:0] stat_quota_drop_link,
    input logic                          stat_accept,
    input logic                          stat_roi_accept,
    input logic                          stat_expired,
    input logic                          stat_cmd_error,
    input logic                          stat_cmd_unknown,
    input logic [        TrigCountW-1:0] stat_in_flight,
    input logic                          stat_busy,
    input logic                          stat_cmd_held,
    input logic [        NumClasses-1:0] stat_fragment,
    input logic [        NumClasses-1:0] stat_port_idle,
    input logic [          UsedCellsW:0] quota_used_cells,

    // Bank error outcomes and the pending injection
    input  logic [           NUM_LINKS-1:0] ecc_inject_used,
    input  logic [         NUM_LINKS*2-1:0] ecc_data_status,
    input  logic [     NUM_LINKS*CellW-1:0] ecc_data_cell,
    input  logic [NUM_LINKS*DataCheckW-1:0] ecc_data_syndrome,
    input  logic [         NUM_LINKS*2-1:0] ecc_pointer_status,
    input  logic [     NUM_LINKS*CellW-1:0] ecc_pointer_cell,
    input  logic [NUM_LINKS*LinkCheckW-1:0] ecc_pointer_syndrome,
    input  logic [  NUM_LINKS*RetiredW-1:0] ecc_retired,
    output logic                            ecc_inject_valid,
    output logic [            LinkIdxW-1:0] ecc_inject_bank,
    output logic                            ecc_inject_ram,
    output logic [           DataCodeW-1:0] ecc_inject_mask,

    // Configuration
    output logic                            cfg_run,
    output logic                            cfg_active,
    output logic [                    31:0] cfg_enable_xing,
    output logic [                    11:0] cfg_orbit_len,
    output logic                            cfg_orbit_len_written,
    output logic [            LatencyW-1:0] cfg_latency,
    output logic [             WindowW-1:0] cfg_window,
    output logic [             OffsetW-1:0] cfg_offset,
    output logic [             MarginW-1:0] cfg_late_margin,
    output logic [             WeightW-1:0] cfg_spy_weight,
    output logic [         PoliceRateW-1:0] cfg_police_rate,
    output logic [        PoliceBurstW-1:0] cfg_police_burst,
    output logic [          TrigCountW-1:0] cfg_trig_busy_level,
    output logic [            UsedCellsW:0] cfg_buf_busy_level,
    output logic [NUM_LINKS*(QuotaW+1)-1:0] cfg_link_reserve,
    output logic [NUM_LINKS*(QuotaW+1)-1:0] cfg_link_cap,
    output logic [           NUM_LINKS-1:0] cfg_resync,
    output logic [           NUM_LINKS-1:0] cfg_cluster_enable,

    // Pixel monitors
    output logic [                HotIntervalW-1:0] mon_hot_interval,
    output logic [                   HotLevelW-1:0] mon_hot_nominate,
    output logic [                   HotLevelW-1:0] mon_hot_threshold,
    output logic [                   NUM_LINKS-1:0] mon_mask_links,
    output logic [                   NUM_LINKS-1:0] mon_auto_links,
    output logic [                   NUM_LINKS-1:0] mon_restart,
    output logic [                   NUM_LINKS-1:0] mon_hot_clear,
    output logic [                   NUM_LINKS-1:0] mon_map_clear,
    output logic                                    mon_write_valid,
    output logic [                    LinkIdxW-1:0] mon_write_link,
    output logic [                    MaskIdxW-1:0] mon_write_entry,
    output logic                                    mon_write_set,
    output logic [                      PixelW-1:0] mon_write_pixel,
    input  logic                                    mon_write_done,
    input  logic                                    mon_write_refused,
    output logic                                    mon_read_valid,
    output logic [                             1:0] mon_read_kind,
    output logic [                    LinkIdxW-1:0] mon_read_link,
    output logic [                     RegionW-1:0] mon_read_index,
    input  logic                                    mon_read_done,
    input  logic [                            31:0] mon_read_data,
    input  logic [NUM_LINKS*NumMonitorCounters-1:0] mon_counter_step
);

  akt_cfg_if #(.NUM_LINKS(NUM_LINKS)) cfg ();
  akt_xing_if xing ();
  akt_stat_if #(.NUM_LINKS(NUM_LINKS)) stat ();
  akt_quota_if #(.NUM_BANKS(NUM_LINKS)) quota ();
  akt_ecc_if #(.NUM_BANKS(NUM_LINKS)) ecc ();
  akt_mon_if #(.NUM_LINKS(NUM_LINKS)) mon ();

  assign mon_hot_interval = mon.hot_interval;
  assign mon_hot_nominate = mon.hot_nominate;
  assign mon_hot_threshold = mon.hot_threshold;
  assign mon_mask_links = mon.mask_links;
  assign mon_auto_links = mon.auto_links;
  assign mon_restart = mon.restart;
  assign mon_hot_clear = mon.hot_clear;
  assign mon_map_clear = mon.map_clear;
  assign mon_write_valid = mon.write_valid;
  assign mon_write_link = mon.write_link;
  assign mon_write_entry = mon.write_entry;
  assign mon_write_set = mon.write_set;
  assign mon_write_pixel = mon.write_pixel;
  assign mon.write_done = mon_write_done;
  assign mon.write_refused = mon_write_refused;
  assign mon_read_valid = mon.read_valid;
  assign mon_read_kind = mon.read_kind;
  assign mon_read_link = mon.read_link;
  assign mon_read_index = mon.read_index;
  assign mon.read_done = mon_read_done;
  assign mon.read_data = mon_read_data;
  assign mon.counter_step = mon_counter_step;

  assign ecc.inject_used = ecc_inject_used;
  assign ecc.data_status = ecc_data_status;
  assign ecc.data_cell = ecc_data_cell;
  assign ecc.data_syndrome = ecc_data_syndrome;
  assign ecc.pointer_status = ecc_pointer_status;
  assign ecc.pointer_cell = ecc_pointer_cell;
  assign ecc.pointer_syndrome = ecc_pointer_syndrome;
  assign ecc.retired = ecc_retired;
  assign ecc_inject_valid = ecc.inject_valid;
  assign ecc_inject_bank = ecc.inject_bank;
  assign ecc_inject_ram = ecc.inject_ram;
  assign ecc_inject_mask = ecc.inject_mask;

  assign xing.strobe = 1'b0;
  assign xing.loaded = xing_loaded;
  assign xing.bcid = xing_bcid;
  assign xing.orbit = xing_orbit;
  assign xing.now = xing_now;
  assign xing.horizon = xing_horizon;
  assign xing.sealed = xing_sealed;
  assign xing.collect = xing_collect;

  assign stat.late_hit = stat_late_hit;
  assign stat.police_drop = stat_police_drop;
  assign stat.unlocked_drop = stat_unlocked_drop;
  assign stat.link_error = stat_link_error;
  assign stat.locked = stat_locked;
  assign stat.orbit_error = stat_orbit_error;
  assign stat.overflow_drop = stat_overflow_drop;
  assign stat.cluster_sent = stat_cluster_sent;
  assign stat.split_full = stat_split_full;
  assign stat.split_size = stat_split_size;
  assign stat.stored = stat_stored;
  assign stat.stored_link = stat_stored_link;
  assign stat.quota_drop = stat_quota_drop;
  assign stat.quota_drop_link = stat_quota_drop_link;
  assign stat.accept = stat_accept;
  assign stat.roi_accept = stat_roi_accept;
  assign stat.expired = stat_expired;
  assign stat.cmd_error = stat_cmd_error;
  assign stat.cmd_unknown = stat_cmd_unknown;
  assign stat.in_flight = stat_in_flight;
  assign stat.busy = stat_busy;
  assign stat.cmd_held = stat_cmd_held;
  assign stat.fragment = stat_fragment;
  assign stat.port_idle = stat_port_idle;

  assign quota.used_cells = quota_used_cells;
  assign quota.acquire_valid = '0;
  assign quota.acquire_pair = '0;
  assign quota.acquire_link = '0;
  assign quota.acquire_grant = '0;
  assign quota.release_valid = '0;
  assign quota.release_link = '0;
  assign quota.release_count = '0;

  assign cfg_run = cfg.run;
  assign cfg_active = cfg.active;
  assign cfg_enable_xing = cfg.enable_xing;
  assign cfg_orbit_len = cfg.orbit_len;
  assign cfg_orbit_len_written = cfg.orbit_len_written;
  assign cfg_latency = cfg.latency;
  assign cfg_window = cfg.window;
  assign cfg_offset = cfg.offset;
  assign cfg_late_margin = cfg.late_margin;
  assign cfg_spy_weight = cfg.spy_weight;
  assign cfg_police_rate = cfg.police_rate;
  assign cfg_police_burst = cfg.police_burst;
  assign cfg_trig_busy_level = cfg.trig_busy_level;
  assign cfg_buf_busy_level = cfg.buf_busy_level;
  assign cfg_link_reserve = cfg.link_reserve;
  assign cfg_link_cap = cfg.link_cap;
  assign cfg_resync = cfg.resync;
  assign cfg_cluster_enable = cfg.cluster_enable;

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
      .cfg(cfg),
      .xing(xing),
      .stat(stat),
      .quota(quota),
      .ecc(ecc),
      .mon(mon)
  );

endmodule
