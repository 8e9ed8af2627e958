// =============================================================================
// mtn_norm_pkg.sv
// Precoder normalizer widths and helpers
// =============================================================================

package mtn_norm_pkg;

  import mtn_pkg::*;

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int unsigned PowerWidth = 44;
  localparam int unsigned PowerLowBits = 21;
  localparam int unsigned PowerMsb = $clog2(PowerWidth);
  localparam int unsigned TargetWidth = 32;
  localparam int unsigned TargetMsb = $clog2(TargetWidth);
  localparam int unsigned ZProdWidth = 36;
  localparam int unsigned BetaWidth = 17;
  localparam int unsigned ShiftedWidth = 28;
  localparam int unsigned ScaledWidth = 27;
  localparam int unsigned SplitLow = 9;
  localparam int unsigned HighWidth = ScaledWidth - SplitLow;
  localparam int unsigned HighProd = HighWidth + BetaWidth + 1;
  localparam int unsigned LowProd = SplitLow + BetaWidth;
  localparam int unsigned MantHigh = BetaWidth - SplitLow;
  localparam int unsigned CarryBits = 18;
  localparam int unsigned ReportMant = 27;
  localparam int unsigned BlockWidth = 2;

  localparam logic [BetaWidth-1:0] BetaMax = '1;
  localparam logic signed [ScaledWidth-1:0] ScaledMax = ScaledWidth'((1 << (ScaledWidth - 1)) - 1);
  localparam logic signed [SampleWidth-1:0] SampleMax = SampleWidth'((1 << (SampleWidth - 1)) - 1);

  // Report queue entries, reserved as each group enters
  localparam int unsigned ReportDepth = 4;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Position of the highest set bit, zero for zero
  function automatic logic [PowerMsb-1:0] power_msb(logic [PowerWidth-1:0] value);
    logic [PowerMsb-1:0] top;
    top = '0;
    for (int unsigned b = 0; b < PowerWidth; b++) begin
      if (value[b]) begin
        top = PowerMsb'(b);
      end
    end
    return top;
  endfunction

  // First half of rnd(a, s) clamped to 28 bits: a shifted by s - 1
  function automatic logic signed [ShiftedWidth-1:0] shift_half(
      logic signed [ZWidth-1:0] value, logic signed [ShiftWidth-1:0] shift);
    logic signed [63:0] wide;
    logic signed [63:0] moved;
    wide = 64'(value);
    if (shift >= 7'sd1) begin
      moved = wide >>> (shift - 7'sd1);
    end else begin
      moved = wide <<< (7'sd1 - shift);
    end
    if (moved > 64'sd134217727) begin
      return ShiftedWidth'(64'sd134217727);
    end else if (moved < -64'sd134217728) begin
      return ShiftedWidth'(-64'sd134217728);
    end
    return moved[ShiftedWidth-1:0];
  endfunction

  // Second half of the rounding, then sat27
  function automatic logic signed [ScaledWidth-1:0] round_half(
      logic signed [ShiftedWidth-1:0] value);
    logic signed [ShiftedWidth:0] rounded;
    rounded = ((ShiftedWidth + 1)'(value) + (ShiftedWidth + 1)'(1)) >>> 1;
    if (rounded > (ShiftedWidth + 1)'(ScaledMax)) begin
      return ScaledMax;
    end else if (rounded < -(ShiftedWidth + 1)'(ScaledMax)) begin
      return -ScaledMax;
    end
    return rounded[ScaledWidth-1:0];
  endfunction

  // sat16 of the rounded product
  function automatic logic signed [SampleWidth-1:0] sat_sample(logic signed [HighWidth:0] value);
    if (value > (HighWidth + 1)'(SampleMax)) begin
      return SampleMax;
    end else if (value < -(HighWidth + 1)'(SampleMax)) begin
      return -SampleMax;
    end
    return value[SampleWidth-1:0];
  endfunction

endpackage
