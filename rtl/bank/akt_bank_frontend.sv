// Front end of one bank. Network words wait in a two-entry queue, and the
// decide stage looks up the link's open list, asks the buffer manager for a
// cell and stores or drops a hit, or closes the list into the directory on a
// marker. RAM writes follow one cycle later, and walk reads take the data RAM
// and the link RAM read port in the cycles the write stage leaves free. Both
// RAMs hold SECDED code words. The checks run in the cycle after a read and
// feed only registers, and a walk read chased from a pointer that fails its
// check is marked void and answered with no data and no error. On a
// clustered link an origin word is stored with its size word as a pair of
// cells granted together, and the size word is known by its place.
module akt_bank_frontend
  import akt_pkg::*;
#(
    parameter int NUM_LINKS  = 16,
    parameter int RING_DEPTH = 512,
    parameter int BANK       = 0
) (
    input logic clk,
    input logic rst,
    input logic block_rst,
    akt_cfg_if.unit cfg,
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
  localparam int LinkSelW = $clog2(NUM_LINKS);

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
  logic clustered;
  logic is_origin;
  logic is_size;
  logic try_store;
  logic size_store;
  logic wait_cell;
  logic store;
  logic drop;
  logic close;
  logic advance;
  // verilator lint_off UNUSEDSIGNAL
  // Only the dropped count, the flags and the masked flag of a marker are used.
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
  data_code_t data_code;
  data_code_t data_wdata;

  // Walk reads
  logic walk_ready;
  logic walk_accept;
  logic walk_valid1_q;
  logic [WalkTagW-1:0] walk_tag1_q;
  logic walk_valid2_q;
  logic [WalkTagW-1:0] walk_tag2_q;
  hit_word_t walk_hit_q;
  logic walk_void;
  logic walk_void1_q;
  logic walk_void2_q;
  logic walk_same_slot;
  cell_t walk_cell1_q;

  // Checks of the read data
  // Only the data bits of the corrected words are used
  // verilator lint_off UNUSEDSIGNAL
  data_code_t data_fixed;
  link_code_t link_fixed;
  // verilator lint_on UNUSEDSIGNAL
  logic [DataCheckW-1:0] data_check_syndrome;
  logic data_corrected;
  logic data_uncorrectable;
  ecc_status_e data_status_q;
  logic [DataCheckW-1:0] data_syndrome_q;
  cell_t data_cell2_q;
  logic [LinkCheckW-1:0] link_check_syndrome;
  logic link_corrected;
  logic link_uncorrectable;
  logic link_bad;
  logic link_read1_q;
  cell_t link_cell1_q;
  logic pointer_void;
  logic pointer_check;
  cell_t pointer_fixed_q;
  ecc_status_e pointer_status_q;
  logic [LinkCheckW-1:0] pointer_syndrome_q;
  cell_t pointer_cell_q;

  // Injection
  logic inject_match_q;
  ecc_ram_e inject_ram_q;
  data_code_t inject_mask_q;
  logic inject_used_q;
  logic inject_done_q;
  logic inject_data;
  logic inject_pointer;
  link_code_t link_inject;

  // RAM ports
  logic data_en;
  cell_t data_addr;
  data_code_t data_rdata;
  logic link_re;
  cell_t link_raddr;
  link_code_t link_rdata;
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

  // Cluster pairs. The word after a stored origin word is its size word,
  // whatever its code, and goes into the pair cell with no grant and no pop.
  // A refused origin truncates the list, so the sticky truncation drops its
  // size word.
  assign clustered = cfg.cluster_enable[word.link[LinkSelW-1:0]];
  assign is_size = alloc.pair_valid;
  assign is_origin = clustered && !is_size && cluster_origin(word.data[ClusterCodeW-1:0]);

  assign size_store = head_valid && is_hit && is_size;
  assign try_store = head_valid && is_hit && !is_size && !alloc.entry.flags.truncated;
  assign wait_cell = try_store && (is_origin ? !alloc.free_valid_pair && alloc.free_pending_pair :
      !alloc.free_valid && alloc.free_pending);
  assign quota.acquire_valid[BANK] = try_store &&
      (is_origin ? alloc.free_valid_pair : alloc.free_valid);
  assign quota.acquire_pair[BANK] = is_origin;
  assign quota.acquire_link[BANK] = word.link;

  assign store = quota.acquire_valid[BANK] && quota.acquire_grant[BANK];
  assign drop = head_valid && is_hit && !store && !size_store && !wait_cell;
  assign close = head_valid && !is_hit;
  assign advance = head_valid && !wait_cell;

  assign alloc.append = store;
  assign alloc.append_pair = store && is_origin;
  assign alloc.append_size = size_store;
  assign alloc.drop = drop;
  assign alloc.close = close;

  // Directory entry of a closing list
  assign marker = marker_t'(word.data);
  assign dropped_sum = {1'b0, alloc.entry.dropped} + {1'b0, marker.dropped};

  always_comb begin
    closed = alloc.entry;
    closed.dropped = dropped_sum[DropW] ? '1 : dropped_sum[DropW-1:0];
    closed.flags = alloc.entry.flags | marker.flags;
    closed.masked = marker.masked;
    closed.tag = dir_tag(word.xing, SlotW);
  end

  // Write stage. A marker of a non-empty list points its tail at itself, so
  // a walk of the last cell never reads a link word unwritten since reset.
  always_ff @(posedge clk) begin
    if (rst) begin
      data_we_q <= 1'b0;
      link_we_q <= 1'b0;
    end else begin
      data_we_q <= store || size_store;
      link_we_q <= (store || size_store || close) && alloc.entry.count != '0;
    end
  end

  always_ff @(posedge clk) begin
    data_cell_q  <= size_store ? alloc.pair_cell : alloc.free_cell;
    data_hit_q   <= word.data;
    link_waddr_q <= alloc.entry.tail;
    link_wdata_q <= close ? alloc.entry.tail : size_store ? alloc.pair_cell : alloc.free_cell;
  end

  // Walk reads, when the write stage is idle and the free list is not short
  assign walk_ready = !rst && !data_we_q && !link_we_q && !alloc.pop_urgent;
  assign walk_accept = walk.req_valid[BANK] && walk_ready;
  assign walk.req_ready[BANK] = walk_ready;

  // Void rule. A chase from rsp_link needs the read of the same context and
  // slot accepted in the cycle before, itself not void and with a clean
  // pointer. A chase from rsp_next needs this cycle's answer not void and
  // its pointer not uncorrectable.
  assign walk_same_slot = walk_valid1_q && walk_tag1_q == walk.req_tag[BANK];

  always_comb begin
    case (walk.req_source[BANK])
      WALK_FROM_LINK: walk_void = !walk_same_slot || walk_void1_q || link_bad;
      WALK_FROM_NEXT: walk_void = walk_void2_q || pointer_status_q == ECC_UNCORRECTABLE;
      default: walk_void = 1'b0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      walk_valid1_q <= 1'b0;
      walk_valid2_q <= 1'b0;
      walk_void1_q  <= 1'b0;
      walk_void2_q  <= 1'b0;
    end else begin
      walk_valid1_q <= walk_accept;
      walk_valid2_q <= walk_valid1_q;
      walk_void1_q  <= walk_accept && walk_void;
      walk_void2_q  <= walk_void1_q;
    end
  end

  always_ff @(posedge clk) begin
    walk_tag1_q  <= walk.req_tag[BANK];
    walk_tag2_q  <= walk_tag1_q;
    walk_cell1_q <= walk.req_cell[BANK];
  end

  // Data check, into the answer register. A void read's data and status are
  // dropped here, because it may have read a word never written.
  akt_secded_decode #(
      .DATA_W (HitW),
      .CHECK_W(DataCheckW),
      .COLUMNS(DataColumns)
  ) u_data_decode (
      .code(data_rdata),
      .fixed(data_fixed),
      .syndrome(data_check_syndrome),
      .corrected(data_corrected),
      .uncorrectable(data_uncorrectable)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      data_status_q <= ECC_CLEAN;
    end else if (walk_valid1_q && !walk_void1_q) begin
      data_status_q <= data_uncorrectable ? ECC_UNCORRECTABLE :
          data_corrected ? ECC_CORRECTED : ECC_CLEAN;
    end else begin
      data_status_q <= ECC_CLEAN;
    end
  end

  always_ff @(posedge clk) begin
    walk_hit_q <= walk_void1_q ? '0 : data_fixed[HitW-1:0];
    data_syndrome_q <= walk_valid1_q && !walk_void1_q ? data_check_syndrome : '0;
    data_cell2_q <= walk_cell1_q;
  end

  // Pointer check beside the raw chase. Its outcome is used only from the
  // registers below, a cycle later.
  akt_secded_decode #(
      .DATA_W (CellW),
      .CHECK_W(LinkCheckW),
      .COLUMNS(LinkColumns)
  ) u_link_decode (
      .code(link_rdata),
      .fixed(link_fixed),
      .syndrome(link_check_syndrome),
      .corrected(link_corrected),
      .uncorrectable(link_uncorrectable)
  );

  assign link_bad = link_check_syndrome != '0;
  assign pointer_void = (walk_valid1_q && walk_void1_q) || alloc.link_read_void;
  assign pointer_check = link_read1_q && !pointer_void;

  always_ff @(posedge clk) begin
    if (rst) begin
      link_read1_q <= 1'b0;
      pointer_status_q <= ECC_CLEAN;
    end else begin
      link_read1_q <= link_re;
      if (pointer_check) begin
        pointer_status_q <= link_uncorrectable ? ECC_UNCORRECTABLE :
            link_corrected ? ECC_CORRECTED : ECC_CLEAN;
      end else begin
        pointer_status_q <= ECC_CLEAN;
      end
    end
  end

  always_ff @(posedge clk) begin
    link_cell1_q <= link_raddr;
    pointer_cell_q <= link_cell1_q;
    pointer_fixed_q <= pointer_check ? link_fixed[CellW-1:0] : '0;
    pointer_syndrome_q <= pointer_check ? link_check_syndrome : '0;
  end

  assign walk.rsp_valid[BANK] = walk_valid2_q;
  assign walk.rsp_hit[BANK] = walk_hit_q;
  assign walk.rsp_next[BANK] = pointer_fixed_q;
  assign walk.rsp_tag[BANK] = walk_tag2_q;
  assign walk.rsp_void[BANK] = walk_void2_q;
  assign walk.rsp_hit_error[BANK] = data_status_q == ECC_UNCORRECTABLE;
  assign walk.rsp_next_status[BANK] = pointer_status_q;

  // The link RAM's raw read data, one cycle after a walk read, lets the
  // matcher chase the list without waiting for the registered answer
  assign walk.rsp_link[BANK] = link_rdata[CellW-1:0];

  // Splices go to the allocator
  assign alloc.splice_valid = splice.valid[BANK] && !rst;
  assign alloc.splice_head = splice.head[BANK];
  assign alloc.splice_tail = splice.tail[BANK];
  assign alloc.splice_count = splice.count[BANK];
  assign splice.ready[BANK] = alloc.splice_ready && !rst;

  // Injection. The match is registered once, and the first write of the
  // chosen RAM while the used flag is clear takes the mask. The flag holds
  // until the register block drops the pending injection, and it and the
  // used pulse live on the block reset, so that a write in the last cycle
  // before the data path resets is still reported and not injected twice.
  assign inject_data = inject_match_q && !inject_used_q && inject_ram_q == ECC_RAM_DATA &&
      data_we_q;
  assign inject_pointer = inject_match_q && !inject_used_q && inject_ram_q == ECC_RAM_POINTER;
  assign link_inject = inject_pointer ? inject_mask_q[LinkCodeW-1:0] : '0;

  always_ff @(posedge clk) begin
    if (block_rst) begin
      inject_match_q <= 1'b0;
      inject_used_q <= 1'b0;
      inject_done_q <= 1'b0;
    end else begin
      inject_match_q <= ecc.inject_valid && ecc.inject_bank == link_idx_t'(BANK);
      inject_done_q <= inject_data || (inject_pointer && link_we);
      if (inject_data || (inject_pointer && link_we)) begin
        inject_used_q <= 1'b1;
      end else if (!inject_match_q) begin
        inject_used_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    inject_ram_q  <= ecc.inject_ram;
    inject_mask_q <= ecc.inject_mask;
  end

  assign ecc.inject_used[BANK] = inject_done_q;

  // Data RAM port
  assign data_en = data_we_q || walk_accept;
  assign data_addr = data_we_q ? data_cell_q : walk.req_cell[BANK];

  akt_secded_encode #(
      .DATA_W (HitW),
      .CHECK_W(DataCheckW),
      .COLUMNS(DataColumns)
  ) u_data_encode (
      .data(data_hit_q),
      .code(data_code)
  );

  assign data_wdata = data_code ^ (inject_data ? inject_mask_q : '0);

  akt_ram_1rw #(
      .DEPTH(BankCells),
      .WIDTH(DataCodeW)
  ) u_data_ram (
      .clk(clk),
      .en(data_en),
      .we(data_we_q),
      .addr(data_addr),
      .wdata(data_wdata),
      .rdata(data_rdata)
  );

  // Link RAM ports: the allocator only asks for a port we leave free
  assign alloc.front_read = walk_accept;
  assign alloc.front_read_cell = walk.req_cell[BANK];
  assign alloc.front_write = link_we_q;
  assign alloc.front_write_cell = link_waddr_q;
  assign alloc.link_rdata = link_rdata[CellW-1:0];
  assign alloc.link_fixed = pointer_fixed_q;
  assign alloc.link_status = pointer_status_q;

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
      .wdata(link_wdata),
      .winject(link_inject)
  );

  // Directory writes and events
  always_ff @(posedge clk) begin
    if (rst) begin
      dir_valid_q <= 1'b0;
      stored_q <= 1'b0;
      quota_drop_q <= 1'b0;
    end else begin
      dir_valid_q <= close;
      stored_q <= store || size_store;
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

  // Error events, one data and one pointer outcome a cycle
  assign ecc.data_status[BANK] = data_status_q;
  assign ecc.data_cell[BANK] = data_cell2_q;
  assign ecc.data_syndrome[BANK] = data_syndrome_q;
  assign ecc.pointer_status[BANK] = pointer_status_q;
  assign ecc.pointer_cell[BANK] = pointer_cell_q;
  assign ecc.pointer_syndrome[BANK] = pointer_syndrome_q;
  assign ecc.retired[BANK] = alloc.retired;

endmodule
