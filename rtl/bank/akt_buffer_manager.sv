// Buffer manager. Every bank counts the cells each link holds in it and the
// cells its links hold beyond their reserves (the shared pool). A link's
// reserve and cap in one bank are its programmed values divided by the number
// of banks. Grants are answered in the cycle they are asked, and freed cells
// return a few cycles after their release, which only makes the answers more
// cautious in between. A pair grant tests its second cell beside the first,
// with the counts the first cell leaves, and moves every count by two.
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
  localparam int GrantCountW = $clog2(2 * NUM_BANKS + 1);
  localparam int ExcessW = UseW + 1;

  typedef logic [UseW-1:0] use_t;
  typedef logic signed [ExcessW-1:0] excess_t;

  // Per-bank limits, from the configuration
  use_t reserve_q[NumLinks];
  use_t cap_q[NumLinks];
  use_t pool_q;

  // The same limits less one, floored at zero, for the second cell of a
  // pair, so that its tests are single compares like the first cell's
  use_t reserve_less_q[NumLinks];
  use_t cap_less_q[NumLinks];
  use_t pool_less_q;
  logic [PoolSumW-1:0] reserve_sum;

  // Cell counts. A grant's count is written back in the next cycle from
  // one adder per bank, and the count it was taken from waits beside it.
  use_t used_q[NUM_BANKS][NumLinks];
  logic pending_q[NUM_BANKS];
  logic pending_pair_q[NUM_BANKS];
  logic [LinkSelW-1:0] pending_sel_q[NUM_BANKS];
  use_t pending_used_q[NUM_BANKS];
  use_t shared_q[NUM_BANKS];

  // Release pipeline: capture, apply to the link, work out the pool share,
  // take it off the pool
  logic release_valid_q[NUM_BANKS];
  logic [LinkSelW-1:0] release_link_q[NUM_BANKS];
  use_t release_count_q[NUM_BANKS];
  logic share_valid_q[NUM_BANKS];
  excess_t share_excess_q[NUM_BANKS];
  logic [1:0] share_same_q[NUM_BANKS];
  use_t share_count_q[NUM_BANKS];
  use_t take_q[NUM_BANKS];
  use_t release_used[NUM_BANKS];

  // Used-cell total, kept as one count of grants less releases
  logic [NUM_BANKS-1:0] grant_q;
  logic [NUM_BANKS-1:0] grant_pair_q;
  logic [GrantCountW-1:0] grant_count_q;
  logic [UsedCellsW:0] group_release_q[NumGroups];
  logic [UsedCellsW:0] release_total_q;
  logic [UsedCellsW:0] used_cells_q;

  function automatic use_t clamp_limit(logic [QuotaW:0] programmed);
    logic [QuotaW:0] per_bank;
    per_bank = programmed >> ShiftW;
    return per_bank > (QuotaW + 1)'(BankCells) ? use_t'(BankCells) : use_t'(per_bank);
  endfunction

  function automatic use_t clamp_less(logic [QuotaW:0] programmed);
    use_t limit;
    limit = clamp_limit(programmed);
    return limit == '0 ? '0 : limit - 1'b1;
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
      reserve_less_q[l] <= clamp_less(cfg.link_reserve[l]);
      cap_less_q[l] <= clamp_less(cfg.link_cap[l]);
    end
    pool_q <= reserve_sum >= PoolSumW'(BankCells) ? '0 : use_t'(PoolSumW'(BankCells) - reserve_sum);
    pool_less_q <= reserve_sum >= PoolSumW'(BankCells - 1) ? '0 :
        use_t'(PoolSumW'(BankCells - 1) - reserve_sum);
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [LinkSelW-1:0] acquire_sel;
    use_t pending_next;
    use_t acquire_used;
    logic pair;
    logic below_reserve;
    logic pool_room;
    logic first_fits;
    logic second_below_reserve;
    logic second_pool_room;
    logic second_fits;
    logic grant;
    logic [1:0] grant_cells;
    logic [1:0] pool_cells;
    logic [LinkSelW-1:0] release_sel;
    use_t release_held;
    logic pending_released;
    logic same_link;
    use_t release_left;
    excess_t held_wide;
    excess_t reserve_wide;
    excess_t release_excess;
    excess_t same_wide;
    excess_t count_wide;
    excess_t excess;
    use_t take;
    (* keep *) use_t shared_less;
    (* keep *) use_t shared_more;
    (* keep *) use_t shared_more_pair;

    // Count of the link granted last cycle, written back in this one
    assign pending_next = pending_used_q[b] + (pending_pair_q[b] ? use_t'(2) : use_t'(1));

    // Grant. A link granted last cycle reads its count from the write-back.
    assign acquire_sel = quota.acquire_link[b][LinkSelW-1:0];
    assign acquire_used = pending_q[b] && pending_sel_q[b] == acquire_sel ?
        pending_next : used_q[b][acquire_sel];
    assign below_reserve = acquire_used < reserve_q[acquire_sel];
    assign pool_room = shared_q[b] < pool_q;
    assign first_fits = below_reserve || (acquire_used < cap_q[acquire_sel] && pool_room);

    // Second cell of a pair, with the link count one up and the pool count
    // one up when the first cell came from the pool
    assign pair = quota.acquire_pair[b];
    assign second_below_reserve = acquire_used < reserve_less_q[acquire_sel];
    assign second_pool_room = below_reserve ? pool_room : shared_q[b] < pool_less_q;
    assign second_fits = second_below_reserve ||
        (acquire_used < cap_less_q[acquire_sel] && second_pool_room);

    assign grant = quota.acquire_valid[b] && first_fits && (!pair || second_fits);
    assign quota.acquire_grant[b] = grant;
    assign grant_cells = pair ? 2'd2 : 2'd1;
    assign pool_cells = 2'(!below_reserve) + 2'(pair && !second_below_reserve);

    // Release applied to the link, taking in a write-back of the link. A
    // grant of the link in the same cycle is written back on top of the
    // count left in the next cycle, so the late grant reaches no count.
    assign release_sel = release_link_q[b];
    assign pending_released = pending_q[b] && pending_sel_q[b] == release_sel;
    assign release_held = pending_released ? pending_next : used_q[b][release_sel];
    assign release_left = release_held - release_count_q[b];
    assign same_link = grant && acquire_sel == release_sel;
    assign release_used[b] = release_held + (same_link ? use_t'(grant_cells) : '0);

    // Pool count after this cycle, formed every way from registers. Kept
    // apart, because synthesis would otherwise fold the choice back into
    // an adder whose carry is the late grant.
    assign shared_less = shared_q[b] - take_q[b];
    assign shared_more = shared_less + 1'b1;
    assign shared_more_pair = shared_less + use_t'(2);

    // Share of the released cells that came from the pool. The count over
    // the reserve is formed from registers in the release cycle, and the
    // grant of that cycle is added a cycle later, off the grant's path.
    assign held_wide = ExcessW'(release_held);
    assign reserve_wide = ExcessW'(reserve_q[release_sel]);
    assign release_excess = held_wide - reserve_wide;
    assign same_wide = ExcessW'(share_same_q[b]);
    assign count_wide = ExcessW'(share_count_q[b]);
    assign excess = share_excess_q[b] + same_wide;
    assign take = excess <= 0 ? '0 : excess > count_wide ? share_count_q[b] : use_t'(excess);

    always_ff @(posedge clk) begin
      if (rst) begin
        for (int l = 0; l < NumLinks; l++) begin
          used_q[b][l] <= '0;
        end
        pending_q[b] <= 1'b0;
        pending_pair_q[b] <= 1'b0;
        shared_q[b] <= '0;
        release_valid_q[b] <= 1'b0;
        share_valid_q[b] <= 1'b0;
        take_q[b] <= '0;
      end else begin
        release_valid_q[b] <= quota.release_valid[b];
        share_valid_q[b] <= release_valid_q[b];
        take_q[b] <= share_valid_q[b] ? take : '0;

        pending_q[b] <= grant;
        pending_pair_q[b] <= grant && pair;
        if (pending_q[b] && !(release_valid_q[b] && pending_released)) begin
          used_q[b][pending_sel_q[b]] <= pending_next;
        end
        if (release_valid_q[b]) begin
          used_q[b][release_sel] <= release_left;
        end

        if (!grant || pool_cells == 2'd0) begin
          shared_q[b] <= shared_less;
        end else if (pool_cells == 2'd1) begin
          shared_q[b] <= shared_more;
        end else begin
          shared_q[b] <= shared_more_pair;
        end
      end
    end

    always_ff @(posedge clk) begin
      pending_sel_q[b] <= acquire_sel;
      pending_used_q[b] <= release_valid_q[b] && same_link ? release_left : acquire_used;
      release_link_q[b] <= quota.release_link[b][LinkSelW-1:0];
      release_count_q[b] <= use_t'(quota.release_count[b]);
      share_excess_q[b] <= release_excess;
      share_same_q[b] <= same_link ? grant_cells : 2'd0;
      share_count_q[b] <= release_count_q[b];
    end
  end

  // Used-cell total. Grants reach it three cycles after they are given and
  // releases four cycles after they are asked, as per-bank counts summed
  // over two stages would.
  always_ff @(posedge clk) begin
    if (rst) begin
      grant_q <= '0;
      grant_pair_q <= '0;
      grant_count_q <= '0;
      for (int g = 0; g < NumGroups; g++) begin
        group_release_q[g] <= '0;
      end
      release_total_q <= '0;
      used_cells_q <= '0;
    end else begin
      grant_q <= quota.acquire_grant;
      grant_pair_q <= quota.acquire_grant & quota.acquire_pair;
      grant_count_q <= GrantCountW'($countones(grant_q)) + GrantCountW'($countones(grant_pair_q));
      for (int g = 0; g < NumGroups; g++) begin
        logic [UsedCellsW:0] sum;
        sum = '0;
        for (int i = 0; i < GroupSize; i++) begin
          if (g * GroupSize + i < NUM_BANKS && release_valid_q[g*GroupSize+i]) begin
            sum += (UsedCellsW + 1)'(release_count_q[g*GroupSize+i]);
          end
        end
        group_release_q[g] <= sum;
      end
      begin
        logic [UsedCellsW:0] total;
        total = '0;
        for (int g = 0; g < NumGroups; g++) begin
          total += group_release_q[g];
        end
        release_total_q <= total;
      end
      used_cells_q <= used_cells_q + (UsedCellsW + 1)'(grant_count_q) - release_total_q;
    end
  end

  assign quota.used_cells = used_cells_q;

endmodule
