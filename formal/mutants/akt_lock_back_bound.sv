// Bound on a lane's lock step back, for the proof of M80. The counter's
// terms are tied to the orbit length they were taken from, and a lane's
// step back is then below 768 whenever the extension finds a lock.
module akt_orbit_terms_seen
  import akt_pkg::*;
(
    input logic clk,
    input logic rst,
    input bcid_t orbit_len,
    input logic orbit_len_written,
    input bcid_t orbit_last,
    input logic loaded,
    input logic word_loaded,
    input bcid_t word_bcid,
    input page_terms_t page_terms,
    input wrap_terms_t wrap_terms
);

  logic started;
  logic rst_seen;
  bcid_t orbit_len_seen;
  bcid_t orbit_last_seen;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    rst_seen <= rst;
    orbit_len_seen <= orbit_len;
    orbit_last_seen <= orbit_last;
  end

  // Terms of the orbit length of the cycle before
  logic [HeaderBcidW:0] span_seen;
  wrap_terms_t wrap_seen;
  logic [PageSteps-1:0][PageBackW-1:0] wrap_back_seen;

  assign span_seen = {1'b0, orbit_last_seen[HeaderBcidW-1:0]} + 1'b1;

  always_comb begin
    wrap_seen.last_low = orbit_last_seen[HeaderBcidW-1:0];
    wrap_seen.last_page = orbit_last_seen[BcidW-1:HeaderBcidW];
    wrap_seen.last_page_down = orbit_last_seen[BcidW-1:HeaderBcidW] - 1'b1;
    wrap_seen.last_page_zero = orbit_last_seen[BcidW-1:HeaderBcidW] == '0;
    wrap_seen.last_page_above_one = orbit_last_seen[BcidW-1:HeaderBcidW] > page_t'(1);
    wrap_seen.remainder = span_seen[HeaderBcidW-1:0];
    for (int step = 0; step < PageSteps; step++) begin
      wrap_back_seen[step] = PageBackW'({step[0], word_bcid[HeaderBcidW-1:0]})
          + PageBackW'(span_seen);
    end
  end

  always_comb begin
    // ORBIT_LEN is written only with its strobe, as the register block does
    if (started && orbit_len != orbit_len_seen) begin
      assume (orbit_len_written);
    end

    if (!started) begin
      assert (!loaded && !word_loaded && orbit_last == '0);
    end else begin
      assert (orbit_last == (rst_seen ? '0 : orbit_len_seen - 1'b1));
      assert (wrap_terms == wrap_seen);
      assert (page_terms.wrap_back == wrap_back_seen);
    end

    // A loaded counter saw no new orbit length in the cycle before, or it
    // left the reset then
    if (loaded) begin
      assert (orbit_last_seen == orbit_last || orbit_last_seen == '0);
    end
  end

endmodule

module akt_lock_back_seen
  import akt_pkg::*;
(
    input logic clk,
    input logic word_loaded,
    input wrap_terms_t wrap_terms,
    input logic [HeaderBcidW-1:0] sample_low,
    input logic sample_above_last,
    input logic lock_found,
    input logic [XingStepW-1:0] lock_back,
    input logic [AliasStepW-1:0] alias_step,
    input logic check_lock_found,
    input logic [XingStepW-1:0] check_lock_back,
    input logic [XingStepW:0] check_alias_back
);

  logic [AliasStepW-1:0] check_alias_step;

  always_ff @(posedge clk) begin
    check_alias_step <= alias_step;
  end

  always_comb begin
    if (word_loaded && !sample_above_last) begin
      assert (sample_low <= wrap_terms.last_low);
    end
    if (lock_found) begin
      assert (lock_back < XingStepW'(768));
    end
    if (check_lock_found) begin
      assert (check_lock_back < XingStepW'(768));
      assert (check_alias_back
          == (XingStepW + 1)'(check_lock_back) + (XingStepW + 1)'(check_alias_step));
    end
  end

endmodule

bind akt_link_ingress akt_orbit_terms_seen u_orbit_terms_seen (
    .clk              (clk),
    .rst              (rst),
    .orbit_len        (cfg.orbit_len),
    .orbit_len_written(cfg.orbit_len_written),
    .orbit_last       (orbit_last),
    .loaded           (loaded),
    .word_loaded      (word_loaded),
    .word_bcid        (word_bcid),
    .page_terms       (page_terms),
    .wrap_terms       (wrap_terms)
);

bind akt_link_lane akt_lock_back_seen u_lock_back_seen (
    .clk              (clk),
    .word_loaded      (word_loaded),
    .wrap_terms       (wrap_terms),
    .sample_low       (sample_data[HeaderBcidW-1:0]),
    .sample_above_last(sample_above_last),
    .lock_found       (lock_found),
    .lock_back        (lock_back),
    .alias_step       (alias_step),
    .check_lock_found (check_lock_found),
    .check_lock_back  (check_lock_back),
    .check_alias_back (check_alias_back)
);
