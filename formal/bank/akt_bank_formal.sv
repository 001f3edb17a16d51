// Proof harness of one bank front end with its cell allocator
module akt_bank_formal
  import akt_pkg::*;
#(
    parameter int NUM_LINKS = 2
) (
    input logic                      clk,
    input logic                      rst,
    input logic                      in_valid,
    input net_word_t                 in_word,
    input logic                      grant,
    input logic                      walk_valid,
    input cell_t                     walk_cell,
    input logic      [ WalkTagW-1:0] walk_tag,
    input logic                      offer,
    input cell_t                     offer_head,
    input logic      [NUM_LINKS-1:0] cluster_enable
);

  localparam int Cells = BankCells;
  localparam int IndexW = $clog2(Cells);
  localparam int RankW = IndexW + 1;
  localparam int LinkSelW = $clog2(NUM_LINKS);

  typedef logic [RankW-1:0] rank_t;

  // Where the harness believes a cell is
  typedef enum logic [2:0] {
    CELL_UNUSED,
    CELL_FREE,
    CELL_PREFETCH,
    CELL_OPEN,
    CELL_CLOSED,
    CELL_SPLICE,
    CELL_PAIR
  } place_e;

  // Bank under proof. The cluster enable is free in every cycle, which only
  // widens what the proof covers.
  akt_cfg_if #(.NUM_LINKS(NUM_LINKS)) cfg ();
  akt_net_if #(.NUM_PORTS(1)) net ();
  akt_quota_if #(.NUM_BANKS(1)) quota ();
  akt_dir_wr_if #(.NUM_BANKS(1)) dir_wr ();
  akt_walk_if #(.NUM_BANKS(1)) walk ();
  akt_splice_if #(.NUM_BANKS(1)) splice ();
  akt_stat_if #(.NUM_LINKS(1)) stat ();
  akt_ecc_if #(.NUM_BANKS(1)) ecc ();
  akt_alloc_if alloc ();

  assign cfg.cluster_enable = cluster_enable;
  assign net.valid[0] = in_valid;
  assign net.word[0] = in_word;
  assign quota.acquire_grant[0] = grant;
  assign walk.req_valid[0] = walk_valid;
  assign walk.req_cell[0] = walk_cell;
  assign walk.req_tag[0] = walk_tag;
  assign walk.req_source[0] = WALK_FROM_SLOT;
  assign ecc.inject_valid = 1'b0;
  assign ecc.inject_bank = '0;
  assign ecc.inject_ram = ECC_RAM_DATA;
  assign ecc.inject_mask = '0;

  akt_bank_frontend #(
      .NUM_LINKS (NUM_LINKS),
      .RING_DEPTH(8),
      .BANK      (0)
  ) u_frontend (
      .clk(clk),
      .rst(rst),
      .block_rst(rst),
      .cfg(cfg.unit),
      .net(net.sink),
      .quota(quota.bank),
      .dir_wr(dir_wr.bank),
      .walk(walk.bank),
      .splice(splice.bank),
      .stat(stat.banks),
      .ecc(ecc.banks),
      .alloc(alloc.frontend)
  );

  akt_cell_allocator #(
      .NUM_LINKS(NUM_LINKS)
  ) u_allocator (
      .clk  (clk),
      .rst  (rst),
      .alloc(alloc.allocator)
  );

  // Allocator state
  logic [IndexW:0] never_used;
  logic [IndexW:0] free_count;
  logic [2:0] prefetch_count;
  logic [1:0] prefetch_read;
  logic [1:0] prefetch_write;
  cell_t [3:0] prefetch;
  cell_t free_head;
  cell_t free_tail;
  logic splice_valid;
  cell_t splice_head;
  cell_t splice_tail;
  logic [ListCountW-1:0] splice_count;
  logic splice_done;
  logic pop_fresh;
  logic pop_list;
  cell_t [NUM_LINKS-1:0] list_head;
  cell_t [NUM_LINKS-1:0] list_tail;
  logic [NUM_LINKS-1:0][ListCountW-1:0] list_count;
  logic [NUM_LINKS-1:0] pair_valid;
  cell_t [NUM_LINKS-1:0] pair_cell;
  cell_t [Cells-1:0] link_mem;

  assign never_used = u_allocator.never_used_q;
  assign free_count = u_allocator.free_count_q;
  assign prefetch_count = u_allocator.prefetch_count_q;
  assign prefetch_read = u_allocator.prefetch_read_q;
  assign prefetch_write = u_allocator.prefetch_write_q;
  assign free_head = u_allocator.head;
  assign free_tail = u_allocator.free_tail_q;
  assign splice_valid = u_allocator.splice_valid_q;
  assign splice_head = u_allocator.splice_head_q;
  assign splice_tail = u_allocator.splice_tail_q;
  assign splice_count = u_allocator.splice_count_q;
  assign splice_done = u_allocator.splice_done;
  assign pop_fresh = u_allocator.pop_fresh;
  assign pop_list = u_allocator.pop_list;
  assign link_mem = u_frontend.u_link_ram.mem;

  for (genvar entry = 0; entry < 4; entry++) begin : g_prefetch
    assign prefetch[entry] = u_allocator.prefetch_q[entry];
  end

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_list
    assign list_head[link]  = u_allocator.list_head_q[link];
    assign list_tail[link]  = u_allocator.list_tail_q[link];
    assign list_count[link] = u_allocator.list_count_q[link];
    assign pair_valid[link] = u_allocator.pair_valid_q[link];
    assign pair_cell[link]  = u_allocator.pair_cell_q[link];
  end

  // Link of a cell once the write stage has written it
  logic front_write;
  cell_t front_write_cell;
  cell_t front_write_data;
  cell_t [Cells-1:0] next_of;

  assign front_write = u_frontend.link_we_q;
  assign front_write_cell = u_frontend.link_waddr_q;
  assign front_write_data = u_frontend.link_wdata_q;

  for (genvar index = 0; index < Cells; index++) begin : g_next
    assign next_of[index] = (front_write && front_write_cell == CellW'(index)) ? front_write_data :
        link_mem[index];
  end

  // Start in reset, then run
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // Shadow of every cell: its place, its list and its rank in that list.
  // An open list is named by its link, a closed or spliced one by its head
  // cell, and the prefetch queue ranks from its read end. A closed list also
  // keeps its length and tail in every cell, as the collector would.
  place_e [Cells-1:0] place_q;
  cell_t [Cells-1:0] list_q;
  rank_t [Cells-1:0] rank_q;
  logic [Cells-1:0][ListCountW-1:0] length_q;
  cell_t [Cells-1:0] tail_q;

  logic append;
  logic append_pair;
  logic append_size;
  cell_t second_cell;
  logic close;
  logic [LinkSelW-1:0] link_sel;
  logic splice_accept;
  logic push;
  cell_t push_cell;
  rank_t push_rank;

  assign append = alloc.append;
  assign append_pair = alloc.append_pair;
  assign append_size = alloc.append_size;
  assign second_cell = prefetch[prefetch_read+1'b1];
  assign close = alloc.close;
  assign link_sel = alloc.link[LinkSelW-1:0];
  assign splice_accept = alloc.splice_valid && alloc.splice_ready;
  assign push = pop_fresh || pop_list;
  assign push_cell = pop_fresh ? CellW'(never_used) : free_head;
  assign push_rank = rank_t'(prefetch_count) - rank_t'(append) - rank_t'(append_pair);

  always_ff @(posedge clk) begin
    for (int index = 0; index < Cells; index++) begin
      if (rst) begin
        place_q[index]  <= CELL_UNUSED;
        list_q[index]   <= '0;
        rank_q[index]   <= '0;
        length_q[index] <= '0;
        tail_q[index]   <= '0;
      end else begin
        unique case (place_q[index])
          CELL_UNUSED: begin
            if (push && push_cell == CellW'(index)) begin
              place_q[index] <= CELL_PREFETCH;
              rank_q[index]  <= push_rank;
            end
          end
          CELL_FREE: begin
            if (push && push_cell == CellW'(index)) begin
              place_q[index] <= CELL_PREFETCH;
              rank_q[index]  <= push_rank;
            end else begin
              rank_q[index] <= rank_q[index] - rank_t'(pop_list);
            end
          end
          CELL_PREFETCH: begin
            if (append && alloc.free_cell == CellW'(index)) begin
              place_q[index] <= CELL_OPEN;
              list_q[index]  <= CellW'(link_sel);
              rank_q[index]  <= rank_t'(list_count[link_sel]);
            end else if (append_pair && second_cell == CellW'(index)) begin
              place_q[index] <= CELL_PAIR;
              list_q[index]  <= CellW'(link_sel);
              rank_q[index]  <= '0;
            end else begin
              rank_q[index] <= rank_q[index] - rank_t'(append) - rank_t'(append_pair);
            end
          end
          CELL_PAIR: begin
            if (append_size && list_q[index] == CellW'(link_sel)) begin
              place_q[index] <= CELL_OPEN;
              rank_q[index]  <= rank_t'(list_count[link_sel]);
            end
          end
          CELL_OPEN: begin
            if (close && list_q[index] == CellW'(link_sel)) begin
              place_q[index]  <= CELL_CLOSED;
              list_q[index]   <= list_head[link_sel];
              length_q[index] <= list_count[link_sel];
              tail_q[index]   <= list_tail[link_sel];
            end
          end
          CELL_CLOSED: begin
            if (splice_accept && list_q[index] == alloc.splice_head) begin
              place_q[index] <= CELL_SPLICE;
            end
          end
          CELL_SPLICE: begin
            if (splice_done) begin
              place_q[index]  <= CELL_FREE;
              list_q[index]   <= '0;
              length_q[index] <= '0;
              tail_q[index]   <= '0;
              rank_q[index]   <= rank_q[index] + rank_t'(free_count) - rank_t'(pop_list);
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // Collector. It offers any closed list, whole, and holds the offer until
  // the bank takes it.
  logic  offer_valid_q;
  cell_t offer_head_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      offer_valid_q <= 1'b0;
    end else if (!offer_valid_q && offer) begin
      offer_valid_q <= 1'b1;
      offer_head_q  <= offer_head;
    end else if (splice.valid[0] && splice.ready[0]) begin
      offer_valid_q <= 1'b0;
    end
  end

  assign splice.valid[0] = offer_valid_q;
  assign splice.head[0]  = offer_head_q;
  assign splice.tail[0]  = tail_q[offer_head_q];
  assign splice.count[0] = length_q[offer_head_q];

  // Environment
  always_comb begin
    assume (rst == !started);
    assume (in_word.link < NUM_LINKS);
    // The queue sends a size word right behind its origin word, so no close
    // of the link comes between them
    if (u_frontend.head_valid && !u_frontend.is_hit) begin
      assume (!pair_valid[link_sel]);
    end
    if (offer) begin
      assume (place_q[offer_head] == CELL_CLOSED);
      assume (rank_q[offer_head] == '0);
    end
  end

  // Where each structure of the bank starts, ends and how long it is
  function automatic logic [ListCountW-1:0] length_of(int index);
    unique case (place_q[index])
      CELL_FREE: return ListCountW'(free_count);
      CELL_OPEN: return list_count[list_q[index][LinkSelW-1:0]];
      CELL_CLOSED: return length_q[index];
      CELL_SPLICE: return splice_count;
      default: return '0;
    endcase
  endfunction

  // Each structure holds exactly the cells the shadow puts there, in the
  // shadow's order. Every cell of a list below its last rank links to the
  // cell of the next rank, and the list's head and tail have ranks 0 and
  // length - 1, so the ranks of a list run without a gap.
  logic places_hold;

  always_comb begin
    places_hold = 1'b1;

    places_hold &= never_used <= (IndexW + 1)'(Cells);
    places_hold &= free_count <= (IndexW + 1)'(Cells);
    places_hold &= prefetch_count <= 3'd4;
    places_hold &= prefetch_write == prefetch_read + prefetch_count[1:0];
    places_hold &= free_count != '0 || !u_allocator.head_pending_q;
    places_hold &= !splice_valid || splice_count != '0;

    for (int index = 0; index < Cells; index++) begin
      places_hold &= (place_q[index] == CELL_UNUSED) == ((IndexW + 1)'(index) >= never_used);

      unique case (place_q[index])
        CELL_UNUSED, CELL_FREE, CELL_PREFETCH: places_hold &= list_q[index] == '0;
        CELL_OPEN: places_hold &= list_q[index] < NUM_LINKS;
        CELL_CLOSED: begin
          places_hold &= length_q[index] != '0;
          places_hold &= place_q[list_q[index]] == CELL_CLOSED && rank_q[list_q[index]] == '0 &&
              list_q[list_q[index]] == list_q[index];
          places_hold &= length_q[list_q[index]] == length_q[index] &&
              tail_q[list_q[index]] == tail_q[index];
          places_hold &= place_q[tail_q[index]] == CELL_CLOSED &&
              list_q[tail_q[index]] == list_q[index] &&
              ListCountW'(rank_q[tail_q[index]]) == length_q[index] - 1'b1;
        end
        CELL_SPLICE: places_hold &= splice_valid && list_q[index] == splice_head;
        CELL_PAIR: begin
          places_hold &= list_q[index] < NUM_LINKS && rank_q[index] == '0;
          places_hold &= pair_valid[list_q[index][LinkSelW-1:0]] &&
              pair_cell[list_q[index][LinkSelW-1:0]] == CellW'(index);
        end
        default: places_hold = 1'b0;
      endcase

      if (place_q[index] == CELL_PREFETCH) begin
        places_hold &= rank_q[index] < rank_t'(prefetch_count);
        places_hold &= prefetch[prefetch_read+rank_q[index][1:0]] == CellW'(index);
      end

      if (place_q[index] inside {CELL_FREE, CELL_OPEN, CELL_CLOSED, CELL_SPLICE}) begin
        places_hold &= ListCountW'(rank_q[index]) < length_of(index);
        if (ListCountW'(rank_q[index]) != length_of(index) - 1'b1) begin
          places_hold &= place_q[next_of[index]] == place_q[index] &&
              list_q[next_of[index]] == list_q[index] &&
              rank_q[next_of[index]] == rank_q[index] + 1'b1;
          if (place_q[index] == CELL_CLOSED) begin
            places_hold &= length_q[next_of[index]] == length_q[index] &&
                tail_q[next_of[index]] == tail_q[index];
          end
        end
      end
    end

    // Prefetch entries
    for (int entry = 0; entry < 4; entry++) begin
      if (entry < prefetch_count) begin
        places_hold &= place_q[prefetch[prefetch_read+2'(entry)]] == CELL_PREFETCH &&
            rank_q[prefetch[prefetch_read+2'(entry)]] == rank_t'(entry);
      end
    end

    // Heads and tails
    if (free_count != '0) begin
      places_hold &= place_q[free_head] == CELL_FREE && rank_q[free_head] == '0;
      places_hold &= place_q[free_tail] == CELL_FREE &&
          rank_q[free_tail] == rank_t'(free_count) - 1'b1;
    end
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (list_count[link] != '0) begin
        places_hold &= place_q[list_head[link]] == CELL_OPEN &&
            list_q[list_head[link]] == CellW'(link) && rank_q[list_head[link]] == '0;
        places_hold &= place_q[list_tail[link]] == CELL_OPEN &&
            list_q[list_tail[link]] == CellW'(link) &&
            ListCountW'(rank_q[list_tail[link]]) == list_count[link] - 1'b1;
      end
    end
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (pair_valid[link]) begin
        places_hold &= place_q[pair_cell[link]] == CELL_PAIR &&
            list_q[pair_cell[link]] == CellW'(link) && list_count[link] != '0;
      end
    end
    if (splice_valid) begin
      places_hold &= place_q[splice_head] == CELL_SPLICE && rank_q[splice_head] == '0;
      places_hold &= place_q[splice_tail] == CELL_SPLICE &&
          ListCountW'(rank_q[splice_tail]) == splice_count - 1'b1;
    end
    if (offer_valid_q) begin
      places_hold &= place_q[offer_head_q] == CELL_CLOSED && rank_q[offer_head_q] == '0;
    end
  end

  // Free, held and in-flight cells add up to the bank. Summed wide, so that
  // no term can wrap the total.
  localparam int TotalW = ListCountW + 4;

  logic [TotalW-1:0] total;
  logic total_holds;

  always_comb begin
    total = TotalW'(free_count) + TotalW'(prefetch_count) + TotalW'(Cells) - TotalW'(never_used);
    total_holds = 1'b1;
    for (int link = 0; link < NUM_LINKS; link++) begin
      total += TotalW'(list_count[link]) + TotalW'(pair_valid[link]);
      total_holds &= list_count[link] <= ListCountW'(Cells);
    end
    for (int index = 0; index < Cells; index++) begin
      if (place_q[index] == CELL_CLOSED && rank_q[index] == '0) begin
        total += TotalW'(length_q[index]);
      end
      if (place_q[index] == CELL_CLOSED) begin
        total_holds &= length_q[index] <= ListCountW'(Cells);
      end
    end
    if (splice_valid) begin
      total += TotalW'(splice_count);
      total_holds &= splice_count <= ListCountW'(Cells);
    end
    total_holds &= never_used <= (IndexW + 1)'(Cells);
    total_holds &= total == TotalW'(Cells);
  end

  // Two cells of one list never share a rank
  logic ranks_hold;

  always_comb begin
    ranks_hold = 1'b1;
    for (int index = 0; index < Cells; index++) begin
      for (int peer = index + 1; peer < Cells; peer++) begin
        if (place_q[index] == place_q[peer] && list_q[index] == list_q[peer] &&
            place_q[index] != CELL_UNUSED) begin
          ranks_hold &= rank_q[index] != rank_q[peer];
        end
      end
    end
  end

  // The directory receives the closed list's head, tail and count
  logic closed_valid_q;
  cell_t closed_head_q;
  cell_t closed_tail_q;
  logic [ListCountW-1:0] closed_count_q;
  logic entry_holds;

  always_ff @(posedge clk) begin
    if (rst) begin
      closed_valid_q <= 1'b0;
    end else begin
      closed_valid_q <= close;
    end
    closed_head_q  <= list_head[link_sel];
    closed_tail_q  <= list_tail[link_sel];
    closed_count_q <= list_count[link_sel];
  end

  assign entry_holds = !dir_wr.valid[0] || (closed_valid_q &&
      dir_wr.entry[0].count == closed_count_q &&
      (closed_count_q == '0 || (dir_wr.entry[0].head == closed_head_q &&
                                dir_wr.entry[0].tail == closed_tail_q)));

  // Unconfirmed cells are those whose checks are still on their way: the
  // pops with a read in the last two cycles, and a pop without a read
  // chased from the read two cycles ago
  logic [2:0] unconfirmed;
  logic [2:0] checks_due;
  logic confirmed_holds;

  assign unconfirmed = prefetch_count - u_allocator.confirmed_count_q;
  assign checks_due = 3'(u_allocator.pop_read1_q) + 3'(u_allocator.pop_read2_q) +
      3'(u_allocator.pop_list1_q && !u_allocator.pop_read1_q && u_allocator.pop_read2_q);
  assign confirmed_holds = u_allocator.confirmed_count_q <= prefetch_count &&
      unconfirmed == checks_due;

  // No error is injected, so every pointer read checks clean and nothing is
  // retired or replayed
  logic clean_holds;

  assign clean_holds = !u_frontend.inject_match_q &&
      u_frontend.pointer_status_q == ECC_CLEAN && u_allocator.retired_q == '0 &&
      (!u_frontend.link_read1_q || u_frontend.link_check_syndrome == '0) &&
      !u_allocator.read_void1_q && u_allocator.head_pending_q == u_allocator.pop_read1_q &&
      (!u_allocator.pop_read1_q || u_allocator.pop_list1_q) && confirmed_holds;


  always_comb begin
    if (started && !rst) begin
      a_clean : assert (clean_holds);
      a_total : assert (total_holds);
      a_places : assert (places_hold);
      a_ranks : assert (ranks_hold);
      a_entry : assert (entry_holds);
    end
  end

  // Reached: a cell back from a closed list, a splice onto a non-empty free
  // list and a free-list pop that reads the link RAM
  always_comb begin
    if (started && !rst) begin
      c_splice_append : cover (splice_done && free_count != '0);
      c_pop_read : cover (u_allocator.pop_read);
      c_pop_last : cover (pop_list && !u_allocator.pop_read);
      c_pair_size : cover (append_size && free_count != '0);
    end
  end

endmodule
