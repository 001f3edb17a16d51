// Crossing directory. Each bank keeps a ring of RING_DEPTH list entries,
// written by that bank's markers and read by the matcher and the collector
// through one shared read port, matcher first. Each bank also records which
// of its next SealSpan crossings have closed, and we take the sealed frontier
// as the pipelined minimum of the bank frontiers. Pin counts per ring slot
// are kept in flops.
module akt_crossing_directory
  import akt_pkg::*;
#(
    parameter int NUM_BANKS  = 16,
    parameter int RING_DEPTH = 512
) (
    input logic clk,
    input logic rst,
    akt_cfg_if.unit cfg,
    akt_xing_if.directory xing,
    akt_dir_wr_if.directory dir_wr,
    akt_dir_rd_if.directory match_rd,
    akt_dir_rd_if.directory collect_rd,
    akt_pin_if.directory pins
);

  localparam int SlotW = $clog2(RING_DEPTH);
  localparam int EntryW = $bits(dir_entry_t);
  localparam int SpanW = $clog2(SealSpan);
  localparam int LeadW = SpanW + 2;
  localparam int Nodes = 2 * NUM_BANKS - 1;

  // Read port arbitration
  logic  read_match;
  logic  read_collect;
  logic  read_en;
  xing_t read_xing;

  assign match_rd.req_ready = !rst;
  assign collect_rd.req_ready = !rst && !match_rd.req_valid;

  assign read_match = match_rd.req_valid && !rst;
  assign read_collect = collect_rd.req_valid && collect_rd.req_ready;
  assign read_en = read_match || read_collect;
  assign read_xing = read_match ? match_rd.req_xing : collect_rd.req_xing;

  logic read_valid_q;
  logic read_match_q;
  xing_t read_xing_q;
  logic rsp_match_valid;
  logic rsp_collect_valid;
  xing_t rsp_xing;
  dir_entry_t [NUM_BANKS-1:0] rsp_entry;

  always_ff @(posedge clk) begin
    if (rst) begin
      read_valid_q <= 1'b0;
      read_match_q <= 1'b0;
      rsp_match_valid <= 1'b0;
      rsp_collect_valid <= 1'b0;
    end else begin
      read_valid_q <= read_en;
      read_match_q <= read_match;
      rsp_match_valid <= read_valid_q && read_match_q;
      rsp_collect_valid <= read_valid_q && !read_match_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_en) begin
      read_xing_q <= read_xing;
    end
    if (read_valid_q) begin
      rsp_xing <= read_xing_q;
    end
  end

  assign match_rd.rsp_valid = rsp_match_valid;
  assign match_rd.rsp_xing = rsp_xing;
  assign match_rd.rsp_entry = rsp_entry;
  assign collect_rd.rsp_valid = rsp_collect_valid;
  assign collect_rd.rsp_xing = rsp_xing;
  assign collect_rd.rsp_entry = rsp_entry;

  // Sealed frontier pipeline registers
  xing_t sealed;
  logic [NUM_BANKS-1:0][LeadW-1:0] lead;
  xing_t lead_base;
  logic [LeadW-1:0] nearest;
  xing_t nearest_base;
  xing_t candidate;

  // Bank slices. Bit i of a bank's closed record is its frontier + i.
  xing_t [NUM_BANKS-1:0] frontier;
  logic [NUM_BANKS-1:0][SealSpan-1:0] closed;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic write_en;
    logic [EntryW-1:0] ram_rdata;

    assign write_en = dir_wr.valid[bank] && !rst;

    akt_ram_1r1w #(
        .DEPTH(RING_DEPTH),
        .WIDTH(EntryW)
    ) u_ram (
        .clk(clk),
        .re(read_en),
        .raddr(read_xing[SlotW-1:0]),
        .rdata(ram_rdata),
        .we(write_en),
        .waddr(dir_wr.xing[bank][SlotW-1:0]),
        .wdata(dir_wr.entry[bank]),
        .wmask({EntryW{1'b1}})
    );

    always_ff @(posedge clk) begin
      if (read_valid_q) begin
        rsp_entry[bank] <= ram_rdata;
      end
    end

    // Closed crossings
    logic [SpanW-1:0] close_offset;
    logic [SealSpan-1:0] close_mark;
    logic [SealSpan-1:0] merged;

    assign close_offset = dir_wr.xing[bank][SpanW-1:0] - frontier[bank][SpanW-1:0];
    assign close_mark = write_en ? SealSpan'(1) << close_offset : '0;
    assign merged = closed[bank] | close_mark;

    // The frontier steps one crossing a cycle, which keeps up with the one
    // marker a cycle that a bank can write.
    always_ff @(posedge clk) begin
      if (rst) begin
        frontier[bank] <= cfg.enable_xing;
        closed[bank]   <= '0;
      end else if (merged[0]) begin
        frontier[bank] <= frontier[bank] + 1'b1;
        closed[bank]   <= merged >> 1;
      end else begin
        closed[bank] <= merged;
      end
    end

    // A bank frontier stays within SealSpan of the sealed frontier, so a
    // few low bits of the distance are enough.
    always_ff @(posedge clk) begin
      if (rst) begin
        lead[bank] <= '0;
      end else begin
        lead[bank] <= frontier[bank][LeadW-1:0] - sealed[LeadW-1:0];
      end
    end
  end

  // Minimum over banks, a binary tree with the leaves at the top indices
  logic [LeadW-1:0] node[Nodes];

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_leaf
    assign node[NUM_BANKS-1+bank] = lead[bank];
  end

  for (genvar index = 0; index < NUM_BANKS - 1; index++) begin : g_node
    assign node[index] = node[2*index+1] < node[2*index+2] ? node[2*index+1] : node[2*index+2];
  end

  // Sealed frontier
  always_ff @(posedge clk) begin
    if (rst) begin
      lead_base <= cfg.enable_xing;
      nearest <= '0;
      nearest_base <= cfg.enable_xing;
      candidate <= cfg.enable_xing;
      sealed <= cfg.enable_xing;
    end else begin
      lead_base <= sealed;
      nearest <= node[0];
      nearest_base <= lead_base;
      candidate <= nearest_base + XingW'(nearest);
      if ($signed(candidate - sealed) > 0) begin
        sealed <= candidate;
      end
    end
  end

  assign xing.sealed = sealed;

  // Pin counts
  logic [SlotW-1:0] inc_slot;
  logic [SlotW-1:0] dec_slot;
  logic [SlotW-1:0] query_slot;
  logic [TrigCountW-1:0] pin_count[RING_DEPTH];
  logic [RING_DEPTH-1:0] pinned;
  logic query_pinned;

  assign inc_slot   = pins.inc_slot[SlotW-1:0];
  assign dec_slot   = pins.dec_slot[SlotW-1:0];
  assign query_slot = pins.query_slot[SlotW-1:0];

  for (genvar slot = 0; slot < RING_DEPTH; slot++) begin : g_pin
    logic inc_hit;
    logic dec_hit;

    assign inc_hit = pins.inc_valid && inc_slot == SlotW'(slot);
    assign dec_hit = pins.dec_valid && dec_slot == SlotW'(slot);
    assign pinned[slot] = pin_count[slot] != '0;

    always_ff @(posedge clk) begin
      if (rst) begin
        pin_count[slot] <= '0;
      end else if (inc_hit && !dec_hit) begin
        pin_count[slot] <= pin_count[slot] + 1'b1;
      end else if (dec_hit && !inc_hit) begin
        pin_count[slot] <= pin_count[slot] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      query_pinned <= 1'b0;
    end else begin
      query_pinned <= pinned[query_slot];
    end
  end

  assign pins.query_pinned = query_pinned;

  logic unused;
  assign unused = ^{
      pins.inc_slot,
      pins.dec_slot,
      pins.query_slot,
      dir_wr.xing,
      xing.strobe,
      xing.loaded,
      xing.bcid,
      xing.orbit,
      xing.now,
      xing.horizon,
      xing.collect
  };

endmodule
