// Queue of one ingress lane. Lane entries are packed into a RAM FIFO whose
// first four entries sit in a head window of flops, which hides the RAM read
// latency so the lane can send a word every cycle. The head leaves in stream
// order, a hit as it is and a close as one marker per crossing of its run. A
// full queue drops hits and parks closes in a pending register.
module akt_ingress_queue
  import akt_pkg::*;
#(
    parameter int NUM_LINKS  = 16,
    parameter int RING_DEPTH = 512,
    parameter int LANE       = 0
) (
    input logic clk,
    input logic rst,

    input xing_t enable_xing,
    input xing_t horizon,
    input xing_t collect,
    input xing_t sealed,

    input logic        lane_valid,
    input lane_entry_t lane_entry,

    output logic      candidate,
    output logic      bank_msb,
    output net_word_t word,
    input  logic      send,

    output logic overflow_drop
);

  localparam int BankW = $clog2(NUM_LINKS);
  localparam int WindowDepth = 4;
  localparam int WindowCountW = $clog2(WindowDepth + 1);
  localparam int AddrW = $clog2(QueueDepth);
  localparam int OccupancyW = $clog2(QueueDepth + 1);
  localparam int InfoW = $bits(close_info_t);
  localparam int BodyW = XingW + InfoW;

  // Queue word, a hit or a close behind one kind bit
  typedef struct packed {
    logic [BodyW-XingLowW-HitW-1:0] reserved;
    xing_low_t xing;
    hit_word_t data;
  } queued_hit_t;

  typedef struct packed {
    xing_t xing;
    close_info_t info;
  } queued_close_t;

  typedef struct packed {
    lane_kind_e kind;
    logic [BodyW-1:0] body;
  } queued_entry_t;

  function automatic logic [DropW-1:0] add_dropped(input logic [DropW-1:0] a,
                                                   input logic [DropW-1:0] b);
    logic [DropW:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[DropW] ? '1 : sum[DropW-1:0];
  endfunction

  // Deskew, ring guard and seal span of one crossing
  function automatic logic may_send(input xing_t crossing, input xing_t h, input xing_t g,
                                    input xing_t s);
    xing_t ahead;
    xing_t held;
    xing_t unsealed;
    ahead = crossing - h;
    held = crossing - g;
    unsealed = crossing - s;
    return ($signed(ahead) <= 0) && (held < xing_t'(RING_DEPTH)) && (unsealed < xing_t'(SealSpan));
  endfunction

  // Input register
  logic in_valid;
  lane_entry_t in_entry;

  always_ff @(posedge clk) begin
    if (rst) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= lane_valid;
    end
  end

  always_ff @(posedge clk) begin
    in_entry <= lane_entry;
  end

  // Admission
  logic [OccupancyW-1:0] occupancy;
  logic full;
  logic in_hit;
  logic in_close;
  logic hit_accept;
  logic close_write;
  logic pending_valid;
  queued_close_t pending_close;
  logic pending_write;
  logic [DropW-1:0] open_dropped;
  logic open_truncated;
  close_info_t in_info;
  close_info_t closing_info;
  queued_hit_t incoming_hit;
  queued_close_t incoming_close;
  queued_close_t merged_close;
  logic write_valid;
  queued_entry_t write_entry;

  assign full = occupancy == OccupancyW'(QueueDepth);
  assign in_hit = in_valid && in_entry.kind == LANE_HIT;
  assign in_close = in_valid && in_entry.kind == LANE_CLOSE;
  assign pending_write = pending_valid && !full;
  assign hit_accept = in_hit && !full && !pending_valid && !open_truncated;
  assign close_write = in_close && !full && !pending_valid;
  assign write_valid = pending_write || hit_accept || close_write;

  assign incoming_hit = '{reserved: '0, xing: in_entry.xing[XingLowW-1:0], data: in_entry.data};

  // Fold the overflow drops of the open list into its close
  assign in_info = in_entry.data[InfoW-1:0];

  always_comb begin
    closing_info = in_info;
    closing_info.dropped = add_dropped(in_info.dropped, open_dropped);
    closing_info.flags.truncated = in_info.flags.truncated || open_truncated;
    incoming_close = '{xing: in_entry.xing, info: closing_info};
  end

  always_comb begin
    merged_close = incoming_close;
    merged_close.info.run_flagged = 1'b1;
    merged_close.info.flags = pending_close.info.flags | closing_info.flags;
    merged_close.info.flags.lost = 1'b1;
    merged_close.info.dropped = add_dropped(pending_close.info.dropped, closing_info.dropped);
  end

  always_comb begin
    if (pending_write) begin
      write_entry = '{kind: LANE_CLOSE, body: pending_close};
    end else if (in_hit) begin
      write_entry = '{kind: LANE_HIT, body: incoming_hit};
    end else begin
      write_entry = '{kind: LANE_CLOSE, body: incoming_close};
    end
  end

  // Pending close and open list
  always_ff @(posedge clk) begin
    if (rst) begin
      pending_valid <= 1'b0;
    end else if (in_close && (pending_valid || full)) begin
      pending_valid <= 1'b1;
    end else if (pending_write) begin
      pending_valid <= 1'b0;
    end
  end

  // A close that meets a pending close still stuck behind a full queue merges
  // into it. If the pending close leaves in this cycle, the new one takes its
  // place unmerged, because the write port is taken.
  always_ff @(posedge clk) begin
    if (in_close && pending_valid && full) begin
      pending_close <= merged_close;
    end else if (in_close && (pending_valid || full)) begin
      pending_close <= incoming_close;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || in_close) begin
      open_dropped   <= '0;
      open_truncated <= 1'b0;
    end else if (in_hit && !hit_accept) begin
      open_dropped   <= add_dropped(open_dropped, DropW'(1));
      open_truncated <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      overflow_drop <= 1'b0;
    end else begin
      overflow_drop <= in_hit && !hit_accept;
    end
  end

  // RAM FIFO
  logic [WindowCountW-1:0] window_count;
  logic [OccupancyW-1:0] ram_count;
  logic [AddrW-1:0] write_addr;
  logic [AddrW-1:0] read_addr;
  logic read_pending;
  logic direct;
  logic ram_we;
  logic ram_re;
  queued_entry_t ram_rdata;
  logic pop;

  // Straight into the window only while nothing is queued behind it
  assign direct = write_valid && ram_count == '0 && !read_pending &&
      window_count < WindowCountW'(WindowDepth);
  assign ram_we = write_valid && !direct;
  assign ram_re = ram_count != '0 &&
      (window_count + WindowCountW'(read_pending)) < WindowCountW'(WindowDepth);

  akt_ram_1r1w #(
      .DEPTH(QueueDepth),
      .WIDTH($bits(queued_entry_t))
  ) u_ram (
      .clk  (clk),
      .re   (ram_re),
      .raddr(read_addr),
      .rdata(ram_rdata),
      .we   (ram_we),
      .waddr(write_addr),
      .wdata(write_entry),
      .wmask('1)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      write_addr <= '0;
      read_addr <= '0;
      ram_count <= '0;
      read_pending <= 1'b0;
      occupancy <= '0;
    end else begin
      write_addr <= write_addr + AddrW'(ram_we);
      read_addr <= read_addr + AddrW'(ram_re);
      ram_count <= ram_count + OccupancyW'(ram_we) - OccupancyW'(ram_re);
      read_pending <= ram_re;
      occupancy <= occupancy + OccupancyW'(write_valid) - OccupancyW'(pop);
    end
  end

  // Head window
  queued_entry_t [WindowDepth-1:0] window;
  queued_entry_t [WindowDepth-1:0] window_next;
  logic [WindowCountW-1:0] kept;
  logic load;

  assign kept = window_count - WindowCountW'(pop);
  assign load = read_pending || direct;

  always_comb begin
    window_next = window;
    if (pop) begin
      for (int slot = 0; slot < WindowDepth - 1; slot++) begin
        window_next[slot] = window[slot+1];
      end
    end
    if (load) begin
      window_next[kept[WindowCountW-2:0]] = read_pending ? ram_rdata : write_entry;
    end
  end

  always_ff @(posedge clk) begin
    window <= window_next;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      window_count <= '0;
    end else begin
      window_count <= kept + WindowCountW'(load);
    end
  end

  // Send crossing
  xing_t send_xing;
  logic [BankW-1:0] send_bank;
  logic run_started;
  logic eligible;
  logic head_valid;
  logic head_is_close;
  // The spare bit of a queued hit is never read
  /* verilator lint_off UNUSEDSIGNAL */
  queued_hit_t head_hit;
  /* verilator lint_on UNUSEDSIGNAL */
  queued_close_t head_close;
  logic last_marker;
  logic marker_sent;
  marker_t marker;

  assign head_valid = window_count != '0;
  assign head_is_close = window[0].kind == LANE_CLOSE;
  assign head_hit = window[0].body;
  assign head_close = window[0].body;
  assign last_marker = send_xing == head_close.xing;
  assign marker_sent = send && head_is_close;
  assign pop = send && (!head_is_close || last_marker);

  always_ff @(posedge clk) begin
    if (rst) begin
      send_xing   <= enable_xing;
      send_bank   <= enable_xing[BankW-1:0] + BankW'(LANE);
      run_started <= 1'b0;
    end else if (marker_sent) begin
      send_xing   <= send_xing + 1'b1;
      send_bank   <= send_bank + 1'b1;
      run_started <= !last_marker;
    end
  end

  // The send tests are registered for the crossing of the next cycle, so a
  // run can expand one marker a cycle without a compare in the send path.
  // The frontiers only move forward, so testing against last cycle's values
  // can only hold a word back.
  always_ff @(posedge clk) begin
    if (rst) begin
      eligible <= 1'b0;
    end else if (marker_sent) begin
      eligible <= may_send(send_xing + 1'b1, horizon, collect, sealed);
    end else begin
      eligible <= may_send(send_xing, horizon, collect, sealed);
    end
  end

  // Network word
  always_comb begin
    marker = '0;
    marker.dropped = run_started ? '0 : head_close.info.dropped;
    marker.flags = (!run_started || head_close.info.run_flagged) ? head_close.info.flags : '0;
  end

  // Only the head is offered. A word behind it is a hit of the same crossing,
  // bound for the same bank, or a word of a later crossing, which must not
  // pass the marker of the head's crossing.
  assign candidate = head_valid && eligible;
  assign bank_msb  = send_bank[BankW-1];

  always_comb begin
    word = '0;
    word.bank = link_idx_t'(send_bank);
    word.link = link_idx_t'(LANE);
    word.kind = head_is_close ? NET_MARKER : NET_HIT;
    word.xing = head_is_close ? send_xing[XingLowW-1:0] : head_hit.xing;
    word.data = head_is_close ? marker : head_hit.data;
  end

endmodule
