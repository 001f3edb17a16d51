// Monitor requests of the register block: one write and one read at a time,
// responses in request order, and the cycle in which a monitor change meets
// its write response. Cover points at the end.
module akt_regs_monitor_checker
  import akt_pkg::*;
#(
    parameter int NUM_LINKS = 16
) (
    input logic clk,
    input logic rst,

    input logic                s_axil_arvalid,
    input logic                s_axil_arready,
    input logic [RegAddrW-1:0] s_axil_araddr,
    input logic                s_axil_rvalid,
    input logic                s_axil_rready,
    input logic [        31:0] s_axil_rdata,
    input logic [         1:0] s_axil_rresp,
    input logic                s_axil_bvalid,
    input logic                s_axil_bready,
    input logic [         1:0] s_axil_bresp,

    input logic [HotIntervalW-1:0] hot_interval,
    input logic [HotLevelW-1:0] hot_nominate,
    input logic [HotLevelW-1:0] hot_threshold,
    input logic [NUM_LINKS-1:0] mask_links,
    input logic [NUM_LINKS-1:0] auto_links,
    input logic [NUM_LINKS-1:0] restart,
    input logic [NUM_LINKS-1:0] hot_clear,
    input logic [NUM_LINKS-1:0] map_clear,

    input logic                     write_valid,
    input link_idx_t                write_link,
    input logic      [MaskIdxW-1:0] write_entry,
    input logic                     write_set,
    input pixel_t                   write_pixel,
    input logic                     write_done,
    input logic                     write_refused,

    input logic                        read_valid,
    input monitor_read_e               read_kind,
    input link_idx_t                   read_link,
    input logic          [RegionW-1:0] read_index,
    input logic                        read_done,
    input logic          [       31:0] read_data
);

  // Address windows, decoded here apart from the block
  localparam int MaskWindowLsb = 11;
  localparam int MaskLinkLsb = 7;
  localparam int MaskEntryLsb = 3;
  localparam int MapWindowLsb = 13;
  localparam int MapLinkLsb = 9;
  localparam int Depth = 4;
  localparam int SlotW = 2;
  localparam int CountW = 3;
  localparam int SlowRead = MapReadWait;
  localparam int WaitW = 6;

  typedef struct packed {
    logic forward;
    monitor_read_e kind;
    link_idx_t link;
    logic [RegionW-1:0] index;
    logic issued;
    logic answered;
    logic [31:0] data;
  } read_entry_t;

  logic ar_fire;
  logic r_fire;
  logic b_fire;

  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign r_fire  = s_axil_rvalid && s_axil_rready;
  assign b_fire  = s_axil_bvalid && s_axil_bready;

  // Requests open at the monitors
  logic write_open;
  logic read_open;
  logic [WaitW-1:0] read_age;

  always_ff @(posedge clk) begin
    if (rst) begin
      write_open <= 1'b0;
      read_open  <= 1'b0;
      read_age   <= '0;
    end else begin
      write_open <= (write_open || write_valid) && !write_done;
      read_open  <= (read_open || read_valid) && !read_done;
      read_age   <= read_open && !read_done ? read_age + 1'b1 : '0;
    end
  end

  a_write_one_at_a_time :
  assert property (@(posedge clk) disable iff (rst) write_valid |-> !write_open);

  a_write_done_has_request :
  assert property (@(posedge clk) disable iff (rst) write_done |-> write_open || write_valid);

  a_write_request_held :
  assert property (@(posedge clk) disable iff (rst) write_open |-> $stable(
      {write_link, write_entry, write_set, write_pixel}
  ));

  a_read_one_at_a_time :
  assert property (@(posedge clk) disable iff (rst) read_valid |-> !read_open);

  a_read_done_has_request :
  assert property (@(posedge clk) disable iff (rst) read_done |-> read_open || read_valid);

  a_read_request_held :
  assert property (@(posedge clk) disable iff (rst) read_open |-> $stable(
      {read_kind, read_link, read_index}
  ));

  // A mask write is answered on the write channel in the cycle after
  // write_done, and not before
  a_mask_response_after_done :
  assert property (@(posedge clk) disable iff (rst)
      !rst && (write_open || write_valid) && write_done |=>
      s_axil_bvalid && s_axil_bresp == ($past(
      write_refused
  ) ? AxiRespSlvErr : AxiRespOkay));

  a_mask_no_response_before_done :
  assert property (@(posedge clk) disable iff (rst) write_open || write_valid |-> !s_axil_bvalid);

  // Settings and pulses change only in the cycle BVALID rises
  logic bvalid_last;
  logic [NUM_LINKS-1:0] mask_links_last;
  logic [NUM_LINKS-1:0] auto_links_last;
  logic [HotIntervalW+2*HotLevelW-1:0] levels_last;
  logic settled;

  always_ff @(posedge clk) begin
    bvalid_last <= !rst && s_axil_bvalid;
    mask_links_last <= mask_links;
    auto_links_last <= auto_links;
    levels_last <= {hot_interval, hot_nominate, hot_threshold};
    settled <= !rst;
  end

  a_pulses_with_response :
  assert property (@(posedge clk) disable iff (rst) restart != '0 || hot_clear != '0
      || map_clear != '0 |-> s_axil_bvalid && !bvalid_last);

  a_settings_with_response :
  assert property (@(posedge clk) disable iff (rst) settled && (mask_links != mask_links_last
      || auto_links != auto_links_last || {hot_interval, hot_nominate, hot_threshold} != levels_last)
      |-> s_axil_bvalid && !bvalid_last);

  a_link_select_restarts :
  assert property (@(posedge clk) disable iff (rst) settled |->
      ((mask_links ^ mask_links_last) & ~restart) == '0
      && ((auto_links ^ auto_links_last) & ~restart) == '0);

  // Read responses in request order. Each read taken is queued with its
  // decode. Monitor requests must follow the queue, and a forwarded read's
  // response must carry the monitor's answer.
  read_entry_t [Depth-1:0] queue_q;
  logic [SlotW-1:0] head_q;
  logic [CountW-1:0] count_q;
  read_entry_t taken;
  logic mask_window;
  logic map_window;
  link_idx_t mask_link;
  link_idx_t map_link;

  assign mask_window = s_axil_araddr[RegAddrW-1:MaskWindowLsb]
      == RegMaskBase[RegAddrW-1:MaskWindowLsb];
  assign map_window = s_axil_araddr[RegAddrW-1:MapWindowLsb] == RegOccBase[RegAddrW-1:MapWindowLsb];
  assign mask_link = s_axil_araddr[MaskWindowLsb-1:MaskLinkLsb];
  assign map_link = s_axil_araddr[MapWindowLsb-1:MapLinkLsb];

  always_comb begin
    taken = '0;
    if (mask_window) begin
      taken.forward = 32'(mask_link) < NUM_LINKS;
      taken.kind = s_axil_araddr[MaskCountBit] ? MON_READ_MASK_COUNT : MON_READ_MASK;
      taken.link = mask_link;
      taken.index = RegionW'(s_axil_araddr[MaskLinkLsb-1:MaskEntryLsb]);
    end else if (map_window) begin
      taken.forward = 32'(map_link) < NUM_LINKS;
      taken.kind = MON_READ_MAP;
      taken.link = map_link;
      taken.index = s_axil_araddr[MapLinkLsb-1:RegWordLsb];
    end
  end

  // Oldest forwarded read not yet sent, and the one sent and not answered
  logic issue_found;
  logic [SlotW-1:0] issue_slot;
  logic answer_found;
  logic [SlotW-1:0] answer_slot;
  logic [SlotW-1:0] slot;

  always_comb begin
    issue_found  = 1'b0;
    issue_slot   = '0;
    answer_found = 1'b0;
    answer_slot  = '0;
    for (int step = Depth - 1; step >= 0; step--) begin
      slot = head_q + SlotW'(step);
      if (CountW'(step) < count_q && queue_q[slot].forward && !queue_q[slot].issued) begin
        issue_found = 1'b1;
        issue_slot  = slot;
      end
      if (CountW'(step) < count_q && queue_q[slot].issued && !queue_q[slot].answered) begin
        answer_found = 1'b1;
        answer_slot  = slot;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      head_q  <= '0;
      count_q <= '0;
    end else begin
      if (ar_fire) begin
        queue_q[head_q+SlotW'(count_q)] <= taken;
      end
      if (read_valid && issue_found) begin
        queue_q[issue_slot].issued <= 1'b1;
        if (read_done) begin
          queue_q[issue_slot].answered <= 1'b1;
          queue_q[issue_slot].data <= read_data;
        end
      end
      if (read_done && answer_found) begin
        queue_q[answer_slot].answered <= 1'b1;
        queue_q[answer_slot].data <= read_data;
      end
      if (r_fire) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + CountW'(ar_fire) - CountW'(r_fire);
    end
  end

  a_read_request_in_order :
  assert property (@(posedge clk) disable iff (rst) read_valid |-> issue_found
      && queue_q[issue_slot].kind == read_kind && queue_q[issue_slot].link == read_link
      && queue_q[issue_slot].index == read_index);

  a_response_in_order :
  assert property (@(posedge clk) disable iff (rst) r_fire && count_q != '0
      && queue_q[head_q].forward |-> queue_q[head_q].answered
      && s_axil_rdata == queue_q[head_q].data && s_axil_rresp == AxiRespOkay);

  // Cover points
  c_mask_write_refused :
  cover property (@(posedge clk) disable iff (rst) write_done && write_refused);

  c_mask_write_held_response :
  cover property (@(posedge clk) disable iff (rst) $past(write_done) && !s_axil_bready);

  c_mask_free :
  cover property (@(posedge clk) disable iff (rst) write_valid && !write_set);

  c_slow_monitor_read :
  cover property (@(posedge clk) disable iff (rst) read_done && read_age >= WaitW'(SlowRead));

  c_read_behind_monitor_read :
  cover property (@(posedge clk) disable iff (rst) read_open && ar_fire);

  c_read_and_write_at_monitors :
  cover property (@(posedge clk) disable iff (rst) read_open && write_open);

  c_restart_some_links :
  cover property (@(posedge clk) disable iff (rst) restart != '0 && restart != '1);

  c_hot_clear :
  cover property (@(posedge clk) disable iff (rst) hot_clear != '0);

  c_map_clear :
  cover property (@(posedge clk) disable iff (rst) map_clear != '0);

  c_mask_response_taken_at_once :
  cover property (@(posedge clk) disable iff (rst) $past(write_done) && b_fire);

endmodule

bind akt_regs akt_regs_monitor_checker #(
    .NUM_LINKS(NUM_LINKS)
) u_akt_regs_monitor_checker (
    .clk           (clk),
    .rst           (rst),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .hot_interval  (mon.hot_interval),
    .hot_nominate  (mon.hot_nominate),
    .hot_threshold (mon.hot_threshold),
    .mask_links    (mon.mask_links),
    .auto_links    (mon.auto_links),
    .restart       (mon.restart),
    .hot_clear     (mon.hot_clear),
    .map_clear     (mon.map_clear),
    .write_valid   (mon.write_valid),
    .write_link    (mon.write_link),
    .write_entry   (mon.write_entry),
    .write_set     (mon.write_set),
    .write_pixel   (mon.write_pixel),
    .write_done    (mon.write_done || mon.write_refused),
    .write_refused (mon.write_refused),
    .read_valid    (mon.read_valid),
    .read_kind     (mon.read_kind),
    .read_link     (mon.read_link),
    .read_index    (mon.read_index),
    .read_done     (mon.read_done),
    .read_data     (mon.read_data)
);
