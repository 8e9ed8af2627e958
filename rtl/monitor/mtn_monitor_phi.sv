// =============================================================================
// mtn_monitor_phi.sv
// Off-diagonal measure phi of one group
// =============================================================================

`include "mtn_assert.svh"

module mtn_monitor_phi
  import mtn_pkg::*;
  import mtn_round_pkg::MsbWidth;
  import mtn_round_pkg::WideWidth;
  import mtn_round_pkg::bit_length;
  import mtn_round_pkg::msb18;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic [Lanes-1:0] lane_mask_i,

    input logic                         row_valid_i,
    input logic   [LayerIndexWidth-1:0] row_i,
    input logic                         last_i,
    input row18_t                       a_i,

    output logic                phi_valid_o,
    output logic [PhiWidth-1:0] phi_o
);

  localparam int unsigned SquareDrop = 8;
  localparam int unsigned FullSquareWidth = 2 * MantWidth;
  localparam int unsigned Terms = 2 * Lanes;
  localparam int unsigned TreeLevels = $clog2(Terms);
  localparam int unsigned OffWidth = 32;
  localparam int unsigned OffBitsWidth = $clog2(OffWidth + 1);
  localparam int unsigned RatioWidth = 17;
  localparam int unsigned QProductWidth = 2 * RatioWidth;
  localparam int unsigned AlignWidth = QProductWidth + 6;
  localparam int unsigned AmountWidth = 7;

  localparam logic signed [MantWidth-1:0] DiagFloor = 18'sd16;
  localparam logic [RatioWidth-1:0] RecipMax = RatioWidth'((1 << RatioWidth) - 1);
  localparam logic [PhiWidth-1:0] PhiMax = '1;
  localparam logic signed [AmountWidth-1:0] AmountOne = AmountWidth'(1);

  // ===========================================================================
  // Off-diagonal energy
  // ===========================================================================

  logic                              s1_valid_q;
  logic                              s1_last_q;
  logic        [LayerIndexWidth-1:0] s1_row_q;
  row18_t                            s1_a_q;
  logic signed [      MantWidth-1:0] s1_diag;
  logic        [      MantWidth-1:0] s1_xm;
  logic        [       MsbWidth-1:0] s1_msb;

  logic        [     TreeLevels+1:1] tree_valid_q;
  logic        [     TreeLevels+1:1] tree_last_q;
  logic        [     TreeLevels+1:1] tree_first_q;
  logic        [     TreeLevels+1:1] tree_tiny_q;
  logic        [       MsbWidth-1:0] tree_msb_q   [TreeLevels+2];
  logic        [       OffWidth-1:0] tree_q       [TreeLevels+1] [Terms];
  logic        [      MantWidth-1:0] s2_xm_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q   <= 1'b0;
      tree_valid_q <= '0;
    end else if (clear_i) begin
      s1_valid_q   <= 1'b0;
      tree_valid_q <= '0;
    end else begin
      s1_valid_q   <= row_valid_i;
      tree_valid_q <= {tree_valid_q[TreeLevels:1], s1_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_valid_i) begin
      s1_last_q <= last_i;
      s1_row_q  <= row_i;
      s1_a_q    <= a_i;
    end
  end

  assign s1_diag = s1_a_q[s1_row_q].i;
  assign s1_msb  = msb18(s1_diag);
  assign s1_xm   = s1_diag << (MsbWidth'(MantWidth - 1) - s1_msb);

  // Squares, off the diagonal and below M
  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic signed [FullSquareWidth-1:0] square_i;
      logic signed [FullSquareWidth-1:0] square_q;
      square_i = s1_a_q[lane].i * s1_a_q[lane].i;
      square_q = s1_a_q[lane].q * s1_a_q[lane].q;
      if (lane_mask_i[lane] && (LayerIndexWidth'(lane) != s1_row_q)) begin
        tree_q[0][2*lane]   <= OffWidth'(square_i >> SquareDrop);
        tree_q[0][2*lane+1] <= OffWidth'(square_q >> SquareDrop);
      end else begin
        tree_q[0][2*lane]   <= '0;
        tree_q[0][2*lane+1] <= '0;
      end
    end
    tree_last_q[1]  <= s1_last_q;
    tree_first_q[1] <= (s1_row_q == '0);
    tree_tiny_q[1]  <= (s1_diag <= DiagFloor);
    tree_msb_q[1]   <= s1_msb;
    s2_xm_q         <= (s1_diag <= DiagFloor) ? MantWidth'(1 << (MantWidth - 1)) : s1_xm;
    for (int level = 1; level <= TreeLevels; level++) begin
      for (int lane = 0; lane < (Terms >> level); lane++) begin
        tree_q[level][lane] <= tree_q[level-1][2*lane] + tree_q[level-1][2*lane+1];
      end
    end
    for (int stage = 2; stage <= TreeLevels + 1; stage++) begin
      tree_last_q[stage]  <= tree_last_q[stage-1];
      tree_first_q[stage] <= tree_first_q[stage-1];
      tree_tiny_q[stage]  <= tree_tiny_q[stage-1];
      tree_msb_q[stage]   <= tree_msb_q[stage-1];
    end
  end

  // ===========================================================================
  // Diagonal reciprocal
  // ===========================================================================

  logic [MantWidth-1:0] recip;

  mtn_recip u_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(tree_valid_q[1]),
      .x_i    (s2_xm_q),
      .y_o    (recip)
  );

  // ===========================================================================
  // Row ratio and group value
  // ===========================================================================

  // Stage 8: energy cut to 17 bits, reciprocal ready
  logic                    s8_valid_q;
  logic                    s8_last_q;
  logic                    s8_first_q;
  logic                    s8_tiny_q;
  logic [    MsbWidth-1:0] s8_msb_q;
  logic [  RatioWidth-1:0] s8_om_q;
  logic [OffBitsWidth-1:0] s8_so_q;
  logic [OffBitsWidth-1:0] off_length;
  logic [    OffWidth-1:0] off;

  assign off        = tree_q[TreeLevels][0];
  assign off_length = OffBitsWidth'(bit_length(WideWidth'(off)));

  // Stages 9 to 13
  logic        [              4:0] late_valid_q;
  logic        [              4:0] late_last_q;
  logic        [              4:0] late_first_q;
  logic        [              4:0] late_tiny_q;
  logic        [   RatioWidth-1:0] s9_om_q;
  logic        [   RatioWidth-1:0] s10_om_q;
  logic        [QProductWidth-1:0] s9_square_q;
  logic        [   RatioWidth-1:0] s10_q_q;
  logic signed [  AmountWidth-1:0] s9_amount_q;
  logic signed [  AmountWidth-1:0] s10_amount_q;
  logic signed [  AmountWidth-1:0] s11_amount_q;
  logic signed [  AmountWidth-1:0] s12_amount_q;
  logic        [QProductWidth-1:0] s11_product_q;
  logic        [   AlignWidth-1:0] s12_aligned_q;
  logic        [     PhiWidth-1:0] s13_term_q;
  logic        [   RatioWidth-1:0] recip_clamped;
  logic        [   AlignWidth-1:0] aligned;
  logic        [   AlignWidth-1:0] rounded;

  assign recip_clamped = (recip > MantWidth'(RecipMax)) ? RecipMax : RatioWidth'(recip);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s8_valid_q   <= 1'b0;
      late_valid_q <= '0;
    end else if (clear_i) begin
      s8_valid_q   <= 1'b0;
      late_valid_q <= '0;
    end else begin
      s8_valid_q   <= tree_valid_q[TreeLevels+1];
      late_valid_q <= {late_valid_q[3:0], s8_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    // Stage 8
    s8_last_q  <= tree_last_q[TreeLevels+1];
    s8_first_q <= tree_first_q[TreeLevels+1];
    s8_tiny_q  <= tree_tiny_q[TreeLevels+1];
    s8_msb_q   <= tree_msb_q[TreeLevels+1];
    if (off_length > OffBitsWidth'(RatioWidth)) begin
      s8_so_q <= off_length - OffBitsWidth'(RatioWidth);
      s8_om_q <= RatioWidth'(off >> (off_length - OffBitsWidth'(RatioWidth)));
    end else begin
      s8_so_q <= '0;
      s8_om_q <= RatioWidth'(off);
    end

    // Stage 9: square of the reciprocal
    late_last_q[0]  <= s8_last_q;
    late_first_q[0] <= s8_first_q;
    late_tiny_q[0]  <= s8_tiny_q;
    s9_square_q     <= recip_clamped * recip_clamped;
    s9_om_q         <= s8_om_q;
    s9_amount_q     <= AmountWidth'(1) + AmountWidth'({s8_msb_q, 1'b0}) - AmountWidth'(s8_so_q);

    // Stage 10: q
    s10_q_q         <= RatioWidth'((s9_square_q + QProductWidth'(1 << 16)) >> 17);
    s10_om_q        <= s9_om_q;
    s10_amount_q    <= s9_amount_q;

    // Stage 11: energy times q
    s11_product_q   <= s10_om_q * s10_q_q;
    s11_amount_q    <= s10_amount_q;

    // Stage 12: first half of the rounding shift
    s12_aligned_q   <= aligned;
    s12_amount_q    <= s11_amount_q;

    // Stage 13: rounding and saturation. A tiny row adds nothing, because the
    // series erases that layer and inverts the others.
    if (late_tiny_q[3]) begin
      s13_term_q <= '0;
    end else if (rounded > AlignWidth'(PhiMax)) begin
      s13_term_q <= PhiMax;
    end else begin
      s13_term_q <= PhiWidth'(rounded);
    end

    for (int stage = 1; stage < 5; stage++) begin
      late_last_q[stage]  <= late_last_q[stage-1];
      late_first_q[stage] <= late_first_q[stage-1];
      late_tiny_q[stage]  <= late_tiny_q[stage-1];
    end
  end

  always_comb begin
    if (s11_amount_q >= AmountOne) begin
      aligned = AlignWidth'(s11_product_q) >> (s11_amount_q - AmountOne);
    end else begin
      aligned = AlignWidth'(s11_product_q) << (-s11_amount_q);
    end
    rounded = (s12_amount_q >= AmountOne) ? ((s12_aligned_q + AlignWidth'(1)) >> 1) : s12_aligned_q;
  end

  // Stage 14: saturating group sum. A group whose rows are all tiny has
  // nothing left to invert and keeps phi at its maximum, so it is divergent.
  logic [PhiWidth-1:0] phi_q;
  logic [  PhiWidth:0] phi_sum;
  logic                phi_valid_q;
  logic                all_tiny_q;
  logic                all_tiny;

  assign phi_sum  = (late_first_q[4] ? '0 : {1'b0, phi_q}) + {1'b0, s13_term_q};
  assign all_tiny = late_tiny_q[4] && (late_first_q[4] || all_tiny_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phi_q       <= '0;
      all_tiny_q  <= 1'b0;
      phi_valid_q <= 1'b0;
    end else if (clear_i) begin
      phi_q       <= '0;
      all_tiny_q  <= 1'b0;
      phi_valid_q <= 1'b0;
    end else begin
      if (late_valid_q[4]) begin
        all_tiny_q <= all_tiny;
        if ((late_last_q[4] && all_tiny) || phi_sum[PhiWidth]) begin
          phi_q <= PhiMax;
        end else begin
          phi_q <= phi_sum[PhiWidth-1:0];
        end
      end
      phi_valid_q <= late_valid_q[4] && late_last_q[4];
    end
  end

  assign phi_valid_o = phi_valid_q;
  assign phi_o       = phi_q;

  `MTN_ASSERT_KNOWN(phi_valid_known, phi_valid_o)

endmodule
