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
    input logic acquire_pair,
    input logic free_valid_pair,
    input logic size_store,
    input logic pair_valid,
    input cell_t pair_cell,
    input logic truncated,
    input logic is_hit,
    input logic head_valid,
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
    input logic alloc_link_we,
    input logic walk_void,
    input walk_source_e walk_source,
    input logic rsp_void,
    input hit_word_t rsp_hit,
    input logic rsp_hit_error,
    input ecc_status_e rsp_next_status,
    input ecc_status_e data_status,
    input logic [DataCheckW-1:0] data_event_syndrome,
    input ecc_status_e pointer_status,
    input logic [LinkCheckW-1:0] pointer_syndrome,
    input logic pointer_void,
    input link_code_t link_inject,
    input logic data_inject,
    input logic inject_used,
    input logic inject_armed,
    input logic inject_match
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
  logic link_injected_q[BankCells];
  logic link_read_unwritten_q;
  logic row_clash_q;
  logic last_accept_q;
  logic [WalkTagW-1:0] last_tag_q;
  logic last_void_q;

  assign double_store = (store && held_q[free_cell]) || (size_store && held_q[pair_cell]);
  assign walk_unheld = walk_accept && !walk_void && !held_q[walk_cell];
  assign walk_unwritten = walk_accept && !walk_void && !data_written_q[walk_cell];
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
        link_injected_q[link_waddr] <= link_inject != '0;
      end
      if (store) begin
        held_q[free_cell] <= 1'b1;
      end
      if (size_store) begin
        held_q[pair_cell] <= 1'b1;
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
  assert property (@(posedge clk) disable iff (rst) $onehot0({store, drop, close, size_store}));

  // Quota and cells
  assert property (@(posedge clk) disable iff (rst) acquire_valid |-> free_valid);
  assert property (@(posedge clk) disable iff (rst) store |-> acquire_valid && acquire_grant);
  assert property (@(posedge clk) disable iff (rst) !double_store);

  // Pairs. The origin asks for two confirmed cells, and its size word is the
  // link's next word, stored with no grant. A close never finds a pair
  // register set, because the queue sends the two words back to back.
  a_pair_needs_two :
  assert property (@(posedge clk) disable iff (rst)
      acquire_valid && acquire_pair |-> free_valid_pair);
  a_size_without_grant :
  assert property (@(posedge clk) disable iff (rst)
      size_store |-> !acquire_valid);
  assert property (@(posedge clk) disable iff (rst)
      !rst && size_store |=> data_we && data_cell == $past(pair_cell));
  assert property (@(posedge clk) disable iff (rst)
      head_valid && is_hit && pair_valid |-> size_store);
  a_no_close_in_pair :
  assert property (@(posedge clk) disable iff (rst) head_valid && !is_hit |-> !pair_valid);
  assert property (@(posedge clk) disable iff (rst) pair_valid |-> !truncated);
  assert property (@(posedge clk) disable iff (rst) splice_accept |-> splice_count != '0);
  assert property (@(posedge clk) disable iff (rst) !splice_error_q);

  // A read of an unwritten link word, or of another cell of the row being
  // written, is allowed only when it turns out void
  always_ff @(posedge clk) begin
    if (rst) begin
      link_read_unwritten_q <= 1'b0;
      row_clash_q <= 1'b0;
      last_accept_q <= 1'b0;
      last_void_q <= 1'b0;
    end else begin
      last_void_q <= walk_accept && walk_void;
      link_read_unwritten_q <= link_read_unwritten;
      row_clash_q <= link_re && link_we && link_raddr != link_waddr &&
          link_raddr[LinkRowW-1:0] == link_waddr[LinkRowW-1:0];
      last_accept_q <= walk_accept;
    end
  end

  always_ff @(posedge clk) begin
    last_tag_q <= walk_tag;
  end

  // Walk reads
  assert property (@(posedge clk) disable iff (rst) !walk_unheld);
  assert property (@(posedge clk) disable iff (rst) !walk_unwritten);
  assert property (@(posedge clk) disable iff (rst)
      !rst && walk_accept |-> ##2 rsp_valid && rsp_tag == $past(
      walk_tag, 2
  ));
  assert property (@(posedge clk) disable iff (rst) rsp_valid |-> $past(walk_accept, 2));

  // The next cell given a cycle after the read is the read cell's pointer,
  // and the registered answer repeats it
  assert property (@(posedge clk) disable iff (rst)
      !rst && walk_accept && !walk_void |=> link_injected_q[$past(walk_cell)] ||
      rsp_link == link_shadow_q[$past(walk_cell)]);
  assert property (@(posedge clk) disable iff (rst)
      !rst && walk_accept && !walk_void |=> ##1 rsp_next_status == ECC_UNCORRECTABLE ||
      rsp_next == link_shadow_q[$past(walk_cell, 2)]);
  assert property (@(posedge clk) disable iff (rst)
      !rst && walk_accept && !walk_void |=> ##1 link_injected_q[$past(walk_cell, 2)] ||
      rsp_next_status == ECC_CLEAN);

  // Void rule. A chase from rsp_link after the slot's offer was refused is
  // void, and so is every chase from a void read.
  a_chase_after_refused_void :
  assert property (@(posedge clk) disable iff (rst)
      !rst && walk_accept && walk_source == WALK_FROM_LINK &&
      !(last_accept_q && last_tag_q == walk_tag) |-> ##2 rsp_void);
  assert property (@(posedge clk) disable iff (rst)
      !rst && walk_accept && walk_source == WALK_FROM_SLOT |-> ##2 !rsp_void);
  assert property (@(posedge clk) disable iff (rst)
      !rst && walk_accept && walk_source == WALK_FROM_LINK && last_accept_q &&
      last_tag_q == walk_tag && last_void_q |-> ##2 rsp_void);
  a_next_source_answered :
  assert property (@(posedge clk) disable iff (rst)
      walk_accept && walk_source == WALK_FROM_NEXT |-> rsp_valid && rsp_tag == walk_tag);
  assert property (@(posedge clk) disable iff (rst)
      !rst && walk_accept && walk_source == WALK_FROM_NEXT && (rsp_void ||
      rsp_next_status == ECC_UNCORRECTABLE) |-> ##2 rsp_void);

  // A void read reaches no register, counter or answer field
  a_void_read_gated :
  assert property (@(posedge clk) disable iff (rst)
      rsp_valid && rsp_void |-> rsp_hit == '0 && rsp_next == '0 && !rsp_hit_error &&
      rsp_next_status == ECC_CLEAN && data_status == ECC_CLEAN && data_event_syndrome == '0);
  assert property (@(posedge clk) disable iff (rst)
      pointer_void |=> pointer_status == ECC_CLEAN && pointer_syndrome == '0);
  assert property (@(posedge clk) disable iff (rst)
      !rsp_valid |-> data_status == ECC_CLEAN && !rsp_hit_error);
  assert property (@(posedge clk) disable iff (rst)
      rsp_hit_error |-> rsp_valid && data_status == ECC_UNCORRECTABLE);
  assert property (@(posedge clk) disable iff (rst)
      (data_status == ECC_CLEAN) == (data_event_syndrome == '0));
  assert property (@(posedge clk) disable iff (rst)
      (pointer_status == ECC_CLEAN) == (pointer_syndrome == '0));

  // Injection: one write, then a one-cycle used pulse
  a_inject_used_pulse :
  assert property (@(posedge clk) disable iff (rst)
      inject_used |-> $past(data_inject || (link_inject != '0 && link_we)));
  assert property (@(posedge clk) disable iff (rst)
      data_inject || link_inject != '0 |-> inject_armed);
  assert property (@(posedge clk) disable iff (rst) inject_used |=> !inject_used);

  // The used flag clears only once the pending injection has dropped, so the
  // register block must drop it for a cycle before it arms the bank again.
  // Its pending bit clears two cycles after the used pulse.
  logic [2:0] used_wait_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      used_wait_q <= '0;
    end else if (inject_used) begin
      used_wait_q <= 3'd1;
    end else if (!inject_match) begin
      used_wait_q <= '0;
    end else if (used_wait_q != '0 && used_wait_q != 3'd7) begin
      used_wait_q <= used_wait_q + 1'b1;
    end
  end

  a_inject_pending_drops :
  assert property (@(posedge clk) disable iff (rst) used_wait_q < 3'd5);

  // RAM ports
  assert property (@(posedge clk) disable iff (rst) !(walk_accept && data_we));
  assert property (@(posedge clk) disable iff (rst) !(walk_accept && alloc_link_re));
  assert property (@(posedge clk) disable iff (rst) !(front_link_we && alloc_link_we));
  assert property (@(posedge clk) disable iff (rst) row_clash_q |-> pointer_void);
  assert property (@(posedge clk) disable iff (rst) link_read_unwritten_q |-> pointer_void);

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
    .acquire_pair(quota.acquire_pair[BANK]),
    .free_valid_pair(alloc.free_valid_pair),
    .size_store(size_store),
    .pair_valid(alloc.pair_valid),
    .pair_cell(alloc.pair_cell),
    .truncated(alloc.entry.flags.truncated),
    .is_hit(is_hit),
    .head_valid(head_valid),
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
    .alloc_link_we(alloc.link_we),
    .walk_void(walk_void),
    .walk_source(walk.req_source[BANK]),
    .rsp_void(walk.rsp_void[BANK]),
    .rsp_hit(walk.rsp_hit[BANK]),
    .rsp_hit_error(walk.rsp_hit_error[BANK]),
    .rsp_next_status(walk.rsp_next_status[BANK]),
    .data_status(ecc.data_status[BANK]),
    .data_event_syndrome(ecc.data_syndrome[BANK]),
    .pointer_status(ecc.pointer_status[BANK]),
    .pointer_syndrome(ecc.pointer_syndrome[BANK]),
    .pointer_void(pointer_void),
    .link_inject(link_inject),
    .data_inject(inject_data),
    .inject_used(ecc.inject_used[BANK]),
    .inject_armed(inject_match_q && !inject_used_q),
    .inject_match(inject_match_q)
);
