// Assertions for akt_crossing_directory
module akt_crossing_directory_checker
  import akt_pkg::*;
#(
    parameter int NUM_BANKS  = 16,
    parameter int RING_DEPTH = 512
) (
    input logic clk,
    input logic rst,
    input xing_t sealed,
    input xing_t collect,
    input xing_t [NUM_BANKS-1:0] frontier,
    input logic [NUM_BANKS-1:0][SealSpan-1:0] closed,
    input logic [NUM_BANKS-1:0] write_valid,
    input xing_low_t [NUM_BANKS-1:0] write_xing,
    input logic read_en,
    input xing_t read_xing,
    input logic match_req_valid,
    input logic match_req_ready,
    input xing_t match_req_xing,
    input logic match_rsp_valid,
    input logic collect_req_valid,
    input logic collect_req_ready,
    input xing_t collect_req_xing,
    input logic collect_rsp_valid,
    input xing_t rsp_xing,
    input logic inc_valid,
    input slot_t inc_slot,
    input logic dec_valid,
    input slot_t dec_slot,
    input logic [TrigCountW-1:0] pin_count[RING_DEPTH]
);

  localparam int SlotW = $clog2(RING_DEPTH);
  localparam int LeadW = $clog2(SealSpan) + 2;

  // The sealed frontier never moves back, and never passes a bank frontier
  a_sealed_monotonic :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> sealed - $past(
      sealed
  ) < XingW'(1 << LeadW));

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    xing_low_t close_offset;

    assign close_offset = write_xing[bank] - frontier[bank][XingLowW-1:0];

    a_frontier_ahead :
    assert property (@(posedge clk) disable iff (rst) frontier[bank] - sealed < XingW'(1 << LeadW));

    // A close lands inside the record of its bank, once
    a_close_in_span :
    assert property (@(posedge clk) disable iff (rst)
        write_valid[bank] |-> close_offset < XingLowW'(SealSpan));

    a_close_once :
    assert property (@(posedge clk) disable iff (rst)
        write_valid[bank] && close_offset < XingLowW'(SealSpan) |-> !closed[bank][close_offset[$clog2(
        SealSpan
    )-1:0]]);

    // A write never meets a read of the same slot, whose data would be lost
    a_no_read_write_clash :
    assert property (@(posedge clk) disable iff (rst)
        write_valid[bank] && read_en |-> write_xing[bank][SlotW-1:0] != read_xing[SlotW-1:0]);
  end

  // Reads name sealed crossings only, from g on
  a_read_sealed :
  assert property (@(posedge clk) disable iff (rst) read_en |-> read_xing - collect < sealed - collect);

  // Fixed read latency, matcher first
  a_match_rsp :
  assert property (@(posedge clk) disable iff (rst)
      !rst && match_req_valid && match_req_ready |-> ##2 match_rsp_valid && rsp_xing == $past(
      match_req_xing, 2
  ));

  a_collect_rsp :
  assert property (@(posedge clk) disable iff (rst)
      !rst && collect_req_valid && collect_req_ready |-> ##2 collect_rsp_valid && rsp_xing == $past(
      collect_req_xing, 2
  ));

  a_match_first :
  assert property (@(posedge clk) disable iff (rst)
      match_req_valid |-> match_req_ready && !collect_req_ready);

  // Pin counts
  a_pin_no_overflow :
  assert property (@(posedge clk) disable iff (rst)
      inc_valid && !(dec_valid && dec_slot == inc_slot) |-> pin_count[inc_slot[SlotW-1:0]] != '1);

  a_pin_no_underflow :
  assert property (@(posedge clk) disable iff (rst)
      dec_valid && !(inc_valid && inc_slot == dec_slot) |-> pin_count[dec_slot[SlotW-1:0]] != '0);

  // The collector never passes a pinned crossing. A pin of that slot in the
  // commit cycle or the two after it would be a pin of the freed crossing, as
  // the next lap of the slot cannot be admitted before the third cycle.
  xing_t last_collect;
  logic last_pinned;
  logic [SlotW-1:0] freed_slot;
  logic freed_recent;
  logic advance;

  assign advance = collect != last_collect;

  always_ff @(posedge clk) begin
    last_collect <= collect;
    last_pinned <= pin_count[collect[SlotW-1:0]] != '0 ||
        (inc_valid && inc_slot[SlotW-1:0] == collect[SlotW-1:0]);
    freed_slot <= last_collect[SlotW-1:0];
    freed_recent <= !rst && advance;
  end

  a_collect_steps :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> collect == last_collect || collect == last_collect + 1'b1);

  a_collect_unpinned :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) && advance |-> !last_pinned);

  a_no_pin_after_free :
  assert property (@(posedge clk) disable iff (rst)
      advance || freed_recent |-> !(inc_valid && inc_slot[SlotW-1:0] == (advance ?
      last_collect[SlotW-1:0] : freed_slot)));

  // Closes land within a ring from g, never on a crossing the collector has
  // passed
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_write
    a_write_ahead :
    assert property (@(posedge clk) disable iff (rst) write_valid[bank] |->
        write_xing[bank] - collect[XingLowW-1:0] < XingLowW'(RING_DEPTH));
  end

endmodule

bind akt_crossing_directory akt_crossing_directory_checker #(
    .NUM_BANKS (NUM_BANKS),
    .RING_DEPTH(RING_DEPTH)
) u_checker (
    .clk(clk),
    .rst(rst),
    .sealed(sealed),
    .collect(xing.collect),
    .frontier(frontier),
    .closed(closed),
    .write_valid(dir_wr.valid),
    .write_xing(dir_wr.xing),
    .read_en(read_en),
    .read_xing(read_xing),
    .match_req_valid(match_rd.req_valid),
    .match_req_ready(match_rd.req_ready),
    .match_req_xing(match_rd.req_xing),
    .match_rsp_valid(match_rd.rsp_valid),
    .collect_req_valid(collect_rd.req_valid),
    .collect_req_ready(collect_rd.req_ready),
    .collect_req_xing(collect_rd.req_xing),
    .collect_rsp_valid(collect_rd.rsp_valid),
    .rsp_xing(rsp_xing),
    .inc_valid(pins.inc_valid),
    .inc_slot(pins.inc_slot),
    .dec_valid(pins.dec_valid),
    .dec_slot(pins.dec_slot),
    .pin_count(pin_count)
);
