// Front end of one bank. Network words wait in a two-entry queue, and the
// decide stage looks up the link's open list, asks the buffer manager for a
// cell and stores or drops a hit, or closes the list into the directory on a
// marker. RAM writes follow one cycle later, and walk reads take the data RAM
// and the link RAM read port in the cycles the write stage leaves free.
module akt_bank_frontend
  import akt_pkg::*;
#(
    parameter int RING_DEPTH = 512,
    parameter int BANK       = 0
) (
    input logic clk,
    input logic rst,
    input logic block_rst,
    akt_net_if.sink net,
    akt_quota_if.bank quota,
    akt_dir_wr_if.bank dir_wr,
    akt_walk_if.bank walk,
    akt_splice_if.bank splice,
    akt_stat_if.banks stat,
    akt_ecc_if.banks ecc,
    akt_alloc_if.frontend alloc
);

  localparam int InDepth = 2;
  localparam int InCountW = $clog2(InDepth + 1);
  localparam int SlotW = $clog2(RING_DEPTH);

  // The part of a network word that the bank keeps
  typedef struct packed {
    link_idx_t link;
    net_kind_e kind;
    xing_low_t xing;
    hit_word_t data;
  } bank_word_t;

  // Input queue
  bank_word_t in_word_q[InDepth];
  logic in_read_q;
  logic in_write_q;
  logic [InCountW-1:0] in_count_q;
  logic [InCountW-1:0] in_count_next;
  logic ready_q;
  logic push;

  // Decide stage
  bank_word_t word;
  logic head_valid;
  logic is_hit;
  logic try_store;
  logic wait_cell;
  logic store;
  logic drop;
  logic close;
  logic advance;
  // verilator lint_off UNUSEDSIGNAL
  // Only the dropped count and the flags of a marker are used.
  marker_t marker;
  // verilator lint_on UNUSEDSIGNAL
  logic [DropW:0] dropped_sum;
  dir_entry_t closed;

  // Write stage
  logic data_we_q;
  cell_t data_cell_q;
  hit_word_t data_hit_q;
  logic link_we_q;
  cell_t link_waddr_q;
  cell_t link_wdata_q;

  // Walk reads
  logic walk_ready;
  logic walk_accept;
  logic walk_valid1_q;
  logic [WalkTagW-1:0] walk_tag1_q;
  logic walk_valid2_q;
  logic [WalkTagW-1:0] walk_tag2_q;
  hit_word_t walk_hit_q;
  cell_t walk_next_q;

  // RAM ports
  logic data_en;
  cell_t data_addr;
  hit_word_t data_rdata;
  logic link_re;
  cell_t link_raddr;
  cell_t link_rdata;
  logic link_we;
  cell_t link_waddr;
  cell_t link_wdata;

  // Outputs
  logic dir_valid_q;
  xing_low_t dir_xing_q;
  dir_entry_t dir_entry_q;
  logic stored_q;
  logic quota_drop_q;
  link_idx_t event_link_q;

  // Input queue
  assign push = net.valid[BANK] && ready_q;
  assign in_count_next = in_count_q + InCountW'(push) - InCountW'(advance);

  always_ff @(posedge clk) begin
    if (rst) begin
      in_read_q <= 1'b0;
      in_write_q <= 1'b0;
      in_count_q <= '0;
      ready_q <= 1'b0;
    end else begin
      if (push) begin
        in_write_q <= !in_write_q;
      end
      if (advance) begin
        in_read_q <= !in_read_q;
      end
      in_count_q <= in_count_next;
      ready_q <= in_count_next < InCountW'(InDepth);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      in_word_q[in_write_q] <= '{
          link: net.word[BANK].link,
          kind: net.word[BANK].kind,
          xing: net.word[BANK].xing,
          data: net.word[BANK].data
      };
    end
  end

  assign net.ready[BANK] = ready_q && !rst;

  // Decide stage. A hit whose list is not truncated waits here while the
  // prefetch queue is empty but free cells are on their way; only a bank
  // with no free cell at all drops it without asking for quota.
  assign head_valid = in_count_q != '0;
  assign word = in_word_q[in_read_q];
  assign is_hit = word.kind == NET_HIT;
  assign alloc.link = word.link;

  assign try_store = head_valid && is_hit && !alloc.entry.flags.truncated;
  assign wait_cell = try_store && !alloc.free_valid && alloc.free_pending;
  assign quota.acquire_valid[BANK] = try_store && alloc.free_valid;
  assign quota.acquire_link[BANK] = word.link;

  assign store = quota.acquire_valid[BANK] && quota.acquire_grant[BANK];
  assign drop = head_valid && is_hit && !store && !wait_cell;
  assign close = head_valid && !is_hit;
  assign advance = head_valid && !wait_cell;

  assign alloc.append = store;
  assign alloc.drop = drop;
  assign alloc.close = close;

  // Directory entry of a closing list
  assign marker = marker_t'(word.data);
  assign dropped_sum = {1'b0, alloc.entry.dropped} + {1'b0, marker.dropped};

  always_comb begin
    closed = alloc.entry;
    closed.dropped = dropped_sum[DropW] ? '1 : dropped_sum[DropW-1:0];
    closed.flags = alloc.entry.flags | marker.flags;
    closed.tag = dir_tag(word.xing, SlotW);
  end

  // Write stage. A marker of a non-empty list points its tail at itself, so
  // a walk of the last cell never reads a link word unwritten since reset.
  always_ff @(posedge clk) begin
    if (rst) begin
      data_we_q <= 1'b0;
      link_we_q <= 1'b0;
    end else begin
      data_we_q <= store;
      link_we_q <= (store || close) && alloc.entry.count != '0;
    end
  end

  always_ff @(posedge clk) begin
    data_cell_q  <= alloc.free_cell;
    data_hit_q   <= word.data;
    link_waddr_q <= alloc.entry.tail;
    link_wdata_q <= close ? alloc.entry.tail : alloc.free_cell;
  end

  // Walk reads, when the write stage is idle and the free list is not short
  assign walk_ready = !rst && !data_we_q && !link_we_q && !alloc.pop_urgent;
  assign walk_accept = walk.req_valid[BANK] && walk_ready;
  assign walk.req_ready[BANK] = walk_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      walk_valid1_q <= 1'b0;
      walk_valid2_q <= 1'b0;
    end else begin
      walk_valid1_q <= walk_accept;
      walk_valid2_q <= walk_valid1_q;
    end
  end

  always_ff @(posedge clk) begin
    walk_tag1_q <= walk.req_tag[BANK];
    walk_tag2_q <= walk_tag1_q;
    walk_hit_q  <= data_rdata;
    walk_next_q <= link_rdata;
  end

  assign walk.rsp_valid[BANK] = walk_valid2_q;
  assign walk.rsp_hit[BANK] = walk_hit_q;
  assign walk.rsp_next[BANK] = walk_next_q;
  assign walk.rsp_tag[BANK] = walk_tag2_q;
  assign walk.rsp_void[BANK] = 1'b0;
  assign walk.rsp_hit_error[BANK] = 1'b0;
  assign walk.rsp_next_status[BANK] = ECC_CLEAN;

  // The link RAM's read data, one cycle after a walk read, lets the matcher
  // chase the list without waiting for the registered answer
  assign walk.rsp_link[BANK] = link_rdata;

  // Splices go to the allocator
  assign alloc.splice_valid = splice.valid[BANK] && !rst;
  assign alloc.splice_head = splice.head[BANK];
  assign alloc.splice_tail = splice.tail[BANK];
  assign alloc.splice_count = splice.count[BANK];
  assign splice.ready[BANK] = alloc.splice_ready && !rst;

  // Data RAM port
  assign data_en = data_we_q || walk_accept;
  assign data_addr = data_we_q ? data_cell_q : walk.req_cell[BANK];

  akt_ram_1rw #(
      .DEPTH(BankCells),
      .WIDTH(HitW)
  ) u_data_ram (
      .clk(clk),
      .en(data_en),
      .we(data_we_q),
      .addr(data_addr),
      .wdata(data_hit_q),
      .rdata(data_rdata)
  );

  // Link RAM ports: the allocator only asks for a port we leave free
  assign alloc.front_read = walk_accept;
  assign alloc.front_read_cell = walk.req_cell[BANK];
  assign alloc.front_write = link_we_q;
  assign alloc.front_write_cell = link_waddr_q;
  assign alloc.link_rdata = link_rdata;
  assign alloc.link_fixed = '0;
  assign alloc.link_status = ECC_CLEAN;

  assign link_re = walk_accept || alloc.link_re;
  assign link_raddr = walk_accept ? walk.req_cell[BANK] : alloc.link_raddr;
  assign link_we = link_we_q || alloc.link_we;
  assign link_waddr = link_we_q ? link_waddr_q : alloc.link_waddr;
  assign link_wdata = link_we_q ? link_wdata_q : alloc.link_wdata;

  akt_link_ram u_link_ram (
      .clk(clk),
      .re(link_re),
      .raddr(link_raddr),
      .rdata(link_rdata),
      .we(link_we),
      .waddr(link_waddr),
      .wdata(link_wdata)
  );

  // Directory writes and events
  always_ff @(posedge clk) begin
    if (rst) begin
      dir_valid_q <= 1'b0;
      stored_q <= 1'b0;
      quota_drop_q <= 1'b0;
    end else begin
      dir_valid_q <= close;
      stored_q <= store;
      quota_drop_q <= drop;
    end
  end

  always_ff @(posedge clk) begin
    dir_xing_q   <= word.xing;
    dir_entry_q  <= closed;
    event_link_q <= word.link;
  end

  assign dir_wr.valid[BANK] = dir_valid_q;
  assign dir_wr.xing[BANK] = dir_xing_q;
  assign dir_wr.entry[BANK] = dir_entry_q;

  assign stat.stored[BANK] = stored_q;
  assign stat.stored_link[BANK] = event_link_q;
  assign stat.quota_drop[BANK] = quota_drop_q;
  assign stat.quota_drop_link[BANK] = event_link_q;

  // Error events
  assign ecc.inject_used[BANK] = 1'b0;
  assign ecc.data_status[BANK] = ECC_CLEAN;
  assign ecc.data_cell[BANK] = '0;
  assign ecc.data_syndrome[BANK] = '0;
  assign ecc.pointer_status[BANK] = ECC_CLEAN;
  assign ecc.pointer_cell[BANK] = '0;
  assign ecc.pointer_syndrome[BANK] = '0;
  assign ecc.retired[BANK] = alloc.retired;

  // verilator lint_off UNUSEDSIGNAL
  // Read once the error checks are in
  logic unused_ecc;
  assign unused_ecc = ^{block_rst, alloc.link_read_void, walk.req_source, ecc.inject_valid,
                        ecc.inject_bank, ecc.inject_ram, ecc.inject_mask};
  // verilator lint_on UNUSEDSIGNAL

endmodule
