// First-stage steering of one queue pair. Both lanes are offered when their
// words differ in bank MSB, so the element never blocks them against each
// other. Otherwise one lane is offered and the turn alternates.
module akt_queue_pair_steer (
    input logic clk,
    input logic rst,

    input  logic [1:0] candidate,
    input  logic [1:0] bank_msb,
    input  logic [1:0] ready,
    output logic [1:0] offer
);

  logic conflict;
  logic turn;
  logic pick;

  assign conflict = candidate[0] && candidate[1] && bank_msb[0] == bank_msb[1];

  // Give the turn away when its port is full and the other one has space
  always_comb begin
    pick = turn;
    if (!ready[turn] && ready[!turn]) begin
      pick = !turn;
    end
  end

  always_comb begin
    if (conflict) begin
      offer = pick ? 2'b10 : 2'b01;
    end else begin
      offer = candidate;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      turn <= 1'b0;
    end else if (conflict && ready[pick]) begin
      turn <= !pick;
    end
  end

endmodule
