// =============================================================================
// mtn_whiten_acc.sv
// Cell accumulators, row drain and rounding of B
// =============================================================================

`include "mtn_assert.svh"

module mtn_whiten_acc
  import mtn_pkg::*;
  import mtn_round_pkg::*;
  import mtn_whiten_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           clear_i,
    input  issue_t                                         tag_i,
    input  cplx_combine_t [      Terms-1:0][MaxLayers-1:0] combine_i,
    input  logic signed   [AmountWidth-1:0]                shift_i,
    output logic                                           valid_o,
    output issue_t                                         tag_o,
    output beat16_t                                        row_o
);

  localparam int unsigned Stages = 4;
  localparam logic signed [WideWidth-1:0] BLimit = WideWidth'(1 << BHeadroom);

  // ===========================================================================
  // Tag pipeline
  // ===========================================================================

  logic   [Stages-1:0] valid_q;
  issue_t              tag_q   [Stages];
  logic                take;

  assign take = tag_i.valid && (tag_i.mode == ISSUE_BETA);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      valid_q[0] <= take && tag_i.done;
      valid_q[1] <= valid_q[0];
      valid_q[2] <= valid_q[1];
      valid_q[3] <= valid_q[2];
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      tag_q[0] <= tag_i;
    end
    for (int s = 1; s < Stages; s++) begin
      tag_q[s] <= tag_q[s-1];
    end
  end

  // ===========================================================================
  // Accumulators, one entry of P per cell
  // ===========================================================================

  cplx_sum_t sum_q[Terms][MaxLayers];

  always_ff @(posedge clk_i) begin
    if (take) begin
      for (int t = 0; t < Terms; t++) begin
        for (int l = 0; l < MaxLayers; l++) begin
          sum_q[t][l].i <= SumWidth'(select_add(
              tag_i.first ? '0 : SelectWidth'(sum_q[t][l].i), SelectWidth'(combine_i[t][l].i), 1'b0
          ));
          sum_q[t][l].q <= SumWidth'(select_add(
              tag_i.first ? '0 : SelectWidth'(sum_q[t][l].q), SelectWidth'(combine_i[t][l].q), 1'b0
          ));
        end
      end
    end
  end

  // ===========================================================================
  // Drain
  // ===========================================================================

  // Row 16c + t is final once k = 16c + t has been added. The next issue
  // adds zero to it or, at the start of the next chunk, reloads it in the
  // same edge that the drain takes it.
  cplx_sum_t                        drain_q  [MaxLayers];
  logic signed [     WideWidth-1:0] shifted_q[MaxLayers] [2];
  logic                             half_q;
  logic        [TermIndexWidth-1:0] term;

  assign term = TermIndexWidth'(tag_q[0].row);

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      for (int l = 0; l < MaxLayers; l++) begin
        drain_q[l] <= sum_q[term][l];
      end
    end
    if (valid_q[1]) begin
      for (int l = 0; l < MaxLayers; l++) begin
        shifted_q[l][0] <= shift_operand(drain_q[l].i, shift_i);
        shifted_q[l][1] <= shift_operand(drain_q[l].q, shift_i);
      end
      half_q <= (shift_i >= AmountWidth'(1));
    end
  end

  // ===========================================================================
  // Rounding, rnd(P, sb)
  // ===========================================================================

  logic signed [WideWidth-1:0] rounded  [MaxLayers][2];
  logic        [MaxLayers-1:0] in_range;

  always_comb begin
    for (int l = 0; l < MaxLayers; l++) begin
      rounded[l][0] = round_half(shifted_q[l][0], half_q);
      rounded[l][1] = round_half(shifted_q[l][1], half_q);
      in_range[l] = (rounded[l][0] <= BLimit) && (rounded[l][0] >= -BLimit) &&
                    (rounded[l][1] <= BLimit) && (rounded[l][1] >= -BLimit);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      for (int l = 0; l < MaxLayers; l++) begin
        row_o[l].i <= SampleWidth'(rounded[l][0]);
        row_o[l].q <= SampleWidth'(rounded[l][1]);
      end
    end
  end

  assign valid_o = valid_q[3];
  assign tag_o   = tag_q[3];

  `MTN_ASSERT_KNOWN(acc_valid_known, valid_o)
  // The bound of the exponent keeps every part of b within 2^14
  `MTN_ASSERT(acc_b_bound, valid_q[2] |-> (&in_range))
  `MTN_ASSERT(
      acc_shift_range,
      valid_q[1] |-> (shift_i >= AmountWidth'(-BHeadroom)) && (shift_i <= AmountWidth'(AmountMax)))
  `MTN_ASSERT(acc_row_known, valid_o |-> !$isunknown(row_o))

endmodule
