// Assertions of one bank front end and its RAM ports
module akt_bank_frontend_checker
  import akt_pkg::*;
#(
    parameter int BANK = 0
) (
    input logic clk,
    input logic rst,
    input logic net_valid,
    input logic net_ready,
    input link_idx_t word_bank,
    input logic [1:0] in_count,
    input logic store,
    input logic drop,
    input logic close,
    input cell_t free_cell,
    input logic free_valid,
    input logic acquire_valid,
    input logic acquire_grant,
    input logic walk_accept,
    input cell_t walk_cell,
    input logic [WalkTagW-1:0] walk_tag,
    input logic rsp_valid,
    input logic [WalkTagW-1:0] rsp_tag,
    input cell_t rsp_next,
    input cell_t rsp_link,
    input logic splice_accept,
    input cell_t splice_head,
    input cell_t splice_tail,
    input logic [ListCountW-1:0] splice_count,
    input logic data_we,
    input cell_t data_cell,
    input logic link_re,
    input cell_t link_raddr,
    input logic link_we,
    input cell_t link_waddr,
    input cell_t link_wdata,
    input logic front_link_we,
    input logic alloc_link_re,
    input logic alloc_link_we
);

  localparam int LinkRowW = 9;

  // Shadow state: cells held by lists, written RAM words, link pointers
  logic held_q[BankCells];
  logic data_written_q[BankCells];
  logic link_written_q[BankCells];
  cell_t link_shadow_q[BankCells];
  logic splice_error_q;

  logic double_store;
  logic walk_unheld;
  logic walk_unwritten;
  logic link_read_unwritten;

  assign double_store = store && held_q[free_cell];
  assign walk_unheld = walk_accept && !held_q[walk_cell];
  assign walk_unwritten = walk_accept && !data_written_q[walk_cell];
  assign link_read_unwritten = link_re && !link_written_q[link_raddr] &&
      !(link_we && link_waddr == link_raddr);

  // A splice hands back every cell of its list, found through the pointers
  // written since reset, and must end on the list's tail.
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int c = 0; c < BankCells; c++) begin
        held_q[c] <= 1'b0;
        data_written_q[c] <= 1'b0;
        link_written_q[c] <= 1'b0;
      end
      splice_error_q <= 1'b0;
    end else begin
      if (data_we) begin
        data_written_q[data_cell] <= 1'b1;
      end
      if (link_we) begin
        link_written_q[link_waddr] <= 1'b1;
        link_shadow_q[link_waddr]  <= link_wdata;
      end
      if (store) begin
        held_q[free_cell] <= 1'b1;
      end
      splice_error_q <= 1'b0;
      if (splice_accept) begin
        automatic cell_t walked = splice_head;
        for (int i = 0; i < int'(splice_count); i++) begin
          if (!held_q[walked]) begin
            splice_error_q <= 1'b1;
          end
          held_q[walked] <= 1'b0;
          if (i == int'(splice_count) - 1) begin
            if (walked != splice_tail) begin
              splice_error_q <= 1'b1;
            end
          end else begin
            walked = link_shadow_q[walked];
          end
        end
      end
    end
  end

  // Input queue and words
  assert property (@(posedge clk) disable iff (rst) net_valid && net_ready |-> in_count < 2'd2);
  assert property (@(posedge clk) disable iff (rst)
      net_valid && net_ready |-> word_bank == link_idx_t'(BANK));
  assert property (@(posedge clk) disable iff (rst) $onehot0({store, drop, close}));

  // Quota and cells
  assert property (@(posedge clk) disable iff (rst) acquire_valid |-> free_valid);
  assert property (@(posedge clk) disable iff (rst) store |-> acquire_valid && acquire_grant);
  assert property (@(posedge clk) disable iff (rst) !double_store);
  assert property (@(posedge clk) disable iff (rst) splice_accept |-> splice_count != '0);
  assert property (@(posedge clk) disable iff (rst) !splice_error_q);

  // Walk reads
  assert property (@(posedge clk) disable iff (rst) !walk_unheld);
  assert property (@(posedge clk) disable iff (rst) !walk_unwritten);
  assert property (@(posedge clk) disable iff (rst)
      walk_accept |-> ##2 rsp_valid && rsp_tag == $past(
      walk_tag, 2
  ));
  assert property (@(posedge clk) disable iff (rst) rsp_valid |-> $past(walk_accept, 2));

  // The next cell given a cycle after the read is the read cell's pointer,
  // and the registered answer repeats it
  assert property (@(posedge clk) disable iff (rst) walk_accept |=> rsp_link == link_shadow_q[$past(
      walk_cell
  )]);
  assert property (@(posedge clk) disable iff (rst) walk_accept |-> ##2 rsp_next == $past(
      rsp_link
  ));

  // RAM ports
  assert property (@(posedge clk) disable iff (rst) !(walk_accept && data_we));
  assert property (@(posedge clk) disable iff (rst) !(walk_accept && alloc_link_re));
  assert property (@(posedge clk) disable iff (rst) !(front_link_we && alloc_link_we));
  assert property (@(posedge clk) disable iff (rst)
      link_re && link_we |-> link_raddr == link_waddr ||
      link_raddr[LinkRowW-1:0] != link_waddr[LinkRowW-1:0]);
  assert property (@(posedge clk) disable iff (rst) !link_read_unwritten);

endmodule

bind akt_bank_frontend akt_bank_frontend_checker #(
    .BANK(BANK)
) u_frontend_checker (
    .clk(clk),
    .rst(rst),
    .net_valid(net.valid[BANK]),
    .net_ready(net.ready[BANK]),
    .word_bank(net.word[BANK].bank),
    .in_count(in_count_q),
    .store(store),
    .drop(drop),
    .close(close),
    .free_cell(alloc.free_cell),
    .free_valid(alloc.free_valid),
    .acquire_valid(quota.acquire_valid[BANK]),
    .acquire_grant(quota.acquire_grant[BANK]),
    .walk_accept(walk_accept),
    .walk_cell(walk.req_cell[BANK]),
    .walk_tag(walk.req_tag[BANK]),
    .rsp_valid(walk.rsp_valid[BANK]),
    .rsp_tag(walk.rsp_tag[BANK]),
    .rsp_next(walk.rsp_next[BANK]),
    .rsp_link(walk.rsp_link[BANK]),
    .splice_accept(splice.valid[BANK] && splice.ready[BANK]),
    .splice_head(splice.head[BANK]),
    .splice_tail(splice.tail[BANK]),
    .splice_count(splice.count[BANK]),
    .data_we(data_we_q),
    .data_cell(data_cell_q),
    .link_re(link_re),
    .link_raddr(link_raddr),
    .link_we(link_we),
    .link_waddr(link_waddr),
    .link_wdata(link_wdata),
    .front_link_we(link_we_q),
    .alloc_link_re(alloc.link_re),
    .alloc_link_we(alloc.link_we)
);
