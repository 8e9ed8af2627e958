// =============================================================================
// mtn_whiten_tree.sv
// Term sums, chunk accumulation and rounding of H~ rows
// =============================================================================

`include "mtn_assert.svh"

module mtn_whiten_tree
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

  localparam int unsigned Quarters = Terms / 4;
  localparam int unsigned Stages = 5;

  typedef struct packed {
    logic signed [QuarterWidth-1:0] q;
    logic signed [QuarterWidth-1:0] i;
  } cplx_quarter_t;

  typedef struct packed {
    logic signed [ChunkSumWidth-1:0] q;
    logic signed [ChunkSumWidth-1:0] i;
  } cplx_chunk_t;

  // ===========================================================================
  // Tag pipeline
  // ===========================================================================

  logic   [Stages-1:0] valid_q;
  issue_t              tag_q   [Stages];
  logic                take;

  assign take = tag_i.valid && (tag_i.mode != ISSUE_BETA);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      valid_q[0] <= take;
      valid_q[1] <= valid_q[0];
      valid_q[2] <= valid_q[1];
      valid_q[3] <= valid_q[2] && tag_q[2].done;
      valid_q[4] <= valid_q[3];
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
  // Term sums, four addends per level
  // ===========================================================================

  cplx_quarter_t quarter_q[ Quarters] [MaxLayers];
  cplx_chunk_t   chunk_q  [MaxLayers];

  always_ff @(posedge clk_i) begin
    if (take) begin
      for (int l = 0; l < MaxLayers; l++) begin
        for (int node = 0; node < Quarters; node++) begin
          quarter_q[node][l].i <= QuarterWidth'(select_add4(
              SelectWidth'(combine_i[4*node][l].i),
              SelectWidth'(combine_i[4*node+1][l].i),
              SelectWidth'(combine_i[4*node+2][l].i),
              SelectWidth'(combine_i[4*node+3][l].i),
              2'b00
          ));
          quarter_q[node][l].q <= QuarterWidth'(select_add4(
              SelectWidth'(combine_i[4*node][l].q),
              SelectWidth'(combine_i[4*node+1][l].q),
              SelectWidth'(combine_i[4*node+2][l].q),
              SelectWidth'(combine_i[4*node+3][l].q),
              2'b00
          ));
        end
      end
    end
    if (valid_q[0]) begin
      for (int l = 0; l < MaxLayers; l++) begin
        chunk_q[l].i <= ChunkSumWidth'(select_add4(
            SelectWidth'(quarter_q[0][l].i),
            SelectWidth'(quarter_q[1][l].i),
            SelectWidth'(quarter_q[2][l].i),
            SelectWidth'(quarter_q[3][l].i),
            2'b00
        ));
        chunk_q[l].q <= ChunkSumWidth'(select_add4(
            SelectWidth'(quarter_q[0][l].q),
            SelectWidth'(quarter_q[1][l].q),
            SelectWidth'(quarter_q[2][l].q),
            SelectWidth'(quarter_q[3][l].q),
            2'b00
        ));
      end
    end
  end

  // ===========================================================================
  // Chunk accumulation
  // ===========================================================================

  cplx_sum_t row_sum_q[MaxLayers];

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      for (int l = 0; l < MaxLayers; l++) begin
        row_sum_q[l].i <= SumWidth'(select_add(
            tag_q[1].first ? '0 : SelectWidth'(row_sum_q[l].i), SelectWidth'(chunk_q[l].i), 1'b0
        ));
        row_sum_q[l].q <= SumWidth'(select_add(
            tag_q[1].first ? '0 : SelectWidth'(row_sum_q[l].q), SelectWidth'(chunk_q[l].q), 1'b0
        ));
      end
    end
  end

  // ===========================================================================
  // Rounding, rnd(S, st) and clamp16
  // ===========================================================================

  logic signed [WideWidth-1:0] shifted_q[MaxLayers][2];
  logic                        half_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[2] && tag_q[2].done) begin
      for (int l = 0; l < MaxLayers; l++) begin
        shifted_q[l][0] <= shift_operand(row_sum_q[l].i, shift_i);
        shifted_q[l][1] <= shift_operand(row_sum_q[l].q, shift_i);
      end
      half_q <= (shift_i >= AmountWidth'(1));
    end
    if (valid_q[3]) begin
      for (int l = 0; l < MaxLayers; l++) begin
        row_o[l].i <= clamp16(round_half(shifted_q[l][0], half_q));
        row_o[l].q <= clamp16(round_half(shifted_q[l][1], half_q));
      end
    end
  end

  assign valid_o = valid_q[4];
  assign tag_o   = tag_q[4];

  `MTN_ASSERT_KNOWN(tree_valid_known, valid_o)
  `MTN_ASSERT(
      tree_shift_range,
      (valid_q[2] && tag_q[2].done) |-> (shift_i >= AmountWidth'(AmountMin)) && (shift_i <= AmountWidth'(AmountMax)))
  `MTN_ASSERT(tree_row_known, valid_o |-> !$isunknown(row_o))

endmodule
