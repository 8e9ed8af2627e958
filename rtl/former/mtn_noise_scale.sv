// =============================================================================
// mtn_noise_scale.sv
// Regularization mantissa and exponent of one group
// =============================================================================

`include "mtn_assert.svh"

module mtn_noise_scale
  import mtn_pkg::*;
  import mtn_former_pkg::*;
  import mtn_round_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            clear_i,
    input  logic                            start_i,
    input  logic        [             31:0] noise_i,
    input  logic        [             15:0] load_step_i,
    input  logic        [              1:0] retries_i,
    input  logic signed [ExponentWidth-1:0] exponent_i,
    output logic                            done_o,
    output logic        [   NoiseWidth-1:0] mant_o,
    output logic signed [  ExpSumWidth-1:0] exp_o
);

  localparam int unsigned Stages = 6;
  localparam int unsigned VWidth = 57;
  localparam int unsigned LowWidth = 29;
  localparam int unsigned HighWidth = VWidth - LowWidth;
  localparam int unsigned LengthWidth = $clog2(VWidth + 1);
  localparam int unsigned LoadWidth = 24;

  logic        [     Stages-1:0] valid_q;
  logic signed [ExpSumWidth-1:0] base_q          [Stages];
  logic        [     VWidth-1:0] noise_part_q;
  logic        [     VWidth-1:0] load_part_q;
  logic        [     LowWidth:0] low_q;
  logic        [    HighWidth:0] high_q;
  logic        [     VWidth-1:0] value_q;
  logic        [     VWidth-1:0] value_delayed_q;
  logic        [LengthWidth-1:0] length_q;
  logic signed [  WideWidth-1:0] aligned_q;
  logic                          round_q;
  logic        [ NoiseWidth-1:0] mant_q;
  logic signed [ExpSumWidth-1:0] exp_q;

  // ===========================================================================
  // Control
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], start_i};
    end
  end

  // ===========================================================================
  // Both terms at the common exponent
  // ===========================================================================

  logic signed [ExpSumWidth-1:0] base;
  logic        [            5:0] noise_shift;
  logic        [            5:0] load_shift;
  logic        [  LoadWidth-1:0] loading;

  always_comb begin
    base = (exponent_i < ExponentWidth'(NoiseBase)) ? ExpSumWidth'(exponent_i) :
        ExpSumWidth'(NoiseBase);
    noise_shift = 6'(ExpSumWidth'(NoiseBase) - base);
    load_shift = 6'(ExpSumWidth'(exponent_i) - base);
    unique case (retries_i)
      2'd0:    loading = '0;
      2'd1:    loading = LoadWidth'(load_step_i) << 4;
      default: loading = LoadWidth'(load_step_i) << 8;
    endcase
  end

  always_ff @(posedge clk_i) begin
    base_q[0]    <= base;
    noise_part_q <= VWidth'(noise_i) << noise_shift;
    load_part_q  <= VWidth'(loading) << load_shift;
    for (int stage = 1; stage < Stages; stage++) begin
      base_q[stage] <= base_q[stage-1];
    end
  end

  // ===========================================================================
  // Sum in two steps
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    low_q   <= {1'b0, noise_part_q[LowWidth-1:0]} + {1'b0, load_part_q[LowWidth-1:0]};
    high_q  <= {1'b0, noise_part_q[VWidth-1:LowWidth]} + {1'b0, load_part_q[VWidth-1:LowWidth]};
    value_q <= {HighWidth'(high_q + (HighWidth + 1)'(low_q[LowWidth])), low_q[LowWidth-1:0]};
  end

  // ===========================================================================
  // Normalization to 16 bits
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    value_delayed_q <= value_q;
    length_q        <= '0;
    for (int bit_index = 0; bit_index < VWidth; bit_index++) begin
      if (value_q[bit_index]) begin
        length_q <= LengthWidth'(bit_index + 1);
      end
    end
  end

  logic signed [AmountWidth-1:0] mant_amount;

  assign mant_amount = AmountWidth'(length_q) - AmountWidth'(NoiseMant);

  always_ff @(posedge clk_i) begin
    aligned_q <= align(WideWidth'(value_delayed_q), mant_amount);
    round_q   <= (mant_amount >= AmountWidth'(1));
    exp_q     <= ExpSumWidth'(length_q) + base_q[3];
    mant_q    <= NoiseWidth'(round_half(aligned_q, round_q));
  end

  assign done_o = valid_q[Stages-1];
  assign mant_o = mant_q;
  assign exp_o  = exp_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MTN_ASSERT(noise_scale_one_group, start_i |-> !(|valid_q))
  `MTN_ASSERT(noise_scale_retries, start_i |-> (retries_i != 2'd3))
  `MTN_ASSERT(
      noise_scale_exponent,
      start_i |-> ((exponent_i >= -ExponentWidth'(31)) && (exponent_i <= ExponentWidth'(22))))
  `MTN_ASSERT(noise_scale_mant_range, done_o |-> (mant_o <= NoiseWidth'(1 << NoiseMant)))

endmodule
