// =============================================================================
// mtn_soft_step.sv
// One nested level of a coordinate's moments
// =============================================================================

`include "mtn_assert.svh"

module mtn_soft_step
  import mtn_pkg::*;
  import mtn_round_pkg::*;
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
  localparam int unsigned StepWideWidth = MeanWidth + 2;

  // ===========================================================================
  // Step and moment (stage a)
  // ===========================================================================

  logic                              active;
  logic        [LevelShiftWidth-1:0] shift;
  logic signed [  StepWideWidth-1:0] step_wide;
  logic signed [    MomentWidth-1:0] moment_next;

  // Level j is computed for q >= j + 2, with c = 2^l and l = q - 1 - j
  assign active = (bits_i >= 3'(Level + 2));
  assign shift  = LevelShiftWidth'(bits_i - 3'(Level + 1));

  // Operands for c = 2^l: c 2^16 + 2^(l-1) for the rounded step, c^2 2^16 and
  // 2c times the mean for the moment
  logic [SelectWidth-1:0] step_const;
  logic [SelectWidth-1:0] moment_const;
  logic [SelectWidth-1:0] mean_scaled;
  logic [SelectWidth-1:0] step_sum;
  // The moment fits its width by range
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SelectWidth-1:0] moment_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    step_const   = '0;
    moment_const = '0;
    mean_scaled  = '0;
    for (int l = 1; l <= 3; l++) begin
      if (shift == LevelShiftWidth'(l)) begin
        step_const   = (SelectWidth'(1) << (TFrac + l)) + (SelectWidth'(1) << (l - 1));
        moment_const = SelectWidth'(1) << (TFrac + 2 * l);
        mean_scaled  = SelectWidth'(mean_i) << (l + 1);
      end
    end
  end

  // E[(c - v)^2] = c^2 - 2c E[v] + E[v^2], with the mean before this level
  assign step_sum   = select_add(step_const, ~SelectWidth'(mean_i), 1'b1);
  assign moment_sum = select_add4(moment_const, ~mean_scaled, SelectWidth'(moment_i), '0, 2'b01);

  // The step fits its width by range
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [SelectWidth-1:0] step_shifted;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    step_shifted = '0;
    for (int l = 1; l <= 3; l++) begin
      if (shift == LevelShiftWidth'(l)) begin
        step_shifted = $signed(step_sum) >>> l;
      end
    end
  end

  assign step_wide   = StepWideWidth'(step_shifted);
  assign moment_next = MomentWidth'(moment_sum);

  logic                              active_a_q;
  logic        [LevelShiftWidth-1:0] shift_a_q;
  logic signed [         TWidth-1:0] t_a_q;
  logic signed [      StepWidth-1:0] step_a_q;
  logic signed [      MeanWidth-1:0] mean_a_q;
  logic signed [    MomentWidth-1:0] moment_a_q;

  always_ff @(posedge clk_i) begin
    active_a_q <= active;
    shift_a_q  <= shift;
    t_a_q      <= t_i;
    step_a_q   <= StepWidth'(step_wide);
    mean_a_q   <= mean_i;
    moment_a_q <= active ? moment_next : moment_i;
  end

  // ===========================================================================
  // Product in two parts of the step (stage b)
  // ===========================================================================

  logic                              active_b_q;
  logic        [LevelShiftWidth-1:0] shift_b_q;
  logic signed [      PartWidth-1:0] high_b_q;
  logic signed [      PartWidth-1:0] low_b_q;
  logic signed [      MeanWidth-1:0] mean_b_q;
  logic signed [    MomentWidth-1:0] moment_b_q;

  always_ff @(posedge clk_i) begin
    active_b_q <= active_a_q;
    shift_b_q  <= shift_a_q;
    high_b_q   <= t_a_q * $signed({1'b0, step_a_q[StepWidth-1:SplitBit]});
    low_b_q    <= t_a_q * $signed({1'b0, step_a_q[SplitBit-1:0]});
    mean_b_q   <= mean_a_q;
    moment_b_q <= moment_a_q;
  end

  // ===========================================================================
  // Rounded mean (stage c)
  // ===========================================================================

  logic        [SelectWidth-1:0] half;
  logic        [SelectWidth-1:0] sum;
  // The rounded product fits the mean by range
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [SelectWidth-1:0] rounded;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    half = '0;
    for (int l = 1; l <= 3; l++) begin
      if (shift_b_q == LevelShiftWidth'(l)) begin
        half = SelectWidth'(1) << (TFrac - l - 1);
      end
    end
  end

  assign sum = select_add4(
      SelectWidth'(high_b_q) << SplitBit, SelectWidth'(low_b_q), half, '0, 2'b00
  );

  always_comb begin
    rounded = $signed(sum);
    for (int l = 1; l <= 3; l++) begin
      if (shift_b_q == LevelShiftWidth'(l)) begin
        rounded = $signed(sum) >>> (TFrac - l);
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
      valid_i && active |-> (step_wide > 0) && (step_wide < StepWideWidth'(1 << (StepWidth - 1))))
  `MTN_ASSERT(step_moment_positive, valid_i && active |-> (moment_next > 0))

endmodule
