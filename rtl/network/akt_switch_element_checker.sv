// Assertions on one network element
module akt_switch_element_checker
  import akt_pkg::*;
#(
    parameter int ROUTE_BIT = 0
) (
    input logic clk,
    input logic rst,

    input net_word_t [1:0] in_word,
    input logic      [1:0] in_ready,
    input logic      [1:0] out_valid,
    input net_word_t [1:0] out_word,
    input logic      [1:0] out_ready,

    input logic      [1:0][         1:0] slot_valid,
    input net_word_t [1:0][         1:0] slot_word,
    input logic      [1:0]               push,
    input logic      [1:0]               pop,
    input logic      [1:0]               head_port,
    input logic      [1:0][BlockedW-1:0] head_blocked,
    input logic      [1:0][         1:0] want,
    input logic      [1:0]               tie,
    input logic      [1:0]               pick
);

  localparam logic [BlockedW-1:0] BlockedMax = '1;

  function automatic logic [BlockedW-1:0] blocked_after(logic [BlockedW-1:0] blocked);
    return blocked == BlockedMax ? blocked : blocked + 1'b1;
  endfunction

  // Same word, blocked count aside
  function automatic logic same_word(net_word_t now, net_word_t earlier);
    now.blocked = '0;
    earlier.blocked = '0;
    return now == earlier;
  endfunction

  // Last tie settled on each output
  logic [1:0] tie_seen;
  logic [1:0] tie_winner;

  for (genvar o = 0; o < 2; o++) begin : g_tie_history
    always_ff @(posedge clk) begin
      if (rst) begin
        tie_seen[o]   <= 1'b0;
        tie_winner[o] <= 1'b0;
      end else if (tie[o] && out_ready[o]) begin
        tie_seen[o]   <= 1'b1;
        tie_winner[o] <= pick[o];
      end
    end
  end

  // Declared outside the loop, because the coverage simulator reads $past of
  // a wire declared inside a generate loop wrongly on its second iteration
  logic [1:0] landing;

  for (genvar i = 0; i < 2; i++) begin : g_input
    assign landing[i] = pop[i] ? slot_valid[i][1] : slot_valid[i][0];

    // Buffer
    a_buffer_packed :
    assert property (@(posedge clk) disable iff (rst) slot_valid[i][1] |-> slot_valid[i][0]);

    a_ready_means_space :
    assert property (@(posedge clk) disable iff (rst) in_ready[i] |-> !slot_valid[i][1]);

    a_no_overflow :
    assert property (@(posedge clk) disable iff (rst) push[i] |-> !slot_valid[i][1] || pop[i]);

    a_push_lands :
    assert property (@(posedge clk) disable iff (rst) !rst && push[i] |=> slot_valid[i][$past(
        landing[i]
    )] && same_word(
        slot_word[i][$past(landing[i])], $past(in_word[i])
    ) && slot_word[i][$past(
        landing[i]
    )].blocked == $past(
        in_word[i].blocked
    ));

    // Held words stay in order and count the wait
    a_head_held :
    assert property (@(posedge clk) disable iff (rst)
        !rst && slot_valid[i][0] && !pop[i] |=> slot_valid[i][0]
        && same_word(
        slot_word[i][0], $past(slot_word[i][0])
    ) && slot_word[i][0].blocked == blocked_after(
        $past(slot_word[i][0].blocked)
    ));

    a_second_held :
    assert property (@(posedge clk) disable iff (rst)
        !rst && slot_valid[i][1] && !pop[i] |=> slot_valid[i][1]
        && same_word(
        slot_word[i][1], $past(slot_word[i][1])
    ) && slot_word[i][1].blocked == blocked_after(
        $past(slot_word[i][1].blocked)
    ));

    a_second_moves_up :
    assert property (@(posedge clk) disable iff (rst)
        !rst && slot_valid[i][1] && pop[i] |=> slot_valid[i][0]
        && same_word(
        slot_word[i][0], $past(slot_word[i][1])
    ) && slot_word[i][0].blocked == blocked_after(
        $past(slot_word[i][1].blocked)
    ));

    // A head leaves only through its own output
    a_pop_is_transfer :
    assert property (@(posedge clk) disable iff (rst)
        pop[i] |-> out_valid[head_port[i]] && out_ready[head_port[i]]
        && out_word[head_port[i]] == slot_word[i][0]);
  end

  for (genvar o = 0; o < 2; o++) begin : g_output
    a_route :
    assert property (@(posedge clk) disable iff (rst)
        out_valid[o] |-> out_word[o].bank[ROUTE_BIT] == o);

    a_transfer_pops_one :
    assert property (@(posedge clk) disable iff (rst) out_valid[o] && out_ready[o] |-> $onehot(
        {pop[1] && head_port[1] == o, pop[0] && head_port[0] == o}
    ));

    a_higher_count_wins :
    assert property (@(posedge clk) disable iff (rst)
        &want[o] && !tie[o] |-> head_blocked[pick[o]] > head_blocked[!pick[o]]);

    a_ties_alternate :
    assert property (@(posedge clk) disable iff (rst)
        tie[o] && out_ready[o] && tie_seen[o] |-> pick[o] != tie_winner[o]);

    c_tie :
    cover property (@(posedge clk) disable iff (rst) tie[o] && out_ready[o] && tie_seen[o]);

    c_saturated_contest :
    cover property (@(posedge clk) disable iff (rst)
        &want[o] && out_ready[o] && head_blocked[0] == BlockedMax
        && head_blocked[1] == BlockedMax);
  end

endmodule

bind akt_switch_element akt_switch_element_checker #(
    .ROUTE_BIT(ROUTE_BIT)
) u_akt_switch_element_checker (
    .clk(clk),
    .rst(rst),
    .in_word(in_word),
    .in_ready(in_ready),
    .out_valid(out_valid),
    .out_word(out_word),
    .out_ready(out_ready),
    .slot_valid(slot_valid),
    .slot_word(slot_word),
    .push(push),
    .pop(pop),
    .head_port(head_port),
    .head_blocked(head_blocked),
    .want(want),
    .tie(tie),
    .pick(pick)
);
