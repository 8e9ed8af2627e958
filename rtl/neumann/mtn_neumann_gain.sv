// =============================================================================
// mtn_neumann_gain.sv
// K rounding, row energy and layer shift
// =============================================================================

`include "mtn_assert.svh"

module mtn_neumann_gain
  import mtn_pkg::*;
  import mtn_neumann_pkg::*;
  import mtn_round_pkg::*;
#(
    parameter int unsigned        MaxM       = MaxLayers,
    parameter logic        [31:0] NoiseLevel = WhitenedNoise
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input cplx18_t [           MaxM-1:0] y_i,
    input logic    [LayerIndexWidth-1:0] y_row_i,

    input logic                              p_valid_i,
    input logic        [LayerIndexWidth-1:0] p_row_i,
    input cplx_acc_t   [           MaxM-1:0] p_i,
    input logic signed [    AmountWidth-1:0] amount_i,
    input logic signed [    ExpSumWidth-1:0] c_i,
    input logic                              irc_i,

    output logic                              out_valid_o,
    output logic        [LayerIndexWidth-1:0] out_row_o,
    output cplx18_t     [           MaxM-1:0] out_y_o,
    output cplx18_t     [           MaxM-1:0] out_k_o,
    output logic signed [     ShiftWidth-1:0] out_w_exp_o,
    output logic signed [    AmountWidth-1:0] out_shift_o,
    output logic        [      MantWidth-1:0] out_noise_mant_o,
    output logic        [  NoiseExpWidth-1:0] out_noise_exp_o
);

  // Latency of mtn_neumann_array at the same size
  localparam int unsigned ArrayStages = ($clog2(2 * MaxM) + 1) / 2 + 1;
  localparam int unsigned EnergyAddends = 2 * MaxM;
  localparam int unsigned EnergyTreeLevels = ($clog2(EnergyAddends) + 1) / 2;
  localparam int unsigned KStages = 2;
  localparam int unsigned YDelay = ArrayStages + KStages;
  localparam int unsigned RStages = EnergyTreeLevels + 3;

  // ===========================================================================
  // K
  // ===========================================================================

  logic                              k1_valid_q;
  logic                              k2_valid_q;
  logic        [LayerIndexWidth-1:0] k1_row_q;
  logic        [LayerIndexWidth-1:0] k2_row_q;
  logic                              k1_round_q;
  logic signed [    ExpSumWidth-1:0] k1_c_q;
  logic signed [    ExpSumWidth-1:0] k2_c_q;
  logic signed [      WideWidth-1:0] k1_i_q     [  MaxM];
  logic signed [      WideWidth-1:0] k1_q_q     [  MaxM];
  cplx18_t     [           MaxM-1:0] k2_k_q;
  cplx18_t     [           MaxM-1:0] y_delay_q  [YDelay];


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      k1_valid_q <= 1'b0;
      k2_valid_q <= 1'b0;
    end else begin
      k1_valid_q <= p_valid_i && !clear_i;
      k2_valid_q <= k1_valid_q && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    k1_row_q   <= p_row_i;
    k1_c_q     <= c_i;
    k1_round_q <= (amount_i >= AmountWidth'(1));
    for (int lane = 0; lane < MaxM; lane++) begin
      k1_i_q[lane] <= align(WideWidth'(p_i[lane].i), amount_i);
      k1_q_q[lane] <= align(WideWidth'(p_i[lane].q), amount_i);
    end
    k2_row_q <= k1_row_q;
    k2_c_q   <= k1_c_q;
    for (int lane = 0; lane < MaxM; lane++) begin
      k2_k_q[lane].i <= sat18(round_half(k1_i_q[lane], k1_round_q));
      k2_k_q[lane].q <= sat18(round_half(k1_q_q[lane], k1_round_q));
    end

    // Y of each row waits for its K row
    y_delay_q[0] <= y_i;
    for (int stage = 1; stage < YDelay; stage++) begin
      y_delay_q[stage] <= y_delay_q[stage-1];
    end
  end

  // ===========================================================================
  // Row energy and layer shift
  // ===========================================================================

  logic        [          RStages-1:0] r_valid_q;
  logic signed [      ExpSumWidth-1:0] r_c_q         [           RStages];
  logic        [  LayerIndexWidth-1:0] r_row_q       [           RStages];
  cplx18_t     [             MaxM-1:0] r_y_q         [           RStages];
  cplx18_t     [             MaxM-1:0] r_k_q         [           RStages];
  logic signed [           RWidth-1:0] r_tree_q      [EnergyTreeLevels+1] [EnergyAddends];
  logic        [EnergyLengthWidth-1:0] r_length;
  logic signed [      ExpSumWidth-1:0] level_c;
  logic signed [       ShiftWidth-1:0] level_exp;
  logic signed [      AmountWidth-1:0] level_shift;
  logic signed [       ShiftWidth-1:0] level_exp_q;
  logic signed [      AmountWidth-1:0] level_shift_q;
  logic signed [       ShiftWidth-1:0] out_w_exp_q;
  logic signed [      AmountWidth-1:0] out_shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= '0;
    end else begin
      r_valid_q <= {r_valid_q[RStages-2:0], k2_valid_q} & {RStages{!clear_i}};
    end
  end

  always_ff @(posedge clk_i) begin
    r_row_q[0] <= k2_row_q;
    r_c_q[0]   <= k2_c_q;
    r_y_q[0]   <= y_delay_q[YDelay-1];
    r_k_q[0]   <= k2_k_q;
    for (int stage = 1; stage < RStages; stage++) begin
      r_row_q[stage] <= r_row_q[stage-1];
      r_c_q[stage]   <= r_c_q[stage-1];
      r_y_q[stage]   <= r_y_q[stage-1];
      r_k_q[stage]   <= r_k_q[stage-1];
    end

    // Products, then the adder tree
    for (int lane = 0; lane < MaxM; lane++) begin
      r_tree_q[0][2*lane]   <= RWidth'(k2_k_q[lane].i * y_delay_q[YDelay-1][lane].i);
      r_tree_q[0][2*lane+1] <= RWidth'(k2_k_q[lane].q * y_delay_q[YDelay-1][lane].q);
    end
    for (int level = 1; level <= EnergyTreeLevels; level++) begin
      for (int node = 0; node < (EnergyAddends >> (2 * level)); node++) begin
        r_tree_q[level][node] <= RWidth'(select_add4(
            SelectWidth'(r_tree_q[level-1][4*node]),
            SelectWidth'(r_tree_q[level-1][4*node+1]),
            SelectWidth'(r_tree_q[level-1][4*node+2]),
            SelectWidth'(r_tree_q[level-1][4*node+3]),
            2'b00
        ));
      end
      if ((EnergyAddends >> (2 * level - 2)) == 2) begin
        r_tree_q[level][0] <= RWidth'(select_add(SelectWidth'(r_tree_q[level-1][0]),
                                                 SelectWidth'(r_tree_q[level-1][1]), 1'b0));
      end
    end

    level_exp_q   <= level_exp;
    level_shift_q <= level_shift;
    out_w_exp_q   <= level_exp_q;
    out_shift_q   <= level_shift_q;
  end

  assign r_length = bitlen_energy(r_tree_q[EnergyTreeLevels][0]);

  assign level_c  = r_c_q[EnergyTreeLevels];

  mtn_layer_shift u_layer_shift (
      .length_i(r_length),
      .c_i     (level_c),
      .zero_i  (1'b0),
      .w_exp_o (level_exp),
      .shift_o (level_shift)
  );

  // ===========================================================================
  // Noise term of a whitened group
  // ===========================================================================

  // The layer data waits a cycle for the product of the noise term
  mtn_noise_term #(
      .NoiseLevel(NoiseLevel)
  ) u_noise_term (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (r_valid_q[EnergyTreeLevels]),
      .energy_i(r_tree_q[EnergyTreeLevels][0]),
      .c_i     (level_c),
      .zero_i  (!irc_i),
      .mant_o  (out_noise_mant_o),
      .exp_o   (out_noise_exp_o)
  );

  assign out_valid_o = r_valid_q[RStages-1];
  assign out_row_o   = r_row_q[RStages-1];
  assign out_y_o     = r_y_q[RStages-1];
  assign out_k_o     = r_k_q[RStages-1];
  assign out_w_exp_o = out_w_exp_q;
  assign out_shift_o = out_shift_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The row of Y that entered the array with a K row meets it here
  logic [LayerIndexWidth-1:0] y_row_delay_q[YDelay];

  always_ff @(posedge clk_i) begin
    y_row_delay_q[0] <= y_row_i;
    for (int stage = 1; stage < YDelay; stage++) begin
      y_row_delay_q[stage] <= y_row_delay_q[stage-1];
    end
  end

  `MTN_ASSERT(gain_y_meets_k, k2_valid_q |-> (y_row_delay_q[YDelay-1] == k2_row_q))
`endif

  `MTN_ASSERT_KNOWN(gain_valid_known, out_valid_o)

endmodule
