// =============================================================================
// mtn_adder_tree.sv
// Registered complex adder trees with level taps
// =============================================================================

`include "mtn_assert.svh"

module mtn_adder_tree
  import mtn_pkg::*;
  import mtn_apply_pkg::*;
#(
    parameter int unsigned Inputs   = 256,
    parameter int unsigned Levels   = 6,
    parameter int unsigned TapFirst = 4,
    parameter int unsigned Taps     = 3,
    parameter int unsigned TapRows  = 16,
    parameter int unsigned LowWidth = ProductWidth / 2
) (
    input  logic    clk_i,
    input  logic    rst_ni,
    input  logic    valid_i,
    input  term_t   term_low_i [Inputs],
    input  term_t   term_high_i[Inputs],
    output cplx40_t tap_o      [  Taps][TapRows]
);

  // Each term arrives as high * 2^LowWidth + low, with low unsigned. The two
  // halves are summed in trees of their own to halve the carry of each level,
  // and are joined in one register behind each tap.
  localparam int unsigned LowLeafWidth = LowWidth + 1;
  localparam int unsigned HighLeafWidth = TermWidth - LowWidth;
  localparam int unsigned UpperWidth = ZWidth - LowWidth;

  // ===========================================================================
  // Levels
  // ===========================================================================

  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int unsigned Count = Inputs >> level;
    localparam int unsigned LowSize = LowLeafWidth + level;
    localparam int unsigned HighSize = HighLeafWidth + level;

    logic        [ LowSize-1:0] low_real [Count];
    logic        [ LowSize-1:0] low_imag [Count];
    logic signed [HighSize-1:0] high_real[Count];
    logic signed [HighSize-1:0] high_imag[Count];

    if (level == 0) begin : g_leaf
      for (genvar index = 0; index < Count; index++) begin : g_term
        assign low_real[index]  = term_low_i[index].i[LowSize-1:0];
        assign low_imag[index]  = term_low_i[index].q[LowSize-1:0];
        assign high_real[index] = term_high_i[index].i[HighSize-1:0];
        assign high_imag[index] = term_high_i[index].q[HighSize-1:0];
      end
    end else begin : g_add
      for (genvar index = 0; index < Count; index++) begin : g_node
        always_ff @(posedge clk_i) begin
          low_real[index]  <= LowSize'(g_level[level-1].low_real[2*index]) +
                              LowSize'(g_level[level-1].low_real[2*index+1]);
          low_imag[index]  <= LowSize'(g_level[level-1].low_imag[2*index]) +
                              LowSize'(g_level[level-1].low_imag[2*index+1]);
          high_real[index] <= HighSize'(g_level[level-1].high_real[2*index]) +
                              HighSize'(g_level[level-1].high_real[2*index+1]);
          high_imag[index] <= HighSize'(g_level[level-1].high_imag[2*index]) +
                              HighSize'(g_level[level-1].high_imag[2*index+1]);
        end
      end
    end
  end

  // ===========================================================================
  // Taps
  // ===========================================================================

  for (genvar tap = 0; tap < Taps; tap++) begin : g_tap
    localparam int unsigned TapLevel = TapFirst + tap;
    localparam int unsigned TapCount = Inputs >> TapLevel;
    localparam int unsigned TapLow = LowLeafWidth + TapLevel;

    for (genvar row = 0; row < TapRows; row++) begin : g_row
      if (row < TapCount) begin : g_used
        logic signed [UpperWidth-1:0] upper_real;
        logic signed [UpperWidth-1:0] upper_imag;
        cplx40_t                      tap_q;

        // Join the halves
        assign upper_real = UpperWidth'(g_level[TapLevel].high_real[row]) +
                            UpperWidth'(g_level[TapLevel].low_real[row][TapLow-1:LowWidth]);
        assign upper_imag = UpperWidth'(g_level[TapLevel].high_imag[row]) +
                            UpperWidth'(g_level[TapLevel].low_imag[row][TapLow-1:LowWidth]);

        always_ff @(posedge clk_i) begin
          tap_q.i <= {upper_real, g_level[TapLevel].low_real[row][LowWidth-1:0]};
          tap_q.q <= {upper_imag, g_level[TapLevel].low_imag[row][LowWidth-1:0]};
        end

        assign tap_o[tap][row] = tap_q;
      end else begin : g_unused
        assign tap_o[tap][row] = '0;
      end
    end
  end

  if (TermWidth + Levels > ZWidth) begin : g_width_check
    $error("adder tree sums exceed the output width");
  end

  // The reset and valid inputs feed only the checks
  `MTN_ASSERT_KNOWN(tree_valid_known, valid_i)

endmodule
