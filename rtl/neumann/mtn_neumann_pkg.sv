// =============================================================================
// mtn_neumann_pkg.sv
// Neumann unit widths, types and helpers
// =============================================================================

package mtn_neumann_pkg;

  import mtn_pkg::*;
  import mtn_round_pkg::*;

  // ===========================================================================
  // Word lengths
  // ===========================================================================

  localparam int unsigned Contexts = 2;
  localparam int unsigned ProductWidth = 2 * MantWidth;
  localparam int unsigned AccWidth = 44;
  localparam int unsigned RWidth = 40;
  localparam int unsigned RecipWidth = 17;
  localparam int unsigned MsbWidth = 5;
  localparam int unsigned BitlenWidth = $clog2(AccWidth + 1);
  localparam int unsigned TermLevels = $clog2(MaxLayers);
  localparam int unsigned EnergyLevels = $clog2(2 * MaxLayers);

  // Adder trees take four addends per level, and two at the last level
  // where only two are left
  localparam int unsigned ArrayAddends = 2 * MaxLayers;
  localparam int unsigned ArrayLevels = (TermLevels + 2) / 2;
  localparam int unsigned ArrayStages = ArrayLevels + 1;
  localparam int unsigned EnergyAddends = 2 * MaxLayers;
  localparam int unsigned EnergyTreeLevels = (EnergyLevels + 1) / 2;

  // ===========================================================================
  // Constants of the arithmetic description
  // ===========================================================================

  localparam logic signed [MantWidth-1:0] DiagFloor = 18'sd16;
  localparam logic [RecipWidth-1:0] RecipMax = '1;
  localparam logic [MsbWidth-1:0] TinyMsb = 5'd4;
  localparam int signed DiagShift = 32;
  localparam int signed OffShift = 16;
  localparam int signed RowTarget = 16;
  localparam int signed XShift = 17;
  localparam int signed YShift = 15;
  localparam int signed KBias = 16;
  localparam int signed TShift = 16;

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef struct packed {
    logic signed [AccWidth-1:0] q;
    logic signed [AccWidth-1:0] i;
  } cplx_acc_t;

  typedef cplx_acc_t [MaxLayers-1:0] acc_row_t;
  typedef row18_t [MaxLayers-1:0] matrix18_t;
  typedef logic [MaxLayers-1:0][RecipWidth-1:0] recip_row_t;
  typedef logic [MaxLayers-1:0][MsbWidth-1:0] msb_row_t;

  typedef enum logic {
    PassSquare = 1'b0,
    PassGain   = 1'b1
  } pass_e;

  typedef struct packed {
    pass_e                      pass;
    logic [LayerIndexWidth-1:0] row;
  } array_tag_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Wide adds are split at SelectSplit and the upper part is formed for both
  // carries, because one carry chain of 37 bits or more misses the clock
  localparam int unsigned SelectWidth = 48;
  localparam int unsigned SelectSplit = 20;

  function automatic logic [SelectWidth-1:0] select_add(logic [SelectWidth-1:0] a,
                                                        logic [SelectWidth-1:0] b);
    logic [SelectSplit:0] low;
    logic [SelectWidth-SelectSplit-1:0] high_clear;
    logic [SelectWidth-SelectSplit-1:0] high_set;
    low = {1'b0, a[SelectSplit-1:0]} + {1'b0, b[SelectSplit-1:0]};
    high_clear = a[SelectWidth-1:SelectSplit] + b[SelectWidth-1:SelectSplit];
    high_set = a[SelectWidth-1:SelectSplit] + b[SelectWidth-1:SelectSplit] +
        (SelectWidth - SelectSplit)'(1);
    return {low[SelectSplit] ? high_set : high_clear, low[SelectSplit-1:0]};
  endfunction

  // Four addends in one stage: two carry-save rows, then the split add. Each
  // carry row has a free low bit, which takes one carry-in.
  function automatic logic [SelectWidth-1:0] select_add4(
      logic [SelectWidth-1:0] a, logic [SelectWidth-1:0] b, logic [SelectWidth-1:0] c,
      logic [SelectWidth-1:0] d, logic [1:0] carry_in);
    localparam int unsigned Top = SelectWidth - 2;
    logic [SelectWidth-1:0] sum_first;
    logic [SelectWidth-1:0] carry_first;
    logic [SelectWidth-1:0] sum_second;
    logic [SelectWidth-1:0] carry_second;
    sum_first = a ^ b ^ c;
    carry_first = {
      (a[Top:0] & b[Top:0]) | (a[Top:0] & c[Top:0]) | (b[Top:0] & c[Top:0]), carry_in[0]
    };
    sum_second = sum_first ^ carry_first ^ d;
    carry_second = {
      (sum_first[Top:0] & carry_first[Top:0]) | (sum_first[Top:0] & d[Top:0]) |
          (carry_first[Top:0] & d[Top:0]),
      carry_in[1]
    };
    return select_add(sum_second, carry_second);
  endfunction

  // One's complement magnitude, mag(v) = v or -v - 1
  function automatic logic [AccWidth-1:0] magnitude(logic signed [AccWidth-1:0] value);
    return value[AccWidth-1] ? ~value : value;
  endfunction

  function automatic logic [BitlenWidth-1:0] bitlen_acc(logic [AccWidth-1:0] value);
    logic [BitlenWidth-1:0] length;
    length = '0;
    for (int bit_index = 0; bit_index < AccWidth; bit_index++) begin
      if (value[bit_index]) begin
        length = BitlenWidth'(bit_index + 1);
      end
    end
    return length;
  endfunction

  function automatic logic [MsbWidth-1:0] msb18(logic [MantWidth-1:0] value);
    logic [MsbWidth-1:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < MantWidth; bit_index++) begin
      if (value[bit_index]) begin
        position = MsbWidth'(bit_index);
      end
    end
    return position;
  endfunction

endpackage
