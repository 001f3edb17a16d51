// Assertions for akt_match_patch
module akt_match_patch_checker #(
    parameter int CANDIDATES = 2,
    parameter int PTR_W = 3,
    parameter int SLOT_W = 4
) (
    input logic clk,
    input logic rst,

    input logic [CANDIDATES-1:0]             stage_ready,
    input logic [CANDIDATES-1:0][ PTR_W-1:0] stage_ptr,
    input logic [CANDIDATES-1:0][SLOT_W-1:0] stage_base,
    input logic [     PTR_W-1:0]             head_ptr,
    input logic [    SLOT_W-1:0]             head_base,
    input logic [CANDIDATES-1:0]             head_match
);

  // Stage two of each candidate, a cycle late
  logic [CANDIDATES-1:0] ready_q;
  logic [CANDIDATES-1:0][PTR_W-1:0] ptr_q;
  logic [CANDIDATES-1:0][SLOT_W-1:0] base_q;
  logic [CANDIDATES-1:0] expected;

  always_ff @(posedge clk) begin
    if (rst) begin
      ready_q <= '0;
    end else begin
      ready_q <= stage_ready;
    end
    ptr_q  <= stage_ptr;
    base_q <= stage_base;
  end

  for (genvar candidate = 0; candidate < CANDIDATES; candidate++) begin : g_expected
    assign expected[candidate] = ready_q[candidate] && ptr_q[candidate] == head_ptr &&
        base_q[candidate] == head_base;
  end

  // The match picked a cycle ahead equals the compare with the head as it is
  a_head_match :
  assert property (@(posedge clk) disable iff (rst) head_match == expected);

endmodule

bind akt_match_patch akt_match_patch_checker #(
    .CANDIDATES(Candidates),
    .PTR_W(ItemPtrW),
    .SLOT_W(SlotW)
) u_akt_match_patch_checker (
    .clk(clk),
    .rst(rst),
    .stage_ready(stage_ready),
    .stage_ptr(stage_ptr),
    .stage_base(stage_base),
    .head_ptr(item_ptr[0]),
    .head_base(item_base[0]),
    .head_match(patch_match_q)
);
