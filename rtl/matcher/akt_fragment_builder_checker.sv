// Assertions for akt_fragment_builder
module akt_fragment_builder_checker
  import akt_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic [NumClasses-1:0]       tvalid,
    input logic [NumClasses-1:0]       tready,
    input logic [NumClasses-1:0][63:0] tdata,
    input logic [NumClasses-1:0][ 7:0] tkeep,
    input logic [NumClasses-1:0]       tlast,
    input logic [NumClasses-1:0]       frag_done,
    input logic [NumClasses-1:0]       fragment
);

  for (genvar port = 0; port < NumClasses; port++) begin : g_port
    logic fire;
    int beat;
    int words;
    // Only some header fields are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    frag_info_t info;
    frag_size_t size;
    /* verilator lint_on UNUSEDSIGNAL */
    int expected_words;

    assign fire = tvalid[port] && tready[port];
    assign info = tdata[port][HitW-1:0];
    assign size = tdata[port][2*HitW-1:HitW];

    a_no_valid_in_reset :
    assert property (@(posedge clk) rst |-> !tvalid[port]);

    a_stable :
    assert property (@(posedge clk) disable iff (rst)
        tvalid[port] && !tready[port] |=>
        tvalid[port] && $stable(
        tdata[port]
    ) && $stable(
        tkeep[port]
    ) && $stable(
        tlast[port]
    ));

    a_keep_legal :
    assert property (@(posedge clk) disable iff (rst)
        tvalid[port] |-> tkeep[port] == 8'hFF || (tkeep[port] == 8'h0F && tlast[port]));

    a_done_after_last :
    assert property (@(posedge clk) disable iff (rst) ##1 frag_done[port] == $past(
        fire && tlast[port]
    ) && fragment[port] == frag_done[port]);

    // Fragment length from its own header: four words, then for a fragment
    // that is not expired one word a link and the hits
    always_ff @(posedge clk) begin
      if (rst) begin
        beat  <= 0;
        words <= 4;
      end else if (fire) begin
        beat <= tlast[port] ? 0 : beat + 1;
        if (beat == 0) begin
          words <= 4;
        end
        if (beat == 0 && !info.expired) begin
          words <= -1;
        end
        if (beat == 1 && words == -1) begin
          words <= 4 + int'(size.num_links) + int'(size.hits);
        end
      end
    end

    assign expected_words = (beat == 1 && words == -1) ?
        4 + int'(size.num_links) + int'(size.hits) : words;

    a_header_magic :
    assert property (@(posedge clk) disable iff (rst)
        fire && beat == 0 |-> info.magic == FragMagic && !tlast[port]);

    a_length :
    assert property (@(posedge clk) disable iff (rst)
        fire && beat >= 1 |->
        tlast[port] == (2 * beat + 2 >= expected_words) &&
        (!tlast[port] || (tkeep[port] == 8'h0F) == (2 * beat + 1 == expected_words)));
  end

endmodule

bind akt_fragment_builder akt_fragment_builder_checker u_akt_fragment_builder_checker (
    .clk(clk),
    .rst(rst),
    .tvalid({spy_tvalid, phys_tvalid}),
    .tready({spy_tready, phys_tready}),
    .tdata({spy_tdata, phys_tdata}),
    .tkeep({spy_tkeep, phys_tkeep}),
    .tlast({spy_tlast, phys_tlast}),
    .frag_done(trig.frag_done),
    .fragment(stat.fragment)
);
