// Assertions on the network ports, with one tracked word at a time
module akt_network_checker
  import akt_pkg::*;
#(
    parameter int NUM_PORTS = 16
) (
    input logic clk,
    input logic rst,

    input logic      [NUM_PORTS-1:0] in_valid,
    input net_word_t [NUM_PORTS-1:0] in_word,
    input logic      [NUM_PORTS-1:0] in_ready,
    input logic      [NUM_PORTS-1:0] out_valid,
    input net_word_t [NUM_PORTS-1:0] out_word,
    input logic      [NUM_PORTS-1:0] out_ready
);

  localparam int Stages = $clog2(NUM_PORTS);
  localparam int PortW = Stages;
  localparam int CountW = 16;
  localparam int AgeW = 10;
  localparam logic [BlockedW-1:0] BlockedMax = '1;
  localparam logic [AgeW-1:0] AgeMax = '1;

  // Delivery bound while every bank has been ready since reset. The 4-port
  // figure is the proved one. The other builds take a loose bound from a
  // per-stage argument: a head word waits at most 7 cycles before its count
  // saturates, then for at most two grants of its output, and that output is
  // granted at least once per head time of the next stage plus one cycle. A
  // word spends at most two head times in each stage.
  localparam int ProvedBound = 32;

  function automatic int stage_argument_bound(int stages);
    int head_time = 9;
    int total = 2 * head_time;
    for (int stage = 1; stage < stages; stage++) begin
      head_time = 7 + 2 * (head_time + 1);
      total += 2 * head_time;
    end
    return total;
  endfunction

  localparam int Bound = NUM_PORTS == 4 ? ProvedBound : stage_argument_bound(Stages);

  function automatic logic [BlockedW-1:0] expected_blocked(logic [AgeW-1:0] age);
    return 32'(age) - Stages >= BlockedMax ? BlockedMax : BlockedW'(32'(age) - Stages);
  endfunction

  function automatic logic same_word(net_word_t now, net_word_t earlier);
    now.blocked = '0;
    earlier.blocked = '0;
    return now == earlier;
  endfunction

  // Words entered and delivered per source and bank
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][CountW-1:0] entered;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][CountW-1:0] delivered;
  logic [NUM_PORTS-1:0] in_fire;
  logic [NUM_PORTS-1:0] out_fire;

  assign in_fire  = in_valid & in_ready;
  assign out_fire = out_valid & out_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      entered   <= '0;
      delivered <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (in_fire[port]) begin
          entered[port][PortW'(in_word[port].bank)] <=
              entered[port][PortW'(in_word[port].bank)] + 1'b1;
        end
        if (out_fire[port]) begin
          delivered[PortW'(out_word[port].link)][port] <=
              delivered[PortW'(out_word[port].link)][port] + 1'b1;
        end
      end
    end
  end

  // Tracked word, taken in turn from each input port
  logic                      tag_live;
  logic      [    PortW-1:0] tag_port;
  net_word_t                 tag_word;
  logic      [   CountW-1:0] tag_index;
  logic      [     AgeW-1:0] tag_age;
  logic                      ready_since_reset;
  logic      [NUM_PORTS-1:0] tag_arrives;
  logic      [NUM_PORTS-1:0] tag_same;
  logic      [NUM_PORTS-1:0] tag_counted;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_arrival
    assign tag_arrives[port] = tag_live && out_fire[port] && port == PortW'(tag_word.bank)
        && out_word[port].link == tag_word.link
        && delivered[PortW'(tag_word.link)][port] == tag_index;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      tag_live <= 1'b0;
      tag_port <= '0;
      tag_age <= '0;
      ready_since_reset <= 1'b1;
    end else begin
      ready_since_reset <= ready_since_reset && &out_ready;
      if (!tag_live) begin
        tag_port <= tag_port + 1'b1;
        if (in_fire[tag_port]) begin
          tag_live <= 1'b1;
          tag_age  <= AgeW'(1);
        end
      end else begin
        if (tag_age != AgeMax) begin
          tag_age <= tag_age + 1'b1;
        end
        if (|tag_arrives) begin
          tag_live <= 1'b0;
        end
      end
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_tag_check
    assign tag_same[port] = same_word(out_word[port], tag_word);
    assign tag_counted[port] = 32'(tag_age) >= Stages && out_word[port].blocked == expected_blocked(
        tag_age
    );
  end

  always_ff @(posedge clk) begin
    if (!tag_live) begin
      tag_word  <= in_word[tag_port];
      tag_index <= entered[tag_port][PortW'(in_word[tag_port].bank)];
    end
  end

  // Port contract of the lanes
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    a_lane_word :
    assert property (@(posedge clk) disable iff (rst)
        in_valid[port] |-> in_word[port].link == port && 32'(in_word[port].bank) < NUM_PORTS);

    a_bank_gets_own_words :
    assert property (@(posedge clk) disable iff (rst)
        out_valid[port] |-> out_word[port].bank == port);

    a_nothing_invented :
    assert property (@(posedge clk) disable iff (rst)
        out_fire[port] |-> entered[PortW'(out_word[port].link)][port]
        != delivered[PortW'(out_word[port].link)][port]);

    a_tracked_word_intact :
    assert property (@(posedge clk) disable iff (rst)
        tag_arrives[port] |-> tag_same[port] && tag_counted[port]);
  end

  a_closed_in_reset :
  assert property (@(posedge clk) rst |-> in_ready == '0 && out_valid == '0);

  a_tracked_word_on_time :
  assert property (@(posedge clk) disable iff (rst)
      tag_live && ready_since_reset |-> 32'(tag_age) <= Bound);

  c_tracked_word :
  cover property (@(posedge clk) disable iff (rst) |tag_arrives && ready_since_reset);

endmodule

bind akt_network akt_network_checker #(
    .NUM_PORTS(NUM_PORTS)
) u_akt_network_checker (
    .clk(clk),
    .rst(rst),
    .in_valid(in_ports.valid),
    .in_word(in_ports.word),
    .in_ready(in_ports.ready),
    .out_valid(out_ports.valid),
    .out_word(out_ports.word),
    .out_ready(out_ports.ready)
);
