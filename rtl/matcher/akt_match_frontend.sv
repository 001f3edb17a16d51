// Front end of one matcher context. We take the class's triggers in order,
// read each window's directory entries one crossing a cycle and apply the
// truncation rule per link. Every answer is written whole into one row of the
// entry table, and the link words go into one more row once the window is
// read. The sequencer turns a full buffer into items (header and link words,
// each with the number of lists after it) and gives every list a walk slot.
// A region-of-interest trigger adds the mask word to the header, and only the
// links in its mask get link words, lists and a share of the hit total. When a
// link of the fragment is clustered, the cluster mask word follows, and when a
// list of such a link in the window had hits masked, the masked-links word.
module akt_match_frontend
  import akt_pkg::*;
#(
    parameter int NUM_LINKS = 16,
    parameter int LIST_SLOTS = 16,
    parameter int ITEM_DEPTH = 8,
    localparam int SlotW = $clog2(LIST_SLOTS),
    localparam int LinkW = $clog2(NUM_LINKS)
) (
    input logic clk,
    input logic rst,

    // Triggers of this class
    input  logic      trig_valid,
    output logic      trig_ready,
    input  trig_rec_t trig_rec,

    // CLUSTER_ENABLE, stable while the data path is out of reset
    input logic [NUM_LINKS-1:0] cluster_enable,

    // Directory reads, answered in order with the entries by link
    output logic                       dir_req_valid,
    output xing_t                      dir_req_xing,
    input  logic                       dir_req_accept,
    input  logic                       list_valid,
    input  dir_entry_t [NUM_LINKS-1:0] list_entry,

    // Items to the output, item 0 first
    output logic [1:0]              item_valid,
    output logic [1:0][   HitW-1:0] item_data,
    output logic [1:0][WindowW-1:0] item_lists,
    output logic [1:0]              item_end,

    // Walk slot of a new list
    output logic                   alloc_valid,
    output logic  [     SlotW-1:0] alloc_slot,
    output logic  [     LinkW-1:0] alloc_bank,
    output cell_t                  alloc_head,
    output logic  [ListCountW-1:0] alloc_count,
    output logic                   alloc_first,
    output logic                   alloc_clustered,

    // Last list of a trigger
    output logic      trig_end_valid,
    output trig_idx_t trig_end_slot,
    output logic      trig_end_expired,

    // Progress of the output and the walker, counts of 0 to 2
    input logic [1:0] items_popped,
    input logic [1:0] slots_retired,
    input logic       done_room,

    output logic busy
);

  localparam int WindowRows = 1 << WindowW;
  localparam int EntryW = CellW + ListCountW;
  localparam int LinkInfoW = $bits(list_flags_t) + 1 + LinkDropW + ListCountW;
  localparam int TileW = 64;
  localparam int TableDepth = 128;
  localparam int TableAddrW = $clog2(TableDepth);
  localparam int RowBits = NUM_LINKS * (EntryW > LinkInfoW ? EntryW : LinkInfoW);
  localparam int TableTiles = (RowBits + TileW - 1) / TileW;
  localparam int TableW = TableTiles * TileW;
  localparam int ItemCountW = $clog2(ITEM_DEPTH + 1);
  localparam int NumGroups = (NUM_LINKS + 3) / 4;
  localparam int GroupSumW = ListCountW + 2;
  localparam int TotalW = 16;
  localparam int DropSumW = DropW + 2;

  typedef enum logic [1:0] {
    FE_IDLE,
    FE_READ,
    FE_TOTAL,
    FE_STORE
  } fe_state_e;

  typedef enum logic [2:0] {
    SEQ_HEAD0,
    SEQ_HEAD1,
    SEQ_MASK,
    SEQ_CLUSTER,
    SEQ_MASKED,
    SEQ_LINKS
  } seq_phase_e;

  // Table rows: {buffer, link row, crossing index}
  function automatic logic [TableAddrW-1:0] table_row(input logic buffer, input logic link_part,
                                                      input logic [WindowW-1:0] index);
    return TableAddrW'({buffer, link_part, index});
  endfunction

  function automatic logic [LinkDropW-1:0] saturate_drop(input logic [DropSumW-1:0] sum);
    return sum[DropSumW-1:LinkDropW] != '0 ? '1 : sum[LinkDropW-1:0];
  endfunction

  // Buffers
  logic [1:0] buffer_full;
  logic write_buffer;
  logic read_buffer;
  trig_rec_t [1:0] meta;
  logic [1:0][TotalW-1:0] total_hits;
  logic [1:0][NUM_LINKS-1:0][WindowRows-1:0] list_mask;
  logic [1:0][NUM_LINKS-1:0] masked_links;
  logic [1:0] masked_any;

  // Directory pass
  fe_state_e fe_state;
  xing_t window_first;
  logic [WindowW-1:0] window_size;
  logic [NUM_LINKS-1:0] pass_links;
  logic [WindowW-1:0] issue_index;
  logic [WindowW-1:0] response_index;
  logic trig_fire;
  logic list_write;
  logic last_response;

  // Per-link accumulators
  logic [NUM_LINKS-1:0][ListCountW-1:0] acc_count;
  logic [NUM_LINKS-1:0][LinkDropW-1:0] acc_dropped;
  list_flags_t [NUM_LINKS-1:0] acc_flags;
  logic [NUM_LINKS-1:0] acc_ended;
  logic [NUM_LINKS-1:0] acc_truncated;
  logic [NUM_LINKS-1:0] acc_masked;
  logic [NUM_LINKS-1:0][ListCountW-1:0] list_take;
  logic [NUM_LINKS-1:0] list_takes;
  logic [NumGroups-1:0][GroupSumW-1:0] group_sum;

  // Entry table
  logic table_re;
  logic [TableAddrW-1:0] table_raddr;
  logic [TableW-1:0] table_rdata;
  logic table_we;
  logic [TableAddrW-1:0] table_waddr;
  logic [TableW-1:0] table_wdata;
  logic [TableW-1:0] entry_row;
  logic [TableW-1:0] link_row;

  assign trig_ready = fe_state == FE_IDLE && !buffer_full[write_buffer] && !rst;
  assign trig_fire = trig_valid && trig_ready;
  assign dir_req_valid = fe_state == FE_READ && issue_index != window_size && !rst;
  assign dir_req_xing = window_first + xing_t'(issue_index);
  assign list_write = list_valid && fe_state == FE_READ;
  assign last_response = response_index == window_size - 1'b1;

  // Truncation rule
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    logic                  clustered;
    logic [ListCountW-1:0] room;
    logic [ListCountW-1:0] count;
    logic [  ListCountW:0] count_sum;
    logic                  over;
    logic                  cut;
    logic [  DropSumW-1:0] dropped_base;
    logic [  DropSumW-1:0] dropped_ended;
    logic [  DropSumW-1:0] dropped_over;
    logic [ LinkDropW-1:0] base_capped;
    logic [ LinkDropW-1:0] ended_capped;
    logic [ LinkDropW-1:0] over_capped;

    // The list overflows the part when count + taken reaches 4096, and the
    // part then holds 4095. The flags and the list mask follow the carry
    // rather than the take, so no compare waits for the take's select. A
    // clustered list that overflows is not taken at all, because a cut inside
    // it could split a cluster.
    assign clustered = cluster_enable[link];
    assign count = list_entry[link].count;
    assign room = ~acc_count[link];
    assign count_sum = (ListCountW + 1)'(count) + (ListCountW + 1)'(acc_count[link]);
    assign over = count_sum[ListCountW];
    assign list_take[link] = acc_ended[link] || (over && clustered) ? '0 : (over ? room : count);
    assign cut = acc_ended[link] ? count != '0 : over;
    assign list_takes[link] = !acc_ended[link] &&
        (over ? !clustered && acc_count[link] != '1 : count != '0);

    // The dropped count and the cut hits saturate together, as one sum. The
    // three cases (part ended, cut, whole list taken) are summed and
    // saturated side by side, and the carry only chooses.
    assign dropped_base = DropSumW'(acc_dropped[link]) + DropSumW'(list_entry[link].dropped);
    assign dropped_ended = dropped_base + DropSumW'(count);
    assign dropped_over = dropped_base + DropSumW'(count) - DropSumW'(room);
    assign base_capped = saturate_drop(dropped_base);
    assign ended_capped = saturate_drop(dropped_ended);
    assign over_capped = saturate_drop(dropped_over);

    always_ff @(posedge clk) begin
      if (trig_fire) begin
        acc_count[link] <= '0;
        acc_dropped[link] <= '0;
        acc_flags[link] <= '0;
        acc_ended[link] <= 1'b0;
        acc_truncated[link] <= 1'b0;
        acc_masked[link] <= 1'b0;
      end else if (list_write) begin
        if (!acc_ended[link] && !(over && clustered)) begin
          acc_count[link] <= over ? '1 : count_sum[ListCountW-1:0];
        end
        acc_dropped[link] <= acc_ended[link] || (over && clustered) ? ended_capped :
            (over ? over_capped : base_capped);
        acc_flags[link] <= acc_flags[link] | list_entry[link].flags;
        acc_ended[link] <= acc_ended[link] || list_entry[link].flags != '0 || cut;
        acc_truncated[link] <= acc_truncated[link] || cut;
        acc_masked[link] <= acc_masked[link] || list_entry[link].masked;
      end
    end
  end

  // Rows of the table
  always_comb begin
    entry_row = '0;
    link_row  = '0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      entry_row[link*EntryW+:EntryW] = {list_entry[link].head, list_take[link]};
      link_row[link*LinkInfoW+:LinkInfoW] = {
        acc_flags[link] | {3'b000, acc_truncated[link]}, 1'b0, acc_dropped[link], acc_count[link]
      };
    end
  end

  assign table_we = list_write || fe_state == FE_TOTAL;
  assign table_waddr = table_row(
      write_buffer, fe_state == FE_TOTAL, fe_state == FE_TOTAL ? '0 : response_index
  );
  assign table_wdata = fe_state == FE_TOTAL ? link_row : entry_row;

  for (genvar tile = 0; tile < TableTiles; tile++) begin : g_table
    akt_ram_1r1w #(
        .DEPTH(TableDepth),
        .WIDTH(TileW)
    ) u_table (
        .clk(clk),
        .re(table_re),
        .raddr(table_raddr),
        .rdata(table_rdata[tile*TileW+:TileW]),
        .we(table_we),
        .waddr(table_waddr),
        .wdata(table_wdata[tile*TileW+:TileW]),
        .wmask('1)
    );
  end

  // Partial sums of the delivered counts, links of the fragment only
  logic [NUM_LINKS-1:0][ListCountW-1:0] total_count;

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_total_count
    assign total_count[link] = pass_links[link] ? acc_count[link] : '0;
  end

  for (genvar group = 0; group < NumGroups; group++) begin : g_group
    always_ff @(posedge clk) begin
      if (fe_state == FE_TOTAL) begin
        group_sum[group] <= GroupSumW'(total_count[4*group]) +
            GroupSumW'(4 * group + 1 < NUM_LINKS ? total_count[4*group+1] : '0) +
            GroupSumW'(4 * group + 2 < NUM_LINKS ? total_count[4*group+2] : '0) +
            GroupSumW'(4 * group + 3 < NUM_LINKS ? total_count[4*group+3] : '0);
      end
    end
  end

  logic [TotalW-1:0] total_sum;

  always_comb begin
    total_sum = '0;
    for (int group = 0; group < NumGroups; group++) begin
      total_sum = total_sum + TotalW'(group_sum[group]);
    end
  end

  // Directory pass control
  always_ff @(posedge clk) begin
    if (rst) begin
      fe_state <= FE_IDLE;
      write_buffer <= 1'b0;
      issue_index <= '0;
      response_index <= '0;
    end else begin
      case (fe_state)
        FE_IDLE: begin
          if (trig_fire) begin
            issue_index <= '0;
            response_index <= '0;
            if (trig_rec.expired) begin
              write_buffer <= !write_buffer;
            end else if (trig_rec.window == '0) begin
              fe_state <= FE_TOTAL;
            end else begin
              fe_state <= FE_READ;
            end
          end
        end
        FE_READ: begin
          if (dir_req_valid && dir_req_accept) begin
            issue_index <= issue_index + 1'b1;
          end
          if (list_write) begin
            response_index <= response_index + 1'b1;
            if (last_response) begin
              fe_state <= FE_TOTAL;
            end
          end
        end
        FE_TOTAL: fe_state <= FE_STORE;
        default: begin
          write_buffer <= !write_buffer;
          fe_state <= FE_IDLE;
        end
      endcase
    end
  end

  // Buffer contents
  always_ff @(posedge clk) begin
    if (trig_fire) begin
      meta[write_buffer] <= trig_rec;
      window_first <= trig_rec.first;
      window_size <= trig_rec.window;
      pass_links <= trig_rec.links[NUM_LINKS-1:0];
      list_mask[write_buffer] <= '0;
      total_hits[write_buffer] <= '0;
      masked_links[write_buffer] <= '0;
      masked_any[write_buffer] <= 1'b0;
    end
    if (list_write) begin
      for (int link = 0; link < NUM_LINKS; link++) begin
        list_mask[write_buffer][link][response_index] <= list_takes[link];
      end
    end
    if (fe_state == FE_TOTAL) begin
      masked_links[write_buffer] <= acc_masked & pass_links;
      masked_any[write_buffer] <= (acc_masked & pass_links) != '0;
    end
    if (fe_state == FE_STORE) begin
      total_hits[write_buffer] <= total_sum;
    end
  end

  // Sequencer
  seq_phase_e seq_phase;
  logic [LinkW-1:0] seq_link;
  logic [NUM_LINKS-1:0] links_left;
  logic last_link;
  logic link_started;
  logic [WindowRows-1:0] link_mask;
  logic [ItemCountW-1:0] item_reserved;
  logic [SlotW:0] slot_reserved;
  logic [SlotW-1:0] alloc_pointer;
  logic link_row_read;
  logic [NUM_LINKS-1:0][LinkInfoW-1:0] seq_link_info;

  trig_rec_t seq_meta;
  frag_info_t seq_info;
  frag_size_t seq_size;
  link_word_t seq_word;
  logic [HitW-1:0] seq_mask_word;
  logic seq_clustered;
  logic seq_masked;
  logic room_two;
  logic room_one;
  logic slot_room;
  logic [WindowW-1:0] pick_index;
  logic [WindowRows-1:0] mask_rest;
  logic [WindowW:0] mask_lists;

  logic step;
  logic link_done;
  logic pick;
  logic seq_trig_end;
  logic next_link;
  logic [1:0] next_valid;
  logic [1:0] next_end;
  logic [1:0][WindowW-1:0] next_lists;
  logic [1:0][HitW-1:0] next_data;

  assign seq_meta  = meta[read_buffer];
  assign room_two  = item_reserved <= ItemCountW'(ITEM_DEPTH - 2);
  assign room_one  = item_reserved <= ItemCountW'(ITEM_DEPTH - 1);
  assign slot_room = slot_reserved < (SlotW + 1)'(LIST_SLOTS);
  assign mask_rest = link_mask & (link_mask - 1'b1);

  always_comb begin
    pick_index = '0;
    for (int row = WindowRows - 1; row >= 0; row--) begin
      if (link_mask[row]) begin
        pick_index = WindowW'(row);
      end
    end
  end

  always_comb begin
    mask_lists = '0;
    for (int row = 0; row < WindowRows; row++) begin
      mask_lists = mask_lists + (WindowW + 1)'(link_mask[row]);
    end
  end

  // Next link: the lowest of the links left. It is picked from registers
  // only and goes straight into registers, so the link step itself sees
  // only seq_link and last_link.
  logic [NUM_LINKS-1:0] link_below;
  logic [NUM_LINKS-1:0] link_pick;
  logic [NUM_LINKS-1:0] links_after;
  logic [LinkW-1:0] pick_link;
  logic [WindowRows-1:0] pick_mask;

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_below
    if (link == 0) begin : g_first
      assign link_below[link] = 1'b0;
    end else begin : g_later
      assign link_below[link] = links_left[link-1:0] != '0;
    end
  end

  always_comb begin
    link_pick   = links_left & ~link_below;
    links_after = links_left & ~link_pick;
    pick_link   = '0;
    pick_mask   = '0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (link_pick[link]) begin
        pick_link = pick_link | LinkW'(link);
        pick_mask = pick_mask | list_mask[read_buffer][link];
      end
    end
  end

  // An expired fragment carries no part, so it is never marked clustered.
  // Nor is it marked masked, because its pass reads no list.
  assign seq_clustered = !seq_meta.expired &&
      (seq_meta.links[NUM_LINKS-1:0] & cluster_enable) != '0;
  assign seq_masked = masked_any[read_buffer];

  always_comb begin
    seq_info = '{
        magic: FragMagic,
        reserved: '0,
        masked: seq_masked,
        clustered: seq_clustered,
        roi: seq_meta.roi,
        cmd_error: seq_meta.cmd_error,
        expired: seq_meta.expired,
        trig_class: seq_meta.trig_class,
        offset: seq_meta.offset,
        window: seq_meta.window,
        bcid: seq_meta.bcid
    };
    seq_size = '{reserved: '0, num_links: 8'(NUM_LINKS), hits: total_hits[read_buffer]};
    seq_mask_word = HitW'(seq_meta.links[NUM_LINKS-1:0]);
    seq_word = link_word_t'({link_idx_t'(seq_link), seq_link_info[seq_link]});
  end

  // A link takes one step for its word and first list, then one a list. Its
  // word carries the number of lists, which the output fetches in slot order.
  // In the mask step links_left still holds the whole mask, so last_link
  // there means a fragment without links.
  always_comb begin
    step = 1'b0;
    link_done = 1'b0;
    pick = 1'b0;
    seq_trig_end = 1'b0;
    next_link = 1'b0;
    next_valid = '0;
    next_end = '0;
    next_lists = '0;
    next_data = '0;

    case (seq_phase)
      SEQ_HEAD0: begin
        if (buffer_full[read_buffer] && room_two && done_room) begin
          step = 1'b1;
          next_valid = 2'b11;
          next_data = {seq_meta.id, HitW'(seq_info)};
        end
      end
      SEQ_HEAD1: begin
        if (room_two) begin
          step = 1'b1;
          next_valid = 2'b11;
          next_data = {HitW'(seq_size), HitW'(seq_meta.orbit)};
          next_end[1] = seq_meta.expired && !seq_meta.roi;
          seq_trig_end = seq_meta.expired && !seq_meta.roi;
          next_link = !seq_meta.expired && !seq_meta.roi && !seq_clustered && !seq_masked;
        end
      end
      SEQ_MASK: begin
        if (room_one) begin
          step = 1'b1;
          next_valid = 2'b01;
          next_data[0] = seq_mask_word;
          next_end[0] = seq_meta.expired || last_link;
          seq_trig_end = seq_meta.expired || last_link;
          next_link = !seq_trig_end && !seq_clustered && !seq_masked;
        end
      end
      SEQ_CLUSTER: begin
        if (room_one) begin
          step = 1'b1;
          next_valid = 2'b01;
          next_data[0] = HitW'(cluster_enable);
          next_end[0] = last_link;
          seq_trig_end = last_link;
          next_link = !last_link && !seq_masked;
        end
      end
      SEQ_MASKED: begin
        if (room_one) begin
          step = 1'b1;
          next_valid = 2'b01;
          next_data[0] = HitW'(masked_links[read_buffer]);
          next_end[0] = last_link;
          seq_trig_end = last_link;
          next_link = !last_link;
        end
      end
      default: begin
        if (!link_started) begin
          if (room_one && (link_mask == '0 || slot_room)) begin
            step = 1'b1;
            pick = link_mask != '0;
            link_done = link_mask == '0 || mask_rest == '0;
            next_valid = 2'b01;
            next_data[0] = HitW'(seq_word);
            next_lists[0] = WindowW'(mask_lists);
            next_end[0] = last_link;
          end
        end else if (slot_room) begin
          step = 1'b1;
          pick = 1'b1;
          link_done = mask_rest == '0;
        end
        seq_trig_end = link_done && last_link;
        next_link = link_done && !last_link;
      end
    endcase
  end

  assign table_re = pick || (step && seq_phase == SEQ_HEAD0);
  assign table_raddr = table_row(
      read_buffer, seq_phase == SEQ_HEAD0, seq_phase == SEQ_HEAD0 ? '0 : pick_index
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      seq_phase <= SEQ_HEAD0;
      read_buffer <= 1'b0;
      seq_link <= '0;
      links_left <= '0;
      last_link <= 1'b0;
      link_started <= 1'b0;
      link_mask <= '0;
      item_reserved <= '0;
      slot_reserved <= '0;
      alloc_pointer <= '0;
      link_row_read <= 1'b0;
    end else begin
      item_reserved <= item_reserved + ItemCountW'(next_valid[0]) +
          ItemCountW'(next_valid[1]) - ItemCountW'(items_popped);
      slot_reserved <= slot_reserved + (SlotW + 1)'(pick) - (SlotW + 1)'(slots_retired);
      link_row_read <= step && seq_phase == SEQ_HEAD0;
      if (pick) begin
        alloc_pointer <= alloc_pointer + 1'b1;
      end

      if (step) begin
        case (seq_phase)
          SEQ_HEAD0: begin
            seq_phase  <= SEQ_HEAD1;
            links_left <= seq_meta.links[NUM_LINKS-1:0];
            last_link  <= seq_meta.links[NUM_LINKS-1:0] == '0;
          end
          SEQ_HEAD1: begin
            if (seq_meta.roi) begin
              seq_phase <= SEQ_MASK;
            end else if (seq_clustered) begin
              seq_phase <= SEQ_CLUSTER;
            end else begin
              seq_phase <= seq_masked ? SEQ_MASKED : SEQ_LINKS;
            end
          end
          SEQ_MASK: begin
            if (seq_clustered) begin
              seq_phase <= SEQ_CLUSTER;
            end else begin
              seq_phase <= seq_masked ? SEQ_MASKED : SEQ_LINKS;
            end
          end
          SEQ_CLUSTER: seq_phase <= seq_masked ? SEQ_MASKED : SEQ_LINKS;
          SEQ_MASKED:  seq_phase <= SEQ_LINKS;
          default: begin
            if (!link_done) begin
              link_started <= 1'b1;
              if (pick) begin
                link_mask <= mask_rest;
              end
            end
          end
        endcase
        if (next_link) begin
          seq_link <= pick_link;
          links_left <= links_after;
          last_link <= links_after == '0;
          link_started <= 1'b0;
          link_mask <= pick_mask;
        end
        if (seq_trig_end) begin
          seq_phase   <= SEQ_HEAD0;
          read_buffer <= !read_buffer;
        end
      end
    end
  end

  // Link words of the fragment being sequenced, read once a fragment
  always_ff @(posedge clk) begin
    if (link_row_read) begin
      for (int link = 0; link < NUM_LINKS; link++) begin
        seq_link_info[link] <= table_rdata[link*LinkInfoW+:LinkInfoW];
      end
    end
  end

  // Buffer ownership: the directory pass fills, the sequencer empties
  always_ff @(posedge clk) begin
    if (rst) begin
      buffer_full <= '0;
    end else begin
      for (int buffer = 0; buffer < 2; buffer++) begin
        if (step && seq_trig_end && read_buffer == buffer[0]) begin
          buffer_full[buffer] <= 1'b0;
        end
        if (write_buffer == buffer[0] &&
            ((trig_fire && trig_rec.expired) || fe_state == FE_STORE)) begin
          buffer_full[buffer] <= 1'b1;
        end
      end
    end
  end

  // Stage B: slot and trigger end leave with the table data
  logic b_alloc;
  logic b_first;
  logic b_clustered;
  logic [SlotW-1:0] b_slot;
  logic [LinkW-1:0] b_bank;
  logic [LinkW-1:0] b_link;
  logic b_trig_end;
  trig_idx_t b_trig_slot;
  logic b_expired;
  logic [EntryW-1:0] b_entry;

  always_ff @(posedge clk) begin
    if (rst) begin
      item_valid <= '0;
      b_alloc <= 1'b0;
      b_trig_end <= 1'b0;
    end else begin
      item_valid <= next_valid;
      b_alloc <= pick;
      b_trig_end <= step && seq_trig_end;
    end
    item_data <= next_data;
    item_lists <= next_lists;
    item_end <= next_end;
    b_slot <= alloc_pointer;
    b_first <= !link_started;
    b_clustered <= cluster_enable[seq_link];
    b_bank <= seq_meta.first[LinkW-1:0] + LinkW'(pick_index) + seq_link;
    b_link <= seq_link;
    b_trig_slot <= seq_meta.slot;
    b_expired <= seq_meta.expired;
  end

  assign b_entry = table_rdata[b_link*EntryW+:EntryW];
  assign alloc_valid = b_alloc;
  assign alloc_slot = b_slot;
  assign alloc_bank = b_bank;
  assign alloc_head = b_entry[EntryW-1-:CellW];
  assign alloc_count = b_entry[ListCountW-1:0];
  assign alloc_first = b_first;
  assign alloc_clustered = b_clustered;
  assign trig_end_valid = b_trig_end;
  assign trig_end_slot = b_trig_slot;
  assign trig_end_expired = b_expired;

  assign busy = fe_state != FE_IDLE || buffer_full != '0 || item_valid != '0 || b_trig_end;

endmodule
