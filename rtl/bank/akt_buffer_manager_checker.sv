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
    input logic [NUM_BANKS-1:0] acquire_pair,
    input logic [11:0] reserve[NUM_BANKS],
    input logic [11:0] cap[NUM_BANKS],
    input logic [11:0] pool,
    input logic [11:0] used[NUM_BANKS][NUM_BANKS],
    input logic pending[NUM_BANKS],
    input logic pending_pair[NUM_BANKS],
    input logic [$clog2(NUM_BANKS)-1:0] pending_sel[NUM_BANKS],
    input logic [11:0] pending_used[NUM_BANKS],
    input logic [11:0] shared[NUM_BANKS],
    input logic release_valid[NUM_BANKS],
    input logic share_valid[NUM_BANKS],
    input logic [11:0] take[NUM_BANKS],
    input logic [11:0] release_used[NUM_BANKS],
    input logic [11:0] release_count[NUM_BANKS],
    input logic [16:0] used_cells
);

  // Cells held in each bank, from its grants and releases, and their total
  // as the used-cell count shows it two cycles later
  logic [11:0] bank_used_q[NUM_BANKS];
  logic [16:0] bank_total;
  logic [16:0] bank_total_q[2];

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        bank_used_q[b] <= '0;
      end
      bank_total_q[0] <= '0;
      bank_total_q[1] <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        bank_used_q[b] <= bank_used_q[b] + 12'(acquire_grant[b]) +
            12'(acquire_grant[b] && acquire_pair[b]) - (release_valid[b] ? release_count[b] : '0);
      end
      bank_total_q[0] <= bank_total;
      bank_total_q[1] <= bank_total_q[0];
    end
  end

  always_comb begin
    bank_total = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_total += 17'(bank_used_q[b]);
    end
  end

  assert property (@(posedge clk) disable iff (rst) used_cells == bank_total_q[1]);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [11:0] held[NUM_BANKS];
    logic [15:0] used_sum;
    logic [15:0] excess_sum;

    // Counts with the grant still being written back
    always_comb begin
      used_sum   = '0;
      excess_sum = '0;
      for (int l = 0; l < NUM_BANKS; l++) begin
        held[l] = used[b][l] + 12'(pending[b] && 32'(pending_sel[b]) == l) +
            12'(pending[b] && pending_pair[b] && 32'(pending_sel[b]) == l);
        used_sum += 16'(held[l]);
        if (held[l] > reserve[l]) begin
          excess_sum += 16'(held[l] - reserve[l]);
        end
      end
    end

    assert property (@(posedge clk) disable iff (rst) acquire_grant[b] |-> acquire_valid[b]);
    assert property (@(posedge clk) disable iff (rst) pending_pair[b] |-> pending[b]);

    // The write-back adds one to the count it was taken from
    assert property (@(posedge clk) disable iff (rst)
        pending[b] |-> pending_used[b] == used[b][pending_sel[b]]);

    // Counts never go negative and stay inside their limits
    assert property (@(posedge clk) disable iff (rst)
        release_valid[b] |-> release_count[b] <= release_used[b]);
    assert property (@(posedge clk) disable iff (rst) take[b] <= shared[b]);
    assert property (@(posedge clk) disable iff (rst) shared[b] <= pool);
    assert property (@(posedge clk) disable iff (rst) bank_used_q[b] <= 12'(BankCells));
    assert property (@(posedge clk) disable iff (rst) used_sum == 16'(bank_used_q[b]));

    for (genvar l = 0; l < NUM_BANKS; l++) begin : g_link
      assert property (@(posedge clk) disable iff (rst)
          held[l] <= (reserve[l] > cap[l] ? reserve[l] : cap[l]));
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
    .acquire_pair(quota.acquire_pair),
    .reserve(reserve_q),
    .cap(cap_q),
    .pool(pool_q),
    .used(used_q),
    .pending(pending_q),
    .pending_pair(pending_pair_q),
    .pending_sel(pending_sel_q),
    .pending_used(pending_used_q),
    .shared(shared_q),
    .release_valid(release_valid_q),
    .share_valid(share_valid_q),
    .take(take_q),
    .release_used(release_used),
    .release_count(release_count_q),
    .used_cells(quota.used_cells)
);
