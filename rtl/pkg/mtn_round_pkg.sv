// =============================================================================
// mtn_round_pkg.sv
// Shared rounding, alignment and saturation helpers
// =============================================================================

package mtn_round_pkg;

  import mtn_pkg::*;

  localparam int unsigned WideWidth = 64;
  localparam int unsigned AmountWidth = 8;
  localparam int unsigned ExpSumWidth = 12;

  // Row energy of the layer shift (filter former arithmetic, section 4.5)
  localparam int unsigned EnergyWidth = 40;
  localparam int unsigned EnergyLengthWidth = $clog2(EnergyWidth + 1);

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
    logic [AmountWidth-1:0] magnitude;
    if (amount >= AmountWidth'(1)) begin
      magnitude = amount - AmountWidth'(1);
      return value >>> magnitude;
    end
    magnitude = -amount;
    return value <<< magnitude;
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

  // bitlen of a row energy, zero for a value of zero or below
  function automatic logic [EnergyLengthWidth-1:0] bitlen_energy(
      logic signed [EnergyWidth-1:0] value);
    logic [EnergyLengthWidth-1:0] length;
    length = '0;
    if (value > 0) begin
      for (int bit_index = 0; bit_index < EnergyWidth; bit_index++) begin
        if (value[bit_index]) begin
          length = EnergyLengthWidth'(bit_index + 1);
        end
      end
    end
    return length;
  endfunction

endpackage
