// The bank front ends with their cell allocators, one pair per bank
module akt_banks #(
    parameter int NUM_BANKS  = 16,
    parameter int RING_DEPTH = 512
) (
    input logic clk,
    input logic rst,
    input logic block_rst,
    akt_cfg_if.unit cfg,
    akt_net_if.sink net,
    akt_quota_if.bank quota,
    akt_dir_wr_if.bank dir_wr,
    akt_walk_if.bank walk,
    akt_splice_if.bank splice,
    akt_stat_if.banks stat,
    akt_ecc_if.banks ecc
);

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    akt_alloc_if alloc ();

    akt_bank_frontend #(
        .NUM_LINKS (NUM_BANKS),
        .RING_DEPTH(RING_DEPTH),
        .BANK      (bank)
    ) u_frontend (
        .clk(clk),
        .rst(rst),
        .block_rst(block_rst),
        .cfg(cfg),
        .net(net),
        .quota(quota),
        .dir_wr(dir_wr),
        .walk(walk),
        .splice(splice),
        .stat(stat),
        .ecc(ecc),
        .alloc(alloc)
    );

    akt_cell_allocator #(
        .NUM_LINKS(NUM_BANKS)
    ) u_allocator (
        .clk  (clk),
        .rst  (rst),
        .alloc(alloc)
    );
  end

endmodule
