// Crossing counter. It counts every strobe since reset as the linear
// crossing `now`, and keeps (orbit, bcid) once a BC0 strobe has loaded it.
// While the block runs, a BC0 away from the orbit end is counted as an
// orbit error and the counter runs on, so the linear count and the bcid
// stay in step for every lane that has locked. The lanes extend a header
// against the count as it stood in the cycle the word arrived, so we hand
// them a copy of the count a cycle late, with their extension terms.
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

    output logic   strobe,
    output logic   loaded,
    output bcid_t  bcid,
    output orbit_t orbit,
    output xing_t  now,
    output logic   orbit_error,

    // The count of the cycle before, for the lanes' sample stage
    output logic word_loaded,
    output bcid_t word_bcid,
    output xing_t word_now,
    output logic [XingW-XingStepW-1:0] word_now_high_down,
    output page_terms_t page_terms,
    output wrap_terms_t wrap_terms
);

  typedef logic [XingStepW-1:0] now_low_t;

  function automatic page_terms_t page_terms_of(now_low_t now_low, bcid_t at,
                                                logic [HeaderBcidW:0] last_span);
    page_terms_t terms;
    page_t page;
    logic [PageBackW-1:0] back;

    for (int step = 0; step < PageSteps; step++) begin
      back = PageBackW'({step[0], at[HeaderBcidW-1:0]});
      terms.start[step] = PageOffsetW'(now_low) - PageOffsetW'(back);
      terms.wrap_start[step] = PageOffsetW'(now_low) - PageOffsetW'(back) - PageOffsetW'(last_span);
      terms.wrap_back[step] = back + PageBackW'(last_span);
    end
    page = at[BcidW-1:HeaderBcidW];
    terms.page_down = page - 1'b1;
    terms.page_zero = page == '0;
    terms.page_above_one = page > page_t'(1);
    return terms;
  endfunction

  // Bcid move of this cycle
  typedef enum logic [1:0] {
    BCID_HOLD,
    BCID_ZERO,
    BCID_STEP
  } bcid_move_e;

  logic orbit_end;
  logic reload;
  bcid_move_e bcid_move;
  bcid_t bcid_up;

  assign orbit_end = bcid == orbit_last;
  assign reload = xing_bc0 && (!loaded || !run);
  assign bcid_up = bcid + 1'b1;

  always_comb begin
    if (orbit_len_written || !xing_strobe) begin
      bcid_move = BCID_HOLD;
    end else if (reload || (loaded && orbit_end)) begin
      bcid_move = BCID_ZERO;
    end else if (loaded) begin
      bcid_move = BCID_STEP;
    end else begin
      bcid_move = BCID_HOLD;
    end
  end

  // Linear count. The strobe port arrives late in the cycle, so it only
  // selects the next count, which now_up holds ready as NOW + 1.
  xing_t now_up;

  always_ff @(posedge clk) begin
    if (rst) begin
      strobe <= 1'b0;
      now <= '0;
      now_up <= xing_t'(1);
    end else begin
      strobe <= xing_strobe;
      if (xing_strobe) begin
        now <= now_up;
        now_up <= now_up + 1'b1;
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
        orbit  <= loaded ? orbit + 1'b1 : '0;
      end else if (xing_strobe && loaded) begin
        orbit_error <= xing_bc0 && !orbit_end;
        if (orbit_end) begin
          orbit <= orbit + 1'b1;
        end
      end

      case (bcid_move)
        BCID_ZERO: bcid <= '0;
        BCID_STEP: bcid <= bcid_up;
        default:   bcid <= bcid;
      endcase
    end
  end

  // Wrap terms, a cycle behind orbit_last. The span is the orbit's last
  // page, ORBIT_LEN mod 256 in 1 to 256.
  page_t last_page;
  logic [HeaderBcidW:0] span;

  assign last_page = orbit_last[BcidW-1:HeaderBcidW];
  assign span = {1'b0, orbit_last[HeaderBcidW-1:0]} + 1'b1;

  always_ff @(posedge clk) begin
    wrap_terms.last_low <= orbit_last[HeaderBcidW-1:0];
    wrap_terms.last_page <= last_page;
    wrap_terms.last_page_down <= last_page - 1'b1;
    wrap_terms.last_page_zero <= last_page == '0;
    wrap_terms.last_page_above_one <= last_page > page_t'(1);
    wrap_terms.remainder <= span[HeaderBcidW-1:0];
  end

  // Count of the cycle before. The page terms are taken from the registers
  // alone and need no reset, because a lane finds no lock while word_loaded
  // is low.
  always_ff @(posedge clk) begin
    if (rst) begin
      word_loaded <= 1'b0;
    end else begin
      word_loaded <= loaded;
    end
  end

  always_ff @(posedge clk) begin
    word_bcid <= bcid;
    word_now <= now;
    word_now_high_down <= now[XingW-1:XingStepW] - 1'b1;
    page_terms <= page_terms_of(now[XingStepW-1:0], bcid, span);
  end

endmodule
