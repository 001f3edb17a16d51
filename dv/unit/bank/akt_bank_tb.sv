// Unit testbench top of the banks and the buffer manager, flat ports for cocotb
module akt_bank_tb
  import akt_pkg::*;
#(
    parameter int NUM_BANKS  = 16,
    parameter int RING_DEPTH = 512
) (
    input logic clk,
    input logic rst,
    input logic block_rst,
    input logic [NUM_BANKS-1:0] cluster_enable,

    input  logic [NUM_BANKS-1:0]               net_valid,
    output logic [NUM_BANKS-1:0]               net_ready,
    input  logic [NUM_BANKS-1:0][LinkIdxW-1:0] net_link,
    input  logic [NUM_BANKS-1:0]               net_kind,
    input  logic [NUM_BANKS-1:0][XingLowW-1:0] net_xing,
    input  logic [NUM_BANKS-1:0][    HitW-1:0] net_data,

    input  logic [NUM_BANKS-1:0]               walk_req_valid,
    output logic [NUM_BANKS-1:0]               walk_req_ready,
    input  logic [NUM_BANKS-1:0][   CellW-1:0] walk_req_cell,
    input  logic [NUM_BANKS-1:0][WalkTagW-1:0] walk_req_tag,
    input  logic [NUM_BANKS-1:0][         1:0] walk_req_source,
    output logic [NUM_BANKS-1:0]               walk_rsp_valid,
    output logic [NUM_BANKS-1:0][    HitW-1:0] walk_rsp_hit,
    output logic [NUM_BANKS-1:0][   CellW-1:0] walk_rsp_next,
    output logic [NUM_BANKS-1:0][WalkTagW-1:0] walk_rsp_tag,
    output logic [NUM_BANKS-1:0][   CellW-1:0] walk_rsp_link,
    output logic [NUM_BANKS-1:0]               walk_rsp_void,
    output logic [NUM_BANKS-1:0]               walk_rsp_hit_error,
    output logic [NUM_BANKS-1:0][         1:0] walk_rsp_next_status,

    // Error injection and check outcomes
    input  logic                                 inject_valid,
    input  logic [        LinkIdxW-1:0]          inject_bank,
    input  logic                                 inject_ram,
    input  logic [       DataCodeW-1:0]          inject_mask,
    output logic [       NUM_BANKS-1:0]          inject_used,
    output logic [NUM_BANKS-1:0][            1:0] data_status,
    output logic [NUM_BANKS-1:0][       CellW-1:0] data_cell,
    output logic [NUM_BANKS-1:0][  DataCheckW-1:0] data_syndrome,
    output logic [NUM_BANKS-1:0][            1:0] pointer_status,
    output logic [NUM_BANKS-1:0][       CellW-1:0] pointer_cell,
    output logic [NUM_BANKS-1:0][  LinkCheckW-1:0] pointer_syndrome,
    output logic [NUM_BANKS-1:0][    RetiredW-1:0] retired,

    input  logic [NUM_BANKS-1:0]                 splice_valid,
    output logic [NUM_BANKS-1:0]                 splice_ready,
    input  logic [NUM_BANKS-1:0][     CellW-1:0] splice_head,
    input  logic [NUM_BANKS-1:0][     CellW-1:0] splice_tail,
    input  logic [NUM_BANKS-1:0][ListCountW-1:0] splice_count,

    input  logic [NUM_BANKS-1:0]                 release_valid,
    input  logic [NUM_BANKS-1:0][  LinkIdxW-1:0] release_link,
    input  logic [NUM_BANKS-1:0][ListCountW-1:0] release_count,
    output logic [ UsedCellsW:0]                 used_cells,
    input  logic [NUM_BANKS-1:0][      QuotaW:0] link_reserve,
    input  logic [NUM_BANKS-1:0][      QuotaW:0] link_cap,

    output logic [NUM_BANKS-1:0]                 dir_valid,
    output logic [NUM_BANKS-1:0][  XingLowW-1:0] dir_xing,
    output logic [NUM_BANKS-1:0][     CellW-1:0] dir_head,
    output logic [NUM_BANKS-1:0][     CellW-1:0] dir_tail,
    output logic [NUM_BANKS-1:0][ListCountW-1:0] dir_count,
    output logic [NUM_BANKS-1:0][     DropW-1:0] dir_dropped,
    output logic [NUM_BANKS-1:0][           3:0] dir_flags,
    output logic [NUM_BANKS-1:0]                 dir_masked,
    output logic [NUM_BANKS-1:0][   DirTagW-1:0] dir_tag,

    output logic [NUM_BANKS-1:0]               stored,
    output logic [NUM_BANKS-1:0][LinkIdxW-1:0] stored_link,
    output logic [NUM_BANKS-1:0]               quota_drop,
    output logic [NUM_BANKS-1:0][LinkIdxW-1:0] quota_drop_link,

    // Allocator state and corner events, read by the tests
    output logic [NUM_BANKS-1:0][11:0] free_count,
    output logic [NUM_BANKS-1:0][11:0] never_used,
    output logic [NUM_BANKS-1:0][ 2:0] prefetch_count,
    output logic [NUM_BANKS-1:0][ 4:0] pair_cells,
    output logic [NUM_BANKS-1:0]       event_pair_wait,
    output logic [NUM_BANKS-1:0]       event_pair_short,
    output logic [NUM_BANKS-1:0]       splice_pending,
    output logic [NUM_BANKS-1:0]       event_splice_empty,
    output logic [NUM_BANKS-1:0]       event_last_pop_splice,
    output logic [NUM_BANKS-1:0]       event_bypass,
    output logic [NUM_BANKS-1:0]       event_row_clash,
    output logic [NUM_BANKS-1:0]       event_wait_cell,
    output logic [NUM_BANKS-1:0]       event_walk_held,
    output logic [NUM_BANKS-1:0]       event_splice_held,
    output logic [NUM_BANKS-1:0]       event_release_grant,
    output logic [NUM_BANKS-1:0]       event_store
);

  akt_cfg_if #(.NUM_LINKS(NUM_BANKS)) cfg ();
  akt_net_if #(.NUM_PORTS(NUM_BANKS)) net ();
  akt_quota_if #(.NUM_BANKS(NUM_BANKS)) quota ();
  akt_dir_wr_if #(.NUM_BANKS(NUM_BANKS)) dir_wr ();
  akt_walk_if #(.NUM_BANKS(NUM_BANKS)) walk ();
  akt_splice_if #(.NUM_BANKS(NUM_BANKS)) splice ();
  akt_stat_if #(.NUM_LINKS(NUM_BANKS)) stat ();
  akt_ecc_if #(.NUM_BANKS(NUM_BANKS)) ecc ();

  // Configuration
  assign cfg.run = 1'b1;
  assign cfg.active = 1'b1;
  assign cfg.enable_xing = '0;
  assign cfg.orbit_len = '0;
  assign cfg.orbit_len_written = 1'b0;
  assign cfg.latency = '0;
  assign cfg.window = '0;
  assign cfg.offset = '0;
  assign cfg.late_margin = '0;
  assign cfg.spy_weight = '0;
  assign cfg.police_rate = '0;
  assign cfg.police_burst = '0;
  assign cfg.trig_busy_level = '0;
  assign cfg.buf_busy_level = '0;
  assign cfg.link_reserve = link_reserve;
  assign cfg.link_cap = link_cap;
  assign cfg.resync = '0;
  assign cfg.cluster_enable = cluster_enable;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_port
    // Network words
    assign net.valid[b] = net_valid[b];
    assign net.word[b].bank = link_idx_t'(b);
    assign net.word[b].link = net_link[b];
    assign net.word[b].kind = net_kind[b] ? NET_MARKER : NET_HIT;
    assign net.word[b].xing = net_xing[b];
    assign net.word[b].data = net_data[b];
    assign net.word[b].blocked = '0;
    assign net_ready[b] = net.ready[b];

    // Walks
    assign walk.req_valid[b] = walk_req_valid[b];
    assign walk.req_cell[b] = walk_req_cell[b];
    assign walk.req_tag[b] = walk_req_tag[b];
    assign walk.req_source[b] = walk_source_e'(walk_req_source[b]);
    assign walk_req_ready[b] = walk.req_ready[b];
    assign walk_rsp_valid[b] = walk.rsp_valid[b];
    assign walk_rsp_hit[b] = walk.rsp_hit[b];
    assign walk_rsp_next[b] = walk.rsp_next[b];
    assign walk_rsp_tag[b] = walk.rsp_tag[b];
    assign walk_rsp_link[b] = walk.rsp_link[b];
    assign walk_rsp_void[b] = walk.rsp_void[b];
    assign walk_rsp_hit_error[b] = walk.rsp_hit_error[b];
    assign walk_rsp_next_status[b] = walk.rsp_next_status[b];

    // Check outcomes
    assign inject_used[b] = ecc.inject_used[b];
    assign data_status[b] = ecc.data_status[b];
    assign data_cell[b] = ecc.data_cell[b];
    assign data_syndrome[b] = ecc.data_syndrome[b];
    assign pointer_status[b] = ecc.pointer_status[b];
    assign pointer_cell[b] = ecc.pointer_cell[b];
    assign pointer_syndrome[b] = ecc.pointer_syndrome[b];
    assign retired[b] = ecc.retired[b];

    // Splices and releases
    assign splice.valid[b] = splice_valid[b];
    assign splice.head[b] = splice_head[b];
    assign splice.tail[b] = splice_tail[b];
    assign splice.count[b] = splice_count[b];
    assign splice_ready[b] = splice.ready[b];
    assign quota.release_valid[b] = release_valid[b];
    assign quota.release_link[b] = release_link[b];
    assign quota.release_count[b] = release_count[b];

    // Directory writes and events
    assign dir_valid[b] = dir_wr.valid[b];
    assign dir_xing[b] = dir_wr.xing[b];
    assign dir_head[b] = dir_wr.entry[b].head;
    assign dir_tail[b] = dir_wr.entry[b].tail;
    assign dir_count[b] = dir_wr.entry[b].count;
    assign dir_dropped[b] = dir_wr.entry[b].dropped;
    assign dir_flags[b] = dir_wr.entry[b].flags;
    assign dir_masked[b] = dir_wr.entry[b].masked;
    assign dir_tag[b] = dir_wr.entry[b].tag;
    assign stored[b] = stat.stored[b];
    assign stored_link[b] = stat.stored_link[b];
    assign quota_drop[b] = stat.quota_drop[b];
    assign quota_drop_link[b] = stat.quota_drop_link[b];

    // Internal state
    assign free_count[b] = u_banks.g_bank[b].u_allocator.free_count_q;
    assign never_used[b] = u_banks.g_bank[b].u_allocator.never_used_q;
    assign prefetch_count[b] = u_banks.g_bank[b].u_allocator.prefetch_count_q;
    assign pair_cells[b] = 5'($countones(u_banks.g_bank[b].u_allocator.pair_valid_q));
    assign event_pair_wait[b] = u_banks.g_bank[b].u_frontend.wait_cell &&
        u_banks.g_bank[b].u_frontend.is_origin;
    assign event_pair_short[b] = u_banks.g_bank[b].u_frontend.wait_cell &&
        u_banks.g_bank[b].u_frontend.is_origin && u_banks.g_bank[b].alloc.free_valid;
    assign splice_pending[b] = u_banks.g_bank[b].u_allocator.splice_valid_q;
    assign event_splice_empty[b] = u_banks.g_bank[b].u_allocator.splice_done &&
        u_banks.g_bank[b].u_allocator.free_count_q == '0;
    assign event_last_pop_splice[b] = u_banks.g_bank[b].u_allocator.pop_read &&
        u_banks.g_bank[b].u_allocator.free_count_q == 12'd1;
    assign event_bypass[b] = u_banks.g_bank[b].u_frontend.link_re &&
        u_banks.g_bank[b].u_frontend.link_we &&
        u_banks.g_bank[b].u_frontend.link_raddr == u_banks.g_bank[b].u_frontend.link_waddr;
    assign event_row_clash[b] = u_banks.g_bank[b].u_allocator.row_clash &&
        u_banks.g_bank[b].u_allocator.prefetch_room &&
        !u_banks.g_bank[b].u_allocator.fresh_left &&
        u_banks.g_bank[b].u_allocator.read_pop;
    assign event_wait_cell[b] = u_banks.g_bank[b].u_frontend.wait_cell;
    assign event_store[b] = u_banks.g_bank[b].u_frontend.store;
    assign event_walk_held[b] = walk_req_valid[b] && u_banks.g_bank[b].u_allocator.pop_urgent_q &&
        !u_banks.g_bank[b].u_frontend.data_we_q && !u_banks.g_bank[b].u_frontend.link_we_q;
    assign event_splice_held[b] = u_banks.g_bank[b].u_allocator.splice_valid_q &&
        u_banks.g_bank[b].u_allocator.free_count_q != '0 &&
        !u_banks.g_bank[b].u_frontend.link_we_q &&
        u_banks.g_bank[b].u_allocator.write_blocked;
    assign event_release_grant[b] = u_manager.release_valid_q[b] && u_manager.g_bank[b].same_link;
  end

  akt_banks #(
      .NUM_BANKS (NUM_BANKS),
      .RING_DEPTH(RING_DEPTH)
  ) u_banks (
      .clk(clk),
      .rst(rst),
      .block_rst(block_rst),
      .cfg(cfg),
      .net(net),
      .quota(quota),
      .dir_wr(dir_wr),
      .walk(walk),
      .splice(splice),
      .stat(stat),
      .ecc(ecc)
  );

  assign ecc.inject_valid = inject_valid;
  assign ecc.inject_bank = inject_bank;
  assign ecc.inject_ram = ecc_ram_e'(inject_ram);
  assign ecc.inject_mask = inject_mask;

  akt_buffer_manager #(
      .NUM_BANKS(NUM_BANKS)
  ) u_manager (
      .clk  (clk),
      .rst  (rst),
      .cfg  (cfg),
      .quota(quota)
  );

  assign used_cells = quota.used_cells;

endmodule
