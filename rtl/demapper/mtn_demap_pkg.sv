// =============================================================================
// mtn_demap_pkg.sv
// Demapper internal types, constants and helpers
// =============================================================================

package mtn_demap_pkg;

  import mtn_pkg::*;

  // ===========================================================================
  // Floating values
  // ===========================================================================

  localparam int unsigned FloatMant = 18;
  localparam int unsigned FloatExp = 12;
  localparam int unsigned NrmWidth = 40;
  localparam int unsigned ScaleExp = 8;
  localparam int unsigned SinrCode = 16;

  typedef struct packed {
    logic                       zero;
    logic signed [FloatExp-1:0] exp;
    logic [FloatMant-1:0]       mant;
  } float_t;

  // Per-layer results of the gain rows, held until the filter information
  typedef struct packed {
    float_t                     num;
    float_t                     interference;
    float_t                     llr_num;
    logic [MantWidth-1:0]       scale_mant;
    logic signed [ScaleExp-1:0] scale_exp;
    logic                       low_mu;
  } layer_pre_t;

  typedef enum logic [1:0] {
    SET_FREE    = 2'd0,
    SET_FILLING = 2'd1,
    SET_CLOSED  = 2'd2,
    SET_FULL    = 2'd3
  } set_state_e;

  // Cycles from the filter information to valid lane outputs
  localparam int unsigned LaneLatency = 16;
  localparam int unsigned LaneAgeWidth = $clog2(LaneLatency + 1);

  // ===========================================================================
  // RE datapath
  // ===========================================================================

  localparam int unsigned ReStages = 13;
  localparam int unsigned ZsWidth = 18;
  localparam int unsigned UWidth = 18;
  localparam int unsigned LlrMantWidth = 16;
  localparam int unsigned WeightWidth = 21;
  localparam int unsigned ProdWidth = 37;
  localparam int unsigned MaxBits = 8;
  localparam int unsigned RecordBytes = MaxLayers * MaxBits;
  localparam int unsigned BeatBytes = AxiBeatBytes;
  localparam int unsigned WindowBeats = 3;
  localparam int unsigned WindowBytes = WindowBeats * BeatBytes;

  localparam logic signed [ShiftWidth-1:0] ScaleShiftMin = -7'sd18;
  localparam logic signed [ShiftWidth-1:0] ScaleShiftMax = 7'sd48;
  localparam logic signed [ShiftWidth-1:0] LlrShiftMin = -7'sd8;
  localparam logic signed [ShiftWidth-1:0] LlrShiftMax = 7'sd40;

  typedef logic signed [LlrWidth-1:0] llr_t;
  typedef llr_t [MaxBits-1:0] layer_llr_t;

  // ===========================================================================
  // Modulation constants
  // ===========================================================================

  // 4 d_m^2 and 1/d_m as Q1.17 mantissa and exponent
  function automatic logic [FloatMant-1:0] d4_mant(modulation_e modulation);
    unique case (modulation)
      MOD_QPSK:  return 18'd131072;
      MOD_16QAM: return 18'd209715;
      MOD_64QAM: return 18'd199729;
      default:   return 18'd197379;
    endcase
  endfunction

  function automatic logic signed [FloatExp-1:0] d4_exp(modulation_e modulation);
    unique case (modulation)
      MOD_QPSK:  return 12'sd1;
      MOD_16QAM: return -12'sd2;
      MOD_64QAM: return -12'sd4;
      default:   return -12'sd6;
    endcase
  endfunction

  function automatic logic [FloatMant-1:0] sq_mant(modulation_e modulation);
    unique case (modulation)
      MOD_QPSK:  return 18'd185364;
      MOD_16QAM: return 18'd207243;
      MOD_64QAM: return 18'd212361;
      default:   return 18'd213621;
    endcase
  endfunction

  function automatic logic signed [ScaleExp-1:0] sq_exp(modulation_e modulation);
    return ScaleExp'($unsigned(modulation));
  endfunction

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Truncating normalization of a nonnegative integer
  function automatic float_t nrm(logic [NrmWidth-1:0] value);
    float_t                       result;
    int unsigned                  top;
    // Bits below the mantissa fall away in the truncation
    /* verilator lint_off UNUSEDSIGNAL */
    logic        [2*NrmWidth-1:0] wide;
    /* verilator lint_on UNUSEDSIGNAL */
    top = 0;
    for (int unsigned b = 0; b < NrmWidth; b++) begin
      if (value[b]) begin
        top = b;
      end
    end
    wide        = {{NrmWidth{1'b0}}, value} << (NrmWidth - 1 - top);
    result.zero = (value == '0);
    result.exp  = FloatExp'($signed(top)) - FloatExp'(signed'(17));
    result.mant = wide[NrmWidth-1-:FloatMant];
    return result;
  endfunction

  // First half of a rounding shift: shift by one less and clamp
  function automatic logic signed [19:0] z_shift(logic signed [ZWidth-1:0] value,
                                                 logic signed [ShiftWidth-1:0] shift);
    logic signed [63:0] wide;
    logic signed [63:0] moved;
    wide = 64'(value);
    if (shift >= 7'sd1) begin
      moved = wide >>> (shift - 7'sd1);
    end else begin
      moved = wide <<< (7'sd1 - shift);
    end
    if (moved > 64'sd524287) begin
      return 20'sd524287;
    end else if (moved < -64'sd524288) begin
      return -20'sd524288;
    end
    return moved[19:0];
  endfunction

  function automatic logic signed [9:0] llr_shift_step(logic signed [ProdWidth-1:0] value,
                                                       logic signed [ShiftWidth-1:0] shift);
    logic signed [47:0] wide;
    logic signed [47:0] moved;
    wide = 48'(value);
    if (shift >= 7'sd1) begin
      moved = wide >>> (shift - 7'sd1);
    end else begin
      moved = wide <<< (7'sd1 - shift);
    end
    if (moved > 48'sd511) begin
      return 10'sd511;
    end else if (moved < -48'sd512) begin
      return -10'sd512;
    end
    return moved[9:0];
  endfunction

endpackage
