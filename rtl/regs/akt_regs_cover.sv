// Cover points of the register block. The write checks are taken from the
// decode inside the block, the rest from its ports and interfaces.
module akt_regs_cover
  import akt_pkg::*;
#(
    parameter int NUM_LINKS = 16
) (
    input logic clk,
    input logic rst,

    input logic       s_axil_awvalid,
    input logic       s_axil_awready,
    input logic       s_axil_wvalid,
    input logic       s_axil_wready,
    input logic       s_axil_bvalid,
    input logic       s_axil_bready,
    input logic [1:0] s_axil_bresp,
    input logic       s_axil_arvalid,
    input logic       s_axil_arready,
    input logic       s_axil_rvalid,
    input logic       s_axil_rready,
    input logic [1:0] s_axil_rresp,

    input logic       write_go,
    input logic       write_ok,
    input logic       write_value_ok,
    input logic [3:0] write_strobe,
    input logic       write_ctrl,
    input logic       write_enable,
    input logic       write_clear,
    input logic       write_geometry,
    input logic       consistent,
    input logic       offset_bad,
    input logic       latency_bad,
    input logic       retention_bad,
    input logic       orbit_bad,
    input logic       counter_clear,

    input logic run,
    input logic active,

    input logic [NUM_LINKS-1:0] resync,
    input logic [NUM_LINKS-1:0] stored,
    input logic [NUM_LINKS-1:0] locked,
    input logic                 accept,
    input logic                 busy,
    input logic                 cmd_held
);

  logic enable_refused;

  assign enable_refused = write_go && write_ctrl && write_enable && !active && !consistent;

  // Responses
  c_write_error :
  cover property (@(posedge clk) disable iff (rst) s_axil_bvalid && s_axil_bresp == AxiRespSlvErr);

  c_read_error :
  cover property (@(posedge clk) disable iff (rst) s_axil_rvalid && s_axil_rresp == AxiRespSlvErr);

  c_write_response_held :
  cover property (@(posedge clk) disable iff (rst) s_axil_bvalid && !s_axil_bready);

  c_read_response_held :
  cover property (@(posedge clk) disable iff (rst) s_axil_rvalid && !s_axil_rready);

  c_write_and_read_together :
  cover property (@(posedge clk) disable iff (rst)
      s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready
      && s_axil_arvalid && s_axil_arready);

  c_address_before_data :
  cover property (@(posedge clk) disable iff (rst)
      s_axil_awvalid && s_axil_awready && !s_axil_wvalid);

  c_data_before_address :
  cover property (@(posedge clk) disable iff (rst)
      s_axil_wvalid && s_axil_wready && !s_axil_awvalid);

  // Refused writes
  c_partial_strobe :
  cover property (@(posedge clk) disable iff (rst) write_go && write_strobe != '1);

  c_value_refused :
  cover property (@(posedge clk) disable iff (rst) write_go && !write_ctrl && !write_value_ok);

  c_geometry_while_active :
  cover property (@(posedge clk) disable iff (rst) write_go && write_geometry && active);

  c_enable_refused_order :
  cover property (@(posedge clk) disable iff (rst) enable_refused && (offset_bad || latency_bad));

  c_enable_refused_retention :
  cover property (@(posedge clk) disable iff (rst) enable_refused && retention_bad);

  c_enable_refused_orbit :
  cover property (@(posedge clk) disable iff (rst) enable_refused && orbit_bad);

  c_enable_refused_reserves :
  cover property (@(posedge clk) disable iff (rst)
      enable_refused && !offset_bad && !latency_bad && !retention_bad && !orbit_bad);

  c_enable_while_draining :
  cover property (@(posedge clk) disable iff (rst) write_go && write_ctrl && write_enable
      && active && !run);

  c_refused_clear :
  cover property (@(posedge clk) disable iff (rst) write_go && write_ctrl && !write_ok
      && write_clear);

  // Run control
  c_enable :
  cover property (@(posedge clk) disable iff (rst) run && !$past(run));

  c_disable :
  cover property (@(posedge clk) disable iff (rst) !run && $past(run));

  c_resync :
  cover property (@(posedge clk) disable iff (rst) (resync & locked) != '0);

  // Counters
  c_counter_clear :
  cover property (@(posedge clk) disable iff (rst) counter_clear);

  c_clear_with_event :
  cover property (@(posedge clk) disable iff (rst) counter_clear && (accept || stored != '0));

  c_busy :
  cover property (@(posedge clk) disable iff (rst) busy);

  // A command word kept through a drain
  c_cmd_held_draining :
  cover property (@(posedge clk) disable iff (rst) cmd_held && active && !run);

endmodule

bind akt_regs akt_regs_cover #(
    .NUM_LINKS(NUM_LINKS)
) u_akt_regs_cover (
    .clk           (clk),
    .rst           (rst),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rresp  (s_axil_rresp),
    .write_go      (write_go),
    .write_ok      (write_ok),
    .write_value_ok(write_value_ok),
    .write_strobe  (w_strb_q),
    .write_ctrl    (sel_ctrl),
    .write_enable  (write_enable),
    .write_clear   (w_data_q[CtrlClearBit]),
    .write_geometry(write_geometry),
    .consistent    (consistent_q),
    .offset_bad    (offset_bad_q),
    .latency_bad   (latency_bad_q),
    .retention_bad (retention_bad_q),
    .orbit_bad     (orbit_bad_q),
    .counter_clear (counter_clear),
    .run           (run_q),
    .active        (active_q),
    .resync        (cfg.resync),
    .stored        (stat.stored),
    .locked        (stat.locked),
    .accept        (stat.accept),
    .busy          (stat.busy),
    .cmd_held      (stat.cmd_held)
);
