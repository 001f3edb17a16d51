// Mask table of one link. A software write is checked one cycle after it is
// seen and applied one cycle after its answer. Confirmed hot pixels are
// inserted in the cycle they arrive, into the lowest free entry that the
// write in flight does not claim.
module akt_pixel_mask
  import akt_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic mask_link,
    input logic hot_clear,

    input  logic                  write_valid,
    input  logic   [MaskIdxW-1:0] write_entry,
    input  logic                  write_set,
    input  pixel_t                write_pixel,
    output logic                  write_done,
    output logic                  write_refused,

    input logic   insert_valid,
    input pixel_t insert_pixel,

    input logic                   masked,
    input logic [MaskEntries-1:0] masked_entry,

    output logic                                          mask_on,
    output mask_entry_t [MaskEntries-1:0]                 entry,
    output logic        [MaskEntries-1:0][MaskCountW-1:0] entry_count,
    output logic                                          masked_hit,
    output logic                                          hot_masked,
    output logic                                          mask_full
);

  function automatic logic [MaskEntries-1:0] lowest_one(input logic [MaskEntries-1:0] bits);
    return bits & ~(bits - 1'b1);
  endfunction

  // Write request, seen one cycle earlier
  logic write_pending;
  logic [MaskIdxW-1:0] write_entry_q;
  logic write_set_q;
  pixel_t write_pixel_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      write_pending <= 1'b0;
    end else begin
      write_pending <= write_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid) begin
      write_entry_q <= write_entry;
      write_set_q   <= write_set;
      write_pixel_q <= write_pixel;
    end
  end

  // Duplicate check against the other entries
  logic [MaskEntries-1:0] write_holds;
  logic [MaskEntries-1:0] write_slot;
  logic refuse;

  for (genvar k = 0; k < MaskEntries; k++) begin : g_write_check
    assign write_holds[k] = entry[k].valid && entry[k].pixel == write_pixel_q;
    assign write_slot[k]  = write_entry_q == MaskIdxW'(k);
  end

  assign refuse = write_set_q ? (write_holds & ~write_slot) != '0 : write_pixel_q != '0;
  assign write_done = write_pending && !refuse;
  assign write_refused = write_pending && refuse;

  // Accepted write, applied in the cycle after its answer
  logic apply_valid;
  logic [MaskEntries-1:0] apply_slot;
  logic apply_set;
  pixel_t apply_pixel;

  always_ff @(posedge clk) begin
    if (rst) begin
      apply_valid <= 1'b0;
    end else begin
      apply_valid <= write_done;
    end
  end

  always_ff @(posedge clk) begin
    if (write_pending) begin
      apply_slot  <= write_slot;
      apply_set   <= write_set_q;
      apply_pixel <= write_pixel_q;
    end
  end

  // The write in flight claims its entry and its pixel from the answer until
  // it is applied, so an insert in either cycle can neither land in that
  // entry nor duplicate that pixel. The entry's old pixel still counts as held
  // until the edge that overwrites it, because the lane compares against it
  // until then.
  logic [MaskEntries-1:0] claim_slot;
  logic claim_pixel_valid;
  pixel_t claim_pixel;

  assign claim_slot = apply_valid ? apply_slot : write_done ? write_slot : '0;
  assign claim_pixel_valid = apply_valid ? apply_set : write_done && write_set_q;
  assign claim_pixel = apply_valid ? apply_pixel : write_pixel_q;

  // Insert of a confirmed pixel, after HOT_CLEAR of the same cycle
  logic [MaskEntries-1:0] kept;
  logic [MaskEntries-1:0] insert_holds;
  logic [MaskEntries-1:0] free;
  logic [MaskEntries-1:0] take;
  logic insert_seen;

  for (genvar k = 0; k < MaskEntries; k++) begin : g_insert_check
    assign kept[k] = entry[k].valid && !(hot_clear && entry[k].automatic_entry);
    assign insert_holds[k] = kept[k] && !(apply_valid && apply_slot[k]) &&
        entry[k].pixel == insert_pixel;
  end

  assign insert_seen = insert_holds != '0 || (claim_pixel_valid && claim_pixel == insert_pixel);
  assign free = ~kept & ~claim_slot;
  assign take = insert_valid && !insert_seen ? lowest_one(free) : '0;

  // Masked pulses reach us two cycles after the lane compared their words,
  // so those that arrive in the two cycles after an entry changes still
  // belong to its old contents. We keep clearing the count for those cycles.
  logic [MaskEntries-1:0] count_clear;
  logic [MaskEntries-1:0] count_clear_q;
  logic [MaskEntries-1:0] count_clear_qq;

  for (genvar k = 0; k < MaskEntries; k++) begin : g_count_clear
    assign count_clear[k] = (apply_valid && apply_slot[k]) || take[k] ||
        (hot_clear && entry[k].automatic_entry);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      count_clear_q  <= '0;
      count_clear_qq <= '0;
    end else begin
      count_clear_q  <= count_clear;
      count_clear_qq <= count_clear_q;
    end
  end

  // Table
  for (genvar k = 0; k < MaskEntries; k++) begin : g_entry
    logic [MaskCountW-1:0] count;

    assign count = entry_count[k];

    always_ff @(posedge clk) begin
      if (rst) begin
        entry[k] <= '0;
        entry_count[k] <= '0;
      end else if (apply_valid && apply_slot[k]) begin
        entry[k].valid <= apply_set;
        entry[k].automatic_entry <= 1'b0;
        entry[k].pixel <= apply_pixel;
        entry_count[k] <= '0;
      end else if (take[k]) begin
        entry[k].valid <= 1'b1;
        entry[k].automatic_entry <= 1'b1;
        entry[k].pixel <= insert_pixel;
        entry_count[k] <= '0;
      end else if (hot_clear && entry[k].automatic_entry) begin
        entry[k] <= '0;
        entry_count[k] <= '0;
      end else if (count_clear_q[k] || count_clear_qq[k]) begin
        entry_count[k] <= '0;
      end else if (masked && masked_entry[k] && !(&count)) begin
        entry_count[k] <= count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      mask_on <= 1'b0;
      masked_hit <= 1'b0;
      hot_masked <= 1'b0;
      mask_full <= 1'b0;
    end else begin
      mask_on <= mask_link;
      masked_hit <= masked;
      hot_masked <= take != '0;
      mask_full <= insert_valid && !insert_seen && free == '0;
    end
  end

endmodule
