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
  localparam int unsigned MaxShift = 3;
  localparam int unsigned StepWideWidth = MeanWidth + 2;
  localparam int unsigned HalfWidth = TFrac - SplitBit;
  localparam int unsigned TotalWidth = PartWidth + 1;

  // ===========================================================================
  // Step and moment (stage a)
  // ===========================================================================

  logic                       active;
  logic [LevelShiftWidth-1:0] shift;

  // Level j is computed for q >= j + 2, with c = 2^l and l = q - 1 - j
  assign active = (bits_i >= 3'(Level + 2));
  assign shift  = LevelShiftWidth'(bits_i - 3'(Level + 1));

  // Step operand for c = 2^l: c 2^16 + 2^(l-1)
  logic        [StepWideWidth-1:0] step_const;
  logic signed [StepWideWidth-1:0] step_sum;
  logic signed [StepWideWidth-1:0] step_wide;

  always_comb begin
    step_const = '0;
    for (int l = 1; l <= MaxShift; l++) begin
      if (shift == LevelShiftWidth'(l)) begin
        step_const = (StepWideWidth'(1) << (TFrac + l)) + (StepWideWidth'(1) << (l - 1));
      end
    end
  end

  // The sum is exact in its width because the mean has 22 bits
  assign step_sum = step_const - StepWideWidth'(mean_i);

  always_comb begin
    step_wide = '0;
    for (int l = 1; l <= MaxShift; l++) begin
      if (shift == LevelShiftWidth'(l)) begin
        step_wide = step_sum >>> l;
      end
    end
  end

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
    moment_a_q <= moment_i;
  end

  logic valid_a_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_a_q <= 1'b0;
    end else begin
      valid_a_q <= valid_i;
    end
  end

  // ===========================================================================
  // Product in two parts of the step (stage b)
  // ===========================================================================

  logic signed [  PartWidth-1:0] high_b_q;
  logic signed [  PartWidth-1:0] low_b_q;
  logic        [   MaxShift-1:0] pick_b_q;
  logic                          keep_b_q;
  logic        [  HalfWidth-1:0] half_b_q;
  logic signed [  MeanWidth-1:0] mean_b_q;
  logic signed [MomentWidth-1:0] moment_b_q;

  // The moment is formed here, away from the load of the mean on the step.
  // E[(c - v)^2] = c^2 - 2c E[v] + E[v^2], with the mean before this level,
  // is exact in 26 bits because the moment fits them by range.
  logic        [MomentWidth-1:0] moment_const;
  logic        [MomentWidth-1:0] mean_scaled;
  logic signed [MomentWidth-1:0] moment_next;

  always_comb begin
    moment_const = '0;
    mean_scaled  = '0;
    for (int l = 1; l <= MaxShift; l++) begin
      if (shift_a_q == LevelShiftWidth'(l)) begin
        moment_const = MomentWidth'(1) << (TFrac + 2 * l);
        mean_scaled  = MomentWidth'(mean_a_q) << (l + 1);
      end
    end
  end

  assign moment_next = moment_const - mean_scaled + moment_a_q;

  // Rounding bit 2^(15 - l) of the product, above the split
  logic [HalfWidth-1:0] half;

  always_comb begin
    half = '0;
    for (int l = 1; l <= MaxShift; l++) begin
      if (shift_a_q == LevelShiftWidth'(l)) begin
        half = HalfWidth'(1) << (TFrac - SplitBit - l - 1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    high_b_q   <= t_a_q * $signed({1'b0, step_a_q[StepWidth-1:SplitBit]});
    low_b_q    <= t_a_q * $signed({1'b0, step_a_q[SplitBit-1:0]});
    keep_b_q   <= !active_a_q;
    half_b_q   <= half;
    mean_b_q   <= mean_a_q;
    moment_b_q <= active_a_q ? moment_next : moment_a_q;
    for (int l = 1; l <= MaxShift; l++) begin
      pick_b_q[l-1] <= active_a_q && (shift_a_q == LevelShiftWidth'(l));
    end
  end

  // ===========================================================================
  // Rounded mean (stage c)
  // ===========================================================================

  // The low part adds no carry below the split, so the sum starts there
  logic signed [TotalWidth-1:0] total;
  logic signed [ MeanWidth-1:0] mean_next;

  assign total = TotalWidth'(high_b_q) + TotalWidth'(low_b_q >>> SplitBit) + TotalWidth'(half_b_q);

  always_comb begin
    mean_next = {MeanWidth{keep_b_q}} & mean_b_q;
    for (int l = 1; l <= MaxShift; l++) begin
      mean_next = mean_next |
          ({MeanWidth{pick_b_q[l-1]}} & MeanWidth'(total >>> (TFrac - SplitBit - l)));
    end
  end

  always_ff @(posedge clk_i) begin
    mean_o   <= mean_next;
    moment_o <= moment_b_q;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MTN_ASSERT(step_bits_range, valid_i |-> (bits_i >= 3'd1) && (bits_i <= 3'd4))
  `MTN_ASSERT(
      step_positive,
      valid_i && active |-> (step_wide > 0) && (step_wide < StepWideWidth'(1 << (StepWidth - 1))))
  `MTN_ASSERT(step_moment_positive, valid_a_q && active_a_q |-> (moment_next > 0))

endmodule
