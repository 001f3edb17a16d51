// Unit testbench top: the matcher and the fragment builder with flat ports
module tb_matcher
  import akt_pkg::*;
#(
    parameter int NUM_LINKS = 16,
    parameter int RING_DEPTH = 512,
    // The matcher's list slots per context
    localparam int ListSlots = 16,
    localparam int SlotW = $clog2(ListSlots),
    localparam int LinkW = $clog2(NUM_LINKS)
) (
    input logic clk,
    input logic rst,

    input logic [  WeightW-1:0] spy_weight,
    input logic [NUM_LINKS-1:0] cluster_enable,

    // Handshake inputs in one word, so the testbench writes them at once
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [31:0] control,
    /* verilator lint_on UNUSEDSIGNAL */

    // Triggers
    output logic      [NumClasses-1:0] trig_ready,
    input  trig_rec_t [NumClasses-1:0] trig_rec,
    output logic                       read_done,
    output trig_idx_t                  read_done_slot,
    output logic      [NumClasses-1:0] frag_done,

    // Directory
    output logic                       dir_req_valid,
    output xing_t                      dir_req_xing,
    input  xing_t                      dir_rsp_xing,
    input  dir_entry_t [NUM_LINKS-1:0] dir_rsp_entry,

    // Banks
    output logic      [NUM_LINKS-1:0]               walk_req_valid,
    output cell_t     [NUM_LINKS-1:0]               walk_req_cell,
    output logic      [NUM_LINKS-1:0][WalkTagW-1:0] walk_req_tag,
    input  logic      [NUM_LINKS-1:0]               walk_rsp_valid,
    input  hit_word_t [NUM_LINKS-1:0]               walk_rsp_hit,
    input  cell_t     [NUM_LINKS-1:0]               walk_rsp_next,
    input  cell_t     [NUM_LINKS-1:0]               walk_rsp_link,
    input  logic      [NUM_LINKS-1:0][WalkTagW-1:0] walk_rsp_tag,
    output logic      [NUM_LINKS-1:0][         1:0] walk_req_source,
    input  logic      [NUM_LINKS-1:0]               walk_rsp_void,
    input  logic      [NUM_LINKS-1:0]               walk_rsp_hit_error,
    input  logic      [NUM_LINKS-1:0][         1:0] walk_rsp_next_status,

    // Ports
    output logic        phys_tvalid,
    output logic [63:0] phys_tdata,
    output logic [ 7:0] phys_tkeep,
    output logic        phys_tlast,
    output logic        spy_tvalid,
    output logic [63:0] spy_tdata,
    output logic [ 7:0] spy_tkeep,
    output logic        spy_tlast,

    output logic [NumClasses-1:0] fragment,
    output logic [NumClasses-1:0] port_idle,

    // The small outputs again in one word, so the testbench reads them at once
    output logic [63:0] status,

    // Walker slots of both contexts, for the check of the per-bank read order
    output logic [NumClasses-1:0][    ListSlots-1:0]            walk_want,
    output logic [NumClasses-1:0][    ListSlots-1:0][LinkW-1:0] walk_slot_bank,
    output logic [NumClasses-1:0][    NUM_LINKS-1:0][SlotW-1:0] walk_pick,
    output logic [NumClasses-1:0][ListSlots+SlotW:0]            walk_events
);

  logic [NumClasses-1:0] trig_valid;
  logic dir_req_ready;
  logic dir_rsp_valid;
  logic [NUM_LINKS-1:0] walk_req_ready;
  logic phys_tready;
  logic spy_tready;

  assign trig_valid = control[1:0];
  assign dir_req_ready = control[2];
  assign dir_rsp_valid = control[3];
  assign phys_tready = control[4];
  assign spy_tready = control[5];
  assign walk_req_ready = control[8+:NUM_LINKS];

  akt_cfg_if #(.NUM_LINKS(NUM_LINKS)) cfg ();
  akt_trig_if trig ();
  akt_dir_rd_if #(.NUM_BANKS(NUM_LINKS)) dir_rd ();
  akt_walk_if #(.NUM_BANKS(NUM_LINKS)) walk ();
  akt_frag_if frag ();
  akt_stat_if #(.NUM_LINKS(NUM_LINKS)) stat ();

  assign cfg.run = 1'b1;
  assign cfg.active = 1'b1;
  assign cfg.enable_xing = '0;
  assign cfg.orbit_len = BcidW'(OrbitLenReset);
  assign cfg.orbit_len_written = 1'b0;
  assign cfg.latency = LatencyW'(LatencyReset);
  assign cfg.window = WindowW'(WindowReset);
  assign cfg.offset = OffsetW'(OffsetReset);
  assign cfg.late_margin = MarginW'(LateMarginReset);
  assign cfg.spy_weight = spy_weight;
  assign cfg.police_rate = PoliceRateW'(PoliceRateReset);
  assign cfg.police_burst = PoliceBurstW'(PoliceBurstReset);
  assign cfg.trig_busy_level = TrigCountW'(MaxTrig);
  assign cfg.buf_busy_level = '0;
  assign cfg.link_reserve = '0;
  assign cfg.link_cap = '0;
  assign cfg.resync = '0;
  assign cfg.cluster_enable = cluster_enable;

  assign trig.valid = trig_valid;
  assign trig.rec = trig_rec;
  assign trig_ready = trig.ready;
  assign read_done = trig.read_done;
  assign read_done_slot = trig.read_done_slot;
  assign frag_done = trig.frag_done;

  assign dir_req_valid = dir_rd.req_valid;
  assign dir_req_xing = dir_rd.req_xing;
  assign dir_rd.req_ready = dir_req_ready;
  assign dir_rd.rsp_valid = dir_rsp_valid;
  assign dir_rd.rsp_xing = dir_rsp_xing;
  assign dir_rd.rsp_entry = dir_rsp_entry;

  assign walk_req_valid = walk.req_valid;
  assign walk_req_cell = walk.req_cell;
  assign walk_req_tag = walk.req_tag;
  assign walk.req_ready = walk_req_ready;
  assign walk.rsp_valid = walk_rsp_valid;
  assign walk.rsp_hit = walk_rsp_hit;
  assign walk.rsp_next = walk_rsp_next;
  assign walk.rsp_link = walk_rsp_link;
  assign walk.rsp_tag = walk_rsp_tag;
  assign walk_req_source = walk.req_source;
  assign walk.rsp_void = walk_rsp_void;
  assign walk.rsp_hit_error = walk_rsp_hit_error;
  assign walk.rsp_next_status = walk_rsp_next_status;

  assign fragment = stat.fragment;
  assign port_idle = stat.port_idle;

  assign status = {
    14'(0),
    port_idle,
    spy_tkeep,
    phys_tkeep,
    spy_tlast,
    spy_tvalid,
    phys_tlast,
    phys_tvalid,
    16'(walk_req_valid),
    dir_req_valid,
    fragment,
    frag_done,
    read_done_slot,
    read_done,
    trig_ready
  };

  for (genvar index = 0; index < NumClasses; index++) begin : g_walk_state
    assign walk_want[index] = u_matcher.g_context[index].u_walker.want_next;
    assign walk_slot_bank[index] = u_matcher.g_context[index].u_walker.slot_bank;
    assign walk_pick[index] = u_matcher.g_context[index].u_walker.bank_pick;
    // Slots retiring, then the slot allocated
    assign walk_events[index] = {
      u_matcher.g_context[index].u_walker.retire,
      u_matcher.alloc_slot[index],
      u_matcher.alloc_valid[index]
    };
  end

  akt_matcher #(
      .NUM_LINKS (NUM_LINKS),
      .RING_DEPTH(RING_DEPTH)
  ) u_matcher (
      .clk(clk),
      .rst(rst),
      .cfg(cfg.unit),
      .trig(trig.matcher),
      .dir_rd(dir_rd.client),
      .walk(walk.matcher),
      .frag(frag.matcher)
  );

  akt_fragment_builder u_builder (
      .clk(clk),
      .rst(rst),
      .frag(frag.builder),
      .trig(trig.builder),
      .stat(stat.builder),
      .phys_tvalid(phys_tvalid),
      .phys_tready(phys_tready),
      .phys_tdata(phys_tdata),
      .phys_tkeep(phys_tkeep),
      .phys_tlast(phys_tlast),
      .spy_tvalid(spy_tvalid),
      .spy_tready(spy_tready),
      .spy_tdata(spy_tdata),
      .spy_tkeep(spy_tkeep),
      .spy_tlast(spy_tlast)
  );

endmodule
