// Assertions and cover points for akt_match_frontend
module akt_match_frontend_checker
  import akt_pkg::*;
#(
    parameter int NUM_LINKS = 16
) (
    input logic clk,
    input logic rst,

    input logic      trig_valid,
    input logic      trig_ready,
    // Only the flags and links of the trigger are used
    /* verilator lint_off UNUSEDSIGNAL */
    input trig_rec_t trig_rec,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [NUM_LINKS-1:0] cluster_enable,

    input logic [1:0]           item_valid,
    input logic [1:0][HitW-1:0] item_data,
    input logic [1:0]           item_end,

    input logic alloc_valid,
    input logic alloc_first,
    input logic alloc_clustered,
    input logic trig_end_valid,

    input logic                                       list_write,
    input dir_entry_t [NUM_LINKS-1:0]                 list_entry,
    input logic       [NUM_LINKS-1:0][ListCountW-1:0] list_take,
    input logic       [NUM_LINKS-1:0]                 pass_links
);

  localparam int LinkW = $clog2(NUM_LINKS);
  localparam int OrderDepth = 4;
  localparam int OrderPtrW = $clog2(OrderDepth);
  localparam logic [MaxLinks-1:0] LinkField = MaxLinks'((1 << NUM_LINKS) - 1);

  // Triggers taken, in order, with the links their fragments must hold
  logic trig_fire;
  logic [OrderDepth-1:0] queue_roi;
  logic [OrderDepth-1:0] queue_expired;
  logic [OrderDepth-1:0][NUM_LINKS-1:0] queue_links;
  logic [OrderDepth-1:0][NUM_LINKS-1:0] queue_masked;
  logic [OrderPtrW-1:0] queue_write;
  logic [OrderPtrW-1:0] queue_read;
  logic [OrderPtrW:0] queue_count;

  logic head_roi;
  logic head_expired;
  logic [NUM_LINKS-1:0] head_links;
  logic [NUM_LINKS-1:0] head_mask;
  logic head_clustered;
  logic [NUM_LINKS-1:0] head_masked;
  int masked_place;
  int header_words;

  assign trig_fire = trig_valid && trig_ready;
  assign head_roi = queue_roi[queue_read];
  assign head_expired = queue_expired[queue_read];
  assign head_links = queue_links[queue_read];
  assign head_mask = head_roi ? head_links : '1;
  assign head_clustered = !head_expired && (head_mask & cluster_enable) != '0;
  assign head_masked = head_expired ? '0 : queue_masked[queue_read] & head_mask;
  assign masked_place = 4 + int'(head_roi) + int'(head_clustered);
  assign header_words = masked_place + int'(head_masked != '0);

  // Only the flag of header word 0 is checked here
  /* verilator lint_off UNUSEDSIGNAL */
  frag_info_t head_info;
  /* verilator lint_on UNUSEDSIGNAL */

  assign head_info = frag_info_t'(item_data[0]);

  // Items of the fragment so far: its place, the links and hits it has given
  // and the hit total of header word 3. The last link word ends the items,
  // and the trigger end after the link's last list ends the fragment.
  int position;
  logic items_ended;
  int link_items;
  int link_hits;
  int header_hits;
  logic link_seen;
  logic [LinkW-1:0] last_item_link;

  // This cycle's items, item 0 first. Only the link number and count of a
  // link word and the hit total of header word 3 are used.
  logic fragment_end;
  logic [1:0] is_mask;
  logic [1:0] is_cluster_mask;
  logic [1:0] is_masked_links;
  logic [1:0] is_link;
  logic [1:0] is_total;
  /* verilator lint_off UNUSEDSIGNAL */
  link_word_t [1:0] item_word;
  frag_size_t [1:0] item_size;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LinkW-1:0] item_link;
  logic link_in_mask;
  logic link_in_order;
  int items_now;
  int links_now;
  int hits_now;
  int total_now;

  always_comb begin
    links_now = link_items;
    hits_now  = link_hits;
    total_now = header_hits;
    for (int index = 0; index < 2; index++) begin
      int place;
      place = position + index;
      item_word[index] = link_word_t'(item_data[index]);
      item_size[index] = frag_size_t'(item_data[index]);
      is_total[index] = item_valid[index] && place == 3;
      is_mask[index] = item_valid[index] && head_roi && place == 4;
      is_cluster_mask[index] = item_valid[index] && head_clustered && place == (head_roi ? 5 : 4);
      is_masked_links[index] = item_valid[index] && head_masked != '0 && place == masked_place;
      is_link[index] = item_valid[index] && place >= header_words;
      if (is_total[index]) begin
        total_now = int'(item_size[index].hits);
      end
      if (is_link[index]) begin
        links_now += 1;
        hits_now += int'(item_word[index].count);
      end
    end
    item_link = LinkW'(item_word[0].link);
    link_in_mask = head_mask[item_link] && 32'(item_word[0].link) < NUM_LINKS;
    link_in_order = !link_seen || item_link > last_item_link;
    items_now = int'(item_valid[0]) + int'(item_valid[1]);
    fragment_end = (item_valid[0] && item_end[0]) || (item_valid[1] && item_end[1]);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      queue_write <= '0;
      queue_read <= '0;
      queue_count <= '0;
      position <= 0;
      link_items <= 0;
      link_hits <= 0;
      header_hits <= 0;
      link_seen <= 1'b0;
      items_ended <= 1'b0;
    end else begin
      if (trig_fire) begin
        queue_write <= queue_write + 1'b1;
      end
      if (trig_end_valid) begin
        queue_read <= queue_read + 1'b1;
      end
      queue_count <= queue_count + (OrderPtrW + 1)'(trig_fire) - (OrderPtrW + 1)'(trig_end_valid);
      if (trig_end_valid) begin
        position <= 0;
        link_items <= 0;
        link_hits <= 0;
        link_seen <= 1'b0;
        items_ended <= 1'b0;
      end else begin
        items_ended <= items_ended || fragment_end;
        position <= position + items_now;
        link_items <= links_now;
        link_hits <= hits_now;
        header_hits <= total_now;
        if (is_link != '0) begin
          link_seen <= 1'b1;
          last_item_link <= item_link;
        end
      end
    end
  end

  // Lists of the window with hits masked. The directory pass answers for
  // the trigger taken last, which is never taken in a cycle with an answer.
  logic [NUM_LINKS-1:0] entry_masked;
  logic [OrderPtrW-1:0] pass_index;

  assign pass_index = queue_write - 1'b1;

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_entry_masked
    assign entry_masked[link] = list_entry[link].masked;
  end

  always_ff @(posedge clk) begin
    if (trig_fire) begin
      queue_roi[queue_write] <= trig_rec.roi;
      queue_expired[queue_write] <= trig_rec.expired;
      queue_links[queue_write] <= trig_rec.links[NUM_LINKS-1:0];
      queue_masked[queue_write] <= '0;
    end else if (list_write) begin
      queue_masked[pass_index] <= queue_masked[pass_index] | entry_masked;
    end
  end

  a_no_answer_at_take :
  assert property (@(posedge clk) disable iff (rst) !(trig_fire && list_write));

  // What the trigger unit promises: an accept names every link, and a
  // region-of-interest trigger that is not expired names at least one link
  // and none above NUM_LINKS
  a_accept_every_link :
  assert property (@(posedge clk) disable iff (rst)
      trig_fire && !trig_rec.roi |-> (trig_rec.links & LinkField) == LinkField);

  a_roi_mask_legal :
  assert property (@(posedge clk) disable iff (rst)
      trig_fire && trig_rec.roi && !trig_rec.expired |->
      (trig_rec.links & LinkField) != '0 && (trig_rec.links & ~LinkField) == '0);

  // Items come in order for the trigger at the head, and none after the
  // fragment's last item until its trigger end
  a_items_in_order :
  assert property (@(posedge clk) disable iff (rst)
      item_valid != '0 |->
      item_valid[0] && queue_count != '0 && !items_ended && !(item_end[0] && item_valid[1]));

  a_trig_end_after_items :
  assert property (@(posedge clk) disable iff (rst) trig_end_valid |-> items_ended || fragment_end);

  a_roi_flag :
  assert property (@(posedge clk) disable iff (rst)
      item_valid[0] && position == 0 |-> head_info.roi == head_roi);

  a_mask_word :
  assert property (@(posedge clk) disable iff (rst)
      is_mask[0] |-> item_data[0] == HitW'(head_links));

  // Clustering: header word 0 bit 24 when a link of the fragment is
  // clustered, and the cluster mask word after the header and mask word
  a_clustered_flag :
  assert property (@(posedge clk) disable iff (rst)
      item_valid[0] && position == 0 |-> head_info.clustered == head_clustered);

  a_cluster_mask_word :
  assert property (@(posedge clk) disable iff (rst)
      is_cluster_mask[0] |-> item_data[0] == HitW'(cluster_enable));

  // Masked hits: header word 0 bit 25 exactly when a link of the fragment
  // has a list in the window with the masked flag, and then the masked-links
  // word after the other extra header words, naming those links only
  a_masked_flag :
  assert property (@(posedge clk) disable iff (rst)
      item_valid[0] && position == 0 |-> head_info.masked == (head_masked != '0));

  a_masked_links_word :
  assert property (@(posedge clk) disable iff (rst)
      is_masked_links[0] |-> item_data[0] == HitW'(head_masked));

  a_masked_links_carried :
  assert property (@(posedge clk) disable iff (rst)
      is_masked_links[0] |-> (item_data[0] & ~HitW'(head_mask)) == '0 && item_data[0] != '0);

  a_one_item_word_a_cycle :
  assert property (@(posedge clk) disable iff (rst)
      !is_mask[1] && !is_cluster_mask[1] && !is_masked_links[1] && !is_link[1]);

  // The enable changes only while the data path is held in reset
  logic running;
  logic [NUM_LINKS-1:0] enable_last;

  always_ff @(posedge clk) begin
    running <= !rst;
    enable_last <= cluster_enable;
  end

  a_enable_stable :
  assert property (@(posedge clk) disable iff (rst) !running || cluster_enable == enable_last);

  a_alloc_clustered :
  assert property (@(posedge clk) disable iff (rst)
      alloc_valid |-> alloc_clustered == cluster_enable[is_link[0] ? item_link : last_item_link]);

  // Link words: only links of the mask, in rising order, none for an expired trigger
  a_link_in_mask :
  assert property (@(posedge clk) disable iff (rst)
      is_link[0] |-> !head_expired && link_in_mask && link_in_order);

  // The fragment ends after the header (and mask word) when expired, and
  // otherwise after one link word for each link of the mask. Header word 3
  // counts the stored hits of those links only.
  a_link_count :
  assert property (@(posedge clk) disable iff (rst)
      fragment_end |->
      links_now == (head_expired ? 0 : $countones(
      head_mask
  )) && position + items_now >= header_words);

  a_hit_total :
  assert property (@(posedge clk) disable iff (rst)
      fragment_end && !head_expired |-> hits_now % 65536 == total_now);

  // Lists go to slots only for a link of the mask, and a link's first list
  // comes with its link word
  a_alloc_in_mask :
  assert property (@(posedge clk) disable iff (rst)
      alloc_valid |-> (alloc_first ? is_link[0] : link_seen && !is_link[0]) &&
      !head_expired && (is_link[0] ? link_in_mask : head_mask[last_item_link]));

  // Region-of-interest sequencing
  c_roi_fragment :
  cover property (@(posedge clk) disable iff (rst) fragment_end && head_roi && !head_expired);

  c_roi_one_link :
  cover property (@(posedge clk) disable iff (rst)
      fragment_end && head_roi && !head_expired && $onehot(
      head_links
  ));

  c_roi_every_link :
  cover property (@(posedge clk) disable iff (rst)
      fragment_end && head_roi && !head_expired && head_links == '1);

  c_roi_expired :
  cover property (@(posedge clk) disable iff (rst) fragment_end && head_roi && head_expired);

  logic [NUM_LINKS-1:0] link_takes;

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_take
    assign link_takes[link] = list_take[link] != '0;
  end

  // A clustered list is taken whole or not at all
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_whole
    a_clustered_list_whole :
    assert property (@(posedge clk) disable iff (rst)
        list_write && cluster_enable[link] |->
        list_take[link] == '0 || list_take[link] == list_entry[link].count);

    c_clustered_list_left_out :
    cover property (@(posedge clk) disable iff (rst)
        list_write && cluster_enable[link] && pass_links[link] &&
        list_entry[link].count != '0 && list_take[link] == '0);
  end

  c_roi_lists_left_out :
  cover property (@(posedge clk) disable iff (rst) list_write && (link_takes & ~pass_links) != '0);

  c_roi_last_link_alone :
  cover property (@(posedge clk) disable iff (rst)
      fragment_end && head_roi && !head_expired && head_links == NUM_LINKS'(1 << (NUM_LINKS - 1)));

  c_clustered_roi_fragment :
  cover property (@(posedge clk) disable iff (rst) fragment_end && head_roi && head_clustered);

  c_clustered_fragment :
  cover property (@(posedge clk) disable iff (rst) fragment_end && !head_roi && head_clustered);

  c_masked_fragment :
  cover property (@(posedge clk) disable iff (rst) fragment_end && !head_roi && head_masked != '0);

  c_masked_roi_clustered_fragment :
  cover property (@(posedge clk) disable iff (rst)
      fragment_end && head_roi && head_clustered && head_masked != '0);

  c_masked_link_left_out :
  cover property (@(posedge clk) disable iff (rst)
      fragment_end && head_roi && !head_expired && (queue_masked[queue_read] & ~head_mask) != '0);

  c_link_words_skip :
  cover property (@(posedge clk) disable iff (rst)
      is_link[0] && link_seen && 32'(item_link) > 32'(last_item_link) + 1);

endmodule

bind akt_match_frontend akt_match_frontend_checker #(
    .NUM_LINKS(NUM_LINKS)
) u_akt_match_frontend_checker (
    .clk(clk),
    .rst(rst),
    .trig_valid(trig_valid),
    .trig_ready(trig_ready),
    .trig_rec(trig_rec),
    .cluster_enable(cluster_enable),
    .item_valid(item_valid),
    .item_data(item_data),
    .item_end(item_end),
    .alloc_valid(alloc_valid),
    .alloc_first(alloc_first),
    .alloc_clustered(alloc_clustered),
    .trig_end_valid(trig_end_valid),
    .list_write(list_write),
    .list_entry(list_entry),
    .list_take(list_take),
    .pass_links(pass_links)
);
