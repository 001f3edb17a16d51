// Assertions of one cell allocator: cell conservation and free-list shape
module akt_cell_allocator_checker
  import akt_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic append,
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
    input logic link_we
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
      held_q <= held_q + SumW'(append) - (splice_accept ? SumW'(splice_count) : '0);
    end
  end

  assign total = SumW'(free_count) + SumW'(BankCells) - SumW'(never_used) +
      SumW'(prefetch_count) + (splice_valid ? SumW'(splice_pending_count) : '0) + held_q;

  // Free + held + in flight (prefetch, pending splice) is the bank
  assert property (@(posedge clk) disable iff (rst) total == SumW'(BankCells));

  assert property (@(posedge clk) disable iff (rst) never_used <= 12'(BankCells));
  assert property (@(posedge clk) disable iff (rst) prefetch_count <= 3'(PrefetchDepth));
  assert property (@(posedge clk) disable iff (rst) push |-> prefetch_count < 3'(PrefetchDepth));
  assert property (@(posedge clk) disable iff (rst) append |-> free_valid);
  assert property (@(posedge clk) disable iff (rst) free_count == '0 |-> !head_pending);
  assert property (@(posedge clk) disable iff (rst) free_count == 12'd1 |-> head == free_tail);
  assert property (@(posedge clk) disable iff (rst) link_re |-> !front_read);
  assert property (@(posedge clk) disable iff (rst) link_we |-> !front_write);

endmodule

bind akt_cell_allocator akt_cell_allocator_checker u_allocator_checker (
    .clk(clk),
    .rst(rst),
    .append(alloc.append),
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
    .link_we(alloc.link_we)
);
