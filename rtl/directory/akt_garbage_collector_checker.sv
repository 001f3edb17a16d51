// Assertions for akt_garbage_collector
module akt_garbage_collector_checker
  import akt_pkg::*;
#(
    parameter int NUM_BANKS  = 16,
    parameter int RING_DEPTH = 512
) (
    input logic clk,
    input logic rst,
    input logic strobe,
    input xing_t now,
    input xing_t enable_xing,
    input xing_t sealed,
    input xing_t collect,
    input collect_lag_t lag,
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

  // NOW a cycle back less g, counted here on twice the crossing width so that
  // no run can wrap it. The collector's own lag must follow it up to
  // CollectLagMax and stay there once it has got that far.
  localparam int WideW = 2 * XingW;

  logic signed [WideW-1:0] wide_lag;
  logic lag_reached;
  logic lag_full;

  assign lag_full = lag_reached || wide_lag >= $signed(WideW'(CollectLagMax));

  always_ff @(posedge clk) begin
    if (rst) begin
      wide_lag <= WideW'($signed(now - enable_xing));
      lag_reached <= 1'b0;
    end else begin
      wide_lag <= wide_lag + WideW'(strobe) - WideW'(commit);
      lag_reached <= lag_full;
    end
  end

  a_lag :
  assert property (@(posedge clk) disable iff (rst) lag == (lag_full ? CollectLagMax : collect_lag_t'(wide_lag)));

  // g moves forward only, one crossing at a time, and stays within a ring
  // behind S and the retention age behind NOW
  a_collect_monotonic :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> collect - $past(
      collect
  ) <= XingW'(1));

  a_collect_sealed :
  assert property (@(posedge clk) disable iff (rst) sealed - collect <= XingW'(RING_DEPTH));

  a_commit_sealed :
  assert property (@(posedge clk) disable iff (rst) commit |-> sealed != collect);

  a_commit_retention :
  assert property (@(posedge clk) disable iff (rst) commit |-> lag_full || wide_lag >= $signed(
      WideW'(retention)
  ));

  // Entries read ahead belong to g and the crossing after it
  a_rsp_order :
  assert property (@(posedge clk) disable iff (rst)
      rsp_valid |-> rsp_xing == collect + ahead_count);

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    a_rsp_tag :
    assert property (@(posedge clk) disable iff (rst) rsp_valid |-> rsp_entry[bank].tag == dir_tag(
        xing_low_t'(rsp_xing), SlotW
    ));

    a_splice_stable :
    assert property (@(posedge clk) disable iff (rst)
        !rst && splice_valid[bank] && !splice_ready[bank] |=> splice_valid[bank] && $stable(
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

  // Admission against the commit of the same cycle. An admitted window ends
  // within a ring of g, so a first crossing a ring or more ahead is one that
  // g has passed.
  a_admit :
  assert property (@(posedge clk) disable iff (rst) admit_valid |-> admit_expired == (
      admit_first - collect >= XingW'(RING_DEPTH) || (admit_first == collect && commit)));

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
    .strobe(xing.strobe),
    .now(xing.now),
    .enable_xing(cfg.enable_xing),
    .sealed(xing.sealed),
    .collect(collect),
    .lag(lag),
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
