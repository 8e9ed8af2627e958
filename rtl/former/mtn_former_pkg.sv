// =============================================================================
// mtn_former_pkg.sv
// Filter former widths, types and helpers
// =============================================================================

package mtn_former_pkg;

  import mtn_pkg::*;
  import mtn_round_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned Terms = 4;
  localparam int unsigned TermIndexWidth = $clog2(Terms);
  localparam int unsigned ChunkWidth = $clog2(MaxLayers / Terms);
  localparam int unsigned BlockLayers = 8;
  localparam int unsigned BlockIndexWidth = $clog2(BlockLayers);
  localparam int unsigned Passes = MaxLayers / BlockLayers;
  localparam int unsigned YSlots = 2;
  localparam int unsigned GStoreDepth = 64;
  localparam int unsigned GStoreCountWidth = $clog2(GStoreDepth + 1);
  localparam int unsigned KStoreDepth = 64;
  localparam int unsigned GainDepth = 4;

  // ===========================================================================
  // Word lengths
  // ===========================================================================

  localparam int unsigned ProductWidth = 2 * MantWidth;
  localparam int unsigned PairWidth = ProductWidth + 1;
  localparam int unsigned AccWidth = 44;
  localparam int unsigned RWidth = 40;
  localparam int unsigned BitlenWidth = $clog2(RWidth + 1);
  localparam int unsigned MagnitudeWidth = $clog2(AccWidth + 1);
  localparam int unsigned HProductWidth = MantWidth + SampleWidth;
  localparam int unsigned SquareWidth = 2 * SampleWidth;
  localparam int unsigned NoiseWidth = 17;

  // Shift amounts are clamped to this range, which keeps every result exact

  // Fixed shifts of the arithmetic description
  localparam int signed XShift = 12;
  localparam int signed YShift = 15;
  localparam int signed TShift = 16;
  localparam int signed UBias = 17;
  localparam int signed DiagBias = 4;
  localparam int signed ExpWindow = 4;
  localparam int signed XTarget = 16;
  localparam int signed CBias = 30;
  localparam int signed NoiseBase = -8;
  localparam int signed NoiseMant = 16;

  localparam logic signed [SampleWidth-1:0] Sat16Max = SampleWidth'((1 << (SampleWidth - 1)) - 1);

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef struct packed {
    logic signed [AccWidth-1:0] q;
    logic signed [AccWidth-1:0] i;
  } cplx_acc_t;

  typedef cplx_acc_t [Lanes-1:0] acc_row_t;

  typedef struct packed {
    logic signed [WideWidth-1:0] q;
    logic signed [WideWidth-1:0] i;
  } cplx_wide_t;

  typedef struct packed {
    logic signed [PairWidth-1:0] q;
    logic signed [PairWidth-1:0] i;
  } cplx_scaled_t;

  typedef enum logic [1:0] {
    PhaseSub = 2'd0,
    PhaseX   = 2'd1
  } phase_e;

  typedef struct packed {
    phase_e                     phase;
    logic [LayerIndexWidth-1:0] row;
  } engine_tag_t;

  // Per-group results that travel with Y to the product stage
  typedef struct packed {
    group_tag_t                            tag;
    group_flags_t                          flags;
    logic [MaxLayers-1:0][ShiftWidth-1:0]  w_exp;
    logic [MaxLayers-1:0][AmountWidth-1:0] shift;
  } slot_meta_t;

  typedef row18_t [MaxLayers-1:0] matrix18_t;

  // ===========================================================================
  // Rounding helpers
  // ===========================================================================

  function automatic logic signed [SampleWidth-1:0] sat16(logic signed [WideWidth-1:0] value);
    if (value > WideWidth'(Sat16Max)) begin
      return Sat16Max;
    end else if (value < -WideWidth'(Sat16Max)) begin
      return -Sat16Max;
    end
    return SampleWidth'(value);
  endfunction

  function automatic logic [MagnitudeWidth-1:0] magnitude_length(logic [AccWidth-1:0] value);
    logic [MagnitudeWidth-1:0] length;
    length = '0;
    for (int bit_index = 0; bit_index < AccWidth; bit_index++) begin
      if (value[bit_index]) begin
        length = MagnitudeWidth'(bit_index + 1);
      end
    end
    return length;
  endfunction

  // Wide adds are cut into three segments of 16 bits, and the upper two are
  // formed for a carry of 0 and of 1 and chosen by the carry below them. One
  // carry chain of 37 bits or more misses the clock at the slow corner.
  // Callers sign-extend to SelectWidth and keep the bits they need.
  localparam int unsigned SelectWidth = 48;
  localparam int unsigned SelectSegment = 16;

  function automatic logic [SelectWidth-1:0] select_add(logic [SelectWidth-1:0] a,
                                                        logic [SelectWidth-1:0] b, logic carry_in);
    logic [  SelectSegment:0] low;
    logic [  SelectSegment:0] middle_clear;
    logic [  SelectSegment:0] middle_set;
    logic [SelectSegment-1:0] high_clear;
    logic [SelectSegment-1:0] high_set;
    logic [  SelectSegment:0] middle;
    low = {1'b0, a[SelectSegment-1:0]} + {1'b0, b[SelectSegment-1:0]} +
        (SelectSegment + 1)'(carry_in);
    middle_clear = {1'b0, a[2*SelectSegment-1:SelectSegment]} +
        {1'b0, b[2*SelectSegment-1:SelectSegment]};
    middle_set = {1'b0, a[2*SelectSegment-1:SelectSegment]} +
        {1'b0, b[2*SelectSegment-1:SelectSegment]} + (SelectSegment + 1)'(1);
    high_clear = a[SelectWidth-1:2*SelectSegment] + b[SelectWidth-1:2*SelectSegment];
    high_set = a[SelectWidth-1:2*SelectSegment] + b[SelectWidth-1:2*SelectSegment] +
        SelectSegment'(1);
    middle = low[SelectSegment] ? middle_set : middle_clear;
    return {
      middle[SelectSegment] ? high_set : high_clear,
      middle[SelectSegment-1:0],
      low[SelectSegment-1:0]
    };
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
    return select_add(sum_second, carry_second, 1'b0);
  endfunction

  // Register stages of mtn_cmac after its products
  function automatic int unsigned cmac_stages(int unsigned sum_terms, bit wide_levels);
    int unsigned nodes;
    int unsigned stages;
    if (!wide_levels) begin
      return $clog2(sum_terms) + 1;
    end
    nodes  = 2 * sum_terms;
    stages = 0;
    while (nodes > 1) begin
      nodes  = (nodes >= 4) ? nodes / 4 : 1;
      stages = stages + 1;
    end
    return stages;
  endfunction

endpackage
