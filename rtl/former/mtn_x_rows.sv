// =============================================================================
// mtn_x_rows.sv
// Rows of X to Y, K and the layer shift
// =============================================================================

`include "mtn_assert.svh"

module mtn_x_rows
  import mtn_pkg::*;
  import mtn_former_pkg::*;
  import mtn_round_pkg::*;
#(
    parameter int unsigned        MaxM       = MaxLayers,
    parameter logic        [31:0] NoiseLevel = WhitenedNoise
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              clear_i,
    input  logic        [LayerCountWidth-1:0] layers_i,
    input  logic        [               15:0] es_i,
    // Constants of the group in the pipeline
    input  logic                              failed_i,
    input  logic                              irc_i,
    input  logic signed [    ExpSumWidth-1:0] c_base_i,
    input  logic        [     NoiseWidth-1:0] noise_mant_i,
    input  logic signed [    ExpSumWidth-1:0] noise_exp_i,
    // G row of the same layer, one cycle after the pop
    output logic                              g_pop_o,
    input  cplx18_t     [           MaxM-1:0] g_row_i,
    input  logic signed [  ExponentWidth-1:0] g_exponent_i,
    // Sums of X from the engine
    input  logic                              in_valid_i,
    input  logic        [LayerIndexWidth-1:0] in_row_i,
    input  cplx_acc_t   [           MaxM-1:0] in_sum_i,
    // Rows of Y and K, the diagonal of K later
    output logic                              row_valid_o,
    output logic        [LayerIndexWidth-1:0] row_index_o,
    output cplx18_t     [           MaxM-1:0] y_row_o,
    output cplx18_t     [           MaxM-1:0] k_row_o,
    output logic                              diag_valid_o,
    output logic        [LayerIndexWidth-1:0] diag_index_o,
    output cplx18_t                           diag_o,
    // Layer exponent and shift
    output logic                              layer_valid_o,
    output logic        [LayerIndexWidth-1:0] layer_index_o,
    output logic        [     ShiftWidth-1:0] layer_w_exp_o,
    output logic        [    AmountWidth-1:0] layer_shift_o,
    output logic        [      MantWidth-1:0] layer_noise_mant_o,
    output logic        [  NoiseExpWidth-1:0] layer_noise_exp_o
);

  // Y and the off-diagonal K leave at RowStage, the diagonal of K at
  // DiagStage, the layer shift and the noise term at the last stage
  localparam int unsigned Levels = $clog2(MaxM);
  localparam int unsigned RowWidth = $clog2(MaxM);
  localparam int unsigned CmacStages = 3 + Levels;
  localparam int unsigned GStage = 4;
  localparam int unsigned RowStage = 6;
  localparam int unsigned DiagStage = GStage + CmacStages + 2;
  localparam int unsigned Stages = DiagStage + 6;
  localparam int unsigned CmacWidth = 2 * MantWidth + 1 + Levels;
  localparam int unsigned KRoundWidth = MantWidth + 2;
  localparam logic signed [KRoundWidth-1:0] KRoundLimit = KRoundWidth'(1 << MantWidth);

  typedef struct packed {
    logic [LayerIndexWidth-1:0]      row;
    logic signed [ExpSumWidth-1:0]   c_exp;
    logic signed [ExponentWidth-1:0] g_exp;
  } row_tag_t;

  logic        [     Stages-1:0] valid_q;
  row_tag_t                      tag_q         [Stages];

  // ===========================================================================
  // Row shift
  // ===========================================================================

  cplx_acc_t   [       MaxM-1:0] sum_q;
  logic        [   AccWidth-1:0] magnitude_q;
  logic        [   AccWidth-1:0] row_magnitude;
  logic signed [AmountWidth-1:0] x_shift;
  logic signed [ExpSumWidth-1:0] c_exp;

  // Ones' complement magnitudes have the leading bit of the largest value
  always_comb begin
    row_magnitude = '0;
    for (int lane = 0; lane < MaxM; lane++) begin
      if (lane < int'(layers_i)) begin
        row_magnitude = row_magnitude | AccWidth'(magnitude(WideWidth'(in_sum_i[lane].i))) |
            AccWidth'(magnitude(WideWidth'(in_sum_i[lane].q)));
      end
    end
  end

  assign x_shift = clamp_amount(
      ExpSumWidth'($signed({1'b0, bit_length(WideWidth'(magnitude_q))})) - ExpSumWidth'(XTarget)
  );
  assign c_exp = c_base_i + ExpSumWidth'(x_shift);

  // ===========================================================================
  // Control pipeline
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      for (int stage = 0; stage < Stages; stage++) begin
        tag_q[stage] <= '0;
      end
    end else if (clear_i) begin
      valid_q <= '0;
      for (int stage = 0; stage < Stages; stage++) begin
        tag_q[stage] <= '0;
      end
    end else begin
      valid_q  <= {valid_q[Stages-2:0], in_valid_i};
      tag_q[0] <= '{row: in_row_i, c_exp: '0, g_exp: '0};
      tag_q[1] <= '{row: tag_q[0].row, c_exp: c_exp, g_exp: '0};
      for (int stage = 2; stage < Stages; stage++) begin
        tag_q[stage] <= tag_q[stage-1];
      end
      tag_q[GStage+1].g_exp <= g_exponent_i;
    end
  end

  // The G row is read so that it arrives with the row of Y
  assign g_pop_o = valid_q[GStage-1];

  // ===========================================================================
  // X, then Y = Es X and nu X
  // ===========================================================================

  cplx_wide_t   [MaxM-1:0] aligned_q;
  logic                    round_q;
  cplx18_t      [MaxM-1:0] x_q;
  cplx_scaled_t [MaxM-1:0] scaled_q;
  cplx_scaled_t [MaxM-1:0] noise_scaled_q;

  always_ff @(posedge clk_i) begin
    sum_q       <= in_sum_i;
    magnitude_q <= row_magnitude;
    round_q     <= (x_shift >= AmountWidth'(1));
    for (int lane = 0; lane < MaxM; lane++) begin
      aligned_q[lane].i      <= align(WideWidth'(sum_q[lane].i), x_shift);
      aligned_q[lane].q      <= align(WideWidth'(sum_q[lane].q), x_shift);
      x_q[lane].i            <= sat18(round_half(aligned_q[lane].i, round_q));
      x_q[lane].q            <= sat18(round_half(aligned_q[lane].q, round_q));
      scaled_q[lane].i       <= x_q[lane].i * $signed({3'b000, es_i});
      scaled_q[lane].q       <= x_q[lane].q * $signed({3'b000, es_i});
      noise_scaled_q[lane].i <= x_q[lane].i * $signed({1'b0, noise_mant_i});
      noise_scaled_q[lane].q <= x_q[lane].q * $signed({1'b0, noise_mant_i});
    end
  end

  // ===========================================================================
  // Y and the entries of K off the diagonal
  // ===========================================================================

  logic signed [AmountWidth-1:0] k_amount;
  cplx18_t     [       MaxM-1:0] y_q         [   3];
  cplx18_t     [       MaxM-1:0] y_masked;
  cplx_wide_t  [       MaxM-1:0] k_aligned_q;
  logic                          k_round_q;
  logic signed [KRoundWidth-1:0] k_rounded_q [MaxM] [2];
  cplx18_t     [       MaxM-1:0] k_q;

  // Left shifts past the saturation point are cut short, which keeps the
  // saturated result
  function automatic logic signed [KRoundWidth-1:0] limit(logic signed [WideWidth-1:0] value);
    if (value > WideWidth'(KRoundLimit)) begin
      return KRoundLimit;
    end else if (value < -WideWidth'(KRoundLimit)) begin
      return -KRoundLimit;
    end
    return KRoundWidth'(value);
  endfunction

  assign k_amount = clamp_amount(-(noise_exp_i + tag_q[GStage-1].c_exp));

  always_ff @(posedge clk_i) begin
    k_round_q <= (k_amount >= AmountWidth'(1));
    for (int lane = 0; lane < MaxM; lane++) begin
      y_q[0][lane].i       <= sat18(round_fixed(WideWidth'(scaled_q[lane].i), YShift));
      y_q[0][lane].q       <= sat18(round_fixed(WideWidth'(scaled_q[lane].q), YShift));
      k_aligned_q[lane].i  <= align(WideWidth'(noise_scaled_q[lane].i), k_amount);
      k_aligned_q[lane].q  <= align(WideWidth'(noise_scaled_q[lane].q), k_amount);
      k_rounded_q[lane][0] <= limit(round_half(k_aligned_q[lane].i, k_round_q));
      k_rounded_q[lane][1] <= limit(round_half(k_aligned_q[lane].q, k_round_q));
      k_q[lane].i          <= sat18(-WideWidth'(k_rounded_q[lane][0]));
      k_q[lane].q          <= sat18(-WideWidth'(k_rounded_q[lane][1]));
    end
    y_q[1] <= y_masked;
    y_q[2] <= y_q[1];
  end

  always_comb begin
    y_masked = '0;
    y_row_o  = '0;
    k_row_o  = '0;
    for (int lane = 0; lane < MaxM; lane++) begin
      if (!failed_i && (lane < int'(layers_i))) begin
        y_masked[lane] = y_q[0][lane];
        y_row_o[lane]  = y_q[2][lane];
        if (lane != int'(tag_q[RowStage].row)) begin
          k_row_o[lane] = k_q[lane];
        end
      end
    end
  end

  assign row_valid_o = valid_q[RowStage];
  assign row_index_o = tag_q[RowStage].row;

  // ===========================================================================
  // Diagonal of K from row i of Y and row i of G
  // ===========================================================================

  logic        [            0:0][       MaxM-1:0][2*MantWidth-1:0] diag_y;
  logic        [            0:0][       MaxM-1:0][2*MantWidth-1:0] diag_g;
  logic        [            0:0][2*CmacWidth-1:0]                  diag_sum;
  logic signed [AmountWidth-1:0]                                   diag_amount;
  cplx_wide_t                                                      diag_aligned_q;
  logic                                                            diag_round_q;
  cplx18_t                                                         diag_q;

  assign diag_y[0] = y_masked;
  assign diag_g[0] = g_row_i;

  mtn_cmac #(
      .Outputs (1),
      .SumTerms(MaxM),
      .AWidth  (MantWidth),
      .BWidth  (MantWidth),
      .ConjB   (1'b1),
      .SharedB (1'b1)
  ) u_diagonal (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .load_i(valid_q[GStage]),
      .a_i   (diag_y),
      .b_i   (diag_g),
      .sum_o (diag_sum)
  );

  assign diag_amount = clamp_amount(
      -ExpSumWidth'(MatFrac) - ExpSumWidth'(tag_q[DiagStage-2].g_exp) - tag_q[DiagStage-2].c_exp
  );

  always_ff @(posedge clk_i) begin
    diag_aligned_q.i <= align(WideWidth'($signed(diag_sum[0][CmacWidth-1:0])), diag_amount);
    diag_aligned_q.q <= align(
        WideWidth'($signed(diag_sum[0][2*CmacWidth-1:CmacWidth])), diag_amount
    );
    diag_round_q <= (diag_amount >= AmountWidth'(1));
    diag_q.i <= sat18(round_half(diag_aligned_q.i, diag_round_q));
    diag_q.q <= sat18(round_half(diag_aligned_q.q, diag_round_q));
  end

  assign diag_valid_o = valid_q[DiagStage];
  assign diag_index_o = tag_q[DiagStage].row;
  assign diag_o       = diag_q;

  // ===========================================================================
  // Row energy of W
  // ===========================================================================

  logic [0:0][MaxM-1:0][2*MantWidth-1:0] energy_k;
  logic [0:0][MaxM-1:0][2*MantWidth-1:0] energy_y;
  logic [0:0][2*CmacWidth-1:0] energy_sum;
  cplx18_t y_diag_q[DiagStage-RowStage];
  logic signed [ProductWidth-1:0] diag_term_q[2];
  logic signed [CmacWidth-1:0] off_energy_q[2];
  logic signed [PairWidth-1:0] diag_energy_q;
  logic signed [RWidth-1:0] energy_q;
  logic [EnergyLengthWidth-1:0] energy_length_q;
  logic [EnergyLengthWidth-1:0] energy_length_delayed_q;

  assign energy_k[0] = k_row_o;
  assign energy_y[0] = y_row_o;

  // The real half of sum k conj(y) is the energy, so the other half is unused
  mtn_cmac #(
      .Outputs (1),
      .SumTerms(MaxM),
      .AWidth  (MantWidth),
      .BWidth  (MantWidth),
      .ConjB   (1'b1),
      .SharedB (1'b1)
  ) u_energy (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .load_i(row_valid_o),
      .a_i   (energy_k),
      .b_i   (energy_y),
      .sum_o (energy_sum)
  );

  // The diagonal term joins the sum once the diagonal of K is known
  always_ff @(posedge clk_i) begin
    y_diag_q[0] <= y_row_o[RowWidth'(tag_q[RowStage].row)];
    for (int stage = 1; stage < DiagStage - RowStage; stage++) begin
      y_diag_q[stage] <= y_diag_q[stage-1];
    end
    diag_term_q[0] <= diag_q.i * y_diag_q[DiagStage-RowStage-1].i;
    diag_term_q[1] <= diag_q.q * y_diag_q[DiagStage-RowStage-1].q;
    off_energy_q[0] <= $signed(energy_sum[0][CmacWidth-1:0]);
    off_energy_q[1] <= off_energy_q[0];
    diag_energy_q <= PairWidth'(select_add(
        SelectWidth'(diag_term_q[0]), SelectWidth'(diag_term_q[1]), 1'b0
    ));
    energy_q <= RWidth'(select_add(
        SelectWidth'(off_energy_q[1]), SelectWidth'(diag_energy_q), 1'b0
    ));
    energy_length_q <= bitlen_energy(energy_q);
    energy_length_delayed_q <= energy_length_q;
  end

  // ===========================================================================
  // Noise term of a whitened group
  // ===========================================================================

  mtn_noise_term #(
      .NoiseLevel(NoiseLevel)
  ) u_noise_term (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (valid_q[Stages-3]),
      .energy_i(energy_q),
      .c_i     (tag_q[Stages-3].c_exp),
      .zero_i  (!irc_i || failed_i),
      .mant_o  (layer_noise_mant_o),
      .exp_o   (layer_noise_exp_o)
  );

  // ===========================================================================
  // Layer shift
  // ===========================================================================

  logic signed [ExpSumWidth-1:0] level_scale;
  logic signed [ ShiftWidth-1:0] level_exp;

  assign level_scale = tag_q[Stages-1].c_exp;

  mtn_layer_shift u_layer_shift (
      .length_i(energy_length_delayed_q),
      .c_i     (level_scale),
      .zero_i  (failed_i),
      .w_exp_o (level_exp),
      .shift_o (layer_shift_o)
  );

  assign layer_valid_o = valid_q[Stages-1];
  assign layer_index_o = tag_q[Stages-1].row;
  assign layer_w_exp_o = level_exp;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MTN_ASSERT(x_rows_in_order, (valid_q[0] && valid_q[1]) |-> (tag_q[0].row == tag_q[1].row + 1'b1))
  `MTN_ASSERT(x_rows_shift_range, valid_q[0] |-> (x_shift <= $signed
                                  (AmountWidth'(AccWidth - XTarget))))
  `MTN_COVER(x_rows_left_shift, valid_q[0] && (x_shift < 0))

endmodule
