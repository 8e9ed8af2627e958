// =============================================================================
// mtn_x_rows.sv
// Row normalization of X and scaling to Y
// =============================================================================

`include "mtn_assert.svh"

module mtn_x_rows
  import mtn_pkg::*;
  import mtn_former_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              clear_i,
    input  logic        [LayerCountWidth-1:0] layers_i,
    input  logic        [               15:0] es_i,
    input  logic                              failed_i,
    input  logic                              in_valid_i,
    input  logic        [LayerIndexWidth-1:0] in_row_i,
    input  acc_row_t                          in_sum_i,
    output logic                              shift_valid_o,
    output logic        [LayerIndexWidth-1:0] shift_row_o,
    output logic signed [    AmountWidth-1:0] shift_o,
    output logic                              y_valid_o,
    output logic        [LayerIndexWidth-1:0] y_row_o,
    output row18_t                            y_data_o
);

  localparam int unsigned Stages = 4;

  logic         [         Stages-1:0] valid_q;
  logic         [LayerIndexWidth-1:0] row_q       [Stages];
  acc_row_t                           sum_q;
  logic         [       AccWidth-1:0] magnitude_q;
  cplx_wide_t   [          Lanes-1:0] aligned_q;
  logic                               round_q;
  cplx18_t      [          Lanes-1:0] rounded_q;
  cplx_scaled_t [          Lanes-1:0] scaled_q;
  logic         [       AccWidth-1:0] magnitude;
  logic signed  [    AmountWidth-1:0] shift;

  // ===========================================================================
  // Row shift
  // ===========================================================================

  // Ones' complement magnitudes have the leading bit of the largest value
  always_comb begin
    magnitude = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (lane < int'(layers_i)) begin
        magnitude = magnitude | (in_sum_i[lane].i[AccWidth-1] ? ~in_sum_i[lane].i : in_sum_i[lane].i) |
            (in_sum_i[lane].q[AccWidth-1] ? ~in_sum_i[lane].q : in_sum_i[lane].q);
      end
    end
  end

  assign shift = clamp_amount(
      ExpSumWidth'($signed({1'b0, magnitude_length(magnitude_q)})) - ExpSumWidth'(XTarget)
  );

  // ===========================================================================
  // Pipeline
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      for (int stage = 0; stage < Stages; stage++) begin
        row_q[stage] <= '0;
      end
    end else if (clear_i) begin
      valid_q <= '0;
      for (int stage = 0; stage < Stages; stage++) begin
        row_q[stage] <= '0;
      end
    end else begin
      valid_q  <= {valid_q[Stages-2:0], in_valid_i};
      row_q[0] <= in_row_i;
      for (int stage = 1; stage < Stages; stage++) begin
        row_q[stage] <= row_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    sum_q       <= in_sum_i;
    magnitude_q <= magnitude;
    round_q     <= (shift >= AmountWidth'(1));
    for (int lane = 0; lane < Lanes; lane++) begin
      aligned_q[lane].i <= align(WideWidth'(sum_q[lane].i), shift);
      aligned_q[lane].q <= align(WideWidth'(sum_q[lane].q), shift);
      rounded_q[lane].i <= sat18(round_half(aligned_q[lane].i, round_q));
      rounded_q[lane].q <= sat18(round_half(aligned_q[lane].q, round_q));
      scaled_q[lane].i  <= rounded_q[lane].i * $signed({3'b000, es_i});
      scaled_q[lane].q  <= rounded_q[lane].q * $signed({3'b000, es_i});
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_comb begin
    y_data_o = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (!failed_i && (lane < int'(layers_i))) begin
        y_data_o[lane].i = sat18(round_fixed(WideWidth'(scaled_q[lane].i), YShift));
        y_data_o[lane].q = sat18(round_fixed(WideWidth'(scaled_q[lane].q), YShift));
      end
    end
  end

  assign shift_valid_o = valid_q[0];
  assign shift_row_o   = row_q[0];
  assign shift_o       = shift;
  assign y_valid_o     = valid_q[Stages-1];
  assign y_row_o       = row_q[Stages-1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MTN_ASSERT(x_rows_in_order, (valid_q[0] && valid_q[1]) |-> (row_q[0] == row_q[1] + 1'b1))
  `MTN_ASSERT(x_rows_shift_range, valid_q[0] |-> (shift <= $signed
                                  (AmountWidth'(AccWidth - XTarget))))
  `MTN_COVER(x_rows_left_shift, valid_q[0] && (shift < 0))

endmodule
