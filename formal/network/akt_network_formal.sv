// Proof harness for the 4-port network, every bank always ready
module akt_network_formal
  import akt_pkg::*;
#(
    // Step to prove: 0 buffer lemmas, 1 head waits, 2 delivery bound,
    // 3 delivered once and intact
    parameter int STEP = 0,
    // Longest wait of a head word in the first and in the last stage
    parameter int FIRST_WAIT = 8,
    parameter int LAST_WAIT = 6,
    localparam int Ports = 4
) (
    input logic                  clk,
    input logic                  rst,
    input logic      [Ports-1:0] in_valid,
    input net_word_t [Ports-1:0] in_word
);

  localparam int Stages = 2;
  localparam int TagBit = HitW - 1;
  localparam int AgeW = 6;
  localparam int WaitW = 5;
  localparam logic [BlockedW-1:0] BlockedMax = '1;
  localparam logic [AgeW-1:0] AgeMax = '1;
  localparam logic [WaitW-1:0] WaitMax = '1;

  // A word stays at most two head waits plus two cycles in a stage: first
  // behind the head, then as the head.
  localparam int FirstStay = 2 * FIRST_WAIT + 2;
  localparam int LastStay = 2 * LAST_WAIT + 2;
  localparam int Bound = FirstStay + LastStay;

  localparam int StepLemmas = 0;
  localparam int StepWaits = 1;
  localparam int StepBound = 2;
  localparam int StepIntact = 3;

  akt_net_if #(.NUM_PORTS(Ports)) lanes ();
  akt_net_if #(.NUM_PORTS(Ports)) banks ();

  assign lanes.valid = in_valid;
  assign lanes.word  = in_word;
  assign banks.ready = '1;

  akt_network #(
      .NUM_PORTS(Ports)
  ) u_network (
      .clk(clk),
      .rst(rst),
      .in_ports(lanes.sink),
      .out_ports(banks.source)
  );

  function automatic logic same_word(net_word_t now, net_word_t earlier);
    now.blocked = '0;
    earlier.blocked = '0;
    return now == earlier;
  endfunction

  function automatic logic [BlockedW-1:0] saturated(int count);
    return count >= BlockedMax ? BlockedMax : BlockedW'(count);
  endfunction

  logic [Ports-1:0] in_fire;
  logic [Ports-1:0] tag_in;
  logic [Ports-1:0] tag_out;

  for (genvar port = 0; port < Ports; port++) begin : g_port
    assign in_fire[port] = in_valid[port] && lanes.ready[port];
    assign tag_in[port]  = in_fire[port] && in_word[port].data[TagBit];
    assign tag_out[port] = banks.valid[port] && banks.word[port].data[TagBit];
  end

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // Tracked word. Bit 31 of the data marks it, and the solver may send it on
  // any lane at any time.
  logic                 tag_taken;
  logic                 tag_live;
  net_word_t            tag_word;
  logic      [AgeW-1:0] tag_age;

  always_ff @(posedge clk) begin
    if (rst) begin
      tag_live <= 1'b0;
      tag_age  <= '0;
    end else if (|tag_in) begin
      tag_live <= 1'b1;
      tag_age  <= AgeW'(1);
    end else if (tag_live) begin
      if (|tag_out) begin
        tag_live <= 1'b0;
      end
      if (tag_age != AgeMax) begin
        tag_age <= tag_age + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!started) begin
      tag_taken <= 1'b0;
    end else if (|tag_in) begin
      tag_taken <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < Ports; port++) begin
      if (tag_in[port]) begin
        tag_word <= in_word[port];
      end
    end
  end

  // Lanes: own link, a bank of the build, one tracked word ever
  always_comb begin
    if (!started) begin
      assume (rst);
    end
    for (int port = 0; port < Ports; port++) begin
      assume (in_word[port].link == port);
      assume (in_word[port].bank < Ports);
    end
    assume ((tag_in & (tag_in - 1'b1)) == '0);
    assume (!(tag_taken && |tag_in));
  end

  // Element buffers, indexed by stage, element, input and entry
  logic      [Stages-1:0][1:0][1:0][      1:0] entry_valid;
  net_word_t [Stages-1:0][1:0][1:0][      1:0] entry_word;
  logic      [Stages-1:0][1:0][1:0]            entry_ready;
  logic      [Stages-1:0][1:0][1:0]            entry_pop;
  logic      [Stages-1:0][1:0][1:0][WaitW-1:0] head_wait;

  for (genvar stage = 0; stage < Stages; stage++) begin : g_probe_stage
    for (genvar element = 0; element < 2; element++) begin : g_probe_element
      assign entry_valid[stage][element] =
          u_network.g_stage[stage].g_element[element].u_element.slot_valid;
      assign entry_word[stage][element] =
          u_network.g_stage[stage].g_element[element].u_element.slot_word;
      assign entry_ready[stage][element] =
          u_network.g_stage[stage].g_element[element].u_element.ready_q;
      assign entry_pop[stage][element] = u_network.g_stage[stage].g_element[element].u_element.pop;

      // Cycles the head word has waited so far
      for (genvar side = 0; side < 2; side++) begin : g_probe_side
        always_ff @(posedge clk) begin
          if (rst || !entry_valid[stage][element][side][0] || entry_pop[stage][element][side]) begin
            head_wait[stage][element][side] <= '0;
          end else if (head_wait[stage][element][side] != WaitMax) begin
            head_wait[stage][element][side] <= head_wait[stage][element][side] + 1'b1;
          end
        end
      end
    end
  end

  // Where the tracked word is, and how long it has been in its stage
  logic            tag_found;
  logic            tag_stage;
  logic            tag_element;
  logic            tag_side;
  logic            tag_entry;
  logic            tag_leaves_first;
  logic [AgeW-1:0] tag_stay;

  always_comb begin
    tag_found   = 1'b0;
    tag_stage   = 1'b0;
    tag_element = 1'b0;
    tag_side    = 1'b0;
    tag_entry   = 1'b0;
    for (int stage = 0; stage < Stages; stage++) begin
      for (int element = 0; element < 2; element++) begin
        for (int side = 0; side < 2; side++) begin
          for (int entry = 0; entry < 2; entry++) begin
            if (entry_valid[stage][element][side][entry]
                && entry_word[stage][element][side][entry].data[TagBit]) begin
              tag_found   = 1'b1;
              tag_stage   = stage[0];
              tag_element = element[0];
              tag_side    = side[0];
              tag_entry   = entry[0];
            end
          end
        end
      end
    end
  end

  assign tag_leaves_first = tag_found && !tag_stage && !tag_entry
      && entry_pop[0][tag_element][tag_side];

  always_ff @(posedge clk) begin
    if (|tag_in || tag_leaves_first) begin
      tag_stay <= AgeW'(1);
    end else if (tag_stay != AgeMax) begin
      tag_stay <= tag_stay + 1'b1;
    end
  end

  // Step 0: buffer shape, ready, routing, and one tracked word that counts
  // its wait
  logic [4:0] tagged_entries;
  logic       lemmas_hold;

  always_comb begin
    lemmas_hold = 1'b1;
    tagged_entries = '0;
    for (int stage = 0; stage < Stages; stage++) begin
      for (int element = 0; element < 2; element++) begin
        for (int side = 0; side < 2; side++) begin
          if (entry_valid[stage][element][side][1] && !entry_valid[stage][element][side][0]) begin
            lemmas_hold = 1'b0;
          end
          if (entry_ready[stage][element][side] && entry_valid[stage][element][side][1]) begin
            lemmas_hold = 1'b0;
          end

          for (int entry = 0; entry < 2; entry++) begin
            if (entry_valid[stage][element][side][entry]) begin
              if (32'(entry_word[stage][element][side][entry].bank) >= Ports) begin
                lemmas_hold = 1'b0;
              end

              // Second-stage elements hold words of their bank MSB only
              if (stage == 1 && entry_word[stage][element][side][entry].bank[1] != element[0]) begin
                lemmas_hold = 1'b0;
              end

              if (entry_word[stage][element][side][entry].data[TagBit]) begin
                tagged_entries = tagged_entries + 1'b1;
                if (!same_word(entry_word[stage][element][side][entry], tag_word)) begin
                  lemmas_hold = 1'b0;
                end
                if (32'(tag_age) < 1 + stage || entry_word[stage][element][side][entry].blocked
                    != saturated(
                        32'(tag_age) - 1 - stage
                    )) begin
                  lemmas_hold = 1'b0;
                end
              end
            end
          end
        end
      end
    end
    if (tagged_entries != {4'b0000, tag_live} || (tag_live && !tag_taken)) begin
      lemmas_hold = 1'b0;
    end
  end

  // Step 1: a head word leaves after at most FIRST_WAIT or LAST_WAIT cycles
  logic waits_hold;

  always_comb begin
    waits_hold = 1'b1;
    for (int element = 0; element < 2; element++) begin
      for (int side = 0; side < 2; side++) begin
        if (32'(head_wait[0][element][side]) > FIRST_WAIT
            || 32'(head_wait[1][element][side]) > LAST_WAIT) begin
          waits_hold = 1'b0;
        end
      end
    end
  end

  // Step 2: the tracked word's stay in each stage, then the bound
  logic stay_holds;
  int   stage_wait;
  int   head_waited;

  always_comb begin
    stay_holds  = 1'b1;
    stage_wait  = tag_stage ? LAST_WAIT : FIRST_WAIT;
    head_waited = 32'(head_wait[tag_stage][tag_element][tag_side]);
    if (tag_live) begin
      if (!tag_stage && tag_age != tag_stay) begin
        stay_holds = 1'b0;
      end
      if (tag_stage && 32'(tag_age) > FirstStay + 32'(tag_stay)) begin
        stay_holds = 1'b0;
      end
      if (tag_entry && 32'(tag_stay) > head_waited + 1) begin
        stay_holds = 1'b0;
      end
      if (!tag_entry && 32'(tag_stay) > head_waited + stage_wait + 2) begin
        stay_holds = 1'b0;
      end
    end
  end

  // Each step is proved with the steps before it assumed, so the bound
  // needs no deep induction
  always_comb begin
    if (started && STEP > StepLemmas) begin
      assume (lemmas_hold);
    end
    if (started && STEP > StepWaits && STEP != StepIntact) begin
      assume (waits_hold);
    end
  end

  if (STEP == StepLemmas) begin : g_lemmas
    a_lemmas :
    assert property (@(posedge clk) !started || lemmas_hold);
  end

  if (STEP == StepWaits) begin : g_waits
    a_head_waits :
    assert property (@(posedge clk) !started || waits_hold);
  end

  // Delivered within the bound
  if (STEP == StepBound) begin : g_bound
    a_stay :
    assert property (@(posedge clk) !started || stay_holds);

    a_on_time :
    assert property (@(posedge clk) rst || !(tag_live && 32'(tag_age) > Bound));
  end

  // Delivered once, only while in flight, unchanged, to its own bank, and
  // with its wait counted
  if (STEP == StepIntact) begin : g_intact
    logic [Ports-1:0] tag_same;
    logic [Ports-1:0] tag_counted;

    for (genvar port = 0; port < Ports; port++) begin : g_port
      assign tag_same[port] = same_word(banks.word[port], tag_word);
      assign tag_counted[port] = banks.word[port].blocked == saturated(32'(tag_age) - Stages);

      a_intact :
      assert property (@(posedge clk) rst || !tag_out[port] || (tag_same[port] && tag_counted[port]));

      a_own_bank :
      assert property (@(posedge clk) rst || !banks.valid[port] || banks.word[port].bank == port);
    end

    a_once :
    assert property (@(posedge clk)
        rst || tag_out == '0 || (tag_live && (tag_out & (tag_out - 1'b1)) == '0));
  end

endmodule
