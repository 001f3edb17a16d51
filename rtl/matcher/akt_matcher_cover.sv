// Cover points of the matcher, on its interfaces only
module akt_matcher_cover
  import akt_pkg::*;
#(
    parameter int NUM_LINKS = 16
) (
    input logic clk,
    input logic rst,

    input logic      [NumClasses-1:0] trig_valid,
    input logic      [NumClasses-1:0] trig_ready,
    input trig_rec_t [NumClasses-1:0] trig_rec,
    input logic                       read_done,

    input logic                       dir_rsp_valid,
    input dir_entry_t [NUM_LINKS-1:0] dir_rsp_entry,

    input logic [NUM_LINKS-1:0] walk_valid,
    input logic [NUM_LINKS-1:0] walk_ready,

    input logic [NumClasses-1:0] frag_valid,
    input logic [NumClasses-1:0] frag_ready,
    input logic [NumClasses-1:0] frag_pair,
    input logic [NumClasses-1:0] frag_last,
    input logic [NumClasses-1:0] frag_busy
);

  logic [NumClasses-1:0] take;
  logic [NumClasses-1:0] take_expired;
  logic [NumClasses-1:0] take_wide;
  logic [NumClasses-1:0] frag_fire;
  logic [ NUM_LINKS-1:0] list_flagged;
  logic [ NUM_LINKS-1:0] list_long;

  assign take = trig_valid & trig_ready;
  assign frag_fire = frag_valid & frag_ready;

  for (genvar cls = 0; cls < NumClasses; cls++) begin : g_class
    assign take_expired[cls] = take[cls] && trig_rec[cls].expired;
    assign take_wide[cls] = take[cls] && !trig_rec[cls].expired
        && trig_rec[cls].window > WindowW'(trig_rec[cls].offset) + 1'b1;
  end

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    assign list_flagged[link] = dir_rsp_valid && dir_rsp_entry[link].flags != '0;
    assign list_long[link] = dir_rsp_valid && dir_rsp_entry[link].count > ListCountW'(8);
  end

  // Triggers taken
  c_take_physics :
  cover property (@(posedge clk) disable iff (rst) take[CLASS_PHYS]);

  c_take_spy :
  cover property (@(posedge clk) disable iff (rst) take[CLASS_SPY]);

  c_take_both :
  cover property (@(posedge clk) disable iff (rst) &take);

  c_take_expired :
  cover property (@(posedge clk) disable iff (rst) take_expired != '0);

  c_take_window_after_trigger :
  cover property (@(posedge clk) disable iff (rst) take_wide != '0);

  c_read_done :
  cover property (@(posedge clk) disable iff (rst) read_done);

  // Directory and walk reads

  c_list_flagged :
  cover property (@(posedge clk) disable iff (rst) list_flagged != '0);

  c_list_longer_than_eight :
  cover property (@(posedge clk) disable iff (rst) list_long != '0);


  c_walk_held :
  cover property (@(posedge clk) disable iff (rst) (walk_valid & ~walk_ready) != '0);

  // Words to the builder
  c_both_contexts_busy :
  cover property (@(posedge clk) disable iff (rst) &frag_busy);

  c_builder_held :
  cover property (@(posedge clk) disable iff (rst) (frag_valid & ~frag_ready) != '0);

  c_single_word_end :
  cover property (@(posedge clk) disable iff (rst) (frag_fire & frag_last & ~frag_pair) != '0);

  c_pair_end :
  cover property (@(posedge clk) disable iff (rst) (frag_fire & frag_last & frag_pair) != '0);

endmodule

bind akt_matcher akt_matcher_cover #(
    .NUM_LINKS(NUM_LINKS)
) u_cover (
    .clk          (clk),
    .rst          (rst),
    .trig_valid   (trig.valid),
    .trig_ready   (trig.ready),
    .trig_rec     (trig.rec),
    .read_done    (trig.read_done),
    .dir_rsp_valid(dir_rd.rsp_valid),
    .dir_rsp_entry(dir_rd.rsp_entry),
    .walk_valid   (walk.req_valid),
    .walk_ready   (walk.req_ready),
    .frag_valid   (frag.valid),
    .frag_ready   (frag.ready),
    .frag_pair    (frag.pair),
    .frag_last    (frag.last),
    .frag_busy    (frag.busy)
);
