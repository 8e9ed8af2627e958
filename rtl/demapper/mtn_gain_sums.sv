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

  localparam int unsigned Depth = 12;
  localparam int unsigned SquareWidth = 2 * MantWidth - 1;
  localparam int unsigned PowerWidth = 2 * MantWidth;
  localparam int unsigned SumWidth = NrmWidth;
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

  logic        [MaxLayers-1:0][SquareWidth-1:0] square_re_q;
  logic        [MaxLayers-1:0][SquareWidth-1:0] square_im_q;
  logic        [MaxLayers-1:0]                  mask_1_q;
  logic signed [MantWidth-1:0]                  diag_q;

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < MaxLayers; j++) begin
      square_re_q[j] <= SquareWidth'($unsigned(PowerWidth'(k_q[j].i) * PowerWidth'(k_q[j].i)));
      square_im_q[j] <= SquareWidth'($unsigned(PowerWidth'(k_q[j].q) * PowerWidth'(k_q[j].q)));
    end
    mask_1_q <= mask_q;
    diag_q   <= k_q[tag_q[0].index].i;
  end

  // ===========================================================================
  // Powers and interference tree
  // ===========================================================================

  logic [ MaxLayers-1:0][PowerWidth-1:0] power_q;
  logic [ MaxLayers-1:0][PowerWidth-1:0] masked;
  logic [           7:0][  SumWidth-1:0] level_1_q;
  logic [           3:0][  SumWidth-1:0] level_2_q;
  logic [           1:0][  SumWidth-1:0] level_3_q;
  logic [  SumWidth-1:0]                 interference_q;
  logic [PowerWidth-1:0]                 signal_q       [4];
  logic [ MaxLayers-1:0]                 mask_2_q;

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < MaxLayers; j++) begin
      power_q[j] <= PowerWidth'(square_re_q[j]) + PowerWidth'(square_im_q[j]);
    end
    mask_2_q <= mask_1_q;
  end

  for (genvar j = 0; j < MaxLayers; j++) begin : g_mask
    assign masked[j] = mask_2_q[j] ? power_q[j] : '0;
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < 8; j++) begin
      level_1_q[j] <= SumWidth'(masked[2*j]) + SumWidth'(masked[2*j+1]);
    end
    signal_q[0] <= power_q[tag_q[2].index];
    for (int j = 0; j < 4; j++) begin
      level_2_q[j] <= level_1_q[2*j] + level_1_q[2*j+1];
    end
    signal_q[1] <= signal_q[0];
    for (int j = 0; j < 2; j++) begin
      level_3_q[j] <= level_2_q[2*j] + level_2_q[2*j+1];
    end
    signal_q[2]    <= signal_q[1];
    interference_q <= level_3_q[0] + level_3_q[1];
    signal_q[3]    <= signal_q[2];
  end

  // ===========================================================================
  // Bias path
  // ===========================================================================

  float_t                        mu_q;
  logic                          low_mu_q       [9];
  logic signed [   FloatExp-1:0] mu_exp_q       [6];
  logic                          mu_zero_q      [6];
  logic        [  MantWidth-1:0] mu_recip;
  logic        [2*MantWidth-1:0] scale_prod_q;
  logic        [  MantWidth-1:0] scale_mant_q;
  logic signed [   ScaleExp-1:0] scale_exp_q;
  logic        [  MantWidth-1:0] scale_mant_1_q;
  logic signed [   ScaleExp-1:0] scale_exp_1_q;
  logic                          mu_positive;
  float_t                        scale_norm;

  assign mu_positive = (diag_q > 0);

  always_ff @(posedge clk_i) begin
    mu_q        <= nrm(NrmWidth'($unsigned(mu_positive ? diag_q : '0)));
    low_mu_q[0] <= !mu_positive || (MantWidth'($unsigned(diag_q)) < {1'b0, mu_min_i, 1'b0});
    for (int s = 1; s < 9; s++) begin
      low_mu_q[s] <= low_mu_q[s-1];
    end
    mu_exp_q[0]  <= mu_q.exp;
    mu_zero_q[0] <= mu_q.zero;
    for (int s = 1; s < 6; s++) begin
      mu_exp_q[s]  <= mu_exp_q[s-1];
      mu_zero_q[s] <= mu_zero_q[s-1];
    end
  end

  mtn_recip u_mu_recip (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .x_i   (mu_q.mant),
    .y_o   (mu_recip)
  );

  assign scale_norm = nrm(NrmWidth'(scale_prod_q));

  always_ff @(posedge clk_i) begin
    scale_prod_q <= mu_recip * sq_mant(tag_q[7].modulation);
    if (mu_zero_q[5]) begin
      scale_mant_q <= '0;
      scale_exp_q  <= '0;
    end else begin
      scale_mant_q <= MantWidth'(scale_norm.mant >> 1);
      scale_exp_q <= ScaleExp'(scale_norm.exp - mu_exp_q[5] - FloatExp'(signed'(18))) + sq_exp(
        tag_q[8].modulation
      );
    end
    scale_mant_1_q <= scale_mant_q;
    scale_exp_1_q  <= scale_exp_q;
  end

  // ===========================================================================
  // SINR terms
  // ===========================================================================

  float_t                        signal_norm_q;
  float_t                        interference_norm_q;
  logic        [ProdWidth36-1:0] num_prod_q;
  logic        [ProdWidth36-1:0] interference_prod_q;
  logic signed [   FloatExp-1:0] num_exp_q;
  logic signed [   FloatExp-1:0] interference_exp_q;
  logic                          num_zero_q;
  logic                          interference_zero_q;
  float_t                        num_q;
  float_t                        interference_term_q;
  float_t                        num_1_q;
  float_t                        interference_term_1_q;
  float_t                        factor_q;
  logic        [ProdWidth36-1:0] llr_prod_q;
  logic signed [   FloatExp-1:0] llr_exp_q;
  logic                          llr_zero_q;
  float_t                        num_prod_norm;
  float_t                        interference_prod_norm;
  float_t                        llr_prod_norm;

  always_ff @(posedge clk_i) begin
    signal_norm_q       <= nrm(NrmWidth'(signal_q[3]));
    interference_norm_q <= nrm(interference_q);
  end

  always_ff @(posedge clk_i) begin
    num_prod_q          <= signal_norm_q.mant * es_i.mant;
    interference_prod_q <= interference_norm_q.mant * es_i.mant;
    num_exp_q           <= signal_norm_q.exp + es_i.exp;
    interference_exp_q  <= interference_norm_q.exp + es_i.exp;
    num_zero_q          <= signal_norm_q.zero || es_i.zero;
    interference_zero_q <= interference_norm_q.zero || es_i.zero;
  end

  assign num_prod_norm          = nrm(NrmWidth'(num_prod_q));
  assign interference_prod_norm = nrm(NrmWidth'(interference_prod_q));

  always_ff @(posedge clk_i) begin
    num_q.zero               <= num_zero_q;
    num_q.exp                <= num_prod_norm.exp + num_exp_q;
    num_q.mant               <= num_prod_norm.mant;
    interference_term_q.zero <= interference_zero_q;
    interference_term_q.exp  <= interference_prod_norm.exp + interference_exp_q;
    interference_term_q.mant <= interference_prod_norm.mant;
  end

  assign factor_q = llr_factor_i[tag_q[9].modulation];

  always_ff @(posedge clk_i) begin
    llr_prod_q            <= num_q.mant * factor_q.mant;
    llr_exp_q             <= num_q.exp + factor_q.exp;
    llr_zero_q            <= num_q.zero || factor_q.zero;
    num_1_q               <= num_q;
    interference_term_1_q <= interference_term_q;
  end

  assign llr_prod_norm = nrm(NrmWidth'(llr_prod_q));

  // ===========================================================================
  // Output
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    out_pre_o.num          <= num_1_q;
    out_pre_o.interference <= interference_term_1_q;
    out_pre_o.llr_num.zero <= llr_zero_q;
    out_pre_o.llr_num.exp  <= llr_prod_norm.exp + llr_exp_q;
    out_pre_o.llr_num.mant <= llr_prod_norm.mant;
    out_pre_o.scale_mant   <= scale_mant_1_q;
    out_pre_o.scale_exp    <= scale_exp_1_q;
    out_pre_o.low_mu       <= low_mu_q[8];
  end

  assign out_valid_o = valid_q[Depth-1];
  assign out_index_o = tag_q[Depth-1].index;
  assign out_set_o   = tag_q[Depth-1].set;
  assign out_last_o  = tag_q[Depth-1].last;

  `MTN_ASSERT_KNOWN(gain_sums_valid_known, out_valid_o)
  `MTN_ASSERT(gain_sums_recip_normalized, valid_q[2] && !low_mu_q[0] |-> mu_q.mant[MantWidth-1])

endmodule
