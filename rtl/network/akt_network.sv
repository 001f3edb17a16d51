// Omega network that carries lane words to their banks. It has log2 N stages
// of N/2 self-routing 2x2 elements with a perfect shuffle in front of every
// stage, and stage s steers on bank bit log2 N - 1 - s, so a word leaves on
// the port named by its bank. Ready is a flop at every stage, a word moves one
// stage per cycle when nothing blocks it, and no word is ever dropped.
module akt_network
  import akt_pkg::*;
#(
    parameter int NUM_PORTS = 16
) (
    input logic             clk,
    input logic             rst,
          akt_net_if.sink   in_ports,
          akt_net_if.source out_ports
);

  localparam int Stages = $clog2(NUM_PORTS);
  localparam int Elements = NUM_PORTS / 2;

  if (NUM_PORTS < 2 || NUM_PORTS > MaxLinks || 2 ** Stages != NUM_PORTS) begin : g_bad_size
    $error("akt_network: NUM_PORTS %0d is not a power of two from 2 to %0d", NUM_PORTS, MaxLinks);
  end

  // Rotate the position left by one bit
  function automatic int shuffle(int position);
    return ((position << 1) | (position >> (Stages - 1))) & (NUM_PORTS - 1);
  endfunction

  // Count blocked cycles from zero whatever the lane sent
  function automatic net_word_t clear_blocked(net_word_t word);
    clear_blocked = word;
    clear_blocked.blocked = '0;
  endfunction

  // Stage inputs after the shuffle, and stage outputs
  logic      [Stages-1:0][NUM_PORTS-1:0] stage_in_valid;
  net_word_t [Stages-1:0][NUM_PORTS-1:0] stage_in_word;
  logic      [Stages-1:0][NUM_PORTS-1:0] stage_in_ready;
  logic      [Stages-1:0][NUM_PORTS-1:0] stage_out_valid;
  net_word_t [Stages-1:0][NUM_PORTS-1:0] stage_out_word;
  logic      [Stages-1:0][NUM_PORTS-1:0] stage_out_ready;

  for (genvar stage = 0; stage < Stages; stage++) begin : g_stage

    // Shuffle
    for (genvar position = 0; position < NUM_PORTS; position++) begin : g_shuffle
      if (stage == 0) begin : g_first
        assign stage_in_valid[stage][shuffle(position)] = in_ports.valid[position];
        assign stage_in_word[stage][shuffle(position)] = clear_blocked(in_ports.word[position]);

        // Ready is held low in reset, because in its first cycle the flop
        // still shows the space from before it
        assign in_ports.ready[position] = stage_in_ready[stage][shuffle(position)] && !rst;
      end else begin : g_inner
        assign stage_in_valid[stage][shuffle(position)] = stage_out_valid[stage-1][position];
        assign stage_in_word[stage][shuffle(position)] = stage_out_word[stage-1][position];
        assign stage_out_ready[stage-1][position] = stage_in_ready[stage][shuffle(position)];
      end
    end

    // Elements
    for (genvar element = 0; element < Elements; element++) begin : g_element
      akt_switch_element #(
          .ROUTE_BIT(Stages - 1 - stage)
      ) u_element (
          .clk(clk),
          .rst(rst),
          .in_valid(stage_in_valid[stage][2*element+:2]),
          .in_word(stage_in_word[stage][2*element+:2]),
          .in_ready(stage_in_ready[stage][2*element+:2]),
          .out_valid(stage_out_valid[stage][2*element+:2]),
          .out_word(stage_out_word[stage][2*element+:2]),
          .out_ready(stage_out_ready[stage][2*element+:2])
      );
    end
  end

  // Banks, with valid held low in reset for the same reason
  assign out_ports.valid = stage_out_valid[Stages-1] & {NUM_PORTS{!rst}};
  assign out_ports.word = stage_out_word[Stages-1];
  assign stage_out_ready[Stages-1] = out_ports.ready;

endmodule
