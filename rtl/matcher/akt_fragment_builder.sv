// Fragment builder. Each class's word pairs from the matcher become 64-bit
// beats on that class's AXI4-Stream port, behind a two-entry skid buffer so
// that the beat on the port only changes when it is taken and a stall stops
// only its own port.
module akt_fragment_builder
  import akt_pkg::*;
(
    input logic               clk,
    input logic               rst,
          akt_frag_if.builder frag,
          akt_trig_if.builder trig,
          akt_stat_if.builder stat,

    // Physics fragments
    output logic        phys_tvalid,
    input  logic        phys_tready,
    output logic [63:0] phys_tdata,
    output logic [ 7:0] phys_tkeep,
    output logic        phys_tlast,

    // Spy fragments
    output logic        spy_tvalid,
    input  logic        spy_tready,
    output logic [63:0] spy_tdata,
    output logic [ 7:0] spy_tkeep,
    output logic        spy_tlast
);

  localparam int BeatW = 2 * HitW;
  localparam logic [7:0] KeepFull = 8'hFF;
  localparam logic [7:0] KeepHalf = 8'h0F;

  logic [NumClasses-1:0] port_ready;
  logic [NumClasses-1:0] port_valid;
  logic [NumClasses-1:0][BeatW-1:0] port_data;
  logic [NumClasses-1:0][7:0] port_keep;
  logic [NumClasses-1:0] port_last;

  assign port_ready = {spy_tready, phys_tready};

  for (genvar port = 0; port < NumClasses; port++) begin : g_port
    logic main_valid;
    logic [BeatW-1:0] main_data;
    logic main_pair;
    logic main_last;
    logic skid_valid;
    logic [BeatW-1:0] skid_data;
    logic skid_pair;
    logic skid_last;
    logic in_fire;
    logic out_fire;
    logic [BeatW-1:0] in_data;

    // Keep the unused half of a final half beat at zero
    assign in_data = frag.pair[port] ? frag.data[port] : {{HitW{1'b0}}, frag.data[port][HitW-1:0]};
    assign frag.ready[port] = !skid_valid && !rst;
    assign in_fire = frag.valid[port] && frag.ready[port];
    assign out_fire = main_valid && port_ready[port];

    always_ff @(posedge clk) begin
      if (rst) begin
        main_valid <= 1'b0;
        skid_valid <= 1'b0;
      end else begin
        if (!main_valid || out_fire) begin
          main_valid <= skid_valid || in_fire;
          skid_valid <= 1'b0;
        end else if (in_fire) begin
          skid_valid <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!main_valid || out_fire) begin
        if (skid_valid) begin
          main_data <= skid_data;
          main_pair <= skid_pair;
          main_last <= skid_last;
        end else if (in_fire) begin
          main_data <= in_data;
          main_pair <= frag.pair[port];
          main_last <= frag.last[port];
        end
      end
      if (in_fire) begin
        skid_data <= in_data;
        skid_pair <= frag.pair[port];
        skid_last <= frag.last[port];
      end
    end

    // Completion and idle, registered
    logic done;
    logic idle;

    always_ff @(posedge clk) begin
      if (rst) begin
        done <= 1'b0;
        idle <= 1'b1;
      end else begin
        done <= out_fire && main_last;
        idle <= !main_valid && !skid_valid && !frag.busy[port];
      end
    end

    assign port_valid[port] = main_valid && !rst;
    assign port_data[port] = main_data;
    assign port_keep[port] = main_pair ? KeepFull : KeepHalf;
    assign port_last[port] = main_last;
    assign trig.frag_done[port] = done && !rst;
    assign stat.fragment[port] = done && !rst;
    assign stat.port_idle[port] = idle;
  end

  assign phys_tvalid = port_valid[CLASS_PHYS];
  assign phys_tdata  = port_data[CLASS_PHYS];
  assign phys_tkeep  = port_keep[CLASS_PHYS];
  assign phys_tlast  = port_last[CLASS_PHYS];
  assign spy_tvalid  = port_valid[CLASS_SPY];
  assign spy_tdata   = port_data[CLASS_SPY];
  assign spy_tkeep   = port_keep[CLASS_SPY];
  assign spy_tlast   = port_last[CLASS_SPY];

endmodule
