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
  parameter int unsigned TapRows  = 16
) (
  input  logic    clk_i,
  input  logic    rst_ni,
  input  logic    valid_i,
  input  term_t   term_i [Inputs],
  output cplx40_t tap_o  [Taps][TapRows]
);

  // ===========================================================================
  // Levels
  // ===========================================================================

  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int unsigned Count = Inputs >> level;
    localparam int unsigned Width = TermWidth + level;

    logic signed [Width-1:0] sum_i [Count];
    logic signed [Width-1:0] sum_q [Count];

    if (level == 0) begin : g_leaf
      for (genvar index = 0; index < Count; index++) begin : g_term
        assign sum_i[index] = term_i[index].i;
        assign sum_q[index] = term_i[index].q;
      end
    end else begin : g_add
      for (genvar index = 0; index < Count; index++) begin : g_node
        always_ff @(posedge clk_i) begin
          sum_i[index] <= Width'(g_level[level-1].sum_i[2*index]) +
                          Width'(g_level[level-1].sum_i[2*index+1]);
          sum_q[index] <= Width'(g_level[level-1].sum_q[2*index]) +
                          Width'(g_level[level-1].sum_q[2*index+1]);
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

    for (genvar row = 0; row < TapRows; row++) begin : g_row
      if (row < TapCount) begin : g_used
        assign tap_o[tap][row].i = ZWidth'(g_level[TapLevel].sum_i[row]);
        assign tap_o[tap][row].q = ZWidth'(g_level[TapLevel].sum_q[row]);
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
