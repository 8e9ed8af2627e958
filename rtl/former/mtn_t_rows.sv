// =============================================================================
// mtn_t_rows.sv
// Substitution sums to rows of T
// =============================================================================

`include "mtn_assert.svh"

module mtn_t_rows
  import mtn_pkg::*;
  import mtn_former_pkg::*;
  import mtn_round_pkg::*;
#(
    parameter int unsigned MaxM = MaxLayers
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              clear_i,
    input  logic                              in_valid_i,
    input  logic        [LayerIndexWidth-1:0] in_row_i,
    input  cplx_acc_t   [           MaxM-1:0] in_sum_i,
    input  logic signed [    AmountWidth-1:0] sub_amount_i,
    input  logic signed [    AmountWidth-1:0] diag_amount_i,
    input  logic        [      RinvWidth-1:0] rinv_i,
    output logic                              write_o,
    output logic        [LayerIndexWidth-1:0] write_row_o,
    output cplx18_t     [           MaxM-1:0] write_data_o
);

  localparam int unsigned Stages = 3;

  logic         [         Stages-1:0] valid_q;
  logic         [LayerIndexWidth-1:0] row_q           [  Stages];
  logic         [      RinvWidth-1:0] rinv_q          [Stages-1];
  cplx_wide_t   [           MaxM-1:0] aligned_q;
  logic                               aligned_round_q;
  logic signed  [      WideWidth-1:0] diag_aligned_q;
  logic                               diag_round_q;
  cplx18_t      [           MaxM-1:0] rounded_q;
  logic signed  [      MantWidth-1:0] diag_q          [       2];
  cplx_scaled_t [           MaxM-1:0] scaled_q;

  // ===========================================================================
  // Control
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

  // ===========================================================================
  // u = -S rounded to the reciprocal exponent, and the diagonal
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < MaxM; lane++) begin
      aligned_q[lane].i <= align(-WideWidth'(in_sum_i[lane].i), sub_amount_i);
      aligned_q[lane].q <= align(-WideWidth'(in_sum_i[lane].q), sub_amount_i);
    end
    aligned_round_q <= (sub_amount_i >= AmountWidth'(1));
    diag_aligned_q  <= align(WideWidth'(rinv_i), diag_amount_i);
    diag_round_q    <= (diag_amount_i >= AmountWidth'(1));
    rinv_q[0]       <= rinv_i;
    rinv_q[1]       <= rinv_q[0];
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < MaxM; lane++) begin
      rounded_q[lane].i <= sat18(round_half(aligned_q[lane].i, aligned_round_q));
      rounded_q[lane].q <= sat18(round_half(aligned_q[lane].q, aligned_round_q));
    end
    diag_q[0] <= sat18(round_half(diag_aligned_q, diag_round_q));
    diag_q[1] <= diag_q[0];
  end

  // ===========================================================================
  // Scaling by the reciprocal
  // ===========================================================================

  logic signed [MantWidth:0] factor;

  assign factor = {1'b0, rinv_q[1]};

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < MaxM; lane++) begin
      scaled_q[lane].i <= rounded_q[lane].i * factor;
      scaled_q[lane].q <= rounded_q[lane].q * factor;
    end
  end

  always_comb begin
    write_data_o = '0;
    for (int lane = 0; lane < MaxM; lane++) begin
      if (lane < int'(row_q[Stages-1])) begin
        write_data_o[lane].i = sat18(round_fixed(WideWidth'(scaled_q[lane].i), TShift));
        write_data_o[lane].q = sat18(round_fixed(WideWidth'(scaled_q[lane].q), TShift));
      end else if (lane == int'(row_q[Stages-1])) begin
        write_data_o[lane].i = diag_q[1];
      end
    end
  end

  assign write_o     = valid_q[Stages-1];
  assign write_row_o = row_q[Stages-1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MTN_ASSERT(t_rows_one_at_a_time, valid_q[0] |-> !valid_q[1])
  `MTN_ASSERT_KNOWN(t_rows_known_valid, in_valid_i)

endmodule
