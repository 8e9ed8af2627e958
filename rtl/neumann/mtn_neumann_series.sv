// =============================================================================
// mtn_neumann_series.sv
// Series sum, row normalization, X and Y
// =============================================================================

`include "mtn_assert.svh"

module mtn_neumann_series
  import mtn_pkg::*;
  import mtn_neumann_pkg::*;
  import mtn_round_pkg::*;
#(
    parameter int unsigned MaxM = MaxLayers,
    localparam int unsigned RowWidth = $clog2(MaxM)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic        [         MaxM-1:0][RecipWidth-1:0] rc_i,
    input logic        [         MaxM-1:0][  MsbWidth-1:0] msb_i,
    input logic signed [ExponentWidth-1:0]                 ea_i,
    input logic signed [ExponentWidth-1:0]                 eg_i,
    input logic        [             15:0]                 es_i,

    input logic                  p_valid_i,
    input array_tag_t            p_tag_i,
    input cplx_acc_t  [MaxM-1:0] p_i,
    input cplx18_t    [MaxM-1:0] f_row_i,

    input logic                              short_valid_i,
    input logic        [LayerIndexWidth-1:0] short_row_i,
    input cplx18_t     [           MaxM-1:0] short_s_i,
    input logic signed [      MantWidth-1:0] short_rc_i,

    output logic                          y_early_valid_o,
    output logic                          y_valid_o,
    output logic    [LayerIndexWidth-1:0] y_row_o,
    output cplx18_t [           MaxM-1:0] y_o,

    output logic signed [ExpSumWidth-1:0] gain_c_o,
    output logic signed [AmountWidth-1:0] gain_amount_o
);

  // ===========================================================================
  // Series sum and row normalization
  // ===========================================================================

  logic                              s_in_valid;
  logic        [LayerIndexWidth-1:0] s_in_row;
  logic                              s1_valid_q;
  logic        [LayerIndexWidth-1:0] s1_row_q;
  cplx_acc_t   [           MaxM-1:0] s1_sum_q;
  logic                              s2_valid_q;
  logic        [LayerIndexWidth-1:0] s2_row_q;
  cplx_acc_t   [           MaxM-1:0] s2_sum_q;
  logic signed [    AmountWidth-1:0] s2_xs_q;
  logic                              s3_valid_q;
  logic        [LayerIndexWidth-1:0] s3_row_q;
  cplx_acc_t   [           MaxM-1:0] s3_aligned_q;
  logic signed [    AmountWidth-1:0] s3_xs_q;
  logic                              s4_valid_q;
  logic        [LayerIndexWidth-1:0] s4_row_q;
  cplx18_t     [           MaxM-1:0] s4_s_q;
  logic signed [    AmountWidth-1:0] s4_xs_q;
  logic signed [      MantWidth-1:0] s4_rc_q;
  logic        [       AccWidth-1:0] s1_or;

  assign s_in_valid = p_valid_i && (p_tag_i.pass == PassSquare);
  assign s_in_row   = p_tag_i.row;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < MaxM; lane++) begin
      logic signed [AccWidth-1:0] base_i;
      logic signed [AccWidth-1:0] base_q;
      base_i = (LayerIndexWidth'(lane) == s_in_row) ? (AccWidth'(1) <<< DiagShift) : '0;
      base_i = base_i - (AccWidth'(f_row_i[lane].i) <<< OffShift);
      base_q = -(AccWidth'(f_row_i[lane].q) <<< OffShift);
      s1_sum_q[lane].i <= AccWidth'(select_add(
          SelectWidth'(base_i), SelectWidth'(p_i[lane].i), 1'b0
      ));
      s1_sum_q[lane].q <= AccWidth'(select_add(
          SelectWidth'(base_q), SelectWidth'(p_i[lane].q), 1'b0
      ));
    end
    s1_row_q <= s_in_row;
  end

  always_comb begin
    s1_or = '0;
    for (int lane = 0; lane < MaxM; lane++) begin
      s1_or = s1_or | AccWidth'(magnitude(WideWidth'(s1_sum_q[lane].i))) |
          AccWidth'(magnitude(WideWidth'(s1_sum_q[lane].q)));
    end
  end

  always_ff @(posedge clk_i) begin
    s2_row_q <= s1_row_q;
    s2_sum_q <= s1_sum_q;
    s2_xs_q  <= AmountWidth'(bit_length(WideWidth'(s1_or))) - AmountWidth'(RowTarget);
    s3_row_q <= s2_row_q;
    s3_xs_q  <= s2_xs_q;
    for (int lane = 0; lane < MaxM; lane++) begin
      s3_aligned_q[lane].i <= AccWidth'(align(WideWidth'(s2_sum_q[lane].i), s2_xs_q));
      s3_aligned_q[lane].q <= AccWidth'(align(WideWidth'(s2_sum_q[lane].q), s2_xs_q));
    end

    // Row normalization rounding, and the reciprocal of the row for X
    s4_row_q <= s3_row_q;
    s4_xs_q  <= s3_xs_q;
    s4_rc_q  <= $signed({1'b0, rc_i[RowWidth'(s3_row_q)]});
    for (int lane = 0; lane < MaxM; lane++) begin
      s4_s_q[lane].i <= sat18(round_half(WideWidth'(s3_aligned_q[lane].i), 1'b1));
      s4_s_q[lane].q <= sat18(round_half(WideWidth'(s3_aligned_q[lane].q), 1'b1));
    end
  end

  // ===========================================================================
  // X and Y
  // ===========================================================================

  logic                              x1_valid_q;
  logic                              x2_valid_q;
  logic                              y1_valid_q;
  logic                              y2_valid_q;
  logic        [LayerIndexWidth-1:0] x1_row_q;
  logic        [LayerIndexWidth-1:0] x2_row_q;
  logic        [LayerIndexWidth-1:0] y1_row_q;
  logic        [LayerIndexWidth-1:0] y2_row_q;
  logic signed [    AmountWidth-1:0] x1_xs_q;
  logic signed [    AmountWidth-1:0] x2_xs_q;
  logic signed [    AmountWidth-1:0] y1_xs_q;
  logic signed [   ProductWidth-1:0] x1_i_q     [MaxM];
  logic signed [   ProductWidth-1:0] x1_q_q     [MaxM];
  cplx18_t     [           MaxM-1:0] x2_x_q;
  logic signed [   ProductWidth-1:0] y1_i_q     [MaxM];
  logic signed [   ProductWidth-1:0] y1_q_q     [MaxM];
  cplx18_t     [           MaxM-1:0] y2_y_q;
  logic signed [    ExpSumWidth-1:0] row_c;
  logic        [LayerIndexWidth-1:0] x_row;
  logic signed [    AmountWidth-1:0] x_xs;
  logic signed [      MantWidth-1:0] x_rc;
  cplx18_t     [           MaxM-1:0] x_s_row;
  logic signed [    ExpSumWidth-1:0] c_q        [MaxM];
  logic signed [    AmountWidth-1:0] k_amount_q [MaxM];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      x1_valid_q <= 1'b0;
      x2_valid_q <= 1'b0;
      y1_valid_q <= 1'b0;
      y2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= s_in_valid && !clear_i;
      s2_valid_q <= s1_valid_q && !clear_i;
      s3_valid_q <= s2_valid_q && !clear_i;
      s4_valid_q <= s3_valid_q && !clear_i;
      x1_valid_q <= (s4_valid_q || short_valid_i) && !clear_i;
      x2_valid_q <= x1_valid_q && !clear_i;
      y1_valid_q <= x2_valid_q && !clear_i;
      y2_valid_q <= y1_valid_q && !clear_i;
    end
  end

  assign row_c = ExpSumWidth'(y1_xs_q) - ExpSumWidth'(msb_i[RowWidth'(y1_row_q)]) -
      ExpSumWidth'(DiagShift) - ExpSumWidth'(ea_i);

  // Series row for X
  always_comb begin
    if (short_valid_i) begin
      x_row   = short_row_i;
      x_xs    = AmountWidth'(DiagShift - RowTarget + 1);
      x_rc    = short_rc_i;
      x_s_row = short_s_i;
    end else begin
      x_row   = s4_row_q;
      x_xs    = s4_xs_q;
      x_rc    = s4_rc_q;
      x_s_row = s4_s_q;
    end
  end

  always_ff @(posedge clk_i) begin
    x1_row_q <= x_row;
    x1_xs_q  <= x_xs;
    for (int lane = 0; lane < MaxM; lane++) begin
      x1_i_q[lane] <= x_s_row[lane].i * x_rc;
      x1_q_q[lane] <= x_s_row[lane].q * x_rc;
    end

    x2_row_q <= x1_row_q;
    x2_xs_q  <= x1_xs_q;
    for (int lane = 0; lane < MaxM; lane++) begin
      x2_x_q[lane].i <= sat18(round_fixed(WideWidth'(x1_i_q[lane]), XShift));
      x2_x_q[lane].q <= sat18(round_fixed(WideWidth'(x1_q_q[lane]), XShift));
    end

    y1_row_q <= x2_row_q;
    y1_xs_q  <= x2_xs_q;
    for (int lane = 0; lane < MaxM; lane++) begin
      y1_i_q[lane] <= x2_x_q[lane].i * $signed({1'b0, es_i});
      y1_q_q[lane] <= x2_x_q[lane].q * $signed({1'b0, es_i});
    end

    y2_row_q <= y1_row_q;
    for (int lane = 0; lane < MaxM; lane++) begin
      y2_y_q[lane].i <= sat18(round_fixed(WideWidth'(y1_i_q[lane]), YShift));
      y2_y_q[lane].q <= sat18(round_fixed(WideWidth'(y1_q_q[lane]), YShift));
    end

    // Row exponent c_i and the K shift of the row
    if (y1_valid_q) begin
      c_q[RowWidth'(y1_row_q)] <= row_c;
      k_amount_q[RowWidth'(y1_row_q)] <= clamp_amount(
          -ExpSumWidth'(KBias) - row_c - ExpSumWidth'(eg_i)
      );
    end
  end

  assign y_early_valid_o = y1_valid_q;
  assign y_valid_o       = y2_valid_q;
  assign y_row_o         = y2_row_q;
  assign y_o             = y2_y_q;
  assign gain_c_o        = c_q[RowWidth'(p_tag_i.row)];
  assign gain_amount_o   = k_amount_q[RowWidth'(p_tag_i.row)];

  `MTN_ASSERT(neumann_one_series_source, !(s4_valid_q && short_valid_i))
  `MTN_ASSERT(neumann_row_shift_right, s3_valid_q |-> (s3_xs_q >= AmountWidth'(RowTarget)))

endmodule
