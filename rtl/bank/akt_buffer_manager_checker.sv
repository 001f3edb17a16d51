// Assertions of the buffer manager's counts and limits
module akt_buffer_manager_checker
  import akt_pkg::*;
#(
    parameter int NUM_BANKS = 16
) (
    input logic clk,
    input logic rst,
    input logic [NUM_BANKS-1:0] acquire_valid,
    input logic [NUM_BANKS-1:0] acquire_grant,
    input logic [11:0] reserve[NUM_BANKS],
    input logic [11:0] cap[NUM_BANKS],
    input logic [11:0] pool,
    input logic [11:0] used[NUM_BANKS][NUM_BANKS],
    input logic [11:0] shared[NUM_BANKS],
    input logic [11:0] bank_used[NUM_BANKS],
    input logic release_valid[NUM_BANKS],
    input logic share_valid[NUM_BANKS],
    input logic [11:0] take[NUM_BANKS],
    input logic [11:0] release_used[NUM_BANKS],
    input logic [11:0] release_count[NUM_BANKS]
);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [15:0] used_sum;
    logic [15:0] excess_sum;

    always_comb begin
      used_sum   = '0;
      excess_sum = '0;
      for (int l = 0; l < NUM_BANKS; l++) begin
        used_sum += 16'(used[b][l]);
        if (used[b][l] > reserve[l]) begin
          excess_sum += 16'(used[b][l] - reserve[l]);
        end
      end
    end

    assert property (@(posedge clk) disable iff (rst) acquire_grant[b] |-> acquire_valid[b]);

    // Counts never go negative and stay inside their limits
    assert property (@(posedge clk) disable iff (rst)
        release_valid[b] |-> release_count[b] <= release_used[b]);
    assert property (@(posedge clk) disable iff (rst) take[b] <= shared[b]);
    assert property (@(posedge clk) disable iff (rst) shared[b] <= pool);
    assert property (@(posedge clk) disable iff (rst) bank_used[b] <= 12'(BankCells));
    assert property (@(posedge clk) disable iff (rst) used_sum == 16'(bank_used[b]));

    for (genvar l = 0; l < NUM_BANKS; l++) begin : g_link
      assert property (@(posedge clk) disable iff (rst)
          used[b][l] <= (reserve[l] > cap[l] ? reserve[l] : cap[l]));
    end

    // With no release in the pipeline the pool count is exact
    assert property (@(posedge clk) disable iff (rst)
        !release_valid[b] && !share_valid[b] && take[b] == '0 |-> 16'(shared[b]) == excess_sum);
  end

endmodule

bind akt_buffer_manager akt_buffer_manager_checker #(
    .NUM_BANKS(NUM_BANKS)
) u_manager_checker (
    .clk(clk),
    .rst(rst),
    .acquire_valid(quota.acquire_valid),
    .acquire_grant(quota.acquire_grant),
    .reserve(reserve_q),
    .cap(cap_q),
    .pool(pool_q),
    .used(used_q),
    .shared(shared_q),
    .bank_used(bank_used_q),
    .release_valid(release_valid_q),
    .share_valid(share_valid_q),
    .take(take_q),
    .release_used(release_used),
    .release_count(release_count_q)
);
