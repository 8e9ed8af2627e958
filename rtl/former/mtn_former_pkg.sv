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
  localparam int unsigned BlockLayers = 8;
  localparam int unsigned BlockIndexWidth = $clog2(BlockLayers);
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
    group_tag_t                              tag;
    group_flags_t                            flags;
    logic [MaxLayers-1:0][ShiftWidth-1:0]    w_exp;
    logic [MaxLayers-1:0][AmountWidth-1:0]   shift;
    logic [MaxLayers-1:0][MantWidth-1:0]     noise_mant;
    logic [MaxLayers-1:0][NoiseExpWidth-1:0] noise_exp;
  } slot_meta_t;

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
