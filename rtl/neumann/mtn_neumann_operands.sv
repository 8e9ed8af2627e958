// =============================================================================
// mtn_neumann_operands.sv
// Rows of F, the F bank and array operands
// =============================================================================

`include "mtn_assert.svh"

module mtn_neumann_operands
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

    input logic [LayerCountWidth-1:0]                 layers_i,
    input logic [                1:0]                 terms_i,
    input logic [           MaxM-1:0]                 mask_i,
    input logic [           MaxM-1:0][RecipWidth-1:0] rc_i,
    input logic [           MaxM-1:0][  MsbWidth-1:0] msb_i,

    input logic                          read_i,
    input logic    [LayerIndexWidth-1:0] read_row_i,
    input cplx18_t [           MaxM-1:0] a_row_i,

    output logic                              short_valid_o,
    output logic        [LayerIndexWidth-1:0] short_row_o,
    output cplx18_t     [           MaxM-1:0] short_s_o,
    output logic signed [      MantWidth-1:0] short_rc_o,

    input  logic    [RowWidth-1:0] series_row_i,
    output cplx18_t [    MaxM-1:0] series_f_o,

    input logic                                    y_early_valid_i,
    input logic                                    y_valid_i,
    input logic    [LayerIndexWidth-1:0]           y_row_i,
    input cplx18_t [           MaxM-1:0]           y_i,
    input cplx18_t [           MaxM-1:0][MaxM-1:0] g_bank_i,

    output logic                            g_release_o,
    output logic                            issue_valid_o,
    output array_tag_t                      issue_tag_o,
    output cplx18_t    [MaxM-1:0][MaxM-1:0] issue_u_o,
    output cplx18_t    [MaxM-1:0][MaxM-1:0] issue_v_o
);

  // ===========================================================================
  // Rows of F
  // ===========================================================================

  logic                              fr1_valid_q;
  logic        [LayerIndexWidth-1:0] fr1_row_q;
  logic                              fr2_valid_q;
  logic        [LayerIndexWidth-1:0] fr2_row_q;
  logic signed [   ProductWidth-1:0] fr2_i_q     [MaxM];
  logic signed [   ProductWidth-1:0] fr2_q_q     [MaxM];
  logic                              fr3_valid_q;
  logic        [LayerIndexWidth-1:0] fr3_row_q;
  cplx18_t     [           MaxM-1:0] fr3_f_q;
  cplx18_t     [           MaxM-1:0] fr3_s_q;
  logic signed [      MantWidth-1:0] fr3_rc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fr1_valid_q <= 1'b0;
      fr2_valid_q <= 1'b0;
      fr3_valid_q <= 1'b0;
    end else begin
      fr1_valid_q <= read_i && !clear_i;
      fr2_valid_q <= fr1_valid_q && !clear_i;
      fr3_valid_q <= fr2_valid_q && !clear_i;
    end
  end

  // a_ij times the reciprocal of column j
  always_ff @(posedge clk_i) begin
    fr1_row_q <= read_row_i;
    fr2_row_q <= fr1_row_q;
    fr3_row_q <= fr2_row_q;
    for (int lane = 0; lane < MaxM; lane++) begin
      fr2_i_q[lane] <= a_row_i[lane].i * $signed({1'b0, rc_i[lane]});
      fr2_q_q[lane] <= a_row_i[lane].q * $signed({1'b0, rc_i[lane]});
    end
    for (int lane = 0; lane < MaxM; lane++) begin
      logic signed [AmountWidth-1:0] amount;
      cplx18_t                       f;
      amount = AmountWidth'(msb_i[lane]) + AmountWidth'(1);
      f.i    = sat18(round_half(align(WideWidth'(fr2_i_q[lane]), amount), 1'b1));
      f.q    = sat18(round_half(align(WideWidth'(fr2_q_q[lane]), amount), 1'b1));
      if ((LayerIndexWidth'(lane) == fr2_row_q) || !mask_i[lane]) begin
        f = '0;
      end
      fr3_f_q[lane] <= f;

      // Row of S for k <= 2, negated, so that X takes it times -rc_i. The
      // diagonal is 2^15, and rnd(-f, 1) equals -(f >> 1).
      if (LayerIndexWidth'(lane) == fr2_row_q) begin
        fr3_s_q[lane].i <= -MantWidth'(1 << (DiagShift - XShift));
        fr3_s_q[lane].q <= '0;
      end else if (terms_i == 2'd1) begin
        fr3_s_q[lane] <= '0;
      end else begin
        fr3_s_q[lane].i <= f.i >>> 1;
        fr3_s_q[lane].q <= f.q >>> 1;
      end
    end
    fr3_rc_q <= -$signed({1'b0, rc_i[RowWidth'(fr2_row_q)]});
  end

  // The full row normalization serves k = 3 only. For k <= 2 the diagonal
  // 2^32 sets bit 32 and no other entry reaches 2^33, so xs_i is always 17 and
  // the rows of s are formed straight from the rows of F.
  assign short_valid_o = fr3_valid_q && (terms_i != 2'd3);
  assign short_row_o   = fr3_row_q;
  assign short_s_o     = fr3_s_q;
  assign short_rc_o    = fr3_rc_q;

  // ===========================================================================
  // F bank and the pass for F^2
  // ===========================================================================

  cplx18_t [           MaxM-1:0][MaxM-1:0] f_bank_q;
  logic                                    square_active_q;
  logic    [LayerIndexWidth-1:0]           square_row_q;
  cplx18_t [           MaxM-1:0]           square_u_q;
  logic                                    square_issue;
  logic                                    square_start;
  logic                                    square_last;
  logic                                    gain_issue;

  // Every term and lane has its own copies of the operand selects, with the
  // layer mask folded into the v selects, so each multiplier input is an
  // AND-OR of two registers. A u select shared by four lanes left its output
  // driving 64 multiplier pins.
  (* keep *)logic    [           MaxM-1:0][MaxM-1:0] u_gain_q;
  (* keep *)logic    [           MaxM-1:0][MaxM-1:0] v_gain_q;
  (* keep *)logic    [           MaxM-1:0][MaxM-1:0] v_square_q;

  // Rows of Y enter the array as soon as they are formed, ahead of F^2
  assign gain_issue = y_valid_i;
  assign square_issue = square_active_q && !gain_issue;
  assign g_release_o = gain_issue && (LayerCountWidth'(y_row_i) == layers_i - 1'b1);
  assign series_f_o = f_bank_q[series_row_i];

  assign square_start = fr3_valid_q && (terms_i == 2'd3) &&
      (LayerCountWidth'(fr3_row_q) == layers_i - 1'b1);
  assign square_last = LayerCountWidth'(square_row_q) == layers_i - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      square_active_q <= 1'b0;
      square_row_q    <= '0;
      u_gain_q        <= '0;
      v_gain_q        <= '0;
      v_square_q      <= '0;
    end else begin
      square_active_q <= !clear_i && (square_start || (square_active_q &&
                                                        !(square_issue && square_last)));
      if (clear_i || square_start) begin
        square_row_q <= '0;
      end else if (square_issue) begin
        square_row_q <= square_row_q + 1'b1;
      end
      u_gain_q <= {(MaxM * MaxM) {y_early_valid_i && !clear_i}};
      for (int term = 0; term < MaxM; term++) begin
        v_gain_q[term]   <= {MaxM{y_early_valid_i && mask_i[term] && !clear_i}};
        v_square_q[term] <= {MaxM{!y_early_valid_i && mask_i[term] && !clear_i}};
      end
    end
  end

  // The row of F for the next issue is looked up a cycle ahead, so that the
  // multipliers see only a two-way select in front of them
  always_ff @(posedge clk_i) begin
    if (fr3_valid_q && (terms_i == 2'd3)) begin
      f_bank_q[RowWidth'(fr3_row_q)] <= fr3_f_q;
    end
    if (fr3_valid_q && (terms_i == 2'd3) && (fr3_row_q == '0)) begin
      square_u_q <= fr3_f_q;
    end else if (square_issue) begin
      square_u_q <= f_bank_q[RowWidth'(square_row_q+1'b1)];
    end
  end

  // ===========================================================================
  // Array operands
  // ===========================================================================

  assign issue_valid_o = gain_issue || square_issue;

  always_comb begin
    issue_tag_o.pass = gain_issue ? PassGain : PassSquare;
    issue_tag_o.row  = gain_issue ? y_row_i : square_row_q;
    for (int lane = 0; lane < MaxM; lane++) begin
      for (int term = 0; term < MaxM; term++) begin
        issue_u_o[lane][term] = u_gain_q[term][lane] ? y_i[term] : square_u_q[term];
      end
    end
    for (int term = 0; term < MaxM; term++) begin
      for (int lane = 0; lane < MaxM; lane++) begin
        issue_v_o[term][lane] = ({$bits(cplx18_t) {v_gain_q[term][lane]}} & g_bank_i[term][lane]) |
            ({$bits(cplx18_t) {v_square_q[term][lane]}} & f_bank_q[term][lane]);
      end
    end
  end

`ifndef SYNTHESIS
  logic [MaxM-1:0][MaxM-1:0] v_gain_expected;
  logic [MaxM-1:0][MaxM-1:0] v_square_expected;

  always_comb begin
    for (int term = 0; term < MaxM; term++) begin
      v_gain_expected[term]   = {MaxM{y_valid_i && mask_i[term]}};
      v_square_expected[term] = {MaxM{!y_valid_i && mask_i[term]}};
    end
  end

  `MTN_ASSERT(neumann_u_select_copies, u_gain_q == {(MaxM * MaxM) {y_valid_i}})
  `MTN_ASSERT(
      neumann_v_select_copies,
      issue_valid_o |-> ((v_gain_q == v_gain_expected) && (v_square_q == v_square_expected)))
`endif
  `MTN_ASSERT(neumann_square_only_k3, square_issue |-> (terms_i == 2'd3))

endmodule
