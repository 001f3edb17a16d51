// Trigger matcher with a physics and a spy context. Each context reads its
// triggers' windows from the crossing directory into an entry table, walks the
// lists in fragment order into its hit RAMs and passes the fragment words to
// the builder two at a time. The contexts share the directory read port, the
// bank walk ports and read_done, and the weighted scheduler limits spy to
// SPY_WEIGHT of every 16 cycles in which both have walk reads ready.
module akt_matcher
  import akt_pkg::*;
#(
    parameter int NUM_LINKS  = 16,
    parameter int RING_DEPTH = 512
) (
    input logic                clk,
    input logic                rst,
          akt_cfg_if.unit      cfg,
          akt_trig_if.matcher  trig,
          akt_dir_rd_if.client dir_rd,
          akt_walk_if.matcher  walk,
          akt_frag_if.matcher  frag
);

  localparam int ListSlots = 16;
  localparam int HitDepth = 64;
  localparam int ItemDepth = 8;
  localparam int DoneDepth = 4;
  localparam int DirCredits = 8;
  localparam int SlotGroups = 4;
  localparam int HitAddrW = 7;
  localparam int SlotW = $clog2(ListSlots);
  localparam int LinkW = $clog2(NUM_LINKS);
  localparam int RingW = $clog2(RING_DEPTH);
  localparam int HitPtrW = $clog2(HitDepth);
  localparam int CreditW = $clog2(DirCredits + 1);
  localparam int CreditPtrW = $clog2(DirCredits);
  localparam int HistoryLen = SpyWeightMax - 1;
  localparam int RecentW = $clog2(HistoryLen + 1);

  // Context signals, indexed by class
  logic [NumClasses-1:0] fe_dir_req_valid;
  xing_t [NumClasses-1:0] fe_dir_req_xing;
  logic [NumClasses-1:0] fe_dir_accept;
  logic [NumClasses-1:0] list_valid;
  dir_entry_t [NUM_LINKS-1:0] list_entry;

  logic [NumClasses-1:0][1:0] item_valid;
  logic [NumClasses-1:0][1:0][HitW-1:0] item_data;
  logic [NumClasses-1:0][1:0][WindowW-1:0] item_lists;
  logic [NumClasses-1:0][1:0] item_end;
  logic [NumClasses-1:0] alloc_valid;
  logic [NumClasses-1:0][SlotW-1:0] alloc_slot;
  logic [NumClasses-1:0][LinkW-1:0] alloc_bank;
  cell_t [NumClasses-1:0] alloc_head;
  logic [NumClasses-1:0][ListCountW-1:0] alloc_count;
  logic [NumClasses-1:0] trig_end_valid;
  trig_idx_t [NumClasses-1:0] trig_end_slot;
  logic [NumClasses-1:0] trig_end_expired;
  logic [NumClasses-1:0][1:0] items_popped;
  logic [NumClasses-1:0][1:0] slots_retired;
  logic [NumClasses-1:0] done_room;

  logic [NumClasses-1:0][SlotW-1:0] oldest_slot;
  logic [NumClasses-1:0][ListSlots-1:0] slot_active;
  logic [NumClasses-1:0][ListSlots-1:0][HitPtrW:0] slot_fill;
  logic [NumClasses-1:0][ListSlots-1:0][ListCountW-1:0] slot_remaining;
  logic [NumClasses-1:0][ListSlots-1:0][HitPtrW-2:0] slot_row;
  logic [NumClasses-1:0][ListSlots-1:0][1:0] slot_fetch;
  logic [NumClasses-1:0][SlotGroups-1:0] hit_re;
  logic [NumClasses-1:0][SlotGroups-1:0][HitAddrW-1:0] hit_raddr;
  logic [NumClasses-1:0][SlotGroups-1:0][2*HitW-1:0] hit_rdata;
  logic [NumClasses-1:0][SlotW+1:0] done_seq;

  logic [NumClasses-1:0] has_work;
  logic [NumClasses-1:0][NUM_LINKS-1:0] bank_req_valid;
  logic [NumClasses-1:0][NUM_LINKS-1:0][SlotW-1:0] bank_req_slot;
  cell_t [NumClasses-1:0][NUM_LINKS-1:0] bank_req_cell;
  walk_source_e [NumClasses-1:0][NUM_LINKS-1:0] bank_req_source;
  logic [NumClasses-1:0] alloc_first;
  logic [NumClasses-1:0][ListSlots-1:0] slot_settled;
  logic [NumClasses-1:0][ListSlots-1:0] slot_covers;
  logic [NumClasses-1:0][ListSlots-1:0] slot_early_cut;
  logic [NumClasses-1:0][ListSlots-1:0][ListCountW-1:0] slot_cut_place;
  logic [NumClasses-1:0][ListSlots-1:0] slot_cut_empty;
  logic [NumClasses-1:0] alloc_clustered;
  logic [NumClasses-1:0][ListSlots-1:0] slot_early_hit;
  logic [NumClasses-1:0][ListSlots-1:0] slot_error;
  logic [NumClasses-1:0][NUM_LINKS-1:0] bank_accept;

  logic [NumClasses-1:0] done_req;
  trig_idx_t [NumClasses-1:0] done_slot;
  logic [NumClasses-1:0] done_ack;
  logic [NumClasses-1:0] frontend_busy;
  logic [NumClasses-1:0] walker_busy;
  logic [NumClasses-1:0] output_busy;

  hit_word_t [NUM_LINKS-1:0] walk_rsp_hit;
  cell_t [NUM_LINKS-1:0] walk_rsp_next;
  cell_t [NUM_LINKS-1:0] walk_rsp_link;
  logic [NUM_LINKS-1:0] walk_rsp_void;
  logic [NUM_LINKS-1:0] walk_rsp_hit_error;
  ecc_status_e [NUM_LINKS-1:0] walk_rsp_next_status;

  for (genvar bank = 0; bank < NUM_LINKS; bank++) begin : g_rsp
    assign walk_rsp_hit[bank] = walk.rsp_hit[bank];
    assign walk_rsp_next[bank] = walk.rsp_next[bank];
    assign walk_rsp_link[bank] = walk.rsp_link[bank];
    assign walk_rsp_void[bank] = walk.rsp_void[bank];
    assign walk_rsp_hit_error[bank] = walk.rsp_hit_error[bank];
    assign walk_rsp_next_status[bank] = walk.rsp_next_status[bank];
  end

  // Contexts
  for (genvar context_index = 0; context_index < NumClasses; context_index++) begin : g_context
    akt_match_frontend #(
        .NUM_LINKS (NUM_LINKS),
        .LIST_SLOTS(ListSlots),
        .ITEM_DEPTH(ItemDepth)
    ) u_frontend (
        .clk(clk),
        .rst(rst),
        .trig_valid(trig.valid[context_index]),
        .trig_ready(trig.ready[context_index]),
        .trig_rec(trig.rec[context_index]),
        .cluster_enable(cfg.cluster_enable),
        .dir_req_valid(fe_dir_req_valid[context_index]),
        .dir_req_xing(fe_dir_req_xing[context_index]),
        .dir_req_accept(fe_dir_accept[context_index]),
        .list_valid(list_valid[context_index]),
        .list_entry(list_entry),
        .item_valid(item_valid[context_index]),
        .item_data(item_data[context_index]),
        .item_lists(item_lists[context_index]),
        .item_end(item_end[context_index]),
        .alloc_valid(alloc_valid[context_index]),
        .alloc_slot(alloc_slot[context_index]),
        .alloc_bank(alloc_bank[context_index]),
        .alloc_head(alloc_head[context_index]),
        .alloc_count(alloc_count[context_index]),
        .alloc_first(alloc_first[context_index]),
        .alloc_clustered(alloc_clustered[context_index]),
        .trig_end_valid(trig_end_valid[context_index]),
        .trig_end_slot(trig_end_slot[context_index]),
        .trig_end_expired(trig_end_expired[context_index]),
        .items_popped(items_popped[context_index]),
        .slots_retired(slots_retired[context_index]),
        .done_room(done_room[context_index]),
        .busy(frontend_busy[context_index])
    );

    akt_match_walker #(
        .NUM_LINKS (NUM_LINKS),
        .LIST_SLOTS(ListSlots),
        .HIT_DEPTH (HitDepth),
        .DONE_DEPTH(DoneDepth)
    ) u_walker (
        .clk(clk),
        .rst(rst),
        .alloc_valid(alloc_valid[context_index]),
        .alloc_slot(alloc_slot[context_index]),
        .alloc_bank(alloc_bank[context_index]),
        .alloc_head(alloc_head[context_index]),
        .alloc_count(alloc_count[context_index]),
        .alloc_first(alloc_first[context_index]),
        .alloc_clustered(alloc_clustered[context_index]),
        .trig_end_valid(trig_end_valid[context_index]),
        .trig_end_slot(trig_end_slot[context_index]),
        .trig_end_expired(trig_end_expired[context_index]),
        .has_work(has_work[context_index]),
        .bank_req_valid(bank_req_valid[context_index]),
        .bank_req_slot(bank_req_slot[context_index]),
        .bank_req_cell(bank_req_cell[context_index]),
        .bank_req_source(bank_req_source[context_index]),
        .bank_accept(bank_accept[context_index]),
        .rsp_hit(walk_rsp_hit),
        .rsp_next(walk_rsp_next),
        .rsp_link(walk_rsp_link),
        .rsp_void(walk_rsp_void),
        .rsp_hit_error(walk_rsp_hit_error),
        .rsp_next_status(walk_rsp_next_status),
        .oldest_slot(oldest_slot[context_index]),
        .slot_active(slot_active[context_index]),
        .slot_fill(slot_fill[context_index]),
        .slot_remaining(slot_remaining[context_index]),
        .slot_row(slot_row[context_index]),
        .slot_fetch(slot_fetch[context_index]),
        .slot_settled(slot_settled[context_index]),
        .slot_covers(slot_covers[context_index]),
        .slot_early_cut(slot_early_cut[context_index]),
        .slot_cut_place(slot_cut_place[context_index]),
        .slot_cut_empty(slot_cut_empty[context_index]),
        .slot_early_hit(slot_early_hit[context_index]),
        .slot_error(slot_error[context_index]),
        .hit_re(hit_re[context_index]),
        .hit_raddr(hit_raddr[context_index]),
        .hit_rdata(hit_rdata[context_index]),
        .done_req(done_req[context_index]),
        .done_slot(done_slot[context_index]),
        .done_ack(done_ack[context_index]),
        .done_room(done_room[context_index]),
        .done_seq(done_seq[context_index]),
        .busy(walker_busy[context_index])
    );

    akt_match_output #(
        .LIST_SLOTS(ListSlots),
        .HIT_DEPTH (HitDepth),
        .ITEM_DEPTH(ItemDepth)
    ) u_output (
        .clk(clk),
        .rst(rst),
        .item_valid(item_valid[context_index]),
        .item_data(item_data[context_index]),
        .item_lists(item_lists[context_index]),
        .item_end(item_end[context_index]),
        .oldest_slot(oldest_slot[context_index]),
        .slot_active(slot_active[context_index]),
        .slot_fill(slot_fill[context_index]),
        .slot_remaining(slot_remaining[context_index]),
        .slot_row(slot_row[context_index]),
        .slot_fetch(slot_fetch[context_index]),
        .slot_settled(slot_settled[context_index]),
        .slot_covers(slot_covers[context_index]),
        .slot_early_cut(slot_early_cut[context_index]),
        .slot_cut_place(slot_cut_place[context_index]),
        .slot_cut_empty(slot_cut_empty[context_index]),
        .slot_early_hit(slot_early_hit[context_index]),
        .slot_error(slot_error[context_index]),
        .hit_re(hit_re[context_index]),
        .hit_raddr(hit_raddr[context_index]),
        .hit_rdata(hit_rdata[context_index]),
        .items_popped(items_popped[context_index]),
        .slots_retired(slots_retired[context_index]),
        .done_seq(done_seq[context_index]),
        .out_valid(frag.valid[context_index]),
        .out_ready(frag.ready[context_index]),
        .out_data(frag.data[context_index]),
        .out_pair(frag.pair[context_index]),
        .out_last(frag.last[context_index]),
        .busy(output_busy[context_index])
    );

    assign frag.busy[context_index] = frontend_busy[context_index] ||
        walker_busy[context_index] || output_busy[context_index];
  end

  // Directory reads: alternate between the contexts, and remember whose each
  // read is, because the answers come back in order after a fixed latency
  logic dir_turn;
  logic dir_pick;
  logic dir_fire;
  logic [DirCredits-1:0] dir_owner;
  logic [CreditPtrW-1:0] dir_owner_write;
  logic [CreditPtrW-1:0] dir_owner_read;
  logic [CreditW-1:0] dir_outstanding;
  logic rsp_owner;

  assign dir_pick = fe_dir_req_valid[1] && (!fe_dir_req_valid[0] || dir_turn);
  assign dir_rd.req_valid = fe_dir_req_valid != '0 &&
      dir_outstanding != CreditW'(DirCredits) && !rst;
  assign dir_rd.req_xing = fe_dir_req_xing[dir_pick];
  assign dir_fire = dir_rd.req_valid && dir_rd.req_ready;
  assign fe_dir_accept[0] = dir_fire && !dir_pick;
  assign fe_dir_accept[1] = dir_fire && dir_pick;
  assign rsp_owner = dir_owner[dir_owner_read];

  always_ff @(posedge clk) begin
    if (rst) begin
      dir_turn <= 1'b0;
      dir_owner_write <= '0;
      dir_owner_read <= '0;
      dir_outstanding <= '0;
    end else begin
      if (dir_fire) begin
        dir_turn <= !dir_pick;
        dir_owner_write <= dir_owner_write + 1'b1;
      end
      if (dir_rd.rsp_valid) begin
        dir_owner_read <= dir_owner_read + 1'b1;
      end
      dir_outstanding <= dir_outstanding + CreditW'(dir_fire) - CreditW'(dir_rd.rsp_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (dir_fire) begin
      dir_owner[dir_owner_write] <= dir_pick;
    end
  end

  // Entries by link, checked against the crossing's tag. An entry whose tag
  // does not match is taken as an empty list with the error flag, so the
  // link's part ends there rather than walk a list of another lap. Each
  // bank's entry is checked before the rotation to links, and the rotated
  // entries are registered before the front ends add them up. The register
  // is not free, as it adds a cycle to every directory pass, which shows
  // only when a trigger reaches an idle context.
  dir_entry_t [NUM_LINKS-1:0] checked_entry;
  dir_entry_t [NUM_LINKS-1:0] rotated_entry;

  always_comb begin
    for (int bank = 0; bank < NUM_LINKS; bank++) begin
      if (dir_rd.rsp_entry[bank].tag == dir_tag(xing_low_t'(dir_rd.rsp_xing), RingW)) begin
        checked_entry[bank] = dir_rd.rsp_entry[bank];
      end else begin
        checked_entry[bank] = '{flags: '{error: 1'b1, default: 1'b0}, default: '0};
      end
    end
  end

  always_comb begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      rotated_entry[link] = checked_entry[LinkW'(dir_rd.rsp_xing[LinkW-1:0]+LinkW'(link))];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      list_valid <= '0;
    end else begin
      list_valid[0] <= dir_rd.rsp_valid && !rsp_owner;
      list_valid[1] <= dir_rd.rsp_valid && rsp_owner;
    end
    if (dir_rd.rsp_valid) begin
      list_entry <= rotated_entry;
    end
  end

  // Walk scheduler. A cycle in which both contexts have reads ready goes to
  // spy only while fewer than SPY_WEIGHT of the last 15 such cycles did.
  logic contention;
  logic grant_spy;
  logic [HistoryLen-1:0] spy_history;
  logic [RecentW-1:0] spy_recent;

  logic spy_under;
  logic [RecentW-1:0] spy_recent_next;

  // The compare with SPY_WEIGHT is made a cycle ahead, on the count the
  // history will hold, to keep the register's path out of the walk offers. A
  // new weight therefore governs from the cycle after the one it shows in.
  assign contention = has_work[0] && has_work[1];
  assign grant_spy = has_work[1] && (!has_work[0] || spy_under);
  assign spy_recent_next = contention ?
      spy_recent + RecentW'(grant_spy) - RecentW'(spy_history[HistoryLen-1]) : spy_recent;

  always_ff @(posedge clk) begin
    if (rst) begin
      spy_history <= '0;
      spy_recent  <= '0;
      spy_under   <= cfg.spy_weight != '0;
    end else begin
      spy_under <= WeightW'(spy_recent_next) < cfg.spy_weight;
      if (contention) begin
        spy_history <= {spy_history[HistoryLen-2:0], grant_spy};
        spy_recent  <= spy_recent_next;
      end
    end
  end

  for (genvar bank = 0; bank < NUM_LINKS; bank++) begin : g_walk
    assign walk.req_valid[bank] = bank_req_valid[grant_spy][bank] && !rst;
    assign walk.req_cell[bank] = bank_req_cell[grant_spy][bank];
    assign walk.req_tag[bank] = {grant_spy, (WalkTagW - 1)'(bank_req_slot[grant_spy][bank])};
    assign walk.req_source[bank] = bank_req_source[grant_spy][bank];
    assign bank_accept[0][bank] = !grant_spy && walk.req_valid[bank] && walk.req_ready[bank];
    assign bank_accept[1][bank] = grant_spy && walk.req_valid[bank] && walk.req_ready[bank];
  end

  // read_done, one trigger a cycle
  logic done_turn;
  logic done_pick;
  logic read_done;
  trig_idx_t read_done_slot;

  assign done_pick   = done_req[1] && (!done_req[0] || done_turn);
  assign done_ack[0] = done_req[0] && !done_pick;
  assign done_ack[1] = done_req[1] && done_pick;

  always_ff @(posedge clk) begin
    if (rst) begin
      done_turn <= 1'b0;
      read_done <= 1'b0;
    end else begin
      read_done <= done_req != '0;
      if (done_req != '0) begin
        done_turn <= !done_pick;
      end
    end
    read_done_slot <= done_slot[done_pick];
  end

  assign trig.read_done = read_done && !rst;
  assign trig.read_done_slot = read_done_slot;

endmodule
