// Assertions on the storage of one ingress lane queue
module akt_ingress_queue_checker
  import akt_pkg::*;
#(
    localparam int WindowDepth = 4,
    localparam int WindowCountW = $clog2(WindowDepth + 1),
    localparam int AddrW = $clog2(QueueDepth),
    localparam int OccupancyW = $clog2(QueueDepth + 1)
) (
    input logic clk,
    input logic rst,

    input logic [  OccupancyW-1:0] occupancy,
    input logic [  OccupancyW-1:0] ram_count,
    input logic                    read_pending,
    input logic [WindowCountW-1:0] window_count,
    input logic                    ram_we,
    input logic                    ram_re,
    input logic [       AddrW-1:0] write_addr,
    input logic [       AddrW-1:0] read_addr,

    input logic      full,
    input logic      in_hit,
    input logic      in_close,
    input logic      hit_accept,
    input logic      pending_valid,
    input logic      overflow_drop,
    input logic      head_valid,
    input logic      head_is_close,
    input xing_low_t head_hit_xing,
    input xing_t     head_end,
    input xing_t     send_xing
);

  // Storage
  a_occupancy_within_depth :
  assert property (@(posedge clk) disable iff (rst) occupancy <= OccupancyW'(QueueDepth));

  a_occupancy_adds_up :
  assert property (@(posedge clk) disable iff (rst)
      occupancy == ram_count + OccupancyW'(read_pending) + OccupancyW'(window_count));

  a_window_within_depth :
  assert property (@(posedge clk) disable iff (rst) window_count <= WindowCountW'(WindowDepth));

  a_ram_ports_apart :
  assert property (@(posedge clk) disable iff (rst) ram_we && ram_re |-> write_addr != read_addr);

  // Head
  a_head_hit_in_send_crossing :
  assert property (@(posedge clk) disable iff (rst)
      head_valid && !head_is_close |-> head_hit_xing == send_xing[XingLowW-1:0]);

  a_head_close_not_behind :
  assert property (@(posedge clk) disable iff (rst) head_valid && head_is_close |-> $signed(
      head_end - send_xing
  ) >= 0);

  // Overflow. The antecedent also needs rst low, as the disable condition is
  // not sampled and misses the last cycle of a reset.
  a_drop_reported :
  assert property (@(posedge clk) disable iff (rst)
      !rst && in_hit && !hit_accept |=> overflow_drop);

  c_overflow :
  cover property (@(posedge clk) disable iff (rst) in_hit && full);

  c_pending_merge :
  cover property (@(posedge clk) disable iff (rst) in_close && pending_valid && full);

  c_pending_replaced :
  cover property (@(posedge clk) disable iff (rst) in_close && pending_valid && !full);

endmodule

bind akt_ingress_queue akt_ingress_queue_checker u_akt_ingress_queue_checker (
    .clk(clk),
    .rst(rst),
    .occupancy(occupancy),
    .ram_count(ram_count),
    .read_pending(read_pending),
    .window_count(window_count),
    .ram_we(ram_we),
    .ram_re(ram_re),
    .write_addr(write_addr),
    .read_addr(read_addr),
    .full(full),
    .in_hit(in_hit),
    .in_close(in_close),
    .hit_accept(hit_accept),
    .pending_valid(pending_valid),
    .overflow_drop(overflow_drop),
    .head_valid(head_valid),
    .head_is_close(head_is_close),
    .head_hit_xing(head_hit.xing),
    .head_end(head_close.xing),
    .send_xing(send_xing)
);
