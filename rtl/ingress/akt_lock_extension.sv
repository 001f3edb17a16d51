// Locking extension of one header. We find the latest crossing, not after
// now, whose bcid has the header's low bits, the crossing just before it,
// the steps back from now, and the distance to the earlier crossing with the
// same low bits that would make the lock ambiguous. The counter and
// ORBIT_LEN terms arrive registered, so the header's compare with the bcid
// picks a base, and one add of the header to the base gives each result.
module akt_lock_extension
  import akt_pkg::*;
(
    input logic [HeaderBcidW-1:0] header_low,
    input logic                   header_above_last,
    input logic                   header_below_remainder,

    input logic loaded,
    input bcid_t bcid,
    input logic [XingW-XingStepW-1:0] now_high,
    input logic [XingW-XingStepW-1:0] now_high_down,
    input page_terms_t page_terms,
    input page_t last_page,
    input page_t last_page_down,
    input logic last_page_zero,
    input logic last_page_above_one,
    input logic [HeaderBcidW-1:0] remainder,

    output logic found,
    output bcid_t lock_bcid,
    output logic [XingStepW-1:0] back,
    output xing_t lock_xing,
    output xing_t lock_last,
    output logic [AliasStepW-1:0] alias_step
);

  typedef logic [PageOffsetW-1:0] offset_t;

  // Case. The crossing lies in the counter's page or the page below it, or,
  // from the orbit's first page, in the last or second-last page of the
  // orbit before.
  logic  above_bcid;
  logic  wrap;
  logic  page_back;
  page_t lock_page;
  logic  lock_page_nonzero;

  assign above_bcid = header_low > bcid[HeaderBcidW-1:0];
  assign wrap = above_bcid && page_terms.page_zero;
  assign page_back = wrap ? header_above_last : above_bcid;
  assign found = loaded && !(wrap && header_above_last && last_page_zero);

  always_comb begin
    if (wrap) begin
      lock_page = header_above_last ? last_page_down : last_page;
      lock_page_nonzero = header_above_last ? last_page_above_one : !last_page_zero;
    end else begin
      lock_page = above_bcid ? page_terms.page_down : bcid[BcidW-1:HeaderBcidW];
      lock_page_nonzero = above_bcid ? page_terms.page_above_one : !page_terms.page_zero;
    end
  end

  assign lock_bcid = {lock_page, header_low};

  // The alias is a page back from a lock past the first page. Otherwise it
  // is ORBIT_LEN mod 256 back, plus a page unless the header's low bits are
  // below that remainder.
  assign alias_step = {
    lock_page_nonzero || !header_below_remainder, lock_page_nonzero ? HeaderBcidW'(0) : remainder
  };

  // Bases
  offset_t start;
  logic [PageBackW-1:0] back_base;

  always_comb begin
    if (wrap) begin
      start = page_terms.wrap_start[page_back];
      back_base = page_terms.wrap_back[page_back];
    end else begin
      start = page_terms.start[page_back];
      back_base = {1'b0, page_back, bcid[HeaderBcidW-1:0]};
    end
  end

  // One add each. The offsets are below 2^XingStepW either way, so the sign
  // picks between the high bits of now and of now less one.
  offset_t lock_offset;
  offset_t last_offset;
  logic signed [HeaderBcidW:0] header_before;

  assign header_before = $signed({1'b0, header_low}) - (HeaderBcidW + 1)'(1);
  assign lock_offset = start + offset_t'(header_low);
  assign last_offset = start + offset_t'(header_before);
  assign back = XingStepW'(back_base) - XingStepW'(header_low);

  assign lock_xing = {
    lock_offset[XingStepW] ? now_high_down : now_high, lock_offset[XingStepW-1:0]
  };
  assign lock_last = {
    last_offset[XingStepW] ? now_high_down : now_high, last_offset[XingStepW-1:0]
  };

endmodule
