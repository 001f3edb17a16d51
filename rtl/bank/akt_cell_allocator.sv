// Cell allocator of one bank. Free cells come first from a never-used
// pointer that sweeps the bank once after reset, then from the free list
// threaded through the link RAM, and wait in a small prefetch queue for the
// write path. The open-list table keeps head, tail, count and drop state of
// each link's list until its marker closes it. A pop chases the raw pointer
// it reads, and the popped cell waits unconfirmed in the prefetch queue until
// the checks of the read that named it and of its own link are in. A bad
// naming pointer is replayed from its corrected value, and an uncorrectable
// link retires the cell and the free list chained behind it. A cluster's
// origin word takes two confirmed cells at once, and the second waits in the
// link's pair register for the size word that follows.
module akt_cell_allocator
  import akt_pkg::*;
#(
    parameter int NUM_LINKS = 16
) (
    input logic clk,
    input logic rst,
    akt_alloc_if.allocator alloc
);

  localparam int LinkSelW = $clog2(NUM_LINKS);
  localparam int FreeCountW = $clog2(BankCells) + 1;
  localparam int PrefetchDepth = 4;
  localparam int UrgentLevel = 2;
  localparam int PrefetchIdxW = $clog2(PrefetchDepth);

  // An urgent level above the prefetch depth never clears and starves walks
  if (UrgentLevel > PrefetchDepth) begin : g_urgent_check
    $error("akt_cell_allocator: urgent level above the prefetch depth");
  end
  localparam int PrefetchCountW = PrefetchIdxW + 1;
  // Row of a cell in the packed link RAM
  localparam int LinkRowW = 9;

  typedef logic [FreeCountW-1:0] free_count_t;

  // Open-list table
  cell_t list_head_q[NUM_LINKS];
  cell_t list_tail_q[NUM_LINKS];
  logic [ListCountW-1:0] list_count_q[NUM_LINKS];
  logic [DropW-1:0] list_dropped_q[NUM_LINKS];
  logic list_truncated_q[NUM_LINKS];

  // Pair registers. Their cells have left the free list and count as in
  // flight until the size word lands.
  logic [NUM_LINKS-1:0] pair_valid_q;
  cell_t pair_cell_q[NUM_LINKS];

  // Free list
  cell_t free_head_q;
  logic head_pending_q;
  cell_t free_tail_q;
  free_count_t free_count_q;
  free_count_t never_used_q;

  // Pending splice
  logic splice_valid_q;
  cell_t splice_head_q;
  cell_t splice_tail_q;
  logic [ListCountW-1:0] splice_count_q;

  // Prefetch queue
  cell_t prefetch_q[PrefetchDepth];
  logic [PrefetchIdxW-1:0] prefetch_read_q;
  logic [PrefetchIdxW-1:0] prefetch_write_q;
  logic [PrefetchCountW-1:0] prefetch_count_q;

  logic pop_urgent_q;

  // Replay state. Index 1 is the pop of the cycle before, index 2 of the
  // cycle before that, whose read's check is in now.
  logic [PrefetchCountW-1:0] confirmed_count_q;
  logic [PrefetchCountW-1:0] confirmed_count_next;
  (* keep *) logic [PrefetchCountW-1:0] confirmed_kept;
  (* keep *) logic [PrefetchCountW-1:0] confirmed_less;
  (* keep *) logic [PrefetchCountW-1:0] confirmed_less_pair;
  logic pop_list1_q;
  logic pop_read1_q;
  logic pop_read2_q;
  logic read_void1_q;
  logic [RetiredW-1:0] retired_q;
  logic check_in;
  logic check_clean;
  logic check_fix;
  logic check_retire;
  logic [1:0] taken_back;
  logic push;
  logic push_confirmed;
  free_count_t retire_count;

  logic [LinkSelW-1:0] link_sel;
  cell_t head;
  logic fresh_left;
  logic prefetch_room;
  logic write_blocked;
  logic splice_write;
  logic splice_done;
  logic write_valid;
  cell_t write_cell;
  logic row_clash;
  logic read_pop;
  logic pop_list;
  logic pop_fresh;
  logic pop_read;
  logic [PrefetchCountW-1:0] prefetch_count_next;
  (* keep *) logic [PrefetchCountW-1:0] prefetch_kept;
  (* keep *) logic [PrefetchCountW-1:0] prefetch_less;
  (* keep *) logic [PrefetchCountW-1:0] prefetch_less_pair;
  free_count_t never_used_next;
  free_count_t free_count_next;
  (* keep *) free_count_t free_less;
  (* keep *) free_count_t free_with_splice;
  (* keep *) free_count_t splice_less;
  logic free_many;

  // Table lookup
  assign link_sel = alloc.link[LinkSelW-1:0];

  always_comb begin
    alloc.entry = '0;
    alloc.entry.head = list_head_q[link_sel];
    alloc.entry.tail = list_tail_q[link_sel];
    alloc.entry.count = list_count_q[link_sel];
    alloc.entry.dropped = list_dropped_q[link_sel];
    alloc.entry.flags.truncated = list_truncated_q[link_sel];
  end

  assign alloc.pair_valid = pair_valid_q[link_sel];
  assign alloc.pair_cell  = pair_cell_q[link_sel];

  // Table update
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < NUM_LINKS; i++) begin
        list_head_q[i] <= '0;
        list_tail_q[i] <= '0;
        list_count_q[i] <= '0;
        list_dropped_q[i] <= '0;
        list_truncated_q[i] <= 1'b0;
      end
      pair_valid_q <= '0;
    end else if (alloc.close) begin
      list_head_q[link_sel] <= '0;
      list_tail_q[link_sel] <= '0;
      list_count_q[link_sel] <= '0;
      list_dropped_q[link_sel] <= '0;
      list_truncated_q[link_sel] <= 1'b0;
    end else if (alloc.append) begin
      if (list_count_q[link_sel] == '0) begin
        list_head_q[link_sel] <= alloc.free_cell;
      end
      list_tail_q[link_sel]  <= alloc.free_cell;
      list_count_q[link_sel] <= list_count_q[link_sel] + 1'b1;
      pair_valid_q[link_sel] <= alloc.append_pair;
    end else if (alloc.append_size) begin
      list_tail_q[link_sel]  <= pair_cell_q[link_sel];
      list_count_q[link_sel] <= list_count_q[link_sel] + 1'b1;
      pair_valid_q[link_sel] <= 1'b0;
    end else if (alloc.drop) begin
      if (list_dropped_q[link_sel] != '1) begin
        list_dropped_q[link_sel] <= list_dropped_q[link_sel] + 1'b1;
      end
      list_truncated_q[link_sel] <= 1'b1;
    end
  end

  // Check of the pop read two cycles ago, unless that read was void
  assign check_in = pop_read2_q && !read_void1_q;
  assign check_clean = check_in && alloc.link_status == ECC_CLEAN;
  assign check_fix = check_in && alloc.link_status == ECC_CORRECTED;
  assign check_retire = check_in && alloc.link_status == ECC_UNCORRECTABLE;

  // The pop of the cycle before was chased from the bad pointer, so its read
  // is void and its cell goes back; on an uncorrectable link the cell whose
  // link it was goes too.
  assign alloc.link_read_void = pop_read1_q && (check_fix || check_retire);
  assign taken_back = 2'(pop_list1_q && (check_fix || check_retire)) + 2'(check_retire);

  // Free-list head, straight from the link RAM after a pop read
  assign head = head_pending_q ? alloc.link_rdata : free_head_q;
  assign fresh_left = never_used_q != free_count_t'(BankCells);
  assign prefetch_room = prefetch_count_q != PrefetchCountW'(PrefetchDepth);

  // Splice. It writes link[free tail] unless the free list is empty, and
  // gives way to the front end's write and to a walk read of the same row.
  assign write_blocked = alloc.front_write ||
      (alloc.front_read && alloc.front_read_cell[LinkRowW-1:0] == free_tail_q[LinkRowW-1:0] &&
       alloc.front_read_cell != free_tail_q);
  // A splice in the cycle that retires the free list starts the new one, and
  // a splice waits out the cycle that corrects the head.
  assign splice_write = splice_valid_q && free_count_q != '0 && !write_blocked && !check_fix &&
      !check_retire;
  assign splice_done = splice_valid_q && !check_fix &&
      (free_count_q == '0 || check_retire || !write_blocked);

  assign write_valid = alloc.front_write || splice_write;
  assign write_cell = alloc.front_write ? alloc.front_write_cell : free_tail_q;
  assign row_clash = write_valid && write_cell[LinkRowW-1:0] == head[LinkRowW-1:0] &&
      write_cell != head;

  // Pop. The last cell of the free list is popped without a read, except
  // when a splice writes its link in the same cycle; the link RAM then
  // bypasses the new head to us.
  assign read_pop = free_count_q > free_count_t'(1) || (free_count_q == free_count_t'(1) && splice_write);
  assign pop_fresh = prefetch_room && fresh_left;
  assign pop_list = prefetch_room && !fresh_left && !check_fix && !check_retire &&
      (read_pop ? !alloc.front_read && !row_clash : free_count_q == free_count_t'(1));
  assign pop_read = pop_list && read_pop;

  assign alloc.link_re = pop_read;
  assign alloc.link_raddr = head;
  assign alloc.link_we = splice_write;
  assign alloc.link_waddr = free_tail_q;
  assign alloc.link_wdata = splice_head_q;

  assign alloc.splice_ready = !splice_valid_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      free_head_q <= '0;
      head_pending_q <= 1'b0;
      free_tail_q <= '0;
      free_count_q <= '0;
      never_used_q <= '0;
      splice_valid_q <= 1'b0;
      retired_q <= '0;
    end else begin
      never_used_q <= never_used_next;

      if (splice_done && (free_count_q == '0 || check_retire)) begin
        free_head_q <= splice_head_q;
        head_pending_q <= 1'b0;
      end else if (check_fix) begin
        free_head_q <= alloc.link_fixed;
        head_pending_q <= 1'b0;
      end else if (check_retire) begin
        head_pending_q <= 1'b0;
      end else if (pop_list) begin
        head_pending_q <= pop_read;
      end else if (head_pending_q) begin
        free_head_q <= alloc.link_rdata;
        head_pending_q <= 1'b0;
      end

      if (splice_done) begin
        free_tail_q <= splice_tail_q;
      end
      free_count_q <= free_count_next;
      retired_q <= retired_q + (check_retire ? RetiredW'(retire_count) : '0);

      if (alloc.splice_valid && !splice_valid_q) begin
        splice_valid_q <= 1'b1;
      end else if (splice_done) begin
        splice_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc.splice_valid && !splice_valid_q) begin
      splice_head_q  <= alloc.splice_head;
      splice_tail_q  <= alloc.splice_tail;
      splice_count_q <= alloc.splice_count;
    end
  end

  // Free count after this cycle, and whether it is above one. Walk reads
  // decide the pop and the splice late in the cycle, so the four outcomes
  // are formed from registers and the pop and the splice only pick one.
  // The outcomes are kept apart, because synthesis would otherwise fold the
  // choice back into an adder whose carry is the late pop.
  assign free_less = free_count_q - 1'b1;
  assign free_with_splice = free_count_q + free_count_t'(splice_count_q);
  assign splice_less = free_with_splice - 1'b1;

  // The retired count is the chained free list with the cell given back,
  // and the cell whose link failed.
  assign retire_count = free_count_q + free_count_t'(pop_list1_q) + free_count_t'(1);

  always_comb begin
    case ({
      splice_done, pop_list
    })
      2'b00: begin
        free_count_next = free_count_q;
        free_many = free_count_q > free_count_t'(1);
      end
      2'b01: begin
        free_count_next = free_less;
        free_many = free_count_q > free_count_t'(2);
      end
      2'b10: begin
        free_count_next = free_with_splice;
        free_many = free_with_splice > free_count_t'(1);
      end
      default: begin
        free_count_next = splice_less;
        free_many = free_with_splice > free_count_t'(2);
      end
    endcase

    // A correction gives the chased cell back and takes no pop or splice. A
    // retire empties the list, and a splice in that cycle starts a new one.
    if (check_fix) begin
      free_count_next = free_count_q + free_count_t'(pop_list1_q);
      free_many = free_count_next > free_count_t'(1);
    end else if (check_retire) begin
      free_count_next = splice_done ? free_count_t'(splice_count_q) : '0;
      free_many = free_count_next > free_count_t'(1);
    end
  end

  // Prefetch queue
  assign never_used_next = never_used_q + free_count_t'(pop_fresh);
  assign push = pop_fresh || pop_list;
  assign push_confirmed = pop_fresh || (pop_list && !pop_read && !head_pending_q);
  // The append comes last in the cycle, from the decide stage, so the
  // outcomes are formed without it and the append only picks one
  assign prefetch_kept = prefetch_count_q + PrefetchCountW'(push) - PrefetchCountW'(taken_back);
  assign prefetch_less = prefetch_kept - 1'b1;
  assign prefetch_less_pair = prefetch_kept - PrefetchCountW'(2);
  assign prefetch_count_next = !alloc.append ? prefetch_kept :
      alloc.append_pair ? prefetch_less_pair : prefetch_less;

  always_ff @(posedge clk) begin
    if (rst) begin
      prefetch_read_q <= '0;
      prefetch_write_q <= '0;
      prefetch_count_q <= '0;
      pop_urgent_q <= 1'b0;
      pop_list1_q <= 1'b0;
      pop_read1_q <= 1'b0;
      pop_read2_q <= 1'b0;
      read_void1_q <= 1'b0;
    end else begin
      // Pushes and take-backs never meet, because a check that takes cells
      // back also stops the pop
      prefetch_write_q <= prefetch_write_q + PrefetchIdxW'(push) - PrefetchIdxW'(taken_back);
      pop_list1_q <= pop_list;
      pop_read1_q <= pop_read;
      pop_read2_q <= pop_read1_q;
      read_void1_q <= alloc.link_read_void;
      if (alloc.append) begin
        prefetch_read_q <= prefetch_read_q + (alloc.append_pair ? PrefetchIdxW'(2) : PrefetchIdxW'(1));
      end
      prefetch_count_q <= prefetch_count_next;
      pop_urgent_q <= prefetch_count_next < PrefetchCountW'(UrgentLevel) &&
          never_used_next == free_count_t'(BankCells) && free_many;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc.append_pair) begin
      pair_cell_q[link_sel] <= prefetch_q[prefetch_read_q+1'b1];
    end
  end

  always_ff @(posedge clk) begin
    if (pop_fresh) begin
      prefetch_q[prefetch_write_q] <= never_used_q[CellW-1:0];
    end else if (pop_list) begin
      prefetch_q[prefetch_write_q] <= head;
    end
  end

  // Confirmation. A cell popped with a read is confirmed when that read
  // checks clean or corrected, its naming read being known by then. A cell
  // popped without a read from a raw head is confirmed when the naming read
  // checks clean. Checks come in pop order, so the confirmed entries are
  // always the oldest and a count of them is enough. The count keeps
  // free_valid a register compare, because it starts the decide stage.
  assign confirmed_kept = confirmed_count_q + PrefetchCountW'(push && push_confirmed) +
      PrefetchCountW'(check_clean || check_fix) +
      PrefetchCountW'(check_clean && pop_list1_q && !pop_read1_q);
  assign confirmed_less = confirmed_kept - 1'b1;
  assign confirmed_less_pair = confirmed_kept - PrefetchCountW'(2);
  assign confirmed_count_next = !alloc.append ? confirmed_kept :
      alloc.append_pair ? confirmed_less_pair : confirmed_less;

  always_ff @(posedge clk) begin
    if (rst) begin
      confirmed_count_q <= '0;
    end else begin
      confirmed_count_q <= confirmed_count_next;
    end
  end

  assign alloc.free_valid = confirmed_count_q != '0;
  assign alloc.free_valid_pair = confirmed_count_q >= PrefetchCountW'(2);
  assign alloc.free_cell = prefetch_q[prefetch_read_q];
  assign alloc.free_pending = fresh_left || free_count_q != '0 || splice_valid_q ||
      prefetch_count_q != '0;

  // A pair waits only while a second cell can still come. A lone cell with
  // nothing behind it refuses the pair, because the bank must never wait on
  // a cell that will not come.
  assign alloc.free_pending_pair = fresh_left || splice_valid_q ||
      prefetch_count_q >= PrefetchCountW'(2) || free_count_q > free_count_t'(1) ||
      (free_count_q != '0 && prefetch_count_q != '0);
  assign alloc.pop_urgent = pop_urgent_q;
  assign alloc.retired = retired_q;

endmodule
