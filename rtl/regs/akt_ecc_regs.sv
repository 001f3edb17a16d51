// Bank error registers: the pending injection, the first-error capture and
// the four check counters of every bank. The register block decodes the
// address and hands us the checked write. The banks report their outcomes
// registered, and we stage them once more, as the other counters do, so a
// read that samples the bank counters or ECC_CAPTURE in cycle S shows the
// bank outcomes of cycles up to S - 2.
module akt_ecc_regs
  import akt_pkg::*;
#(
    parameter  int NUM_LINKS = 16,
    localparam int DataW     = 32,
    localparam int CounterW  = 32
) (
    input logic clk,
    input logic rst,
    input logic event_rst,
    input logic counter_clear,

    // Register writes, already past the address decode
    input  logic             inject_write,
    input  logic             capture_write,
    input  logic [DataW-1:0] write_data,
    output logic             inject_write_ok,
    output logic             capture_write_ok,

    // Read values
    output logic [DataW-1:0] inject_word,
    output logic [DataW-1:0] capture_word,
    output logic [NUM_LINKS-1:0][NumBankCounters-1:0][CounterW-1:0] bank_count,
    output logic [NUM_LINKS-1:0][RetiredW-1:0] retired,

    akt_ecc_if.regs ecc
);

  localparam int NumBanks = NUM_LINKS;
  localparam int DataBitMax = DataCodeW - 1;
  localparam int LinkBitMax = LinkCodeW - 1;
  localparam int SyndromeW = DataCheckW;
  localparam int CaptureBankW = 4;

  // ECC_INJECT fields
  localparam int InjectBit0Lsb = 0;
  localparam int InjectBit1Lsb = 8;
  localparam int InjectDoubleBit = 16;
  localparam int InjectRamBit = 20;
  localparam int InjectBankLsb = 24;
  localparam int InjectArmBit = 31;
  localparam logic [DataW-1:0] InjectFields = 32'h8F11_3F3F;

  // ECC_CAPTURE fields
  localparam int CaptureCellLsb = 8;
  localparam int CaptureBankLsb = 20;
  localparam int CaptureRamBit = 24;
  localparam int CaptureUncorrectableBit = 25;
  localparam int CaptureValidBit = 31;

  // Injection register
  logic [EccBitW-1:0] inject_bit0_q;
  logic [EccBitW-1:0] inject_bit1_q;
  logic inject_double_q;
  ecc_ram_e inject_ram_q;
  logic [CaptureBankW-1:0] inject_bank_q;
  logic inject_armed_q;

  // Capture register
  logic capture_valid_q;
  logic [SyndromeW-1:0] capture_syndrome_q;
  cell_t capture_cell_q;
  logic [CaptureBankW-1:0] capture_bank_q;
  ecc_ram_e capture_ram_q;
  logic capture_uncorrectable_q;

  // Staged outcomes
  ecc_status_e [NumBanks-1:0] data_status_q;
  cell_t [NumBanks-1:0] data_cell_q;
  logic [NumBanks-1:0][DataCheckW-1:0] data_syndrome_q;
  ecc_status_e [NumBanks-1:0] pointer_status_q;
  cell_t [NumBanks-1:0] pointer_cell_q;
  logic [NumBanks-1:0][LinkCheckW-1:0] pointer_syndrome_q;

  // Write checks
  logic [EccBitW-1:0] write_bit0;
  logic [EccBitW-1:0] write_bit1;
  logic write_double;
  logic write_ram;
  logic [CaptureBankW-1:0] write_bank;
  logic write_arm;
  logic [EccBitW-1:0] write_bit_max;
  logic inject_fields_ok;

  assign write_bit0 = write_data[InjectBit0Lsb+:EccBitW];
  assign write_bit1 = write_data[InjectBit1Lsb+:EccBitW];
  assign write_double = write_data[InjectDoubleBit];
  assign write_ram = write_data[InjectRamBit];
  assign write_bank = write_data[InjectBankLsb+:CaptureBankW];
  assign write_arm = write_data[InjectArmBit];
  assign write_bit_max = write_ram ? EccBitW'(LinkBitMax) : EccBitW'(DataBitMax);

  assign inject_fields_ok = (write_data & ~InjectFields) == '0
      && 32'(write_bank) < NUM_LINKS
      && write_bit0 <= write_bit_max
      && !(write_double && (write_bit1 > write_bit_max || write_bit1 == write_bit0));
  assign inject_write_ok = inject_fields_ok && !(write_arm && inject_armed_q);
  assign capture_write_ok = (write_data & ~(DataW'(1) << CaptureValidBit)) == '0;

  // Injection: armed by a write, cleared by the bank that used it
  logic inject_used;

  assign inject_used = |ecc.inject_used;

  always_ff @(posedge clk) begin
    if (rst) begin
      inject_bit0_q <= '0;
      inject_bit1_q <= '0;
      inject_double_q <= 1'b0;
      inject_ram_q <= ECC_RAM_DATA;
      inject_bank_q <= '0;
      inject_armed_q <= 1'b0;
    end else if (inject_write && inject_write_ok) begin
      inject_bit0_q <= write_bit0;
      inject_bit1_q <= write_bit1;
      inject_double_q <= write_double;
      inject_ram_q <= ecc_ram_e'(write_ram);
      inject_bank_q <= write_bank;
      inject_armed_q <= write_arm;
    end else if (inject_used) begin
      inject_armed_q <= 1'b0;
    end
  end

  // Mask to the banks
  data_code_t inject_mask;

  always_comb begin
    for (int bit_index = 0; bit_index < DataCodeW; bit_index++) begin
      inject_mask[bit_index] = EccBitW'(bit_index) == inject_bit0_q
          || (inject_double_q && EccBitW'(bit_index) == inject_bit1_q);
    end
  end

  assign ecc.inject_valid = inject_armed_q;
  assign ecc.inject_bank  = LinkIdxW'(inject_bank_q);
  assign ecc.inject_ram   = inject_ram_q;
  assign ecc.inject_mask  = inject_mask;

  always_comb begin
    inject_word = '0;
    inject_word[InjectBit0Lsb+:EccBitW] = inject_bit0_q;
    inject_word[InjectBit1Lsb+:EccBitW] = inject_bit1_q;
    inject_word[InjectDoubleBit] = inject_double_q;
    inject_word[InjectRamBit] = inject_ram_q;
    inject_word[InjectBankLsb+:CaptureBankW] = inject_bank_q;
    inject_word[InjectArmBit] = inject_armed_q;
  end

  // Stage the outcomes, dropping those of the event reset
  always_ff @(posedge clk) begin
    if (event_rst) begin
      data_status_q <= '{default: ECC_CLEAN};
      pointer_status_q <= '{default: ECC_CLEAN};
    end else begin
      data_status_q <= ecc.data_status;
      pointer_status_q <= ecc.pointer_status;
    end
  end

  always_ff @(posedge clk) begin
    data_cell_q <= ecc.data_cell;
    data_syndrome_q <= ecc.data_syndrome;
    pointer_cell_q <= ecc.pointer_cell;
    pointer_syndrome_q <= ecc.pointer_syndrome;
  end

  // First error of the cycle: lowest bank, data RAM ahead of pointer RAM
  logic first_found;
  logic [SyndromeW-1:0] first_syndrome;
  cell_t first_cell;
  logic [CaptureBankW-1:0] first_bank;
  ecc_ram_e first_ram;
  logic first_uncorrectable;

  always_comb begin
    first_found = 1'b0;
    first_syndrome = '0;
    first_cell = '0;
    first_bank = '0;
    first_ram = ECC_RAM_DATA;
    first_uncorrectable = 1'b0;
    for (int bank = NumBanks - 1; bank >= 0; bank--) begin
      if (pointer_status_q[bank] != ECC_CLEAN) begin
        first_found = 1'b1;
        first_syndrome = SyndromeW'(pointer_syndrome_q[bank]);
        first_cell = pointer_cell_q[bank];
        first_bank = CaptureBankW'(bank);
        first_ram = ECC_RAM_POINTER;
        first_uncorrectable = pointer_status_q[bank] == ECC_UNCORRECTABLE;
      end
      if (data_status_q[bank] != ECC_CLEAN) begin
        first_found = 1'b1;
        first_syndrome = data_syndrome_q[bank];
        first_cell = data_cell_q[bank];
        first_bank = CaptureBankW'(bank);
        first_ram = ECC_RAM_DATA;
        first_uncorrectable = data_status_q[bank] == ECC_UNCORRECTABLE;
      end
    end
  end

  // Capture. A clear at the edge of a new error leaves that error captured.
  logic capture_clear;
  logic capture_load;

  assign capture_clear = capture_write && capture_write_ok && write_data[CaptureValidBit];
  assign capture_load  = first_found && (!capture_valid_q || capture_clear);

  always_ff @(posedge clk) begin
    if (rst) begin
      capture_valid_q <= 1'b0;
      capture_syndrome_q <= '0;
      capture_cell_q <= '0;
      capture_bank_q <= '0;
      capture_ram_q <= ECC_RAM_DATA;
      capture_uncorrectable_q <= 1'b0;
    end else if (capture_load) begin
      capture_valid_q <= 1'b1;
      capture_syndrome_q <= first_syndrome;
      capture_cell_q <= first_cell;
      capture_bank_q <= first_bank;
      capture_ram_q <= first_ram;
      capture_uncorrectable_q <= first_uncorrectable;
    end else if (capture_clear) begin
      capture_valid_q <= 1'b0;
      capture_syndrome_q <= '0;
      capture_cell_q <= '0;
      capture_bank_q <= '0;
      capture_ram_q <= ECC_RAM_DATA;
      capture_uncorrectable_q <= 1'b0;
    end
  end

  always_comb begin
    capture_word = '0;
    capture_word[SyndromeW-1:0] = capture_syndrome_q;
    capture_word[CaptureCellLsb+:CellW] = capture_cell_q;
    capture_word[CaptureBankLsb+:CaptureBankW] = capture_bank_q;
    capture_word[CaptureRamBit] = capture_ram_q;
    capture_word[CaptureUncorrectableBit] = capture_uncorrectable_q;
    capture_word[CaptureValidBit] = capture_valid_q;
  end

  // Bank counters, 32-bit saturating. The outcomes staged at a clear's edge
  // belong before the clear, so they are not counted.
  logic cleared_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      cleared_q <= 1'b0;
    end else begin
      cleared_q <= counter_clear;
    end
  end

  function automatic logic [CounterW-1:0] saturate_step(logic [CounterW-1:0] count, logic step);
    return (step && count != '1) ? count + CounterW'(1) : count;
  endfunction

  always_ff @(posedge clk) begin
    if (rst || counter_clear) begin
      bank_count <= '0;
    end else if (!cleared_q) begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        bank_count[bank][BANK_CNT_DATA_CORRECTED] <= saturate_step(
            bank_count[bank][BANK_CNT_DATA_CORRECTED], data_status_q[bank] == ECC_CORRECTED
        );
        bank_count[bank][BANK_CNT_DATA_UNCORRECTABLE] <= saturate_step(
            bank_count[bank][BANK_CNT_DATA_UNCORRECTABLE], data_status_q[bank] == ECC_UNCORRECTABLE
        );
        bank_count[bank][BANK_CNT_POINTER_CORRECTED] <= saturate_step(
            bank_count[bank][BANK_CNT_POINTER_CORRECTED], pointer_status_q[bank] == ECC_CORRECTED
        );
        bank_count[bank][BANK_CNT_POINTER_UNCORRECTABLE] <= saturate_step(
            bank_count[bank][BANK_CNT_POINTER_UNCORRECTABLE],
            pointer_status_q[bank] == ECC_UNCORRECTABLE
        );
      end
    end
  end

  assign retired = ecc.retired;

endmodule
