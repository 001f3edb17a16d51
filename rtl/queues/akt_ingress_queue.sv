// Queue of one ingress lane, a RAM FIFO whose first four entries sit in a
// head window of flops. The pair steering may take the next word of any
// window entry that has no older entry with a word for the same bank, so
// every bank still sees the lane's words in stream order. The steering
// decides a cycle ahead, so akt_queue_candidates hands it the candidates of
// next cycle's window both for the case that the offered word leaves and for
// the case that it stays. A close leaves as one marker per crossing of its
// run, and a full queue drops hits and parks closes in a pending register.
// On a clustered lane an origin word is taken only with room for its size
// word too, which follows it in the next cycle.
module akt_ingress_queue
  import akt_pkg::*;
#(
    parameter int NUM_LINKS = 16,
    parameter int RING_DEPTH = 512,
    parameter int LANE = 0,
    parameter int WINDOW_DEPTH = 4,
    localparam int SlotW = $clog2(WINDOW_DEPTH)
) (
    input logic clk,
    input logic rst,

    input logic cluster_enable,

    input xing_t enable_xing,
    input xing_t horizon,
    input xing_t collect,
    input xing_t sealed,

    input logic        lane_valid,
    input lane_entry_t lane_entry,

    output logic      [      1:0][WINDOW_DEPTH-1:0] next_candidate,
    output logic      [      1:0][WINDOW_DEPTH-1:0] next_msb,
    input  logic      [SlotW-1:0]                   choice,
    output net_word_t                               word,
    input  logic                                    send,

    output logic overflow_drop
);

  localparam int BankW = $clog2(NUM_LINKS);
  localparam int WindowCountW = $clog2(WINDOW_DEPTH + 1);
  localparam int AddrW = $clog2(QueueDepth);
  localparam int OccupancyW = $clog2(QueueDepth + 1);
  localparam int InfoW = $bits(close_info_t);
  localparam int CloseW = XingW + InfoW;
  // A hit carries only the low crossing bits, so at narrow crossing counts it
  // is the wider word. It keeps one spare bit at least.
  localparam int BodyW = CloseW > XingLowW + HitW ? CloseW : XingLowW + HitW + 1;

  // Queue word, a hit or a close behind one kind bit
  typedef struct packed {
    logic [BodyW-XingLowW-HitW-1:0] reserved;
    xing_low_t xing;
    hit_word_t data;
  } queued_hit_t;

  // A close keeps the crossing after its run, which becomes the window's
  // tail when it loads, so no increment sits on the load path
  typedef struct packed {
    xing_t stop;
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

  // Whether a + b is zero, read without a carry chain: every bit of a ^ b
  // must equal the carry that a | b brings from the bit below
  function automatic logic sum_zero(input xing_t a, input xing_t b);
    xing_t carries;
    carries = {a[XingW-2:0] | b[XingW-2:0], 1'b0};
    return (a ^ b) == carries;
  endfunction

  // Send tests of the crossings c, c + 1 and c + 2 against the frontiers.
  // A crossing before the collector or the sealed frontier never waits in a
  // queue, so the later crossings pass with the distances one and two short.
  // No test forms a full 32-bit difference. A test of c - g < RING_DEPTH
  // subtracts only the low RingW bits, and the upper bits of c - g are zero
  // when those of c equal those of g, or after a borrow when those of c + ~g
  // sum to zero. The sign of c - h comes from a compare of the 31 bits below
  // the sign bits, done in two halves.
  localparam int HalfW = XingW / 2;
  localparam int RingW = $clog2(RING_DEPTH);
  localparam int SealW = $clog2(SealSpan);
  localparam xing_t RingUpper = ~xing_t'(0) << RingW;
  localparam xing_t SealUpper = ~xing_t'(0) << SealW;

  function automatic logic [2:0] send_tests(input xing_t crossing, input xing_t h, input xing_t g,
                                            input xing_t s);
    logic [RingW:0] held;
    logic [SealW:0] unsealed;
    logic held_near;
    logic unsealed_near;
    logic lower;
    logic under;
    logic at;
    logic under_by_one;

    held = {1'b0, crossing[RingW-1:0]} - {1'b0, g[RingW-1:0]};
    if (held[RingW]) begin
      held_near = sum_zero(crossing & RingUpper, ~g & RingUpper);
    end else begin
      held_near = crossing[XingW-1:RingW] == g[XingW-1:RingW];
    end
    unsealed = {1'b0, crossing[SealW-1:0]} - {1'b0, s[SealW-1:0]};
    if (unsealed[SealW]) begin
      unsealed_near = sum_zero(crossing & SealUpper, ~s & SealUpper);
    end else begin
      unsealed_near = crossing[XingW-1:SealW] == s[XingW-1:SealW];
    end

    lower = crossing[XingW-2:HalfW] < h[XingW-2:HalfW] ||
        (crossing[XingW-2:HalfW] == h[XingW-2:HalfW] && crossing[HalfW-1:0] < h[HalfW-1:0]);
    under = (crossing[XingW-1] != h[XingW-1]) ^ lower;
    at = crossing == h;
    under_by_one = sum_zero(h, ~crossing);

    send_tests[0] = (under || at) && held_near && int'(held[RingW-1:0]) < RING_DEPTH &&
        unsealed_near && int'(unsealed[SealW-1:0]) < SealSpan;
    send_tests[1] = under && held_near && int'(held[RingW-1:0]) < RING_DEPTH - 1 &&
        unsealed_near && int'(unsealed[SealW-1:0]) < SealSpan - 1;
    send_tests[2] = under && !under_by_one && held_near &&
        int'(held[RingW-1:0]) < RING_DEPTH - 2 && unsealed_near &&
        int'(unsealed[SealW-1:0]) < SealSpan - 2;
  endfunction

  // Frontiers, registered in every lane beside its compares. Synthesis must
  // keep the sixteen equal copies apart, or it joins them into one register
  // whose fan-out spans every lane. The copies are a cycle old, which only
  // holds a word back, because the frontiers only move forward.
  (* keep *)xing_t horizon_q;
  (* keep *)xing_t collect_q;
  (* keep *)xing_t sealed_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      horizon_q <= enable_xing;
      collect_q <= enable_xing;
      sealed_q  <= enable_xing;
    end else begin
      horizon_q <= horizon;
      collect_q <= collect;
      sealed_q  <= sealed;
    end
  end

  // Input register. The origin flag is worked out from the lane, so that
  // the code compare stays out of the admission. The word after an origin
  // word is its size word, whatever its code.
  logic in_valid;
  lane_entry_t in_entry;
  xing_t in_stop;
  logic in_origin;
  logic lane_code;
  logic lane_origin;

  assign lane_code = cluster_origin(lane_entry.data[ClusterCodeW-1:0]);
  assign lane_origin = cluster_enable && lane_valid && lane_entry.kind == LANE_HIT && lane_code &&
      !in_origin;

  always_ff @(posedge clk) begin
    if (rst) begin
      in_valid  <= 1'b0;
      in_origin <= 1'b0;
    end else begin
      in_valid  <= lane_valid;
      in_origin <= lane_origin;
    end
  end

  always_ff @(posedge clk) begin
    in_entry <= lane_entry;
    in_stop  <= lane_entry.xing + 1'b1;
  end

  // Admission. The full flag and the pending write are registered, because
  // they select the wide write and load data. A compare of the occupancy
  // would otherwise sit in front of that fan-out.
  logic [OccupancyW-1:0] occupancy;
  logic full;
  logic almost_full;
  logic full_kept;
  logic full_next;
  logic room_two;
  logic room_two_kept;
  logic room_two_next;
  logic hit_room;
  logic in_hit;
  logic in_close;
  logic hit_accept;
  logic close_write;
  logic pending_valid;
  logic pending_valid_next;
  queued_close_t pending_close;
  logic pending_write;
  logic pending_write_next;
  logic [DropW-1:0] open_dropped;
  logic open_truncated;
  logic open_truncated_next;
  close_info_t in_info;
  close_info_t closing_info;
  queued_hit_t incoming_hit;
  queued_close_t incoming_close;
  queued_close_t merged_close;
  logic write_valid;
  queued_entry_t write_entry;
  logic pop;

  // Copy of the pending write for the write data select alone
  (* keep *) logic write_pick_pending;

  assign in_hit = in_valid && in_entry.kind == LANE_HIT;
  assign in_close = in_valid && in_entry.kind == LANE_CLOSE;
  assign hit_room = in_origin ? room_two : !full;
  assign hit_accept = in_hit && hit_room && !pending_valid && !open_truncated;
  assign close_write = in_close && !full && !pending_valid;
  assign write_valid = pending_write || hit_accept || close_write;

  assign incoming_hit = '{reserved: '0, xing: in_entry.xing[XingLowW-1:0], data: in_entry.data};

  // Fold the overflow drops of the open list into its close
  assign in_info = in_entry.data[InfoW-1:0];

  always_comb begin
    closing_info = in_info;
    closing_info.dropped = add_dropped(in_info.dropped, open_dropped);
    closing_info.flags.truncated = in_info.flags.truncated || open_truncated;
    incoming_close = '{stop: in_stop, info: closing_info};
  end

  always_comb begin
    merged_close = incoming_close;
    merged_close.info.run_flagged = 1'b1;
    merged_close.info.flags = pending_close.info.flags | closing_info.flags;
    merged_close.info.flags.lost = 1'b1;
    merged_close.info.masked = pending_close.info.masked || closing_info.masked;
    merged_close.info.dropped = add_dropped(pending_close.info.dropped, closing_info.dropped);
  end

  always_comb begin
    if (write_pick_pending) begin
      write_entry = '{kind: LANE_CLOSE, body: BodyW'(pending_close)};
    end else if (in_hit) begin
      write_entry = '{kind: LANE_HIT, body: incoming_hit};
    end else begin
      write_entry = '{kind: LANE_CLOSE, body: BodyW'(incoming_close)};
    end
  end

  // Full flag and pending write of the next cycle. Only a pop frees a word,
  // so the send comes in last.
  assign almost_full = occupancy == OccupancyW'(QueueDepth - 1);
  assign full_kept = full || (write_valid && almost_full);
  assign full_next = full_kept && !pop;
  assign room_two_kept = room_two && !(write_valid && occupancy == OccupancyW'(QueueDepth - 2));
  assign room_two_next = pop ? !full_kept : room_two_kept;
  assign pending_valid_next = (in_close && (pending_valid || full)) ||
      (pending_valid && !pending_write);
  assign pending_write_next = pending_valid_next && !full_next;

  always_ff @(posedge clk) begin
    if (rst) begin
      full <= 1'b0;
      room_two <= 1'b1;
      pending_valid <= 1'b0;
      pending_write <= 1'b0;
      write_pick_pending <= 1'b0;
    end else begin
      full <= full_next;
      room_two <= room_two_next;
      pending_valid <= pending_valid_next;
      pending_write <= pending_write_next;
      write_pick_pending <= pending_write_next;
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

  // Open list
  always_comb begin
    open_truncated_next = open_truncated;
    if (in_close) begin
      open_truncated_next = 1'b0;
    end else if (in_hit && !hit_accept) begin
      open_truncated_next = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || in_close) begin
      open_dropped <= '0;
    end else if (in_hit && !hit_accept) begin
      open_dropped <= add_dropped(open_dropped, DropW'(1));
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      open_truncated <= 1'b0;
      overflow_drop  <= 1'b0;
    end else begin
      open_truncated <= open_truncated_next;
      overflow_drop  <= in_hit && !hit_accept;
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

  // Straight into the window only while nothing is queued behind it
  assign direct = write_valid && ram_count == '0 && !read_pending &&
      window_count < WindowCountW'(WINDOW_DEPTH);
  assign ram_we = write_valid && !direct;
  assign ram_re = ram_count != '0 &&
      (window_count + WindowCountW'(read_pending)) < WindowCountW'(WINDOW_DEPTH);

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

  // Head window. An entry carries the crossing and bank of its next word, the
  // crossings its run still spans past that one, and whether that crossing
  // passed the send tests. A hit has a span of zero. Beside the window we
  // keep whether the crossing after the next one passed too, so a run can
  // step one marker a cycle.
  typedef struct packed {
    lane_kind_e kind;
    xing_t first;
    xing_t span;
    logic [BankW-1:0] bank;
    logic [BankW-1:0] reach;
    logic cleared;
    hit_word_t data;
  } head_entry_t;

  // Banks a span covers past the first one, all of them from NUM_LINKS - 1
  // on. This one takes the span as a + b and sums only its low BankW bits.
  // The upper bits of the sum are zero when those of a ^ b are all ones
  // after a carry, and when those of a + b sum to zero otherwise.
  localparam xing_t BankUpper = ~xing_t'(0) << BankW;

  function automatic logic [BankW-1:0] reach_of_sum(input xing_t a, input xing_t b);
    logic [BankW:0] low;
    logic upper_zero;
    low = {1'b0, a[BankW-1:0]} + {1'b0, b[BankW-1:0]};
    if (low[BankW]) begin
      upper_zero = &((a ^ b) | ~BankUpper);
    end else begin
      upper_zero = sum_zero(a & BankUpper, b & BankUpper);
    end
    return upper_zero ? low[BankW-1:0] : BankW'(NUM_LINKS - 1);
  endfunction

  // Reach after one step, the reach of span - 1 for a span of one or more
  function automatic logic [BankW-1:0] step_reach_of(input xing_t span);
    return (|span[XingW-1:BankW]) ? BankW'(NUM_LINKS - 1) : span[BankW-1:0] - 1'b1;
  endfunction

  head_entry_t [WINDOW_DEPTH-1:0] window;
  head_entry_t [WINDOW_DEPTH-1:0] window_next;
  head_entry_t [WINDOW_DEPTH-1:0] staying;
  logic [WINDOW_DEPTH-1:0] step_cleared;
  logic [WINDOW_DEPTH-1:0] step_cleared_next;
  logic [WINDOW_DEPTH-1:0] step_staying;
  logic [WINDOW_DEPTH-1:0] last;
  logic [WINDOW_DEPTH-1:0] last_next;
  logic [WINDOW_DEPTH-1:0] last_staying;
  logic [WINDOW_DEPTH-1:0] slot_valid;
  logic [WINDOW_DEPTH-1:0][BankW-1:0] step_reach;
  logic [WindowCountW-1:0] kept;
  logic load;
  logic finish;
  logic advance;

  // Each entry also keeps whether its next word is its last (reach zero) in
  // a flag of its own, so the send decodes no reach before its fan-out into
  // the window select
  assign finish = last[choice];
  assign pop = send && finish;
  assign advance = send && !finish;
  assign kept = window_count - WindowCountW'(pop);
  assign load = read_pending || direct;

  // Entry entering the window. The queue keeps only the low bits of a hit's
  // crossing, so the window counts crossings itself: every entry starts at
  // the crossing after the last close loaded before it. The span and reach
  // of each source are formed before the choice between the sources, which
  // keeps the wide read and write selects out of the subtraction. A close
  // brings the crossing after its run, so its span is stop - tail - 1.
  xing_t tail_xing;
  logic [BankW-1:0] tail_bank;
  // The tail needs no test two crossings on
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0] tail_tests;
  /* verilator lint_on UNUSEDSIGNAL */
  queued_entry_t load_entry;
  // The spare and crossing bits of a queued hit are read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  queued_hit_t load_hit;
  /* verilator lint_on UNUSEDSIGNAL */
  queued_close_t load_close;
  xing_t read_stop;
  // Kept, so that synthesis does not share one subtractor among the sources
  // and put the wide source select back in front of its carry chain
  (* keep *) xing_t [2:0] source_span;
  xing_t [2:0] source_stop;
  logic [2:0][HalfW:0] span_lower;
  (* keep *) logic [2:0][HalfW-1:0] span_upper;
  (* keep *) logic [2:0][HalfW-1:0] span_upper_carried;
  logic [2:0][BankW-1:0] source_reach;
  xing_t load_span;
  logic [BankW-1:0] load_reach;
  head_entry_t loaded;
  logic tail_moves;

  // Copies of the source selects for the load data alone
  (* keep *) logic load_pick_ram;
  (* keep *) logic span_pick_ram;
  (* keep *) logic span_pick_pending;

  always_ff @(posedge clk) begin
    if (rst) begin
      load_pick_ram <= 1'b0;
      span_pick_ram <= 1'b0;
      span_pick_pending <= 1'b0;
    end else begin
      load_pick_ram <= ram_re;
      span_pick_ram <= ram_re;
      span_pick_pending <= pending_write_next;
    end
  end

  assign load_entry = load_pick_ram ? ram_rdata : write_entry;
  assign load_hit = load_entry.body;
  assign load_close = load_entry.body[CloseW-1:0];
  assign read_stop = ram_rdata.body[InfoW+:XingW];
  assign source_stop[0] = read_stop;
  assign source_stop[1] = pending_close.stop;
  assign source_stop[2] = in_stop;

  // The span stop + ~tail is summed in two halves, with the upper half kept
  // for both carries of the lower one, so that synthesis cannot chain the
  // halves into one ripple over 32 bits
  for (genvar source = 0; source < 3; source++) begin : g_source
    assign span_lower[source] = {1'b0, source_stop[source][HalfW-1:0]} +
        {1'b0, ~tail_xing[HalfW-1:0]};
    assign span_upper[source] = source_stop[source][XingW-1:HalfW] + ~tail_xing[XingW-1:HalfW];
    assign span_upper_carried[source] = source_stop[source][XingW-1:HalfW] -
        tail_xing[XingW-1:HalfW];
    assign source_span[source] = {
      span_lower[source][HalfW] ? span_upper_carried[source] : span_upper[source],
      span_lower[source][HalfW-1:0]
    };
    assign source_reach[source] = reach_of_sum(source_stop[source], ~tail_xing);
  end

  always_comb begin
    if (span_pick_ram) begin
      load_span  = source_span[0];
      load_reach = source_reach[0];
    end else if (span_pick_pending) begin
      load_span  = source_span[1];
      load_reach = source_reach[1];
    end else begin
      load_span  = source_span[2];
      load_reach = source_reach[2];
    end
  end

  assign tail_tests = send_tests(tail_xing, horizon_q, collect_q, sealed_q);
  assign tail_moves = load && load_entry.kind == LANE_CLOSE;

  always_comb begin
    loaded.kind = load_entry.kind;
    loaded.first = tail_xing;
    loaded.bank = tail_bank;
    loaded.cleared = tail_tests[0];
    if (load_entry.kind == LANE_CLOSE) begin
      loaded.span  = load_span;
      loaded.reach = load_reach;
      loaded.data  = HitW'(load_close.info);
    end else begin
      loaded.span  = '0;
      loaded.reach = '0;
      loaded.data  = load_hit.data;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      tail_xing <= enable_xing;
      tail_bank <= enable_xing[BankW-1:0] + BankW'(LANE);
    end else if (tail_moves) begin
      tail_xing <= load_close.stop;
      tail_bank <= load_close.stop[BankW-1:0] + BankW'(LANE);
    end
  end

  // Entries staying in the window. A run that sent a marker steps to its next
  // crossing, and only its first marker carries the dropped count. The send
  // tests are registered for the crossing each entry shows in the next cycle
  // and the one after it, so no compare sits in the send path. A test once
  // passed stays passed, because the frontiers only move forward.
  for (genvar slot = 0; slot < WINDOW_DEPTH; slot++) begin : g_slot
    logic [2:0] tests;
    close_info_t step_info;
    head_entry_t stepped;
    // Kept, so that synthesis does not fold the step select into the carry
    // input of the increment and decrement
    (* keep *) xing_t step_first;
    (* keep *) xing_t step_span;

    assign step_first = window[slot].first + 1'b1;
    assign step_span = window[slot].span - 1'b1;

    assign slot_valid[slot] = WindowCountW'(slot) < window_count;
    assign step_reach[slot] = step_reach_of(window[slot].span);
    assign tests = send_tests(window[slot].first, horizon_q, collect_q, sealed_q);

    always_comb begin
      step_info = window[slot].data[InfoW-1:0];
      step_info.dropped = '0;
      step_info.masked = 1'b0;
      if (!step_info.run_flagged) begin
        step_info.flags = '0;
      end
      stepped = window[slot];
      stepped.first = step_first;
      stepped.span = step_span;
      stepped.bank = window[slot].bank + 1'b1;
      stepped.reach = step_reach[slot];
      stepped.cleared = step_cleared[slot] || tests[1];
      stepped.data = HitW'(step_info);
    end

    always_comb begin
      staying[slot] = window[slot];
      staying[slot].cleared = window[slot].cleared || tests[0];
      step_staying[slot] = step_cleared[slot] || tests[1];
      last_staying[slot] = last[slot];
      if (advance && choice == SlotW'(slot)) begin
        staying[slot] = stepped;
        step_staying[slot] = tests[2];
        last_staying[slot] = stepped.reach == '0;
      end
    end
  end

  // The sent entry leaves once its last word is out, and the younger ones
  // close the gap
  always_comb begin
    window_next = staying;
    step_cleared_next = step_staying;
    last_next = last_staying;
    if (pop) begin
      for (int slot = 0; slot < WINDOW_DEPTH - 1; slot++) begin
        if (SlotW'(slot) >= choice) begin
          window_next[slot] = staying[slot+1];
          step_cleared_next[slot] = step_staying[slot+1];
          last_next[slot] = last_staying[slot+1];
        end
      end
    end
    if (load) begin
      window_next[kept[SlotW-1:0]] = loaded;
      step_cleared_next[kept[SlotW-1:0]] = tail_tests[1];
      last_next[kept[SlotW-1:0]] = loaded.reach == '0;
    end
  end

  always_ff @(posedge clk) begin
    window <= window_next;
    step_cleared <= step_cleared_next;
    last <= last_next;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      window_count <= '0;
    end else begin
      window_count <= kept + WindowCountW'(load);
    end
  end

  // Load of the next cycle for the steering view, from the terms of the
  // load itself. The send only decides whether a pop makes room in a full
  // queue or window, so it comes in last.
  logic view_load_next;
  logic ram_empty_next;
  logic lane_write_next;
  logic room_kept;
  logic room_popped;

  assign ram_empty_next = ram_count + OccupancyW'(ram_we) - OccupancyW'(ram_re) == '0;
  assign lane_write_next = pending_valid_next || (lane_valid && (lane_entry.kind == LANE_CLOSE ||
      (!open_truncated_next && (!lane_origin || room_two_next))));
  assign room_kept = window_count + WindowCountW'(load) < WindowCountW'(WINDOW_DEPTH);
  assign room_popped = window_count + WindowCountW'(load) <= WindowCountW'(WINDOW_DEPTH);
  assign view_load_next = ram_re || (ram_empty_next && lane_write_next &&
      (pop ? room_popped : !full_kept && room_kept));

  // Steering view
  logic [WINDOW_DEPTH-1:0] slot_cleared;
  logic [WINDOW_DEPTH-1:0][BankW-1:0] slot_bank;
  logic [WINDOW_DEPTH-1:0][BankW-1:0] slot_reach;

  always_comb begin
    for (int slot = 0; slot < WINDOW_DEPTH; slot++) begin
      slot_cleared[slot] = window[slot].cleared;
      slot_bank[slot] = window[slot].bank;
      slot_reach[slot] = window[slot].reach;
    end
  end

  akt_queue_candidates #(
      .NUM_LINKS(NUM_LINKS),
      .WINDOW_DEPTH(WINDOW_DEPTH)
  ) u_candidates (
      .clk(clk),
      .rst(rst),
      .window_count(window_count),
      .slot_valid(slot_valid),
      .slot_cleared(slot_cleared),
      .slot_bank(slot_bank),
      .slot_reach(slot_reach),
      .step_cleared(step_cleared),
      .step_reach(step_reach),
      .last_next(last_next),
      .view_load_next(view_load_next),
      .tail_cleared(tail_tests[0]),
      .tail_moves(tail_moves),
      .tail_bank(tail_bank),
      .choice(choice),
      .next_candidate(next_candidate),
      .next_msb(next_msb)
  );

  // Network word
  logic chosen_close;
  // A run applies its flag when it steps, so the marker never reads it
  /* verilator lint_off UNUSEDSIGNAL */
  close_info_t chosen_info;
  /* verilator lint_on UNUSEDSIGNAL */
  marker_t marker;

  assign chosen_close = window[choice].kind == LANE_CLOSE;
  assign chosen_info  = window[choice].data[InfoW-1:0];

  always_comb begin
    marker = '0;
    marker.dropped = chosen_info.dropped;
    marker.flags = chosen_info.flags;
    marker.masked = chosen_info.masked;
  end

  always_comb begin
    word = '0;
    word.bank = link_idx_t'(window[choice].bank);
    word.link = link_idx_t'(LANE);
    word.kind = chosen_close ? NET_MARKER : NET_HIT;
    word.xing = window[choice].first[XingLowW-1:0];
    word.data = chosen_close ? marker : window[choice].data;
  end

endmodule
