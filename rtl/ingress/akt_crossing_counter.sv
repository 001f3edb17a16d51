// Crossing counter. It counts every strobe since reset as the linear
// crossing `now`, and keeps (orbit, bcid) once a BC0 strobe has loaded it.
// While the block runs, a BC0 away from the orbit end is counted as an
// orbit error and the counter runs on, so the linear count and the bcid
// stay in step for every lane that has locked.
module akt_crossing_counter
  import akt_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic xing_strobe,
    input logic xing_bc0,

    input logic  run,
    input bcid_t orbit_last,
    input logic  orbit_len_written,

    output logic strobe,
    output logic loaded,
    output bcid_t bcid,
    output orbit_t orbit,
    output xing_t now,
    output logic [XingW-XingStepW-1:0] now_high_down,
    output logic orbit_error
);

  logic orbit_end;
  logic reload;

  assign orbit_end = bcid == orbit_last;
  assign reload = xing_bc0 && (!loaded || !run);

  // The high bits of now less one follow now, so that the lanes can take a
  // short step back from the low bits alone
  always_ff @(posedge clk) begin
    if (rst) begin
      strobe <= 1'b0;
      now <= '0;
      now_high_down <= '1;
    end else begin
      strobe <= xing_strobe;
      if (xing_strobe) begin
        now <= now + 1'b1;
        if (&now[XingStepW-1:0]) begin
          now_high_down <= now[XingW-1:XingStepW];
        end
      end
    end
  end

  // Orbit position
  always_ff @(posedge clk) begin
    if (rst) begin
      loaded <= 1'b0;
      bcid <= '0;
      orbit <= '0;
      orbit_error <= 1'b0;
    end else begin
      orbit_error <= 1'b0;
      if (orbit_len_written) begin
        loaded <= 1'b0;
      end else if (xing_strobe && reload) begin
        loaded <= 1'b1;
        bcid   <= '0;
        orbit  <= loaded ? orbit + 1'b1 : '0;
      end else if (xing_strobe && loaded) begin
        orbit_error <= xing_bc0 && !orbit_end;
        if (orbit_end) begin
          bcid  <= '0;
          orbit <= orbit + 1'b1;
        end else begin
          bcid <= bcid + 1'b1;
        end
      end
    end
  end

endmodule
