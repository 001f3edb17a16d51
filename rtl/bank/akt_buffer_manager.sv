// Buffer manager. Every bank counts the cells each link holds in it and the
// cells its links hold beyond their reserves (the shared pool). A link's
// reserve and cap in one bank are its programmed values divided by the number
// of banks. Grants are answered in the cycle they are asked, and freed cells
// return a few cycles after their release, which only makes the answers more
// cautious in between.
module akt_buffer_manager
  import akt_pkg::*;
#(
    parameter int NUM_BANKS = 16
) (
    input logic clk,
    input logic rst,
    akt_cfg_if.unit cfg,
    akt_quota_if.manager quota
);

  localparam int NumLinks = NUM_BANKS;
  localparam int ShiftW = $clog2(NUM_BANKS);
  localparam int LinkSelW = $clog2(NumLinks);
  localparam int UseW = $clog2(BankCells) + 1;
  localparam int PoolSumW = UseW + LinkSelW;
  localparam int GroupSize = 4;
  localparam int NumGroups = (NUM_BANKS + GroupSize - 1) / GroupSize;

  typedef logic [UseW-1:0] use_t;

  // Per-bank limits, from the configuration
  use_t reserve_q[NumLinks];
  use_t cap_q[NumLinks];
  use_t pool_q;
  logic [PoolSumW-1:0] reserve_sum;

  // Cell counts
  use_t used_q[NUM_BANKS][NumLinks];
  use_t shared_q[NUM_BANKS];
  use_t bank_used_q[NUM_BANKS];

  // Release pipeline: capture, apply to the link, work out the pool share,
  // take it off the pool
  logic release_valid_q[NUM_BANKS];
  logic [LinkSelW-1:0] release_link_q[NUM_BANKS];
  use_t release_count_q[NUM_BANKS];
  logic share_valid_q[NUM_BANKS];
  use_t share_used_q[NUM_BANKS];
  use_t share_count_q[NUM_BANKS];
  use_t share_reserve_q[NUM_BANKS];
  use_t take_q[NUM_BANKS];
  use_t release_used[NUM_BANKS];

  // Used-cell total
  logic [UsedCellsW:0] group_used_q[NumGroups];
  logic [UsedCellsW:0] used_cells_q;

  function automatic use_t clamp_limit(logic [QuotaW:0] programmed);
    logic [QuotaW:0] per_bank;
    per_bank = programmed >> ShiftW;
    return per_bank > (QuotaW + 1)'(BankCells) ? use_t'(BankCells) : use_t'(per_bank);
  endfunction

  // Limits
  always_comb begin
    reserve_sum = '0;
    for (int l = 0; l < NumLinks; l++) begin
      reserve_sum += PoolSumW'(reserve_q[l]);
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < NumLinks; l++) begin
      reserve_q[l] <= clamp_limit(cfg.link_reserve[l]);
      cap_q[l] <= clamp_limit(cfg.link_cap[l]);
    end
    pool_q <= reserve_sum >= PoolSumW'(BankCells) ? '0 : use_t'(PoolSumW'(BankCells) - reserve_sum);
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [LinkSelW-1:0] acquire_sel;
    use_t acquire_used;
    logic below_reserve;
    logic grant;
    logic same_link;
    use_t release_left;
    use_t excess;
    use_t take;

    // Grant
    assign acquire_sel = quota.acquire_link[b][LinkSelW-1:0];
    assign acquire_used = used_q[b][acquire_sel];
    assign below_reserve = acquire_used < reserve_q[acquire_sel];
    assign grant = quota.acquire_valid[b] &&
        (below_reserve || (acquire_used < cap_q[acquire_sel] && shared_q[b] < pool_q));
    assign quota.acquire_grant[b] = grant;

    // Release applied to the link, with a grant of the same cycle
    assign same_link = grant && acquire_sel == release_link_q[b];
    assign release_used[b] = used_q[b][release_link_q[b]] + use_t'(same_link);
    assign release_left = release_used[b] - release_count_q[b];

    // Share of the released cells that came from the pool
    assign excess = share_used_q[b] > share_reserve_q[b] ? share_used_q[b] - share_reserve_q[b] : '0;
    assign take = share_count_q[b] < excess ? share_count_q[b] : excess;

    always_ff @(posedge clk) begin
      if (rst) begin
        for (int l = 0; l < NumLinks; l++) begin
          used_q[b][l] <= '0;
        end
        shared_q[b] <= '0;
        bank_used_q[b] <= '0;
        release_valid_q[b] <= 1'b0;
        share_valid_q[b] <= 1'b0;
        take_q[b] <= '0;
      end else begin
        release_valid_q[b] <= quota.release_valid[b];
        share_valid_q[b] <= release_valid_q[b];
        take_q[b] <= share_valid_q[b] ? take : '0;

        if (grant && !(release_valid_q[b] && same_link)) begin
          used_q[b][acquire_sel] <= acquire_used + 1'b1;
        end
        if (release_valid_q[b]) begin
          used_q[b][release_link_q[b]] <= release_left;
        end

        shared_q[b] <= shared_q[b] + use_t'(grant && !below_reserve) - take_q[b];
        bank_used_q[b] <= bank_used_q[b] + use_t'(grant) -
            (release_valid_q[b] ? release_count_q[b] : '0);
      end
    end

    always_ff @(posedge clk) begin
      release_link_q[b] <= quota.release_link[b][LinkSelW-1:0];
      release_count_q[b] <= use_t'(quota.release_count[b]);
      share_used_q[b] <= release_used[b];
      share_count_q[b] <= release_count_q[b];
      share_reserve_q[b] <= reserve_q[release_link_q[b]];
    end
  end

  // Used-cell total over two stages
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int g = 0; g < NumGroups; g++) begin
        group_used_q[g] <= '0;
      end
      used_cells_q <= '0;
    end else begin
      for (int g = 0; g < NumGroups; g++) begin
        logic [UsedCellsW:0] sum;
        sum = '0;
        for (int i = 0; i < GroupSize; i++) begin
          if (g * GroupSize + i < NUM_BANKS) begin
            sum += (UsedCellsW + 1)'(bank_used_q[g*GroupSize+i]);
          end
        end
        group_used_q[g] <= sum;
      end
      begin
        logic [UsedCellsW:0] total;
        total = '0;
        for (int g = 0; g < NumGroups; g++) begin
          total += group_used_q[g];
        end
        used_cells_q <= total;
      end
    end
  end

  assign quota.used_cells = used_cells_q;

endmodule
