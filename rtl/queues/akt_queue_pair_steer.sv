// First-stage steering of one queue pair. The two words offered must differ
// in bank MSB, so the element never blocks one against the other. The oldest
// word of each lane goes when they differ, and otherwise one lane keeps its
// oldest word while the other offers its oldest word of the other MSB. The
// lane whose turn it is keeps first, and when neither lane has such a word
// only the turn's lane is offered.
module akt_queue_pair_steer #(
    parameter int WINDOW_DEPTH = 4,
    localparam int SlotW = $clog2(WINDOW_DEPTH)
) (
    input logic clk,
    input logic rst,

    input  logic [1:0][WINDOW_DEPTH-1:0] candidate,
    input  logic [1:0][WINDOW_DEPTH-1:0] bank_msb,
    input  logic [1:0]                   ready,
    output logic [1:0]                   offer,
    output logic [1:0][       SlotW-1:0] choice
);

  function automatic logic [SlotW-1:0] oldest(input logic [WINDOW_DEPTH-1:0] slots);
    oldest = '0;
    for (int slot = WINDOW_DEPTH - 1; slot >= 0; slot--) begin
      if (slots[slot]) begin
        oldest = SlotW'(slot);
      end
    end
  endfunction

  // Oldest word of each lane, and its oldest word of the other MSB
  logic [1:0] any;
  logic [1:0][SlotW-1:0] head;
  logic [1:0] head_msb;
  logic [1:0][WINDOW_DEPTH-1:0] apart;
  logic [1:0] any_apart;
  logic [1:0][SlotW-1:0] first_apart;

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    assign any[lane] = |candidate[lane];
    assign head[lane] = oldest(candidate[lane]);
    assign head_msb[lane] = bank_msb[lane][head[lane]];
    assign apart[lane] = candidate[lane] & (head_msb[lane] ? ~bank_msb[lane] : bank_msb[lane]);
    assign any_apart[lane] = |apart[lane];
    assign first_apart[lane] = oldest(apart[lane]);
  end

  logic conflict;
  logic turn;
  logic pick;
  logic other;
  logic favored;

  assign conflict = any[0] && any[1] && head_msb[0] == head_msb[1];
  assign other = !pick;

  // Give the turn away when its port is full and the other one has space
  always_comb begin
    pick = turn;
    if (!ready[turn] && ready[!turn]) begin
      pick = !turn;
    end
  end

  always_comb begin
    offer   = any;
    choice  = head;
    favored = pick;
    if (conflict) begin
      if (any_apart[other]) begin
        choice[other] = first_apart[other];
      end else if (any_apart[pick]) begin
        choice[pick] = first_apart[pick];
        favored = other;
      end else begin
        offer[other] = 1'b0;
      end
    end
  end

  // The turn passes once the lane that kept its oldest word has sent it
  always_ff @(posedge clk) begin
    if (rst) begin
      turn <= 1'b0;
    end else if (conflict && ready[favored]) begin
      turn <= !favored;
    end
  end

endmodule
