// =============================================================================
// mtn_round_pkg.sv
// Shared rounding, alignment and saturation helpers
// =============================================================================

package mtn_round_pkg;

  import mtn_pkg::*;

  localparam int unsigned WideWidth = 64;
  localparam int unsigned AmountWidth = 8;
  localparam int unsigned ExpSumWidth = 12;

  // Row energy of the layer shift (Filter Former Arithmetic, section 4.5)
  localparam int unsigned EnergyWidth = 40;
  localparam int unsigned EnergyLengthWidth = $clog2(EnergyWidth + 1);
  localparam int signed EnergyOffset = 16;

  // Bit search widths
  localparam int unsigned MsbWidth = 5;
  localparam int unsigned BitLengthWidth = $clog2(WideWidth + 1);

  function automatic logic signed [AmountWidth-1:0] clamp_amount(
      logic signed [ExpSumWidth-1:0] amount);
    if (amount < ExpSumWidth'(AmountMin)) begin
      return AmountWidth'(AmountMin);
    end else if (amount > ExpSumWidth'(AmountMax)) begin
      return AmountWidth'(AmountMax);
    end
    return AmountWidth'(amount);
  endfunction

  // First half of rnd(x, s): shift by s - 1, or shift left for s <= 0
  function automatic logic signed [WideWidth-1:0] align(logic signed [WideWidth-1:0] value,
                                                        logic signed [AmountWidth-1:0] amount);
    logic [AmountWidth-1:0] distance;
    if (amount >= AmountWidth'(1)) begin
      distance = amount - AmountWidth'(1);
      return value >>> distance;
    end
    distance = -amount;
    return value <<< distance;
  endfunction

  // Second half of rnd(x, s)
  function automatic logic signed [WideWidth-1:0] round_half(logic signed [WideWidth-1:0] value,
                                                             logic enable);
    return enable ? ((value + WideWidth'(1)) >>> 1) : value;
  endfunction

  // rnd(x, s) for a constant s >= 1
  function automatic logic signed [WideWidth-1:0] round_fixed(logic signed [WideWidth-1:0] value,
                                                              int unsigned shift);
    logic signed [WideWidth-1:0] half;
    half = WideWidth'(1) <<< (shift - 1);
    return (value + half) >>> shift;
  endfunction

  function automatic logic signed [MantWidth-1:0] sat18(logic signed [WideWidth-1:0] value);
    if (value > WideWidth'(Sat18Max)) begin
      return Sat18Max;
    end else if (value < -WideWidth'(Sat18Max)) begin
      return -Sat18Max;
    end
    return MantWidth'(value);
  endfunction

  // ===========================================================================
  // Bit searches
  // ===========================================================================

  // Narrower values are zero-extended by the caller, and the result is cut to
  // the caller's width
  function automatic logic [BitLengthWidth-1:0] bit_length(logic [WideWidth-1:0] value);
    logic [BitLengthWidth-1:0] length;
    length = '0;
    for (int bit_index = 0; bit_index < WideWidth; bit_index++) begin
      if (value[bit_index]) begin
        length = BitLengthWidth'(bit_index + 1);
      end
    end
    return length;
  endfunction

  // Position of the leading one, zero for a value of zero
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

  // bitlen of a row energy, zero for a value of zero or below
  function automatic logic [EnergyLengthWidth-1:0] bitlen_energy(
      logic signed [EnergyWidth-1:0] value);
    if (value <= 0) begin
      return '0;
    end
    return EnergyLengthWidth'(bit_length(WideWidth'(value)));
  endfunction

  // Ones' complement magnitude, mag(v) = v or -v - 1. Callers sign-extend and
  // keep the low bits.
  function automatic logic [WideWidth-1:0] magnitude(logic signed [WideWidth-1:0] value);
    return value[WideWidth-1] ? ~value : value;
  endfunction

  // ===========================================================================
  // Carry-select adds
  // ===========================================================================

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

endpackage
