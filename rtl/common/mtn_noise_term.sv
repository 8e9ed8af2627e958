// =============================================================================
// mtn_noise_term.sv
// IRC noise term of an inverse row
// =============================================================================

`include "mtn_assert.svh"

module mtn_noise_term
  import mtn_pkg::*;
  import mtn_round_pkg::*;
#(
    parameter logic [31:0] NoiseLevel = WhitenedNoise
) (
    input logic clk_i,
    input logic rst_ni,

    // Valid row energy with its row exponent, and zero for a row without the term
    input logic                          valid_i,
    input logic signed [EnergyWidth-1:0] energy_i,
    input logic signed [ExpSumWidth-1:0] c_i,
    input logic                          zero_i,

    // Two cycles later
    output logic [    MantWidth-1:0] mant_o,
    output logic [NoiseExpWidth-1:0] exp_o
);

  localparam int unsigned ProductWidth = 2 * MantWidth;
  localparam int unsigned LevelWidth = 32;
  localparam int signed ExpBias = 24;

  // Floating form of the noise level, found at elaboration
  function automatic int level_length(logic [LevelWidth-1:0] value);
    int length;
    length = 0;
    for (int bit_index = 0; bit_index < LevelWidth; bit_index++) begin
      if (value[bit_index]) begin
        length = bit_index + 1;
      end
    end
    return length;
  endfunction

  localparam int LevelLength = level_length(NoiseLevel);
  localparam logic [MantWidth-1:0] LevelMant = (LevelLength > MantWidth) ?
      MantWidth'(NoiseLevel >> (LevelLength - MantWidth)) :
      MantWidth'(NoiseLevel << (MantWidth - LevelLength));
  localparam int signed LevelExp = LevelLength - MantWidth;

  // ===========================================================================
  // Energy to floating form
  // ===========================================================================

  logic        [EnergyLengthWidth-1:0] length;
  logic        [        MantWidth-1:0] energy_mant;
  logic        [        MantWidth-1:0] energy_mant_q;
  logic signed [      ExpSumWidth-1:0] energy_exp_q;
  logic                                zero_q;

  // The energy is positive whenever the length is nonzero. Bits below the
  // mantissa fall away in the truncation.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [        WideWidth-1:0] aligned;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    length      = bitlen_energy(energy_i);
    aligned     = WideWidth'(energy_i) << (WideWidth - int'(length));
    energy_mant = aligned[WideWidth-1-:MantWidth];
  end

  always_ff @(posedge clk_i) begin
    energy_mant_q <= energy_mant;
    energy_exp_q  <= ExpSumWidth'(length) - ExpSumWidth'(MantWidth) + c_i +
        ExpSumWidth'(LevelExp) - ExpSumWidth'(ExpBias);
    zero_q <= zero_i || (length == '0) || (LevelLength == 0);
  end

  // ===========================================================================
  // Product with the noise level
  // ===========================================================================

  logic        [ProductWidth-1:0] product_q;
  logic signed [ ExpSumWidth-1:0] product_exp_q;
  logic                           product_zero_q;

  // Valid of each stage, for the assertion alone
  logic                           energy_valid_q;
  logic                           product_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      energy_valid_q  <= 1'b0;
      product_valid_q <= 1'b0;
    end else begin
      energy_valid_q  <= valid_i;
      product_valid_q <= energy_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    product_q      <= energy_mant_q * LevelMant;
    product_exp_q  <= energy_exp_q;
    product_zero_q <= zero_q;
  end

  // A product of two mantissas in [2^17, 2^18) has its leading one at bit
  // 35 or 34
  always_comb begin
    mant_o = '0;
    exp_o  = '0;
    if (!product_zero_q) begin
      if (product_q[ProductWidth-1]) begin
        mant_o = product_q[ProductWidth-1-:MantWidth];
        exp_o  = NoiseExpWidth'(product_exp_q + ExpSumWidth'(MantWidth));
      end else begin
        mant_o = product_q[ProductWidth-2-:MantWidth];
        exp_o  = NoiseExpWidth'(product_exp_q + ExpSumWidth'(MantWidth - 1));
      end
    end
  end

  localparam int signed ExpLimit = 1 << (NoiseExpWidth - 2);

  `MTN_ASSERT(
      noise_term_exp_range,
      (product_valid_q && !product_zero_q) |-> (product_exp_q > -ExpSumWidth'(ExpLimit)) && (product_exp_q < ExpSumWidth'(ExpLimit)))
  `MTN_COVER(noise_term_low_product,
             product_valid_q && !product_zero_q && !product_q[ProductWidth-1])

endmodule
