// 2x2 element of the distribution network. Each input keeps a two-entry
// buffer, and each head word asks for the output named by its bank bit
// ROUTE_BIT. When both heads ask for one output, the higher blocked count wins
// and a tie goes to the input named by that output's toggle, which flips after
// every tie it settles. Every buffered word that does not leave in a cycle
// counts one more blocked cycle, saturating at the field's maximum.
module akt_switch_element
  import akt_pkg::*;
#(
    parameter int ROUTE_BIT = 0
) (
    input logic clk,
    input logic rst,

    input  logic      [1:0] in_valid,
    input  net_word_t [1:0] in_word,
    output logic      [1:0] in_ready,

    output logic      [1:0] out_valid,
    output net_word_t [1:0] out_word,
    input  logic      [1:0] out_ready
);

  localparam int Depth = 2;
  localparam logic [BlockedW-1:0] BlockedMax = '1;

  function automatic net_word_t count_blocked(net_word_t word);
    count_blocked = word;
    if (word.blocked != BlockedMax) begin
      count_blocked.blocked = word.blocked + 1'b1;
    end
  endfunction

  // Input buffers, entry 0 is the head
  logic      [1:0][   Depth-1:0] slot_valid;
  net_word_t [1:0][   Depth-1:0] slot_word;
  logic      [1:0][   Depth-1:0] next_valid;
  net_word_t [1:0][   Depth-1:0] next_word;
  logic      [1:0]               ready_q;
  logic      [1:0]               push;
  logic      [1:0]               pop;
  logic      [1:0]               head_valid;
  logic      [1:0]               head_port;
  logic      [1:0][BlockedW-1:0] head_blocked;

  // Output arbitration, indexed by output
  logic      [1:0][         1:0] want;
  logic      [1:0]               tie;
  logic      [1:0]               pick;
  logic      [1:0]               toggle;

  assign in_ready = ready_q;

  for (genvar i = 0; i < 2; i++) begin : g_input
    assign push[i] = in_valid[i] && ready_q[i];
    assign head_valid[i] = slot_valid[i][0];
    assign head_port[i] = slot_word[i][0].bank[ROUTE_BIT];
    assign head_blocked[i] = slot_word[i][0].blocked;
    assign pop[i] = head_valid[i] && out_ready[head_port[i]] && pick[head_port[i]] == i;

    always_comb begin
      next_valid[i] = slot_valid[i];
      next_word[i]  = slot_word[i];

      if (pop[i]) begin
        next_valid[i]   = {1'b0, slot_valid[i][1]};
        next_word[i][0] = slot_word[i][1];
      end

      for (int entry = 0; entry < Depth; entry++) begin
        next_word[i][entry] = count_blocked(next_word[i][entry]);
      end

      if (push[i]) begin
        if (next_valid[i][0]) begin
          next_valid[i][1] = 1'b1;
          next_word[i][1]  = in_word[i];
        end else begin
          next_valid[i][0] = 1'b1;
          next_word[i][0]  = in_word[i];
        end
      end
    end

    // The ready flop shows space for the next cycle, so one push per cycle
    // never finds the buffer full and a steady stream keeps one entry.
    always_ff @(posedge clk) begin
      if (rst) begin
        slot_valid[i] <= '0;
        ready_q[i] <= 1'b0;
      end else begin
        slot_valid[i] <= next_valid[i];
        ready_q[i] <= !next_valid[i][Depth-1];
      end
    end

    always_ff @(posedge clk) begin
      slot_word[i] <= next_word[i];
    end
  end

  for (genvar o = 0; o < 2; o++) begin : g_output
    assign want[o][0] = head_valid[0] && head_port[0] == o;
    assign want[o][1] = head_valid[1] && head_port[1] == o;
    assign tie[o] = &want[o] && head_blocked[0] == head_blocked[1];

    always_comb begin
      if (!want[o][0]) begin
        pick[o] = 1'b1;
      end else if (!want[o][1]) begin
        pick[o] = 1'b0;
      end else if (tie[o]) begin
        pick[o] = toggle[o];
      end else begin
        pick[o] = head_blocked[1] > head_blocked[0];
      end
    end

    assign out_valid[o] = |want[o];
    assign out_word[o]  = slot_word[pick[o]][0];

    always_ff @(posedge clk) begin
      if (rst) begin
        toggle[o] <= 1'b0;
      end else if (tie[o] && out_ready[o]) begin
        toggle[o] <= !pick[o];
      end
    end
  end

endmodule
