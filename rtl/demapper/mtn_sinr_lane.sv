// =============================================================================
// mtn_sinr_lane.sv
// One layer's SINR, LLR factor and grid shift
// =============================================================================

`include "mtn_assert.svh"

// The inputs are held by the parent from the filter information until the
// commit, so later stages read them, and exponents of earlier stages, directly
// instead of through delay lines. The hold valid and age (cycles since the
// inputs were taken) serve only the checks.
module mtn_sinr_lane
  import mtn_pkg::*;
  import mtn_demap_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                    hold_valid_i,
    input logic [LaneAgeWidth-1:0] hold_age_i,

    input layer_pre_t                   pre_i,
    input float_t                       noise_i,
    input logic        [WnormWidth-1:0] w_norm_i,
    input logic signed [ShiftWidth-1:0] w_exp_i,

    // Noise term of a whitened group, in place of noise and w_norm
    input logic                            irc_i,
    input logic        [    MantWidth-1:0] irc_mant_i,
    input logic signed [NoiseExpWidth-1:0] irc_exp_i,

    output logic        [   MantWidth-1:0] scale_mant_o,
    output logic signed [  ShiftWidth-1:0] scale_shift_o,
    output logic        [LlrMantWidth-1:0] llr_mant_o,
    output logic signed [  ShiftWidth-1:0] llr_shift_o,
    output logic        [    SinrCode-1:0] sinr_code_o
);

  localparam int unsigned Prod = 2 * FloatMant;
  localparam int unsigned Half = FloatMant / 2;
  localparam int unsigned PartWidth = FloatMant + Half;
  localparam int unsigned Frac = 17;
  localparam int unsigned DenStage = 6;

  // ===========================================================================
  // Grid shift
  // ===========================================================================

  logic signed [FloatExp-1:0] scale_shift_full;

  assign scale_shift_full = -(FloatExp'(w_exp_i) + FloatExp'(pre_i.scale_exp)
                              + FloatExp'(signed'(13)));

  always_ff @(posedge clk_i) begin
    if (pre_i.scale_mant == '0) begin
      scale_shift_o <= '0;
    end else if (scale_shift_full < FloatExp'(ScaleShiftMin)) begin
      scale_shift_o <= ScaleShiftMin;
    end else if (scale_shift_full > FloatExp'(ScaleShiftMax)) begin
      scale_shift_o <= ScaleShiftMax;
    end else begin
      scale_shift_o <= ShiftWidth'(scale_shift_full);
    end
    scale_mant_o <= pre_i.scale_mant;
  end

  // ===========================================================================
  // Noise term
  // ===========================================================================

  float_t                      w_norm_q;
  float_t                      noise_q;
  logic        [PartWidth-1:0] noise_high_q;
  logic        [PartWidth-1:0] noise_low_q;
  logic        [     Prod-1:0] noise_prod_q;
  logic signed [ FloatExp-1:0] noise_exp_q;
  logic                        noise_zero_q;
  float_t                      noise_prod_norm;
  float_t                      noise_term_q;

  // A local copy of the job noise keeps the multiplier input off the
  // shared net that fans out to all 16 lanes
  always_ff @(posedge clk_i) begin
    w_norm_q <= nrm(w_norm_i);
    noise_q  <= noise_i;
  end

  always_ff @(posedge clk_i) begin
    noise_high_q <= noise_q.mant * w_norm_q.mant[FloatMant-1:Half];
    noise_low_q <= noise_q.mant * w_norm_q.mant[Half-1:0];
    noise_exp_q <= noise_q.exp + w_norm_q.exp + (FloatExp'(w_exp_i) <<< 1) + FloatExp'(signed'(39));
    noise_zero_q <= noise_q.zero || w_norm_q.zero;
  end

  always_ff @(posedge clk_i) begin
    noise_prod_q <= (Prod'(noise_high_q) << Half) + Prod'(noise_low_q);
  end

  assign noise_prod_norm = nrm(NrmWidth'(noise_prod_q));

  // The noise term of a whitened group is already normalized. Its 2^47
  // holds the fraction bits of K squared and of es.
  always_ff @(posedge clk_i) begin
    if (irc_i) begin
      noise_term_q.zero <= (irc_mant_i == '0);
      noise_term_q.exp  <= FloatExp'(irc_exp_i) + FloatExp'(signed'(47));
      noise_term_q.mant <= irc_mant_i;
    end else begin
      noise_term_q.zero <= noise_zero_q;
      noise_term_q.exp  <= noise_prod_norm.exp + noise_exp_q;
      noise_term_q.mant <= noise_prod_norm.mant;
    end
  end

  // ===========================================================================
  // Denominator
  // ===========================================================================

  float_t                      larger;
  float_t                      smaller;
  logic        [ FloatExp-1:0] distance;
  logic        [FloatMant-1:0] big_mant_q;
  logic        [FloatMant-1:0] small_mant_q;
  logic signed [ FloatExp-1:0] big_exp_q;
  logic                        sum_zero_q;
  logic        [  FloatMant:0] sum;
  float_t                      den_q;

  always_comb begin
    if (pre_i.interference.zero) begin
      larger  = noise_term_q;
      smaller = '{zero: 1'b1, exp: '0, mant: '0};
    end else if (noise_term_q.zero) begin
      larger  = pre_i.interference;
      smaller = '{zero: 1'b1, exp: '0, mant: '0};
    end else if (pre_i.interference.exp >= noise_term_q.exp) begin
      larger  = pre_i.interference;
      smaller = noise_term_q;
    end else begin
      larger  = noise_term_q;
      smaller = pre_i.interference;
    end
    distance = FloatExp'(larger.exp - smaller.exp);
  end

  always_ff @(posedge clk_i) begin
    big_mant_q <= larger.mant;
    big_exp_q  <= larger.exp;
    sum_zero_q <= larger.zero;
    if (smaller.zero || (distance >= FloatExp'(FloatMant))) begin
      small_mant_q <= '0;
    end else begin
      small_mant_q <= smaller.mant >> distance;
    end
  end

  assign sum = {1'b0, big_mant_q} + {1'b0, small_mant_q};

  always_ff @(posedge clk_i) begin
    den_q.zero <= sum_zero_q;
    if (sum[FloatMant]) begin
      den_q.mant <= sum[FloatMant:1];
      den_q.exp  <= big_exp_q + FloatExp'(signed'(1));
    end else begin
      den_q.mant <= sum[FloatMant-1:0];
      den_q.exp  <= big_exp_q;
    end
  end

  // ===========================================================================
  // Reciprocal and ratios
  // ===========================================================================

  logic                        den_valid;
  logic        [MantWidth-1:0] den_recip;
  logic        [PartWidth-1:0] sinr_high_q;
  logic        [PartWidth-1:0] sinr_low_q;
  logic        [PartWidth-1:0] llr_high_q;
  logic        [PartWidth-1:0] llr_low_q;
  logic        [     Prod-1:0] sinr_prod_q;
  logic        [     Prod-1:0] llr_prod_q;
  logic signed [ FloatExp-1:0] sinr_exp_q;
  logic signed [ FloatExp-1:0] llr_exp_q;
  float_t                      sinr_norm;
  float_t                      llr_norm;
  float_t                      sinr_q;
  float_t                      llr_q;
  logic                        infinite;

  assign den_valid = hold_valid_i && (hold_age_i >= LaneAgeWidth'(DenStage));

  mtn_recip u_den_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(den_valid),
      .x_i    (den_q.mant),
      .y_o    (den_recip)
  );

  always_ff @(posedge clk_i) begin
    sinr_high_q <= pre_i.num.mant * den_recip[MantWidth-1:Half];
    sinr_low_q  <= pre_i.num.mant * den_recip[Half-1:0];
    llr_high_q  <= pre_i.llr_num.mant * den_recip[MantWidth-1:Half];
    llr_low_q   <= pre_i.llr_num.mant * den_recip[Half-1:0];
    sinr_exp_q  <= pre_i.num.exp - den_q.exp - FloatExp'(signed'(34));
    llr_exp_q   <= pre_i.llr_num.exp - den_q.exp - FloatExp'(signed'(34));
  end

  always_ff @(posedge clk_i) begin
    sinr_prod_q <= (Prod'(sinr_high_q) << Half) + Prod'(sinr_low_q);
    llr_prod_q  <= (Prod'(llr_high_q) << Half) + Prod'(llr_low_q);
  end

  assign sinr_norm = nrm(NrmWidth'(sinr_prod_q));
  assign llr_norm  = nrm(NrmWidth'(llr_prod_q));

  always_ff @(posedge clk_i) begin
    sinr_q.zero <= pre_i.num.zero;
    sinr_q.exp  <= sinr_norm.exp + sinr_exp_q;
    sinr_q.mant <= sinr_norm.mant;
    llr_q.zero  <= pre_i.num.zero || pre_i.llr_num.zero;
    llr_q.exp   <= llr_norm.exp + llr_exp_q;
    llr_q.mant  <= llr_norm.mant;
  end

  // ===========================================================================
  // Output fields
  // ===========================================================================

  logic signed [ FloatExp-1:0] llr_shift_full;
  logic signed [ FloatExp-1:0] code_exp;
  logic        [FloatMant-1:0] code_frac_wide;
  logic        [         11:0] code_frac;
  logic signed [ FloatExp-1:0] code_exp_rounded;

  assign infinite       = !pre_i.num.zero && den_q.zero;
  assign llr_shift_full = FloatExp'(signed'(10)) - llr_q.exp;

  always_ff @(posedge clk_i) begin
    if (llr_q.zero) begin
      llr_mant_o  <= '0;
      llr_shift_o <= '0;
    end else if (infinite) begin
      llr_mant_o  <= '1;
      llr_shift_o <= LlrShiftMin;
    end else begin
      llr_mant_o <= LlrMantWidth'(llr_q.mant >> 2);
      if (llr_shift_full < FloatExp'(LlrShiftMin)) begin
        llr_shift_o <= LlrShiftMin;
      end else if (llr_shift_full > FloatExp'(LlrShiftMax)) begin
        llr_shift_o <= LlrShiftMax;
      end else begin
        llr_shift_o <= ShiftWidth'(llr_shift_full);
      end
    end
  end

  // Report code, round to nearest on 11 fraction bits
  assign code_exp         = sinr_q.exp + FloatExp'(signed'(33));
  assign code_frac_wide   = sinr_q.mant - FloatMant'(1 << Frac) + FloatMant'(1 << 5);
  assign code_frac        = code_frac_wide[FloatMant-1:6];
  assign code_exp_rounded = code_exp + FloatExp'(code_frac[11]);

  always_ff @(posedge clk_i) begin
    if (sinr_q.zero) begin
      sinr_code_o <= '0;
    end else if (infinite || (code_exp_rounded > FloatExp'(signed'(31)))) begin
      sinr_code_o <= '1;
    end else if (code_exp_rounded < FloatExp'(signed'(1))) begin
      sinr_code_o <= '0;
    end else begin
      sinr_code_o <= {code_exp_rounded[4:0], code_frac[10:0]};
    end
  end

  `MTN_ASSERT(
      sinr_lane_llr_shift_range,
      hold_valid_i && (hold_age_i >= LaneAgeWidth'(LaneLatency)) |-> (llr_shift_o >= LlrShiftMin) && (llr_shift_o <= LlrShiftMax))
  `MTN_ASSERT(
      sinr_lane_scale_shift_range,
      hold_valid_i && (hold_age_i != '0) |-> (scale_shift_o >= ScaleShiftMin) && (scale_shift_o <= ScaleShiftMax))

endmodule
