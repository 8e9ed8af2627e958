// =============================================================================
// mtn_soft_step.sv
// One nested level of a coordinate's moments
// =============================================================================

`include "mtn_assert.svh"

module mtn_soft_step
  import mtn_pkg::*;
  import mtn_soft_pkg::*;
#(
    parameter int unsigned Level = 0
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          valid_i,
    input  logic        [            2:0] bits_i,
    input  logic signed [     TWidth-1:0] t_i,
    input  logic signed [  MeanWidth-1:0] mean_i,
    input  logic signed [MomentWidth-1:0] moment_i,
    output logic signed [  MeanWidth-1:0] mean_o,
    output logic signed [MomentWidth-1:0] moment_o
);

  localparam int unsigned LevelShiftWidth = 3;
  localparam int unsigned WideWidth = MeanWidth + 2;

  // ===========================================================================
  // Step and moment (stage a)
  // ===========================================================================

  logic                              active;
  logic        [LevelShiftWidth-1:0] shift;
  logic signed [      WideWidth-1:0] step_wide;

  // Level j is computed for q >= j + 2, with c = 2^l and l = q - 1 - j
  assign active = (bits_i >= 3'(Level + 2));
  assign shift  = LevelShiftWidth'(bits_i - 3'(Level + 1));

  always_comb begin
    step_wide = '0;
    for (int l = 1; l <= 3; l++) begin
      if (shift == LevelShiftWidth'(l)) begin
        step_wide = ((WideWidth'(1) <<< (TFrac + l)) - WideWidth'(mean_i) +
                     (WideWidth'(1) <<< (l - 1))) >>> l;
      end
    end
  end

  logic                              active_a_q;
  logic        [LevelShiftWidth-1:0] shift_a_q;
  logic signed [         TWidth-1:0] t_a_q;
  logic signed [      StepWidth-1:0] step_a_q;
  logic signed [      MeanWidth-1:0] mean_a_q;
  logic signed [    MomentWidth-1:0] moment_a_q;
  logic signed [    MomentWidth-1:0] moment_next;

  // E[(c - v)^2] = c^2 - 2c E[v] + E[v^2], with the mean before this level
  always_comb begin
    moment_next = moment_i;
    for (int l = 1; l <= 3; l++) begin
      if (shift == LevelShiftWidth'(l)) begin
        moment_next = (MomentWidth'(1) <<< (TFrac + 2 * l)) -
            (MomentWidth'(mean_i) <<< (l + 1)) + moment_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    active_a_q <= active;
    shift_a_q  <= shift;
    t_a_q      <= t_i;
    step_a_q   <= StepWidth'(step_wide);
    mean_a_q   <= mean_i;
    moment_a_q <= active ? moment_next : moment_i;
  end

  // ===========================================================================
  // Product (stage b)
  // ===========================================================================

  logic                              active_b_q;
  logic        [LevelShiftWidth-1:0] shift_b_q;
  logic signed [   ProductWidth-1:0] product_b_q;
  logic signed [      MeanWidth-1:0] mean_b_q;
  logic signed [    MomentWidth-1:0] moment_b_q;

  always_ff @(posedge clk_i) begin
    active_b_q  <= active_a_q;
    shift_b_q   <= shift_a_q;
    product_b_q <= t_a_q * step_a_q;
    mean_b_q    <= mean_a_q;
    moment_b_q  <= moment_a_q;
  end

  // ===========================================================================
  // Rounded mean (stage c)
  // ===========================================================================

  // The rounded product fits the mean by range
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [ProductWidth-1:0] rounded;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    rounded = product_b_q;
    for (int l = 1; l <= 3; l++) begin
      if (shift_b_q == LevelShiftWidth'(l)) begin
        rounded = (product_b_q + (ProductWidth'(1) <<< (TFrac - l - 1))) >>> (TFrac - l);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    mean_o   <= active_b_q ? MeanWidth'(rounded) : mean_b_q;
    moment_o <= moment_b_q;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MTN_ASSERT(step_bits_range, valid_i |-> (bits_i >= 3'd1) && (bits_i <= 3'd4))
  `MTN_ASSERT(
      step_positive,
      valid_i && active |-> (step_wide > 0) && (step_wide < WideWidth'(1 << (StepWidth - 1))))
  `MTN_ASSERT(step_moment_positive, valid_i && active |-> (moment_next > 0))

endmodule
