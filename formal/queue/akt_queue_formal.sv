// Proof harness of one ingress lane queue
module akt_queue_formal
  import akt_pkg::*;
#(
    parameter int NUM_LINKS = 4,
    parameter int LANE = 1,
    parameter int WINDOW_DEPTH = 4,
    // Group of properties to prove, each assuming that all of them held in
    // the cycle before: 0 sent words, 1 window, 2 bank crossings, 3 entries
    // behind the window, 4 sums
    parameter int GROUP = 0,
    localparam int SlotW = $clog2(WINDOW_DEPTH)
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    cluster_enable,
    input xing_t                   enable_xing,
    input xing_t                   horizon,
    input xing_t                   collect,
    input xing_t                   sealed,
    input logic                    lane_valid,
    input lane_entry_t             lane_entry,
    input logic        [SlotW-1:0] choice,
    input logic                    send
);

  localparam int BankW = $clog2(NUM_LINKS);
  localparam int RingDepth = 8;
  localparam int AddrW = $clog2(QueueDepth);
  localparam int InfoW = $bits(close_info_t);
  // Longest run of one close, and the furthest the lane runs ahead of the
  // window's tail. They keep every distance far from wrapping.
  localparam xing_t RunMax = xing_t'(1 << 16);
  localparam xing_t AheadMax = xing_t'(1 << 23);
  localparam xing_t SpanMax = xing_t'(1 << 24);

  logic [1:0][WINDOW_DEPTH-1:0] next_candidate;
  logic [1:0][WINDOW_DEPTH-1:0] next_msb;
  logic [WINDOW_DEPTH-1:0] candidate;
  net_word_t word;
  logic overflow_drop;

  akt_ingress_queue #(
      .NUM_LINKS(NUM_LINKS),
      .RING_DEPTH(RingDepth),
      .LANE(LANE),
      .WINDOW_DEPTH(WINDOW_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst(rst),
      .cluster_enable(cluster_enable),
      .enable_xing(enable_xing),
      .horizon(horizon),
      .collect(collect),
      .sealed(sealed),
      .lane_valid(lane_valid),
      .lane_entry(lane_entry),
      .next_candidate(next_candidate),
      .next_msb(next_msb),
      .choice(choice),
      .word(word),
      .send(send),
      .overflow_drop(overflow_drop)
  );

  // The steering chooses a cycle ahead, from the candidates the queue shows
  // for this cycle's send outcome
  always_ff @(posedge clk) begin
    if (rst) begin
      candidate <= '0;
    end else begin
      candidate <= next_candidate[send];
    end
  end

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // Origin word of a clustered lane taken in the cycle before
  logic origin_taken_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      origin_taken_q <= 1'b0;
    end else begin
      origin_taken_q <= u_queue.in_origin && u_queue.hit_accept;
    end
  end

  // Lane stream: hits in the open crossing, each close ending a run that
  // starts there
  xing_t open_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      open_q <= enable_xing;
    end else if (lane_valid && lane_entry.kind == LANE_CLOSE) begin
      open_q <= lane_entry.xing + 1'b1;
    end
  end

  always_comb begin
    assume (rst == !started);
    if (lane_valid && lane_entry.kind == LANE_HIT) begin
      assume (lane_entry.xing == open_q);
    end
    if (lane_valid && lane_entry.kind == LANE_CLOSE) begin
      assume (lane_entry.xing - open_q < RunMax);
    end
    assume (open_q - u_queue.tail_xing < AheadMax);
    if (send) begin
      assume (candidate[choice]);
    end
  end

  // Window and stream state of the queue
  typedef struct packed {
    lane_kind_e kind;
    xing_t first;
    xing_t span;
    logic [BankW-1:0] bank;
    logic [BankW-1:0] reach;
    logic cleared;
    hit_word_t data;
  } head_entry_t;

  head_entry_t [WINDOW_DEPTH-1:0] window;
  logic [SlotW:0] window_count;
  xing_t tail_xing;
  logic [BankW-1:0] tail_bank;

  assign window = u_queue.window;
  assign window_count = u_queue.window_count;
  assign tail_xing = u_queue.tail_xing;
  assign tail_bank = u_queue.tail_bank;

  function automatic logic [BankW-1:0] bank_of(xing_t crossing);
    return crossing[BankW-1:0] + BankW'(LANE);
  endfunction

  // First crossing from a given one on whose words go to a bank
  function automatic xing_t first_for(xing_t from, logic [BankW-1:0] from_bank,
                                      logic [BankW-1:0] bank);
    logic [BankW-1:0] ahead;
    ahead = bank - from_bank;
    return from + xing_t'(ahead);
  endfunction

  // Next crossing each bank must see a word of, advanced by its markers
  xing_t [NUM_LINKS-1:0] expected_q;
  head_entry_t chosen;

  assign chosen = window[choice];

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < NUM_LINKS; bank++) begin
      if (rst) begin
        expected_q[bank] <= first_for(enable_xing, bank_of(enable_xing), BankW'(bank));
      end else if (send && chosen.kind == LANE_CLOSE && chosen.bank == BankW'(bank)) begin
        expected_q[bank] <= expected_q[bank] + xing_t'(NUM_LINKS);
      end
    end
  end

  // A sent word is the next one its bank expects: a hit of the crossing the
  // bank has open, or the marker that closes it. So each bank sees every
  // crossing of the lane closed once, in order, with its hits ahead of it.
  logic sent_right;

  assign sent_right = !send || (chosen.first == expected_q[chosen.bank] &&
      word.bank == link_idx_t'(chosen.bank) && word.xing == chosen.first[XingLowW-1:0] &&
      (word.kind == NET_MARKER) == (chosen.kind == LANE_CLOSE));

  // Window in stream order, each entry's bank and reach from its crossings.
  // The crossings between one entry's run and the next entry's first one
  // have been sent, which only a younger entry may do for a bank the older
  // ones leave free, so fewer than NUM_LINKS of them lie in between and none
  // is of a bank an older entry still holds. The same goes for the crossings
  // between the newest entry and the tail.
  logic window_holds;
  xing_t [WINDOW_DEPTH-1:0] run_end;

  for (genvar slot = 0; slot < WINDOW_DEPTH; slot++) begin : g_run_end
    assign run_end[slot] = window[slot].first + window[slot].span +
        xing_t'(window[slot].kind == LANE_CLOSE);
  end

  function automatic logic gap_free(head_entry_t [WINDOW_DEPTH-1:0] entries, int younger,
                                    logic [BankW-1:0] bank, xing_t gap);
    logic free;
    free = gap < xing_t'(NUM_LINKS);
    for (int back = 1; back < NUM_LINKS; back++) begin
      if (xing_t'(back) <= gap) begin
        for (int older = 0; older < younger; older++) begin
          free &= BankW'(bank - BankW'(back) - entries[older].bank) > entries[older].reach;
        end
      end
    end
    return free;
  endfunction

  always_comb begin
    window_holds = window_count + (SlotW + 1)'(u_queue.read_pending) <= (SlotW + 1)'(WINDOW_DEPTH);
    window_holds &= tail_bank == bank_of(tail_xing);
    for (int slot = 0; slot < WINDOW_DEPTH; slot++) begin
      if ((SlotW + 1)'(slot) < window_count) begin
        window_holds &= window[slot].bank == bank_of(window[slot].first);
        window_holds &= window[slot].span < SpanMax;
        window_holds &= window[slot].reach == ((window[slot].span >= xing_t'(NUM_LINKS - 1)) ?
            BankW'(NUM_LINKS - 1) : window[slot].span[BankW-1:0]);
        window_holds &= window[slot].kind == LANE_CLOSE || window[slot].span == '0;
        window_holds &= u_queue.last[slot] == (window[slot].reach == '0);
        if ((SlotW + 1)'(slot + 1) < window_count) begin
          window_holds &=
              gap_free(window, slot + 1, window[slot+1].bank, window[slot+1].first - run_end[slot]);
        end else begin
          window_holds &= gap_free(window, slot + 1, tail_bank, tail_xing - run_end[slot]);
        end
      end
    end
  end

  // Steering view. The view's own load and last-word flags equal those of
  // the window, and a slot the steering registered as a candidate is in the
  // window with no older entry holding its bank. The send tests are left out, because the
  // harness lets the frontiers move either way.
  logic view_holds;

  always_comb begin
    view_holds = u_queue.u_candidates.view_load == u_queue.load;
    view_holds &= u_queue.u_candidates.view_last == {WINDOW_DEPTH{u_queue.last}};
    for (int slot = 0; slot < WINDOW_DEPTH; slot++) begin
      if (candidate[slot]) begin
        view_holds &= (SlotW + 1)'(slot) < window_count;
        for (int older = 0; older < slot; older++) begin
          view_holds &= BankW'(window[slot].bank - window[older].bank) > window[older].reach;
        end
      end
    end
  end

  // Each bank expects the crossing of its oldest word in the window, or,
  // with none there, its first crossing from the window's tail on
  logic expected_holds;

  always_comb begin
    expected_holds = 1'b1;
    for (int bank = 0; bank < NUM_LINKS; bank++) begin
      automatic xing_t oldest = first_for(tail_xing, tail_bank, BankW'(bank));
      for (int slot = WINDOW_DEPTH - 1; slot >= 0; slot--) begin
        automatic logic [BankW-1:0] ahead = BankW'(bank) - window[slot].bank;
        if ((SlotW + 1)'(slot) < window_count && ahead <= window[slot].reach) begin
          oldest = window[slot].first + xing_t'(ahead);
        end
      end
      expected_holds &= expected_q[bank] == oldest;
    end
  end

  // Entries behind the window, oldest first: the RAM read in flight, the
  // RAM, the pending close and the input register. Each close keeps the
  // crossing after its run, where the next run starts, and the last one
  // leaves the lane's open crossing. The registered admission flags and
  // the copies of the source selects follow the counts they stand for.
  typedef struct packed {
    lane_kind_e kind;
    logic [XingW+InfoW-1:0] body;
  } queued_entry_t;

  localparam int Behind = QueueDepth + 3;

  logic [Behind-1:0] behind_valid;
  logic [Behind-1:0] behind_close;
  xing_t [Behind-1:0] behind_stop;
  logic behind_holds;
  queued_entry_t ram_entry[QueueDepth];

  for (genvar position = 0; position < QueueDepth; position++) begin : g_ram
    assign ram_entry[position] =
        u_queue.u_ram.g_flops.mem[AddrW'(u_queue.read_addr + AddrW'(position))];
  end

  always_comb begin
    queued_entry_t read_entry;
    read_entry = u_queue.ram_rdata;
    behind_valid[0] = u_queue.read_pending;
    behind_close[0] = read_entry.kind == LANE_CLOSE;
    behind_stop[0] = read_entry.body[XingW+InfoW-1:InfoW];
    for (int position = 0; position < QueueDepth; position++) begin
      behind_valid[position+1] = position < int'(u_queue.ram_count);
      behind_close[position+1] = ram_entry[position].kind == LANE_CLOSE;
      behind_stop[position+1]  = ram_entry[position].body[XingW+InfoW-1:InfoW];
    end
    behind_valid[QueueDepth+1] = u_queue.pending_valid;
    behind_close[QueueDepth+1] = 1'b1;
    behind_stop[QueueDepth+1]  = u_queue.pending_close.stop;
    behind_valid[QueueDepth+2] = u_queue.in_valid;
    behind_close[QueueDepth+2] = u_queue.in_entry.kind == LANE_CLOSE;
    behind_stop[QueueDepth+2]  = u_queue.in_stop;
  end

  always_comb begin
    xing_t start;
    start = tail_xing;
    behind_holds = u_queue.occupancy == u_queue.ram_count + 8'(u_queue.read_pending) +
        8'(window_count);
    behind_holds &= u_queue.occupancy <= 8'(QueueDepth);
    behind_holds &= u_queue.full == (u_queue.occupancy == 8'(QueueDepth));
    behind_holds &= u_queue.room_two == (u_queue.occupancy <= 8'(QueueDepth - 2));
    behind_holds &= !u_queue.in_origin || u_queue.in_valid;
    behind_holds &= !origin_taken_q ||
        (!u_queue.full && !u_queue.pending_valid && !u_queue.open_truncated);
    behind_holds &= u_queue.pending_write == (u_queue.pending_valid && !u_queue.full);
    behind_holds &= u_queue.write_pick_pending == u_queue.pending_write;
    behind_holds &= u_queue.span_pick_pending == u_queue.pending_write;
    behind_holds &= u_queue.load_pick_ram == u_queue.read_pending;
    behind_holds &= u_queue.span_pick_ram == u_queue.read_pending;
    behind_holds &= u_queue.in_stop == u_queue.in_entry.xing + 1'b1;
    behind_holds &= u_queue.ram_count == 8'(AddrW'(u_queue.write_addr - u_queue.read_addr)) ||
        u_queue.ram_count == 8'(QueueDepth) && u_queue.write_addr == u_queue.read_addr;
    for (int position = 0; position < Behind; position++) begin
      if (behind_valid[position] && behind_close[position]) begin
        behind_holds &= behind_stop[position] - start - 1'b1 < SpanMax;
        start = behind_stop[position];
      end
    end
    behind_holds &= open_q == start;
  end

  // Sums. The queue's send tests, spans and reaches, which avoid carry
  // chains over all 32 bits, equal the plain arithmetic in every state.
  function automatic logic [2:0] plain_tests(xing_t crossing, xing_t h, xing_t g, xing_t s);
    xing_t ahead;
    xing_t held;
    xing_t unsealed;
    ahead = crossing - h;
    held = crossing - g;
    unsealed = crossing - s;
    plain_tests[0] = (ahead[XingW-1] || ahead == '0) && held < xing_t'(RingDepth) &&
        unsealed < xing_t'(SealSpan);
    plain_tests[1] = ahead[XingW-1] && held < xing_t'(RingDepth - 1) &&
        unsealed < xing_t'(SealSpan - 1);
    plain_tests[2] = ahead[XingW-1] && !(&ahead) && held < xing_t'(RingDepth - 2) &&
        unsealed < xing_t'(SealSpan - 2);
  endfunction

  function automatic logic [BankW-1:0] plain_reach(xing_t span);
    return (span >= xing_t'(NUM_LINKS - 1)) ? BankW'(NUM_LINKS - 1) : span[BankW-1:0];
  endfunction

  logic [WINDOW_DEPTH-1:0] slot_sums;
  logic sums_hold;

  for (genvar slot = 0; slot < WINDOW_DEPTH; slot++) begin : g_sums
    assign slot_sums[slot] = u_queue.g_slot[slot].tests == plain_tests(
        window[slot].first, u_queue.horizon_q, u_queue.collect_q, u_queue.sealed_q
    );
  end

  always_comb begin
    sums_hold = &slot_sums;
    sums_hold &= u_queue.tail_tests == plain_tests(
        tail_xing, u_queue.horizon_q, u_queue.collect_q, u_queue.sealed_q
    );
    for (int source = 0; source < 3; source++) begin
      sums_hold &= u_queue.source_span[source] == u_queue.source_stop[source] - tail_xing - 1'b1;
      sums_hold &= u_queue.source_reach[source] == plain_reach(u_queue.source_span[source]);
    end
  end

  // The groups together hold from reset on, by induction over cycles
  localparam int Groups = 5;

  logic [Groups-1:0] group_holds;
  logic [Groups-1:0] held_q;
  logic checked_q;

  assign group_holds = {
    sums_hold, behind_holds, expected_holds, window_holds && view_holds, sent_right
  };

  always_ff @(posedge clk) begin
    held_q <= group_holds;
    checked_q <= started && !rst;
  end

  always_comb begin
    if (checked_q) begin
      assume (&held_q);
    end
    if (started && !rst) begin
      a_group : assert (group_holds[GROUP]);
    end
  end

  // Reached: a younger close sending ahead of an older entry, a run longer
  // than the banks, and a close merged behind a full queue
  always_comb begin
    if (started && !rst) begin
      c_look_ahead : cover (send && choice != '0 && chosen.kind == LANE_CLOSE);
      c_long_run : cover (send && chosen.span >= xing_t'(NUM_LINKS));
      c_merge : cover (u_queue.in_close && u_queue.pending_valid && u_queue.full);
      c_origin_refused : cover (u_queue.in_origin && !u_queue.full && !u_queue.room_two);
    end
  end

endmodule
