// Steering view of one lane queue: the send candidates of next cycle's head
// window, built from registered state only. View 0 holds if the offered word
// stays, and view 1 + s if the word of slot s leaves. The registered choice
// only picks among the finished views, which keeps its fan-out out of the
// view logic.
module akt_queue_candidates
  import akt_pkg::*;
#(
    parameter int NUM_LINKS = 16,
    parameter int WINDOW_DEPTH = 4,
    localparam int BankW = $clog2(NUM_LINKS),
    localparam int SlotW = $clog2(WINDOW_DEPTH),
    localparam int WindowCountW = $clog2(WINDOW_DEPTH + 1)
) (
    input logic clk,
    input logic rst,

    input logic [WindowCountW-1:0]            window_count,
    input logic [WINDOW_DEPTH-1:0]            slot_valid,
    input logic [WINDOW_DEPTH-1:0]            slot_cleared,
    input logic [WINDOW_DEPTH-1:0][BankW-1:0] slot_bank,
    input logic [WINDOW_DEPTH-1:0][BankW-1:0] slot_reach,
    input logic [WINDOW_DEPTH-1:0]            step_cleared,
    input logic [WINDOW_DEPTH-1:0][BankW-1:0] step_reach,
    input logic [WINDOW_DEPTH-1:0]            last_next,

    input logic             view_load_next,
    input logic             tail_cleared,
    input logic             tail_moves,
    input logic [BankW-1:0] tail_bank,

    input  logic [SlotW-1:0]                   choice,
    output logic [      1:0][WINDOW_DEPTH-1:0] next_candidate,
    output logic [      1:0][WINDOW_DEPTH-1:0] next_msb
);

  localparam int Views = WINDOW_DEPTH + 1;

  typedef struct packed {
    logic valid;
    logic cleared;
    logic [BankW-1:0] bank;
  } view_entry_t;

  // Entries a view can hold: the present ones, the stepped ones and the
  // arriving one
  localparam int Sources = 2 * WINDOW_DEPTH + 1;
  localparam int Arriving = 2 * WINDOW_DEPTH;

  view_entry_t [Views-1:0][WINDOW_DEPTH-1:0] view;
  logic [Views-1:0][WINDOW_DEPTH-1:0][Sources-1:0] view_source;
  view_entry_t [WINDOW_DEPTH-1:0] present;
  view_entry_t arriving;
  logic [Views-1:0][WINDOW_DEPTH-1:0] view_candidate;
  logic [Views-1:0][WINDOW_DEPTH-1:0] view_msb;
  logic [WINDOW_DEPTH-1:0][WINDOW_DEPTH-1:0] sent_candidate;
  logic [WINDOW_DEPTH-1:0][WINDOW_DEPTH-1:0] sent_msb;

  // Copies of the window's last-word flags, one for each slot of the view,
  // as each flag selects a whole view
  (* keep *) logic [WINDOW_DEPTH-1:0][WINDOW_DEPTH-1:0] view_last;

  always_ff @(posedge clk) begin
    view_last <= {WINDOW_DEPTH{last_next}};
  end

  // Load of the current cycle, registered a cycle ahead by the queue
  logic view_load;

  always_ff @(posedge clk) begin
    if (rst) begin
      view_load <= 1'b0;
    end else begin
      view_load <= view_load_next;
    end
  end

  // Send test of the tail crossing as of the last cycle, for the view of an
  // entry that loads now. It is void for a cycle after the tail moves.
  logic tail_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      tail_ready <= 1'b0;
    end else begin
      tail_ready <= tail_cleared && !tail_moves;
    end
  end

  // The views. The send tests are taken as registered in this cycle, a
  // cycle older than those the window will hold, which can only hold a word
  // back. Each slot of a view also names the entry it holds, for the bank
  // tests below.
  assign arriving = '{valid: view_load, cleared: tail_ready, bank: tail_bank};

  always_comb begin
    for (int slot = 0; slot < WINDOW_DEPTH; slot++) begin
      present[slot] = '{
          valid: slot_valid[slot],
          cleared: slot_cleared[slot],
          bank: slot_bank[slot]
      };
    end

    view = '0;
    view_source = '0;
    for (int slot = 0; slot < WINDOW_DEPTH; slot++) begin
      view[0][slot] = present[slot];
      view_source[0][slot][slot] = 1'b1;
      if (view_load && SlotW'(slot) == window_count[SlotW-1:0]) begin
        view[0][slot] = arriving;
        view_source[0][slot] = '0;
        view_source[0][slot][Arriving] = 1'b1;
      end
    end

    for (int sent = 0; sent < WINDOW_DEPTH; sent++) begin
      for (int slot = 0; slot < WINDOW_DEPTH; slot++) begin
        view[sent+1][slot] = present[slot];
        view_source[sent+1][slot][slot] = 1'b1;
        if (view_last[slot][sent]) begin
          if (slot == WINDOW_DEPTH - 1) begin
            view[sent+1][slot].valid = 1'b0;
          end else if (slot >= sent) begin
            view[sent+1][slot] = present[slot+1];
            view_source[sent+1][slot] = '0;
            view_source[sent+1][slot][slot+1] = 1'b1;
          end
          if (view_load && SlotW'(slot) == SlotW'(window_count - 1'b1)) begin
            view[sent+1][slot] = arriving;
            view_source[sent+1][slot] = '0;
            view_source[sent+1][slot][Arriving] = 1'b1;
          end
        end else begin
          if (slot == sent) begin
            view[sent+1][slot].cleared = step_cleared[sent];
            view[sent+1][slot].bank = slot_bank[sent] + 1'b1;
            view_source[sent+1][slot] = '0;
            view_source[sent+1][slot][WINDOW_DEPTH+sent] = 1'b1;
          end
          if (view_load && SlotW'(slot) == window_count[SlotW-1:0]) begin
            view[sent+1][slot] = arriving;
            view_source[sent+1][slot] = '0;
            view_source[sent+1][slot][Arriving] = 1'b1;
          end
        end
      end
    end
  end

  // Bank tests between every two entries, older first: whether the older
  // entry still has a word for the younger entry's bank. They are formed
  // from registers alone, and the views only pick among them, which keeps
  // the slot selects out of the subtractions. A stepped entry has its bank
  // one up, which the tests fold into their own sums. The pairs left at
  // one are an entry against itself, which always holds, and pairs that no
  // view forms.
  logic [Sources-1:0][Sources-1:0] covers;

  always_comb begin
    covers = '1;
    for (int older = 0; older < WINDOW_DEPTH; older++) begin
      for (int younger = 0; younger < WINDOW_DEPTH; younger++) begin
        logic [BankW-1:0] ahead;
        ahead = slot_bank[younger] - slot_bank[older];
        if (older != younger) begin
          covers[older][younger] = ahead <= slot_reach[older];
          covers[older][WINDOW_DEPTH+younger] = ahead == '1 || ahead < slot_reach[older];
          covers[WINDOW_DEPTH+older][younger] =
              BankW'(slot_bank[younger] + ~slot_bank[older]) <= step_reach[older];
        end
      end
      covers[older][Arriving] = BankW'(tail_bank - slot_bank[older]) <= slot_reach[older];
      covers[WINDOW_DEPTH+older][Arriving] =
          BankW'(tail_bank + ~slot_bank[older]) <= step_reach[older];
      covers[Arriving][older] = slot_bank[older] == tail_bank;
      covers[Arriving][WINDOW_DEPTH+older] = BankW'(tail_bank + ~slot_bank[older]) == '0;
    end
  end

  // Held back by an older entry with a word for the same bank
  for (genvar outcome = 0; outcome < Views; outcome++) begin : g_view
    for (genvar slot = 0; slot < WINDOW_DEPTH; slot++) begin : g_entry
      logic blocked;

      always_comb begin
        blocked = 1'b0;
        for (int older = 0; older < slot; older++) begin
          for (int first = 0; first < Sources; first++) begin
            for (int second = 0; second < Sources; second++) begin
              if (view_source[outcome][older][first] && view_source[outcome][slot][second] &&
                  covers[first][second]) begin
                blocked = 1'b1;
              end
            end
          end
        end
      end

      assign view_candidate[outcome][slot] = view[outcome][slot].valid &&
          view[outcome][slot].cleared && !blocked;
      assign view_msb[outcome][slot] = view[outcome][slot].bank[BankW-1];
    end
  end

  assign next_candidate[0] = view_candidate[0];
  assign next_msb[0] = view_msb[0];
  assign sent_candidate = view_candidate[Views-1:1];
  assign sent_msb = view_msb[Views-1:1];
  assign next_candidate[1] = sent_candidate[choice];
  assign next_msb[1] = sent_msb[choice];

endmodule
