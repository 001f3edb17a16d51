// Proof harness of the fragment builder, the matcher's streams left free
module akt_fragment_formal
  import akt_pkg::*;
(
    input logic                              clk,
    input logic                              rst,
    input logic [NumClasses-1:0]             in_valid,
    input logic [NumClasses-1:0][2*HitW-1:0] in_data,
    input logic [NumClasses-1:0]             in_pair,
    input logic [NumClasses-1:0]             in_last,
    input logic [NumClasses-1:0]             in_busy,
    input logic [NumClasses-1:0]             port_ready,
    input logic [NumClasses-1:0]             track
);

  localparam int SeqW = 3;
  localparam int AgeW = 3;
  localparam int Bound = 2;

  akt_frag_if frag ();
  akt_trig_if trig ();
  akt_stat_if #(.NUM_LINKS(1)) stat ();

  assign frag.valid = in_valid;
  assign frag.data  = in_data;
  assign frag.pair  = in_pair;
  assign frag.last  = in_last;
  assign frag.busy  = in_busy;

  logic [NumClasses-1:0] port_valid;
  logic [NumClasses-1:0][63:0] port_data;
  logic [NumClasses-1:0][7:0] port_keep;
  logic [NumClasses-1:0] port_last;

  akt_fragment_builder u_builder (
      .clk(clk),
      .rst(rst),
      .frag(frag.builder),
      .trig(trig.builder),
      .stat(stat.builder),
      .phys_tvalid(port_valid[CLASS_PHYS]),
      .phys_tready(port_ready[CLASS_PHYS]),
      .phys_tdata(port_data[CLASS_PHYS]),
      .phys_tkeep(port_keep[CLASS_PHYS]),
      .phys_tlast(port_last[CLASS_PHYS]),
      .spy_tvalid(port_valid[CLASS_SPY]),
      .spy_tready(port_ready[CLASS_SPY]),
      .spy_tdata(port_data[CLASS_SPY]),
      .spy_tkeep(port_keep[CLASS_SPY]),
      .spy_tlast(port_last[CLASS_SPY])
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (rst == !started);
  end

  logic [NumClasses-1:0] holds;

  for (genvar port = 0; port < NumClasses; port++) begin : g_port
    logic in_fire;
    logic out_fire;
    logic [SeqW-1:0] in_seq_q;
    logic [SeqW-1:0] out_seq_q;
    logic [SeqW-1:0] in_flight;

    assign in_fire   = frag.valid[port] && frag.ready[port];
    assign out_fire  = port_valid[port] && port_ready[port];
    assign in_flight = in_seq_q - out_seq_q;

    // Beats in and out, numbered in order
    always_ff @(posedge clk) begin
      if (rst) begin
        in_seq_q  <= '0;
        out_seq_q <= '0;
      end else begin
        in_seq_q  <= in_seq_q + SeqW'(in_fire);
        out_seq_q <= out_seq_q + SeqW'(out_fire);
      end
    end

    // Tracked beat. The solver picks which beat, once per run.
    logic taken_q;
    logic live_q;
    logic [SeqW-1:0] seq_q;
    logic [63:0] data_q;
    logic pair_q;
    logic last_q;
    logic [AgeW-1:0] age_q;
    logic ready_since_q;
    logic tag;
    logic tag_out;

    assign tag = track[port] && in_fire && !taken_q;
    assign tag_out = live_q && out_fire && out_seq_q == seq_q;

    always_ff @(posedge clk) begin
      if (rst) begin
        taken_q <= 1'b0;
        live_q  <= 1'b0;
        age_q   <= '0;
      end else if (tag) begin
        taken_q <= 1'b1;
        live_q <= 1'b1;
        seq_q <= in_seq_q;
        data_q <= frag.pair[port] ? frag.data[port] : {32'b0, frag.data[port][31:0]};
        pair_q <= frag.pair[port];
        last_q <= frag.last[port];
        age_q <= '0;
        ready_since_q <= 1'b1;
      end else if (live_q) begin
        if (tag_out) begin
          live_q <= 1'b0;
        end
        if (age_q != '1) begin
          age_q <= age_q + 1'b1;
        end
        ready_since_q <= ready_since_q && port_ready[port];
      end
    end

    // Fragment completion, one cycle after the last beat leaves
    logic done_q;

    always_ff @(posedge clk) begin
      if (rst) begin
        done_q <= 1'b0;
      end else begin
        done_q <= out_fire && port_last[port];
      end
    end

    // Buffer contents, by position behind the port
    logic main_valid;
    logic skid_valid;
    logic [63:0] main_data;
    logic [63:0] skid_data;
    logic main_pair;
    logic skid_pair;
    logic main_last;
    logic skid_last;
    logic [SeqW-1:0] place;
    logic stored_right;

    assign main_valid = u_builder.g_port[port].main_valid;
    assign skid_valid = u_builder.g_port[port].skid_valid;
    assign main_data = u_builder.g_port[port].main_data;
    assign skid_data = u_builder.g_port[port].skid_data;
    assign main_pair = u_builder.g_port[port].main_pair;
    assign skid_pair = u_builder.g_port[port].skid_pair;
    assign main_last = u_builder.g_port[port].main_last;
    assign skid_last = u_builder.g_port[port].skid_last;
    assign place = seq_q - out_seq_q;

    assign stored_right = place == '0 ?
        main_data == data_q && main_pair == pair_q && main_last == last_q :
        skid_data == data_q && skid_pair == pair_q && skid_last == last_q;

    // Every beat leaves once, in order and unchanged, within two cycles of
    // its transfer while the port stays ready, and every last beat completes
    // its fragment
    logic keep_right;

    assign keep_right = port_keep[port] == (pair_q ? 8'hFF : 8'h0F);

    assign holds[port] =
        in_flight == SeqW'(main_valid) + SeqW'(skid_valid) &&
        (main_valid || !skid_valid) &&
        (!live_q || (place < in_flight && stored_right)) &&
        (!tag_out || (port_data[port] == data_q && port_last[port] == last_q && keep_right)) &&
        (!(live_q && ready_since_q) || AgeW'(place) + age_q <= AgeW'(Bound - 1)) &&
        trig.frag_done[port] == done_q;

    // Reached: a tracked beat that waited in the skid entry leaves
    logic skid_seen_q;

    always_ff @(posedge clk) begin
      if (rst || tag) begin
        skid_seen_q <= 1'b0;
      end else if (live_q && place == SeqW'(1)) begin
        skid_seen_q <= 1'b1;
      end
    end

    always_comb begin
      if (started && !rst) begin
        c_skid : cover (tag_out && skid_seen_q && port_last[port]);
      end
    end
  end

  always_comb begin
    if (started && !rst) begin
      a_builder : assert (&holds);
    end
  end

endmodule
