// =============================================================================
// mtn_layer_shift.sv
// Layer exponent and shift of an inverse row
// =============================================================================

module mtn_layer_shift
  import mtn_pkg::*;
  import mtn_round_pkg::*;
(
    input logic        [EnergyLengthWidth-1:0] length_i,
    input logic signed [      ExpSumWidth-1:0] c_i,
    input logic                                zero_i,

    output logic signed [ ShiftWidth-1:0] w_exp_o,
    output logic signed [AmountWidth-1:0] shift_o
);

  logic signed [ExpSumWidth-1:0] level_value;
  logic signed [ExpSumWidth-1:0] level_shift;
  logic signed [ExpSumWidth-1:0] level_exp;

  // A zeroed row still takes its shift from c_i
  always_comb begin
    level_value = ExpSumWidth'($signed({1'b0, length_i})) - ExpSumWidth'(EnergyOffset) - c_i;
    level_shift = ((level_value + ExpSumWidth'(1)) >>> 1) - ExpSumWidth'(SHeadroom);
    level_exp   = level_shift + c_i;
    if (level_exp < ExpSumWidth'(WExpMin)) begin
      level_exp = ExpSumWidth'(WExpMin);
    end else if (level_exp > ExpSumWidth'(WExpMax)) begin
      level_exp = ExpSumWidth'(WExpMax);
    end
    if (zero_i) begin
      level_exp = '0;
    end
  end

  assign w_exp_o = ShiftWidth'(level_exp);
  assign shift_o = clamp_amount(level_exp - c_i);

endmodule
