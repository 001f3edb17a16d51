// Assertions for akt_garbage_collector
module akt_garbage_collector_checker
  import akt_pkg::*;
#(
    parameter int NUM_BANKS  = 16,
    parameter int RING_DEPTH = 512
) (
    input logic clk,
    input logic rst,
    input xing_t now,
    input xing_t sealed,
    input xing_t collect,
    input logic [LatencyW-1:0] latency,
    input logic [WindowW-1:0] window,
    input logic [MarginW-1:0] late_margin,
    input logic commit,
    input xing_t ahead_count,
    input logic rsp_valid,
    input xing_t rsp_xing,
    input dir_entry_t [NUM_BANKS-1:0] rsp_entry,
    input logic [NUM_BANKS-1:0] splice_valid,
    input logic [NUM_BANKS-1:0] splice_ready,
    input cell_t [NUM_BANKS-1:0] splice_head,
    input cell_t [NUM_BANKS-1:0] splice_tail,
    input logic [NUM_BANKS-1:0][ListCountW-1:0] splice_count,
    input logic admit_valid,
    input xing_t admit_first,
    input logic admit_expired
);

  localparam int SlotW = $clog2(RING_DEPTH);

  xing_t retention;

  assign retention = XingW'(latency) + XingW'(window) + XingW'(late_margin);

  // g moves forward only, behind S and the retention age
  a_collect_monotonic :
  assert property (@(posedge clk) disable iff (rst) $signed(collect - $past(collect)) >= 0);

  a_collect_sealed :
  assert property (@(posedge clk) disable iff (rst) $signed(collect - sealed) <= 0);

  a_commit_sealed :
  assert property (@(posedge clk) disable iff (rst) commit |-> $signed(collect - sealed) < 0);

  a_commit_retention :
  assert property (@(posedge clk) disable iff (rst) commit |-> $signed(
      now - retention - collect
  ) >= 0);

  // Entries read ahead belong to g and the crossing after it
  a_rsp_order :
  assert property (@(posedge clk) disable iff (rst)
      rsp_valid |-> rsp_xing == collect + ahead_count);

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    a_rsp_tag :
    assert property (@(posedge clk) disable iff (rst)
        rsp_valid |-> rsp_entry[bank].tag == dir_tag(xing_low_t'(rsp_xing), SlotW));

    a_splice_stable :
    assert property (@(posedge clk) disable iff (rst)
        splice_valid[bank] && !splice_ready[bank] |=> splice_valid[bank] && $stable(
        splice_head[bank]
    ) && $stable(
        splice_tail[bank]
    ) && $stable(
        splice_count[bank]
    ));

    a_splice_not_empty :
    assert property (@(posedge clk) disable iff (rst)
        splice_valid[bank] |-> splice_count[bank] != '0);
  end

  // Admission against the commit of the same cycle
  a_admit :
  assert property (@(posedge clk) disable iff (rst) admit_valid |-> admit_expired == ($signed(
      admit_first - collect
  ) < 0 || (admit_first == collect && commit)));

  a_no_commit_after_admit :
  assert property (@(posedge clk) disable iff (rst)
      admit_valid && !admit_expired |=> !commit [* 2]);

endmodule

bind akt_garbage_collector akt_garbage_collector_checker #(
    .NUM_BANKS (NUM_BANKS),
    .RING_DEPTH(RING_DEPTH)
) u_checker (
    .clk(clk),
    .rst(rst),
    .now(xing.now),
    .sealed(xing.sealed),
    .collect(collect),
    .latency(cfg.latency),
    .window(cfg.window),
    .late_margin(cfg.late_margin),
    .commit(commit),
    .ahead_count(XingW'(ahead_count)),
    .rsp_valid(dir_rd.rsp_valid),
    .rsp_xing(dir_rd.rsp_xing),
    .rsp_entry(dir_rd.rsp_entry),
    .splice_valid(splice.valid),
    .splice_ready(splice.ready),
    .splice_head(splice.head),
    .splice_tail(splice.tail),
    .splice_count(splice.count),
    .admit_valid(pins.admit_valid),
    .admit_first(pins.admit_first),
    .admit_expired(pins.admit_expired)
);
