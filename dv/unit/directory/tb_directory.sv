// Unit testbench top: directory, collector and trigger unit on flat ports
module tb_directory
  import akt_pkg::*;
#(
    parameter int NUM_BANKS  = 16,
    parameter int RING_DEPTH = 512,
    parameter int MAX_TRIG   = 16
) (
    input logic clk,
    input logic rst,
    input logic block_rst,

    // Configuration
    input logic                  cfg_run,
    input logic [     XingW-1:0] cfg_enable_xing,
    input logic [     BcidW-1:0] cfg_orbit_len,
    input logic [  LatencyW-1:0] cfg_latency,
    input logic [   WindowW-1:0] cfg_window,
    input logic [   OffsetW-1:0] cfg_offset,
    input logic [   MarginW-1:0] cfg_late_margin,
    input logic [TrigCountW-1:0] cfg_trig_busy_level,
    input logic [  UsedCellsW:0] cfg_buf_busy_level,
    input logic [  UsedCellsW:0] used_cells,

    // Crossing time base
    input  logic              xing_strobe,
    input  logic              xing_loaded,
    input  logic [ BcidW-1:0] xing_bcid,
    input  logic [OrbitW-1:0] xing_orbit,
    input  logic [ XingW-1:0] xing_now,
    output logic [ XingW-1:0] xing_sealed,
    output logic [ XingW-1:0] xing_collect,

    // Bank closes
    input logic [                   NUM_BANKS-1:0] dir_wr_valid,
    input logic [          NUM_BANKS*XingLowW-1:0] dir_wr_xing,
    input logic [NUM_BANKS*$bits(dir_entry_t)-1:0] dir_wr_entry,

    // Matcher reads
    input  logic                                    match_req_valid,
    output logic                                    match_req_ready,
    input  logic [                       XingW-1:0] match_req_xing,
    output logic                                    match_rsp_valid,
    output logic [                       XingW-1:0] match_rsp_xing,
    output logic [NUM_BANKS*$bits(dir_entry_t)-1:0] match_rsp_entry,

    // Splices and releases
    output logic [           NUM_BANKS-1:0] splice_valid,
    input  logic [           NUM_BANKS-1:0] splice_ready,
    output logic [     NUM_BANKS*CellW-1:0] splice_head,
    output logic [     NUM_BANKS*CellW-1:0] splice_tail,
    output logic [NUM_BANKS*ListCountW-1:0] splice_count,
    output logic [           NUM_BANKS-1:0] release_valid,
    output logic [  NUM_BANKS*LinkIdxW-1:0] release_link,
    output logic [NUM_BANKS*ListCountW-1:0] release_count,

    // Command stream
    input  logic        cmd_tvalid,
    output logic        cmd_tready,
    input  logic [63:0] cmd_tdata,

    // Matcher and builder side of the trigger interface
    output logic [                  NumClasses-1:0] trig_valid,
    input  logic [                  NumClasses-1:0] trig_ready,
    output logic [NumClasses*$bits(trig_rec_t)-1:0] trig_rec,
    input  logic                                    read_done,
    input  logic [                    TrigIdxW-1:0] read_done_slot,
    input  logic [                  NumClasses-1:0] frag_done,

    // Pins, watched by the testbench
    output logic                pin_inc_valid,
    output logic [MaxSlotW-1:0] pin_inc_slot,
    output logic                pin_dec_valid,
    output logic [MaxSlotW-1:0] pin_dec_slot,
    output logic                pin_admit_valid,
    output logic [   XingW-1:0] pin_admit_first,
    output logic                pin_admit_expired,
    output logic                pin_held,

    // Events
    output logic                  stat_accept,
    output logic                  stat_roi_accept,
    output logic                  stat_expired,
    output logic                  stat_cmd_error,
    output logic                  stat_cmd_unknown,
    output logic [TrigCountW-1:0] stat_in_flight,
    output logic                  stat_busy,
    output logic                  stat_cmd_held
);

  akt_cfg_if #(.NUM_LINKS(NUM_BANKS)) cfg ();
  akt_xing_if xing ();
  akt_dir_wr_if #(.NUM_BANKS(NUM_BANKS)) dir_wr ();
  akt_dir_rd_if #(.NUM_BANKS(NUM_BANKS)) match_rd ();
  akt_dir_rd_if #(.NUM_BANKS(NUM_BANKS)) collect_rd ();
  akt_pin_if pins ();
  akt_splice_if #(.NUM_BANKS(NUM_BANKS)) splice ();
  akt_quota_if #(.NUM_BANKS(NUM_BANKS)) quota ();
  akt_trig_if trig ();
  akt_stat_if #(.NUM_LINKS(NUM_BANKS)) stat ();

  assign cfg.run = cfg_run;
  assign cfg.active = 1'b1;
  assign cfg.enable_xing = cfg_enable_xing;
  assign cfg.orbit_len = cfg_orbit_len;
  assign cfg.orbit_len_written = 1'b0;
  assign cfg.latency = cfg_latency;
  assign cfg.window = cfg_window;
  assign cfg.offset = cfg_offset;
  assign cfg.late_margin = cfg_late_margin;
  assign cfg.spy_weight = '0;
  assign cfg.police_rate = '0;
  assign cfg.police_burst = '0;
  assign cfg.trig_busy_level = cfg_trig_busy_level;
  assign cfg.buf_busy_level = cfg_buf_busy_level;
  assign cfg.link_reserve = '0;
  assign cfg.link_cap = '0;
  assign cfg.resync = '0;
  assign cfg.cluster_enable = '0;

  assign xing.strobe = xing_strobe;
  assign xing.loaded = xing_loaded;
  assign xing.bcid = xing_bcid;
  assign xing.orbit = xing_orbit;
  assign xing.now = xing_now;
  assign xing.horizon = xing_now;
  assign xing_sealed = xing.sealed;
  assign xing_collect = xing.collect;

  assign dir_wr.valid = dir_wr_valid;
  assign dir_wr.xing = dir_wr_xing;
  assign dir_wr.entry = dir_wr_entry;

  assign match_rd.req_valid = match_req_valid;
  assign match_rd.req_xing = match_req_xing;
  assign match_req_ready = match_rd.req_ready;
  assign match_rsp_valid = match_rd.rsp_valid;
  assign match_rsp_xing = match_rd.rsp_xing;
  assign match_rsp_entry = match_rd.rsp_entry;

  assign splice_valid = splice.valid;
  assign splice.ready = splice_ready;
  assign splice_head = splice.head;
  assign splice_tail = splice.tail;
  assign splice_count = splice.count;
  assign release_valid = quota.release_valid;
  assign release_link = quota.release_link;
  assign release_count = quota.release_count;
  assign quota.used_cells = used_cells;

  assign trig_valid = trig.valid;
  assign trig.ready = trig_ready;
  assign trig_rec = trig.rec;
  assign trig.read_done = read_done;
  assign trig.read_done_slot = read_done_slot;
  assign trig.frag_done = frag_done;

  assign pin_inc_valid = pins.inc_valid;
  assign pin_inc_slot = pins.inc_slot;
  assign pin_dec_valid = pins.dec_valid;
  assign pin_dec_slot = pins.dec_slot;
  assign pin_admit_valid = pins.admit_valid;
  assign pin_admit_first = pins.admit_first;
  assign pin_admit_expired = pins.admit_expired;
  assign pin_held = pins.held;

  assign stat_accept = stat.accept;
  assign stat_roi_accept = stat.roi_accept;
  assign stat_expired = stat.expired;
  assign stat_cmd_error = stat.cmd_error;
  assign stat_cmd_unknown = stat.cmd_unknown;
  assign stat_in_flight = stat.in_flight;
  assign stat_busy = stat.busy;
  assign stat_cmd_held = stat.cmd_held;

  akt_crossing_directory #(
      .NUM_BANKS (NUM_BANKS),
      .RING_DEPTH(RING_DEPTH)
  ) u_directory (
      .clk(clk),
      .rst(rst),
      .cfg(cfg),
      .xing(xing),
      .dir_wr(dir_wr),
      .match_rd(match_rd),
      .collect_rd(collect_rd),
      .pins(pins)
  );

  akt_garbage_collector #(
      .NUM_BANKS (NUM_BANKS),
      .RING_DEPTH(RING_DEPTH)
  ) u_collector (
      .clk(clk),
      .rst(rst),
      .cfg(cfg),
      .xing(xing),
      .dir_rd(collect_rd),
      .splice(splice),
      .quota(quota),
      .pins(pins)
  );

  akt_trigger_unit #(
      .NUM_LINKS (NUM_BANKS),
      .RING_DEPTH(RING_DEPTH),
      .MAX_TRIG  (MAX_TRIG)
  ) u_trigger (
      .clk(clk),
      .rst(rst),
      .block_rst(block_rst),
      .cfg(cfg),
      .xing(xing),
      .cmd_tvalid(cmd_tvalid),
      .cmd_tready(cmd_tready),
      .cmd_tdata(cmd_tdata),
      .pins(pins),
      .quota(quota),
      .trig(trig),
      .stat(stat)
  );

endmodule
