// Assertions of one cell allocator: cell conservation, free-list shape, the
// replay of bad free-list pointers and the pair registers
module akt_cell_allocator_checker
  import akt_pkg::*;
#(
    parameter int NUM_LINKS = 16
) (
    input logic clk,
    input logic rst,
    input logic append,
    input logic append_pair,
    input logic append_size,
    input cell_t second_cell,
    input logic pair_valid,
    input cell_t pair_cell,
    input logic [NUM_LINKS-1:0] pair_valid_all,
    input cell_t pair_cell_all[NUM_LINKS],
    input logic free_valid,
    input logic splice_accept,
    input logic [ListCountW-1:0] splice_count,
    input logic splice_valid,
    input logic [ListCountW-1:0] splice_pending_count,
    input logic [11:0] free_count,
    input logic [11:0] never_used,
    input logic [2:0] prefetch_count,
    input logic head_pending,
    input cell_t head,
    input cell_t free_tail,
    input logic push,
    input logic front_read,
    input logic front_write,
    input logic link_re,
    input logic link_we,
    input link_idx_t link,
    input cell_t entry_head,
    input cell_t entry_tail,
    input logic [ListCountW-1:0] entry_count,
    input logic close,
    input cell_t free_cell,
    input cell_t splice_head,
    input cell_t splice_tail,
    input logic splice_done,
    input logic pop_fresh,
    input logic pop_list,
    input logic head_pending_now,
    input logic check_clean,
    input logic check_fix,
    input logic check_retire,
    input logic [RetiredW-1:0] retired,
    input logic free_valid_raw,
    input logic [2:0] confirmed_count,
    input logic splice_write
);

  localparam int PrefetchDepth = 4;
  localparam int SumW = 14;

  // Cells held by lists, open or closed, counted here on their own
  logic [SumW-1:0] held_q;
  logic [SumW-1:0] total;

  always_ff @(posedge clk) begin
    if (rst) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + SumW'(append) + SumW'(append_size) -
          (splice_accept ? SumW'(splice_count) : '0);
    end
  end

  assign total = SumW'(free_count) + SumW'(BankCells) - SumW'(never_used) +
      SumW'(prefetch_count) + (splice_valid ? SumW'(splice_pending_count) : '0) + held_q +
      SumW'(retired) + SumW'($countones(pair_valid_all));

  // Free + held + in flight (prefetch, confirmed or not, the pending splice
  // and the pair registers) + retired is the bank
  a_cell_invariant :
  assert property (@(posedge clk) disable iff (rst) total == SumW'(BankCells));

  assert property (@(posedge clk) disable iff (rst) never_used <= 12'(BankCells));
  assert property (@(posedge clk) disable iff (rst) prefetch_count <= 3'(PrefetchDepth));
  assert property (@(posedge clk) disable iff (rst) push |-> prefetch_count < 3'(PrefetchDepth));
  assert property (@(posedge clk) disable iff (rst) append |-> free_valid);

  // A pair takes two confirmed cells, and its size word lands in the pair
  // cell with no pop
  a_pair_confirmed :
  assert property (@(posedge clk) disable iff (rst)
      append_pair |-> append && confirmed_count >= 3'd2 && !pair_valid);
  a_size_in_pair :
  assert property (@(posedge clk) disable iff (rst)
      append_size |-> pair_valid && !append && !close);
  a_close_without_pair :
  assert property (@(posedge clk) disable iff (rst) close |-> !pair_valid);
  assert property (@(posedge clk) disable iff (rst) free_count == '0 |-> !head_pending);
  // The head of a one-cell list is its tail, unless the head was read from
  // a bad pointer, which the check finds in this cycle or the next
  logic head_mismatch;
  logic head_mismatch_q;
  logic check_bad;

  assign check_bad = check_fix || check_retire;
  assign head_mismatch = free_count == 12'd1 && head != free_tail && !check_bad;

  always_ff @(posedge clk) begin
    if (rst) begin
      head_mismatch_q <= 1'b0;
    end else begin
      head_mismatch_q <= head_mismatch;
    end
  end

  assert property (@(posedge clk) disable iff (rst) !head_mismatch_q || check_bad);

  // Only confirmed cells are handed out, and a bad check stops the pop and
  // the splice write of its cycle
  a_confirmed_in_queue :
  assert property (@(posedge clk) disable iff (rst) confirmed_count <= prefetch_count);
  assert property (@(posedge clk) disable iff (rst) free_valid |-> free_valid_raw);
  a_check_stops_pop :
  assert property (@(posedge clk) disable iff (rst) check_bad |-> !pop_list && !splice_write);
  assert property (@(posedge clk) disable iff (rst) $onehot0({check_clean, check_fix, check_retire}));
  a_retired_bounded :
  assert property (@(posedge clk) disable iff (rst) retired <= RetiredW'(BankCells));
  assert property (@(posedge clk) disable iff (rst) link_re |-> !front_read);
  assert property (@(posedge clk) disable iff (rst) link_we |-> !front_write);

  // Cell ownership. Every cell has one place in the shadow below, moved only
  // by the allocator's own events, and each RTL structure must hold exactly
  // as many cells as the shadow puts there. A list is named by its head cell.
  typedef enum logic [2:0] {
    CELL_UNUSED,
    CELL_FREE,
    CELL_PREFETCH,
    CELL_HELD,
    CELL_SPLICE,
    CELL_RETIRED,
    CELL_PAIR
  } place_e;

  place_e place_q[BankCells];
  cell_t list_q[BankCells];
  logic [ListCountW-1:0] list_count_q[BankCells];
  cell_t list_tail_q[BankCells];
  logic list_closed_q[BankCells];
  cell_t open_head_q[MaxLinks];
  logic [ListCountW-1:0] open_count_q[MaxLinks];
  logic [SumW-1:0] unused_cells_q;
  logic [SumW-1:0] free_cells_q;
  logic [SumW-1:0] prefetch_cells_q;
  logic [SumW-1:0] held_cells_q;
  logic [SumW-1:0] splice_cells_q;
  logic [SumW-1:0] retired_cells_q;
  logic [SumW-1:0] pair_cells_q;
  logic [SumW-1:0] splice_members;
  logic [SumW-1:0] free_members;

  // A pop chased from a raw head is placed a cycle later, once the check of
  // the pointer that named it is in, and not at all when it goes back
  logic pop_now;
  logic pop_deferred_q;
  cell_t pop_deferred_cell_q;
  logic pop_settle;
  cell_t pop_cell1_q;
  cell_t pop_cell2_q;
  cell_t pop_cell;
  logic [ListCountW-1:0] open_count;
  cell_t open_head;
  cell_t open_tail;

  assign pop_cell   = pop_fresh ? never_used[CellW-1:0] : head;
  assign pop_now    = pop_fresh || (pop_list && !head_pending_now);
  assign pop_settle = pop_deferred_q && !check_bad;

  always_comb begin
    free_members = '0;
    if (check_retire) begin
      for (int c = 0; c < BankCells; c++) begin
        if (place_q[c] == CELL_FREE) begin
          free_members += 1'b1;
        end
      end
    end
  end
  assign open_count = open_count_q[link];
  assign open_head  = open_head_q[link];
  assign open_tail  = list_tail_q[open_head];

  always_comb begin
    splice_members = '0;
    if (splice_accept) begin
      for (int c = 0; c < BankCells; c++) begin
        if (place_q[c] == CELL_HELD && list_q[c] == splice_head) begin
          splice_members += 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int c = 0; c < BankCells; c++) begin
        place_q[c] <= CELL_UNUSED;
        list_closed_q[c] <= 1'b0;
      end
      for (int l = 0; l < MaxLinks; l++) begin
        open_count_q[l] <= '0;
      end
      unused_cells_q <= SumW'(BankCells);
      free_cells_q <= '0;
      prefetch_cells_q <= '0;
      held_cells_q <= '0;
      splice_cells_q <= '0;
      retired_cells_q <= '0;
      pair_cells_q <= '0;
      pop_deferred_q <= 1'b0;
    end else begin
      pop_deferred_q <= pop_list && head_pending_now;
      pop_deferred_cell_q <= pop_cell;
      pop_cell1_q <= pop_cell;
      pop_cell2_q <= pop_cell1_q;

      if (pop_now) begin
        place_q[pop_cell] <= CELL_PREFETCH;
      end
      if (pop_settle) begin
        place_q[pop_deferred_cell_q] <= CELL_PREFETCH;
      end

      // An uncorrectable link retires its cell and the chained free list
      if (check_retire) begin
        for (int c = 0; c < BankCells; c++) begin
          if (place_q[c] == CELL_FREE) begin
            place_q[c] <= CELL_RETIRED;
          end
        end
        place_q[pop_cell2_q] <= CELL_RETIRED;
      end

      if (append) begin
        place_q[free_cell] <= CELL_HELD;
        if (open_count == '0) begin
          list_q[free_cell] <= free_cell;
          list_count_q[free_cell] <= ListCountW'(1);
          list_closed_q[free_cell] <= 1'b0;
          open_head_q[link] <= free_cell;
        end else begin
          list_q[free_cell] <= open_head;
          list_count_q[open_head] <= open_count + 1'b1;
        end
        list_tail_q[open_count=='0?free_cell : open_head] <= free_cell;
        open_count_q[link] <= open_count + 1'b1;
      end

      if (append_pair) begin
        place_q[second_cell] <= CELL_PAIR;
      end

      if (append_size) begin
        place_q[pair_cell] <= CELL_HELD;
        list_q[pair_cell] <= open_head;
        list_count_q[open_head] <= open_count + 1'b1;
        list_tail_q[open_head] <= pair_cell;
        open_count_q[link] <= open_count + 1'b1;
      end

      if (close) begin
        open_count_q[link] <= '0;
        if (open_count != '0) begin
          list_closed_q[open_head] <= 1'b1;
        end
      end

      if (splice_accept) begin
        for (int c = 0; c < BankCells; c++) begin
          if (place_q[c] == CELL_HELD && list_q[c] == splice_head) begin
            place_q[c] <= CELL_SPLICE;
          end
        end
      end

      if (splice_done) begin
        for (int c = 0; c < BankCells; c++) begin
          if (place_q[c] == CELL_SPLICE) begin
            place_q[c] <= CELL_FREE;
          end
        end
      end

      unused_cells_q <= unused_cells_q - SumW'(pop_fresh);
      free_cells_q <= free_cells_q - SumW'(pop_list && !head_pending_now) - SumW'(pop_settle) -
          free_members + (splice_done ? splice_cells_q : '0);
      prefetch_cells_q <= prefetch_cells_q + SumW'(pop_now) + SumW'(pop_settle) -
          SumW'(append) - SumW'(append_pair) - SumW'(check_retire);
      pair_cells_q <= pair_cells_q + SumW'(append_pair) - SumW'(append_size);
      retired_cells_q <= retired_cells_q + (check_retire ? free_members + 1'b1 : '0);
      held_cells_q <= held_cells_q + SumW'(append) + SumW'(append_size) - splice_members;
      splice_cells_q <= (splice_done ? '0 : splice_cells_q) + splice_members;
    end
  end

  // A cell leaves only the place the shadow has it in
  assert property (@(posedge clk) disable iff (rst) pop_fresh |-> place_q[pop_cell] == CELL_UNUSED);
  assert property (@(posedge clk) disable iff (rst)
      pop_list && !head_pending_now |-> place_q[pop_cell] == CELL_FREE);
  assert property (@(posedge clk) disable iff (rst)
      pop_settle |-> place_q[pop_deferred_cell_q] == CELL_FREE);
  assert property (@(posedge clk) disable iff (rst)
      check_retire |-> place_q[pop_cell2_q] == CELL_PREFETCH);
  assert property (@(posedge clk) disable iff (rst) append |-> place_q[free_cell] == CELL_PREFETCH);
  assert property (@(posedge clk) disable iff (rst)
      append_pair |-> place_q[second_cell] == CELL_PREFETCH && second_cell != free_cell);
  assert property (@(posedge clk) disable iff (rst)
      append_size |-> place_q[pair_cell] == CELL_PAIR && open_count != '0);

  // A cell in a pair register stays there until its size word, whatever is
  // retired or spliced meanwhile
  logic pairs_placed;

  always_comb begin
    pairs_placed = 1'b1;
    for (int l = 0; l < NUM_LINKS; l++) begin
      if (pair_valid_all[l] && place_q[pair_cell_all[l]] != CELL_PAIR) begin
        pairs_placed = 1'b0;
      end
    end
  end

  a_pair_cells_placed :
  assert property (@(posedge clk) disable iff (rst) pairs_placed);
  a_pair_count :
  assert property (@(posedge clk) disable iff (rst)
      pair_cells_q == SumW'($countones(pair_valid_all)));

  // A close hands the open list over whole
  assert property (@(posedge clk) disable iff (rst)
      close |-> entry_count == open_count &&
      (open_count == '0 || (entry_head == open_head && entry_tail == open_tail)));

  // A splice brings back exactly one closed list, whole
  assert property (@(posedge clk) disable iff (rst)
      splice_accept |-> place_q[splice_head] == CELL_HELD && list_q[splice_head] == splice_head &&
      list_closed_q[splice_head] && list_count_q[splice_head] == splice_count &&
      list_tail_q[splice_head] == splice_tail && splice_members == SumW'(splice_count));

  // Each structure holds as many cells as the shadow puts there
  assert property (@(posedge clk) disable iff (rst)
      unused_cells_q == SumW'(BankCells) - SumW'(never_used));
  assert property (@(posedge clk) disable iff (rst)
      free_cells_q == SumW'(free_count) + SumW'(pop_deferred_q));
  assert property (@(posedge clk) disable iff (rst)
      prefetch_cells_q + SumW'(pop_deferred_q) == SumW'(prefetch_count));
  a_retired_count :
  assert property (@(posedge clk) disable iff (rst) retired_cells_q == SumW'(retired));
  assert property (@(posedge clk) disable iff (rst) held_cells_q == held_q);
  assert property (@(posedge clk) disable iff (rst)
      splice_cells_q == (splice_valid ? SumW'(splice_pending_count) : '0));

endmodule

bind akt_cell_allocator akt_cell_allocator_checker #(
    .NUM_LINKS(NUM_LINKS)
) u_allocator_checker (
    .clk(clk),
    .rst(rst),
    .append(alloc.append),
    .append_pair(alloc.append_pair),
    .append_size(alloc.append_size),
    .second_cell(prefetch_q[prefetch_read_q+1'b1]),
    .pair_valid(alloc.pair_valid),
    .pair_cell(alloc.pair_cell),
    .pair_valid_all(pair_valid_q),
    .pair_cell_all(pair_cell_q),
    .free_valid(alloc.free_valid),
    .splice_accept(alloc.splice_valid && alloc.splice_ready),
    .splice_count(alloc.splice_count),
    .splice_valid(splice_valid_q),
    .splice_pending_count(splice_count_q),
    .free_count(free_count_q),
    .never_used(never_used_q),
    .prefetch_count(prefetch_count_q),
    .head_pending(head_pending_q),
    .head(head),
    .free_tail(free_tail_q),
    .push(pop_fresh || pop_list),
    .front_read(alloc.front_read),
    .front_write(alloc.front_write),
    .link_re(alloc.link_re),
    .link_we(alloc.link_we),
    .link(alloc.link),
    .entry_head(alloc.entry.head),
    .entry_tail(alloc.entry.tail),
    .entry_count(alloc.entry.count),
    .close(alloc.close),
    .free_cell(alloc.free_cell),
    .splice_head(alloc.splice_head),
    .splice_tail(alloc.splice_tail),
    .splice_done(splice_done),
    .pop_fresh(pop_fresh),
    .pop_list(pop_list),
    .head_pending_now(head_pending_q),
    .check_clean(check_clean),
    .check_fix(check_fix),
    .check_retire(check_retire),
    .retired(retired_q),
    .free_valid_raw(prefetch_count_q != '0),
    .confirmed_count(confirmed_count_q),
    .splice_write(splice_write)
);
