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
    input logic [NumClasses-1:0]       fragment,

    input logic [NumClasses-1:0]             in_valid,
    input logic [NumClasses-1:0]             in_ready,
    input logic [NumClasses-1:0][2*HitW-1:0] in_data,
    input logic [NumClasses-1:0]             in_pair,
    input logic [NumClasses-1:0]             in_last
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

    assign fire = tvalid[port] && tready[port];
    assign info = tdata[port][HitW-1:0];
    assign size = tdata[port][2*HitW-1:HitW];

    a_no_valid_in_reset :
    assert property (@(posedge clk) rst |-> !tvalid[port]);

    a_stable :
    assert property (@(posedge clk) disable iff (rst)
        !rst && tvalid[port] && !tready[port] |=>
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
    assert property (@(posedge clk) disable iff (rst) !rst |=> frag_done[port] == $past(
        fire && tlast[port]
    ) && fragment[port] == frag_done[port]);

    // Fragment length from its own header: four words, the mask word of a
    // region-of-interest fragment, the cluster mask word of a clustered one
    // and the masked-links word of a masked one, then for a fragment that is
    // not expired one word a link of the fragment and the hits. Until the
    // words that give it have passed, the length is -1.
    logic roi;
    logic clustered;
    logic masked;
    logic [15:0] roi_hits;
    int expected_words;
    int extra_words;

    assign extra_words = int'(clustered) + int'(masked);

    always_ff @(posedge clk) begin
      if (rst) begin
        beat <= 0;
        words <= 4;
        roi <= 1'b0;
        clustered <= 1'b0;
        masked <= 1'b0;
      end else if (fire) begin
        beat <= tlast[port] ? 0 : beat + 1;
        if (beat == 0) begin
          roi <= info.roi;
          clustered <= info.clustered;
          masked <= info.masked;
          words <= info.expired ? (info.roi ? 5 : 4) : -1;
        end
        if (beat == 1 && words == -1) begin
          roi_hits <= size.hits;
          if (!roi) begin
            words <= 4 + extra_words + int'(size.num_links) + int'(size.hits);
          end
        end
        if (beat == 2 && words == -1) begin
          words <= 5 + extra_words + $countones(tdata[port][HitW-1:0]) + int'(roi_hits);
        end
      end
    end

    always_comb begin
      expected_words = words;
      if (beat == 1 && words == -1 && !roi) begin
        expected_words = 4 + extra_words + int'(size.num_links) + int'(size.hits);
      end
      if (beat == 2 && words == -1) begin
        expected_words = 5 + extra_words + $countones(tdata[port][HitW-1:0]) + int'(roi_hits);
      end
    end

    a_header_magic :
    assert property (@(posedge clk) disable iff (rst)
        fire && beat == 0 |-> info.magic == FragMagic && !tlast[port]);

    a_masked_not_expired :
    assert property (@(posedge clk) disable iff (rst)
        fire && beat == 0 |-> !(info.masked && info.expired));

    // The masked-links word names links of the fragment only, and at least
    // one. It is word 4 plus one for each of the mask and cluster mask words.
    logic [MaxLinks-1:0] carried;
    logic [MaxLinks-1:0] carried_now;
    int masked_place;
    logic [HitW-1:0] masked_word;
    logic masked_beat;

    assign masked_place = 4 + int'(roi) + int'(clustered);
    assign masked_beat = masked && beat == masked_place / 2;
    assign masked_word = masked_place % 2 == 0 ? tdata[port][HitW-1:0] : tdata[port][2*HitW-1:HitW];

    // The mask word shares beat 2 with the masked-links word when there is
    // no cluster mask word
    assign carried_now = beat == 2 && roi ? tdata[port][MaxLinks-1:0] : carried;

    always_ff @(posedge clk) begin
      if (fire && beat == 1) begin
        carried <= MaxLinks'((64'(1) << size.num_links) - 1);
      end else if (fire && beat == 2) begin
        carried <= carried_now;
      end
    end

    a_masked_links_carried :
    assert property (@(posedge clk) disable iff (rst)
        fire && masked_beat |->
        masked_word != '0 && (masked_word & ~HitW'(carried_now)) == '0);

    // A fragment with bank errors has one more word, the trailer, at its end
    int last_words;
    logic [3:0] last_magic;

    assign last_words = 2 * beat + (tkeep[port] == 8'hFF ? 2 : 1);
    assign last_magic = tkeep[port] == 8'hFF ? tdata[port][2*HitW-1-:4] : tdata[port][HitW-1-:4];

    a_length :
    assert property (@(posedge clk) disable iff (rst)
        fire && beat >= 1 |->
        expected_words < 0 ? !tlast[port] :
        (tlast[port] ? last_words == expected_words ||
        (last_words == expected_words + 1 && last_magic == FragTrailerMagic) :
        2 * beat + 2 <= expected_words));
  end

  // Beats from the matcher leave their port once, in order and unchanged,
  // and within two cycles of their transfer while the port stays ready
  localparam int SeqW = 2;
  localparam int Entries = 2 ** SeqW;

  for (genvar port = 0; port < NumClasses; port++) begin : g_order
    logic in_fire;
    logic out_fire;
    logic [SeqW-1:0] in_seq_q;
    logic [SeqW-1:0] out_seq_q;
    logic [SeqW:0] in_flight_q;
    logic [63:0] beat_data_q[Entries];
    logic beat_last_q[Entries];
    logic beat_pair_q[Entries];
    logic [1:0] beat_age_q[Entries];
    logic beat_ready_q[Entries];
    logic [63:0] expected_data;

    assign in_fire = in_valid[port] && in_ready[port];
    assign out_fire = tvalid[port] && tready[port];
    assign expected_data = beat_data_q[out_seq_q];

    always_ff @(posedge clk) begin
      if (rst) begin
        in_seq_q <= '0;
        out_seq_q <= '0;
        in_flight_q <= '0;
      end else begin
        in_seq_q <= in_seq_q + SeqW'(in_fire);
        out_seq_q <= out_seq_q + SeqW'(out_fire);
        in_flight_q <= in_flight_q + (SeqW + 1)'(in_fire) - (SeqW + 1)'(out_fire);
      end
    end

    always_ff @(posedge clk) begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (beat_age_q[entry] != '1) begin
          beat_age_q[entry] <= beat_age_q[entry] + 1'b1;
        end
        beat_ready_q[entry] <= beat_ready_q[entry] && tready[port];
      end
      if (in_fire) begin
        beat_data_q[in_seq_q] <= in_pair[port] ? in_data[port] :
            {{HitW{1'b0}}, in_data[port][HitW-1:0]};
        beat_last_q[in_seq_q] <= in_last[port];
        beat_pair_q[in_seq_q] <= in_pair[port];
        beat_age_q[in_seq_q] <= '0;
        beat_ready_q[in_seq_q] <= 1'b1;
      end
    end

    a_beat_in_flight :
    assert property (@(posedge clk) disable iff (rst)
        in_flight_q <= (SeqW + 1)'(2) && (tvalid[port] == (in_flight_q != '0)));

    a_beat_in_order :
    assert property (@(posedge clk) disable iff (rst)
        out_fire |-> tdata[port] == expected_data && tlast[port] == beat_last_q[out_seq_q] &&
        tkeep[port] == (beat_pair_q[out_seq_q] ? 8'hFF : 8'h0F));

    a_beat_on_time :
    assert property (@(posedge clk) disable iff (rst)
        tvalid[port] && beat_ready_q[out_seq_q] |-> beat_age_q[out_seq_q] <= 2'd1);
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
    .fragment(stat.fragment),
    .in_valid(frag.valid),
    .in_ready(frag.ready),
    .in_data(frag.data),
    .in_pair(frag.pair),
    .in_last(frag.last)
);
