// =============================================================================
// mtn_gain_sums.sv
// Per-layer SINR terms and grid scale from gain rows
// =============================================================================

`include "mtn_assert.svh"

module mtn_gain_sums
  import mtn_pkg::*;
  import mtn_demap_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Job constants
    input logic   [LayerCountWidth-1:0] layers_i,
    input float_t                       es_i,
    input float_t [                3:0] llr_factor_i,
    input logic   [               15:0] mu_min_i,

    // Gain row
    input logic                              row_valid_i,
    input row18_t                            row_k_i,
    input logic        [LayerIndexWidth-1:0] row_index_i,
    input logic                              row_set_i,
    input logic                              row_last_i,
    input modulation_e                       row_modulation_i,

    // Layer result
    output logic                             out_valid_o,
    output logic       [LayerIndexWidth-1:0] out_index_o,
    output logic                             out_set_o,
    output logic                             out_last_o,
    output layer_pre_t                       out_pre_o
);

  localparam int unsigned Depth = 15;
  localparam int unsigned Half = MantWidth / 2;
  localparam int unsigned PartWidth = MantWidth + Half;
  localparam int unsigned SquarePart = PartWidth + 1;
  localparam int unsigned PowerWidth = 2 * MantWidth;
  localparam int unsigned SumWidth = NrmWidth;
  localparam int unsigned LowWidth = PowerWidth / 2;
  localparam int unsigned HalfSum = LowWidth + $clog2(MaxLayers);
  localparam int unsigned ProdWidth36 = 2 * FloatMant;

  typedef struct packed {
    logic [LayerIndexWidth-1:0] index;
    logic                       set;
    logic                       last;
    modulation_e                modulation;
  } row_tag_t;

  logic     [Depth-1:0] valid_q;
  row_tag_t [Depth-1:0] tag_q;

  // ===========================================================================
  // Tag pipeline
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Depth-2:0], row_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q <= {
      tag_q[Depth-2:0],
      row_tag_t
'{index: row_index_i, set: row_set_i, last: row_last_i, modulation: row_modulation_i}
    };
  end

  // ===========================================================================
  // Row input
  // ===========================================================================

  row18_t                 k_q;
  logic   [MaxLayers-1:0] mask_q;

  always_ff @(posedge clk_i) begin
    k_q <= row_k_i;
    for (int j = 0; j < MaxLayers; j++) begin
      mask_q[j] <= (j < int'(layers_i)) && (j != int'(row_index_i));
    end
  end

  // ===========================================================================
  // Squares
  // ===========================================================================

  // Each square is split on its second factor into a signed upper half and
  // an unsigned lower half
  logic signed [SquarePart-1:0] re_high_q[MaxLayers];
  logic signed [SquarePart-1:0] re_low_q [MaxLayers];
  logic signed [SquarePart-1:0] im_high_q[MaxLayers];
  logic signed [SquarePart-1:0] im_low_q [MaxLayers];
  logic        [ MaxLayers-1:0] mask_1_q;
  logic signed [ MantWidth-1:0] diag_q;

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < MaxLayers; j++) begin
      re_high_q[j] <= k_q[j].i * $signed(k_q[j].i[MantWidth-1:Half]);
      re_low_q[j]  <= k_q[j].i * $signed({1'b0, k_q[j].i[Half-1:0]});
      im_high_q[j] <= k_q[j].q * $signed(k_q[j].q[MantWidth-1:Half]);
      im_low_q[j]  <= k_q[j].q * $signed({1'b0, k_q[j].q[Half-1:0]});
    end
    mask_1_q <= mask_q;
    diag_q   <= k_q[tag_q[0].index].i;
  end

  // ===========================================================================
  // Powers and interference tree
  // ===========================================================================

  // The low and high halves of the powers are summed apart, so every level
  // of the tree is a short add, and joined in one more stage
  logic [ MaxLayers-1:0][PowerWidth-1:0] power_q;
  logic [ MaxLayers-1:0][PowerWidth-1:0] masked;
  logic [           7:0][   HalfSum-1:0] low_1_q;
  logic [           7:0][   HalfSum-1:0] high_1_q;
  logic [           3:0][   HalfSum-1:0] low_2_q;
  logic [           3:0][   HalfSum-1:0] high_2_q;
  logic [           1:0][   HalfSum-1:0] low_3_q;
  logic [           1:0][   HalfSum-1:0] high_3_q;
  logic [   HalfSum-1:0]                 low_4_q;
  logic [   HalfSum-1:0]                 high_4_q;
  logic [  SumWidth-1:0]                 interference_q;
  logic [PowerWidth-1:0]                 signal_q       [5];
  logic [ MaxLayers-1:0]                 mask_2_q;

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < MaxLayers; j++) begin
      power_q[j] <= PowerWidth'((PowerWidth'(re_high_q[j]) <<< Half) + PowerWidth'(re_low_q[j])
                                + (PowerWidth'(im_high_q[j]) <<< Half) + PowerWidth'(im_low_q[j]));
    end
    mask_2_q <= mask_1_q;
  end

  for (genvar j = 0; j < MaxLayers; j++) begin : g_mask
    assign masked[j] = mask_2_q[j] ? power_q[j] : '0;
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < 8; j++) begin
      low_1_q[j] <= HalfSum'(masked[2*j][LowWidth-1:0]) + HalfSum'(masked[2*j+1][LowWidth-1:0]);
      high_1_q[j] <= HalfSum'(masked[2*j][PowerWidth-1:LowWidth])
                     + HalfSum'(masked[2*j+1][PowerWidth-1:LowWidth]);
    end
    signal_q[0] <= power_q[tag_q[2].index];
    for (int j = 0; j < 4; j++) begin
      low_2_q[j]  <= low_1_q[2*j] + low_1_q[2*j+1];
      high_2_q[j] <= high_1_q[2*j] + high_1_q[2*j+1];
    end
    signal_q[1] <= signal_q[0];
    for (int j = 0; j < 2; j++) begin
      low_3_q[j]  <= low_2_q[2*j] + low_2_q[2*j+1];
      high_3_q[j] <= high_2_q[2*j] + high_2_q[2*j+1];
    end
    signal_q[2]    <= signal_q[1];
    low_4_q        <= low_3_q[0] + low_3_q[1];
    high_4_q       <= high_3_q[0] + high_3_q[1];
    signal_q[3]    <= signal_q[2];
    interference_q <= (SumWidth'(high_4_q) << LowWidth) + SumWidth'(low_4_q);
    signal_q[4]    <= signal_q[3];
  end

  // ===========================================================================
  // Bias path
  // ===========================================================================

  float_t                        mu_q;
  logic                          low_mu_q       [12];
  logic signed [   FloatExp-1:0] mu_exp_q       [ 8];
  logic                          mu_zero_q      [ 8];
  logic        [  MantWidth-1:0] mu_recip;
  logic        [  FloatMant-1:0] sq_select_q;
  logic        [  PartWidth-1:0] scale_high_q;
  logic        [  PartWidth-1:0] scale_low_q;
  logic        [2*MantWidth-1:0] scale_prod_q;
  logic        [  MantWidth-1:0] scale_mant_q;
  logic signed [   ScaleExp-1:0] scale_exp_q;
  logic        [  MantWidth-1:0] scale_mant_1_q;
  logic signed [   ScaleExp-1:0] scale_exp_1_q;
  logic        [  MantWidth-1:0] scale_mant_2_q;
  logic signed [   ScaleExp-1:0] scale_exp_2_q;
  logic                          mu_positive;
  float_t                        scale_norm;

  assign mu_positive = (diag_q > 0);

  always_ff @(posedge clk_i) begin
    mu_q        <= nrm(NrmWidth'($unsigned(mu_positive ? diag_q : '0)));
    low_mu_q[0] <= !mu_positive || (MantWidth'($unsigned(diag_q)) < {1'b0, mu_min_i, 1'b0});
    for (int s = 1; s < 12; s++) begin
      low_mu_q[s] <= low_mu_q[s-1];
    end
    mu_exp_q[0]  <= mu_q.exp;
    mu_zero_q[0] <= mu_q.zero;
    for (int s = 1; s < 8; s++) begin
      mu_exp_q[s]  <= mu_exp_q[s-1];
      mu_zero_q[s] <= mu_zero_q[s-1];
    end
  end

  mtn_recip u_mu_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_q[2]),
      .x_i    (mu_q.mant),
      .y_o    (mu_recip)
  );

  assign scale_norm = nrm(NrmWidth'(scale_prod_q));

  always_ff @(posedge clk_i) begin
    sq_select_q  <= sq_mant(tag_q[7].modulation);
    scale_high_q <= mu_recip * sq_select_q[FloatMant-1:Half];
    scale_low_q  <= mu_recip * sq_select_q[Half-1:0];
  end

  always_ff @(posedge clk_i) begin
    scale_prod_q <= ((2 * MantWidth)'(scale_high_q) << Half) + (2 * MantWidth)'(scale_low_q);
    if (mu_zero_q[7]) begin
      scale_mant_q <= '0;
      scale_exp_q  <= '0;
    end else begin
      scale_mant_q <= MantWidth'(scale_norm.mant >> 1);
      scale_exp_q <= ScaleExp'(scale_norm.exp - mu_exp_q[7] - FloatExp'(signed'(18))) + sq_exp(
          tag_q[10].modulation
      );
    end
    scale_mant_1_q <= scale_mant_q;
    scale_exp_1_q  <= scale_exp_q;
    scale_mant_2_q <= scale_mant_1_q;
    scale_exp_2_q  <= scale_exp_1_q;
  end

  // ===========================================================================
  // SINR terms
  // ===========================================================================

  float_t                        signal_norm_q;
  float_t                        interference_norm_q;
  logic        [  PartWidth-1:0] num_high_q;
  logic        [  PartWidth-1:0] num_low_q;
  logic        [  PartWidth-1:0] interference_high_q;
  logic        [  PartWidth-1:0] interference_low_q;
  logic        [ProdWidth36-1:0] num_prod_q;
  logic        [ProdWidth36-1:0] interference_prod_q;
  logic signed [   FloatExp-1:0] num_exp_q;
  logic signed [   FloatExp-1:0] interference_exp_q;
  logic                          num_zero_q;
  logic                          interference_zero_q;
  logic signed [   FloatExp-1:0] num_exp_1_q;
  logic signed [   FloatExp-1:0] interference_exp_1_q;
  logic                          num_zero_1_q;
  logic                          interference_zero_1_q;
  float_t                        num_q;
  float_t                        interference_term_q;
  float_t                        num_1_q;
  float_t                        interference_term_1_q;
  float_t                        num_2_q;
  float_t                        interference_term_2_q;
  float_t                        factor_q;
  logic        [  PartWidth-1:0] llr_high_q;
  logic        [  PartWidth-1:0] llr_low_q;
  logic        [ProdWidth36-1:0] llr_prod_q;
  logic signed [   FloatExp-1:0] llr_exp_q;
  logic                          llr_zero_q;
  logic signed [   FloatExp-1:0] llr_exp_1_q;
  logic                          llr_zero_1_q;
  float_t                        num_prod_norm;
  float_t                        interference_prod_norm;
  float_t                        llr_prod_norm;

  always_ff @(posedge clk_i) begin
    signal_norm_q       <= nrm(NrmWidth'(signal_q[4]));
    interference_norm_q <= nrm(interference_q);
  end

  always_ff @(posedge clk_i) begin
    num_high_q          <= signal_norm_q.mant * es_i.mant[FloatMant-1:Half];
    num_low_q           <= signal_norm_q.mant * es_i.mant[Half-1:0];
    interference_high_q <= interference_norm_q.mant * es_i.mant[FloatMant-1:Half];
    interference_low_q  <= interference_norm_q.mant * es_i.mant[Half-1:0];
    num_exp_q           <= signal_norm_q.exp + es_i.exp;
    interference_exp_q  <= interference_norm_q.exp + es_i.exp;
    num_zero_q          <= signal_norm_q.zero || es_i.zero;
    interference_zero_q <= interference_norm_q.zero || es_i.zero;
  end

  always_ff @(posedge clk_i) begin
    num_prod_q <= (ProdWidth36'(num_high_q) << Half) + ProdWidth36'(num_low_q);
    interference_prod_q   <= (ProdWidth36'(interference_high_q) << Half)
                             + ProdWidth36'(interference_low_q);
    num_exp_1_q <= num_exp_q;
    interference_exp_1_q <= interference_exp_q;
    num_zero_1_q <= num_zero_q;
    interference_zero_1_q <= interference_zero_q;
  end

  assign num_prod_norm          = nrm(NrmWidth'(num_prod_q));
  assign interference_prod_norm = nrm(NrmWidth'(interference_prod_q));

  always_ff @(posedge clk_i) begin
    num_q.zero               <= num_zero_1_q;
    num_q.exp                <= num_prod_norm.exp + num_exp_1_q;
    num_q.mant               <= num_prod_norm.mant;
    interference_term_q.zero <= interference_zero_1_q;
    interference_term_q.exp  <= interference_prod_norm.exp + interference_exp_1_q;
    interference_term_q.mant <= interference_prod_norm.mant;
  end

  // The factor is picked a stage early, so no select sits in front of the
  // multipliers. The factors are job constants.
  always_ff @(posedge clk_i) begin
    factor_q <= llr_factor_i[tag_q[10].modulation];
  end

  always_ff @(posedge clk_i) begin
    llr_high_q            <= num_q.mant * factor_q.mant[FloatMant-1:Half];
    llr_low_q             <= num_q.mant * factor_q.mant[Half-1:0];
    llr_exp_q             <= num_q.exp + factor_q.exp;
    llr_zero_q            <= num_q.zero || factor_q.zero;
    num_1_q               <= num_q;
    interference_term_1_q <= interference_term_q;
  end

  always_ff @(posedge clk_i) begin
    llr_prod_q            <= (ProdWidth36'(llr_high_q) << Half) + ProdWidth36'(llr_low_q);
    llr_exp_1_q           <= llr_exp_q;
    llr_zero_1_q          <= llr_zero_q;
    num_2_q               <= num_1_q;
    interference_term_2_q <= interference_term_1_q;
  end

  assign llr_prod_norm = nrm(NrmWidth'(llr_prod_q));

  // ===========================================================================
  // Output
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    out_pre_o.num          <= num_2_q;
    out_pre_o.interference <= interference_term_2_q;
    out_pre_o.llr_num.zero <= llr_zero_1_q;
    out_pre_o.llr_num.exp  <= llr_prod_norm.exp + llr_exp_1_q;
    out_pre_o.llr_num.mant <= llr_prod_norm.mant;
    out_pre_o.scale_mant   <= scale_mant_2_q;
    out_pre_o.scale_exp    <= scale_exp_2_q;
    out_pre_o.low_mu       <= low_mu_q[11];
  end

  assign out_valid_o = valid_q[Depth-1];
  assign out_index_o = tag_q[Depth-1].index;
  assign out_set_o   = tag_q[Depth-1].set;
  assign out_last_o  = tag_q[Depth-1].last;

  `MTN_ASSERT_KNOWN(gain_sums_valid_known, out_valid_o)
  `MTN_ASSERT(gain_sums_recip_normalized, valid_q[2] && !low_mu_q[0] |-> mu_q.mant[MantWidth-1])

endmodule
