// First-stage steering of one queue pair. The two words offered must differ
// in bank MSB, so the element never blocks one against the other. The oldest
// word of each lane goes when they differ, and otherwise one lane keeps its
// oldest word while the other offers its oldest word of the other MSB. The
// lane whose turn it is keeps first, and when neither lane has such a word
// only the turn's lane is offered. We decide a cycle ahead and register the
// offer: the lanes show their next candidates both for a sent and a held
// word, we decide for all four outcomes, and the sends of this cycle pick one.
module akt_queue_pair_steer #(
    parameter int WINDOW_DEPTH = 4,
    localparam int SlotW = $clog2(WINDOW_DEPTH)
) (
    input logic clk,
    input logic rst,

    input  logic [1:0][      1:0][WINDOW_DEPTH-1:0] next_candidate,
    input  logic [1:0][      1:0][WINDOW_DEPTH-1:0] next_msb,
    input  logic [1:0]                              ready,
    output logic [1:0]                              offer,
    output logic [1:0][SlotW-1:0]                   choice
);

  typedef struct packed {
    logic [1:0] offer;
    logic [1:0][SlotW-1:0] choice;
    logic conflict;
    logic favored;
  } decision_t;

  function automatic logic [SlotW-1:0] oldest(input logic [WINDOW_DEPTH-1:0] slots);
    oldest = '0;
    for (int slot = WINDOW_DEPTH - 1; slot >= 0; slot--) begin
      if (slots[slot]) begin
        oldest = SlotW'(slot);
      end
    end
  endfunction

  function automatic decision_t decide(input logic [1:0][WINDOW_DEPTH-1:0] candidate,
                                       input logic [1:0][WINDOW_DEPTH-1:0] bank_msb,
                                       input logic lead, input logic [1:0] port_ready);
    logic [1:0] any;
    logic [1:0][SlotW-1:0] head;
    logic [1:0] head_msb;
    logic [1:0][WINDOW_DEPTH-1:0] apart;
    logic [1:0] any_apart;
    logic [1:0][SlotW-1:0] first_apart;
    logic pick;
    logic other;

    // Oldest word of each lane, and its oldest word of the other MSB
    for (int lane = 0; lane < 2; lane++) begin
      any[lane] = |candidate[lane];
      head[lane] = oldest(candidate[lane]);
      head_msb[lane] = bank_msb[lane][head[lane]];
      apart[lane] = candidate[lane] & (head_msb[lane] ? ~bank_msb[lane] : bank_msb[lane]);
      any_apart[lane] = |apart[lane];
      first_apart[lane] = oldest(apart[lane]);
    end

    // Give the turn away when its port is full and the other one has space
    pick = lead;
    if (!port_ready[lead] && port_ready[!lead]) begin
      pick = !lead;
    end
    other = !pick;

    decide.offer = any;
    decide.choice = head;
    decide.conflict = any[0] && any[1] && head_msb[0] == head_msb[1];
    decide.favored = pick;
    if (decide.conflict) begin
      if (any_apart[other]) begin
        decide.choice[other] = first_apart[other];
      end else if (any_apart[pick]) begin
        decide.choice[pick] = first_apart[pick];
        decide.favored = other;
      end else begin
        decide.offer[other] = 1'b0;
      end
    end
  endfunction

  // Registered decision on show this cycle
  logic turn;
  logic conflict;
  logic favored;
  logic [1:0] send;

  assign send = offer & ready;

  // Decisions for next cycle, one per pair of send outcomes. The turn passes
  // once the lane that kept its oldest word has sent it.
  decision_t [3:0] outcome_decision;
  logic [3:0] outcome_turn;

  for (genvar outcome = 0; outcome < 4; outcome++) begin : g_outcome
    logic [1:0] sent;
    logic [1:0][WINDOW_DEPTH-1:0] candidate;
    logic [1:0][WINDOW_DEPTH-1:0] bank_msb;

    assign sent = 2'(outcome);

    for (genvar lane = 0; lane < 2; lane++) begin : g_lane
      assign candidate[lane] = next_candidate[lane][sent[lane]];
      assign bank_msb[lane]  = next_msb[lane][sent[lane]];
    end

    assign outcome_turn[outcome] = conflict && sent[favored] ? !favored : turn;
    assign outcome_decision[outcome] = decide(candidate, bank_msb, outcome_turn[outcome], ready);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      offer <= '0;
      choice <= '0;
      conflict <= 1'b0;
      favored <= 1'b0;
      turn <= 1'b0;
    end else begin
      offer <= outcome_decision[send].offer;
      choice <= outcome_decision[send].choice;
      conflict <= outcome_decision[send].conflict;
      favored <= outcome_decision[send].favored;
      turn <= outcome_turn[send];
    end
  end

endmodule
