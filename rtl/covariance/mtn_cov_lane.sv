// =============================================================================
// mtn_cov_lane.sv
// One antenna lane of the covariance factor unit
// =============================================================================

`include "mtn_assert.svh"

module mtn_cov_lane
  import mtn_pkg::*;
  import mtn_chol_pkg::*;
  import mtn_cov_pkg::*;
#(
    parameter int unsigned Index = 0
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           active_i,
    // Window of 16 covariance words of the lane's row
    input  logic                           win_write_i,
    input  beat16_t                        win_data_i,
    // Attempt constants
    input  logic      [NormShiftWidth-1:0] norm_shift_i,
    input  logic      [InitShiftWidth-1:0] init_shift_i,
    input  logic      [     LoadWidth-1:0] load_i,
    // Term pipeline, of which stages 1, 4 and 5 need the step
    /* verilator lint_off UNUSEDSIGNAL */
    input  issue_t                         st1_i,
    input  issue_t                         st4_i,
    input  issue_t                         st5_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           st2_valid_i,
    input  logic                           st3_valid_i,
    input  logic                           st6_valid_i,
    input  logic                           st6_first_i,
    input  logic                           st6_last_i,
    input  cplx18_t                        even_i,
    input  cplx18_t                        odd_i,
    input  cplx18_t                        bcast0_i,
    input  cplx18_t                        bcast1_i,
    output cplx_acc_t                      hold_o,
    // Scaling
    input  logic      [     StepWidth-1:0] scale_step_i,
    input  logic                           shift_en_i,
    input  logic                           m_en_i,
    input  logic                           prod_en_i,
    input  logic                           out_en_i,
    input  logic                           write_i,
    input  logic      [RootShiftWidth-1:0] root_shift_i,
    input  logic      [     RinvWidth-1:0] rsqrt_i,
    output cplx18_t                        out_o,
    // Normalization and copy-out
    input  logic                           norm_clear_i,
    output logic      [    ValueWidth-1:0] value_o,
    input  logic                           shift_load_i,
    input  logic      [    ValueWidth-1:0] span_max_i,
    input  logic                           pass_i,
    input  logic                           pass_odd_i,
    input  logic      [     StepWidth-1:0] pass_row_i,
    output cplx18_t                        linv_o
);

  localparam int unsigned ProductsPerMac = 4;
  localparam int unsigned Macs = 2;
  localparam int unsigned ScaledWidth = ProductWidth + 1;
  localparam int unsigned RawWidth = SampleWidth + 16;
  localparam int unsigned LoadedWidth = LoadWidth + 1;
  localparam int unsigned MagWidth = MantWidth;
  localparam int unsigned PassWidth = MantWidth + 7;
  localparam int unsigned ShiftWideWidth = 8;
  localparam logic signed [MantWidth-1:0] MantMax = MantWidth'(131071);
  localparam logic signed [MantWidth-1:0] MantMin = -MantWidth'(131072);
  localparam logic [StepWidth-1:0] Lane = StepWidth'(Index);

  function automatic logic signed [MantWidth-1:0] sat_wide(logic signed [AccWidth-1:0] value);
    if (value > AccWidth'(MantMax)) begin
      return MantMax;
    end else if (value < AccWidth'(MantMin)) begin
      return MantMin;
    end
    return MantWidth'(value);
  endfunction

  function automatic logic signed [MantWidth-1:0] sat_raw(logic signed [RawWidth-1:0] value);
    if (value > RawWidth'(MantMax)) begin
      return MantMax;
    end else if (value < RawWidth'(MantMin)) begin
      return MantMin;
    end
    return MantWidth'(value);
  endfunction

  function automatic logic [MagWidth-1:0] magnitude(logic signed [MantWidth-1:0] value);
    logic signed [MantWidth:0] wide;
    wide = (MantWidth + 1)'(value);
    return MagWidth'((wide < 0) ? -wide : wide);
  endfunction

  // ===========================================================================
  // Window
  // ===========================================================================

  beat16_t window_q;

  always_ff @(posedge clk_i) begin
    if (win_write_i) begin
      window_q <= win_data_i;
    end
  end

  // ===========================================================================
  // Own operands
  // ===========================================================================

  // A lane left of the step holds L^-1 from word Index on, and L before it
  logic    [StepWidth-1:0] term0;
  logic    [StepWidth-1:0] term1;
  logic                    own0;
  logic                    own1;
  cplx18_t                 own_q   [Macs];
  cplx18_t                 opnd_a_q[Macs];
  cplx18_t                 opnd_b_q[Macs];

  assign term0 = {st1_i.term[StepWidth-2:0], 1'b0};
  assign term1 = {st1_i.term[StepWidth-2:0], 1'b1};
  assign own0  = active_i && st1_i.term0 && ((Lane >= st1_i.step) || (term0 >= Lane));
  assign own1  = active_i && st1_i.term1 && ((Lane >= st1_i.step) || (term1 >= Lane));

  always_ff @(posedge clk_i) begin
    if (st1_i.valid) begin
      own_q[0] <= own0 ? even_i : '0;
      own_q[1] <= own1 ? odd_i : '0;
    end
    if (st2_valid_i) begin
      opnd_a_q[0] <= own_q[0];
      opnd_a_q[1] <= own_q[1];
      opnd_b_q[0] <= bcast0_i;
      opnd_b_q[1] <= bcast1_i;
    end
  end

  // ===========================================================================
  // Products and term sum
  // ===========================================================================

  logic signed [ProductWidth-1:0] prod_q     [Macs] [ProductsPerMac];
  cplx_term_t                     pair_q     [Macs];
  cplx_term_t                     term_sum_q;
  logic                           conjugate;

  // Rows of L take own * conj(L_ck), columns of L^-1 take L_ck * own
  assign conjugate = (Lane >= st4_i.step);

  always_ff @(posedge clk_i) begin
    for (int m = 0; m < Macs; m++) begin
      if (st3_valid_i) begin
        prod_q[m][0] <= opnd_a_q[m].i * opnd_b_q[m].i;
        prod_q[m][1] <= opnd_a_q[m].q * opnd_b_q[m].q;
        prod_q[m][2] <= opnd_a_q[m].q * opnd_b_q[m].i;
        prod_q[m][3] <= opnd_a_q[m].i * opnd_b_q[m].q;
      end
      if (st4_i.valid) begin
        if (conjugate) begin
          pair_q[m].i <= TermWidth'(prod_q[m][0]) + TermWidth'(prod_q[m][1]);
          pair_q[m].q <= TermWidth'(prod_q[m][2]) - TermWidth'(prod_q[m][3]);
        end else begin
          pair_q[m].i <= TermWidth'(prod_q[m][0]) - TermWidth'(prod_q[m][1]);
          pair_q[m].q <= TermWidth'(prod_q[m][2]) + TermWidth'(prod_q[m][3]);
        end
      end
    end
    if (st5_i.valid) begin
      term_sum_q.i <= pair_q[0].i + pair_q[1].i;
      term_sum_q.q <= pair_q[0].q + pair_q[1].q;
    end
  end

  // ===========================================================================
  // Initial sums
  // ===========================================================================

  // The first pair of a step reads the window at stage 4 and forms the
  // initial sum at stage 5, both in step with the pipeline
  cplx16_t                       word;
  logic signed [   RawWidth-1:0] raw_i;
  logic signed [   RawWidth-1:0] raw_q;
  cplx18_t                       r_q;
  logic                          diag4;
  logic                          diag5;
  logic signed [LoadedWidth-1:0] loaded;
  cplx_acc_t                     init_q;

  assign word  = window_q[st4_i.step[WindowWidth-1:0]];
  assign diag4 = (Lane == st4_i.step);
  assign diag5 = (Lane == st5_i.step);
  assign raw_i = RawWidth'(word.i) <<< norm_shift_i;
  assign raw_q = RawWidth'(word.q) <<< norm_shift_i;

  always_ff @(posedge clk_i) begin
    if (st4_i.valid && st4_i.first) begin
      r_q.i <= sat_raw(raw_i);
      r_q.q <= diag4 ? '0 : sat_raw(raw_q);
    end
  end

  assign loaded = LoadedWidth'(r_q.i) + (diag5 ? LoadedWidth'({1'b0, load_i}) : '0);

  always_ff @(posedge clk_i) begin
    if (st5_i.valid && st5_i.first) begin
      if (active_i && (Lane >= st5_i.step)) begin
        init_q.i <= AccWidth'(loaded) <<< init_shift_i;
        init_q.q <= AccWidth'(r_q.q) <<< init_shift_i;
      end else begin
        init_q <= '0;
      end
    end
  end

  // ===========================================================================
  // Column sums
  // ===========================================================================

  cplx_acc_t acc_q;
  cplx_acc_t hold_q;
  cplx_acc_t base;
  cplx_acc_t sum;

  assign base  = st6_first_i ? init_q : acc_q;
  assign sum.i = base.i - AccWidth'(term_sum_q.i);
  assign sum.q = base.q - AccWidth'(term_sum_q.q);

  always_ff @(posedge clk_i) begin
    if (st6_valid_i) begin
      if (st6_last_i) begin
        hold_q <= sum;
      end else begin
        acc_q <= sum;
      end
    end
  end

  assign hold_o = hold_q;

  // ===========================================================================
  // Scaling
  // ===========================================================================

  // m = sat18(rnd(sum, 9 + k)), then sat18(rnd(m * rr, 16))
  cplx_acc_t                        shifted_q;
  cplx18_t                          m_q;
  logic signed [   ScaledWidth-1:0] scaled_i_q;
  logic signed [   ScaledWidth-1:0] scaled_q_q;
  cplx18_t                          out_q;
  logic        [RootShiftWidth-1:0] column_shift_q;
  logic        [      MagWidth-1:0] mag_q;
  logic signed [   ScaledWidth-1:0] rounded_i;
  logic signed [   ScaledWidth-1:0] rounded_q;
  logic        [     RinvWidth-1:0] diag_entry;
  logic                             scale_diag;
  logic                             scale_left;

  assign scale_diag = (Lane == scale_step_i);
  assign scale_left = (Lane <= scale_step_i);
  assign rounded_i = (scaled_i_q + ScaledWidth'(1 << 15)) >>> 16;
  assign rounded_q = (scaled_q_q + ScaledWidth'(1 << 15)) >>> 16;
  assign diag_entry = RinvWidth'(((RinvWidth + 1)'(rsqrt_i) + (RinvWidth + 1)'(1 << (ColumnHeadroom - 1)))
                                 >> ColumnHeadroom);

  always_ff @(posedge clk_i) begin
    if (shift_en_i) begin
      shifted_q.i <= hold_q.i >>> ({1'b0, root_shift_i} + 5'd8);
      shifted_q.q <= hold_q.q >>> ({1'b0, root_shift_i} + 5'd8);
    end
    if (m_en_i) begin
      m_q.i <= sat_wide((shifted_q.i + AccWidth'(1)) >>> 1);
      m_q.q <= sat_wide((shifted_q.q + AccWidth'(1)) >>> 1);
    end
    if (prod_en_i) begin
      scaled_i_q <= m_q.i * $signed({1'b0, rsqrt_i});
      scaled_q_q <= m_q.q * $signed({1'b0, rsqrt_i});
    end
    if (out_en_i) begin
      if (!active_i) begin
        out_q <= '0;
      end else if (scale_diag) begin
        out_q.i <= MantWidth'(diag_entry);
        out_q.q <= '0;
      end else begin
        out_q.i <= sat_wide(AccWidth'(rounded_i));
        out_q.q <= sat_wide(AccWidth'(rounded_q));
      end
    end
  end

  assign out_o = out_q;

  // Column exponent and magnitude of this lane's column of L^-1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      column_shift_q <= '0;
      mag_q          <= '0;
    end else if (norm_clear_i) begin
      column_shift_q <= '0;
      mag_q          <= '0;
    end else begin
      if (out_en_i && scale_diag) begin
        column_shift_q <= root_shift_i;
      end
      if (write_i && active_i && scale_left) begin
        mag_q <= mag_q | magnitude(out_q.i) | magnitude(out_q.q);
      end
    end
  end

  // ===========================================================================
  // Normalization and copy-out
  // ===========================================================================

  logic        [     MsbWidth-1:0] mag_msb;
  logic signed [OutShiftWidth-1:0] out_shift_q;
  cplx18_t                         pass_word;
  logic signed [    PassWidth-1:0] pass_i_wide;
  logic signed [    PassWidth-1:0] pass_q_wide;
  logic        [  OutShiftWidth:0] pass_shift;
  cplx18_t                         linv_q;

  always_comb begin
    mag_msb = '0;
    for (int b = 0; b < MagWidth; b++) begin
      if (mag_q[b]) begin
        mag_msb = MsbWidth'(b);
      end
    end
  end

  // msb(z) - k, at least 2 for a lane with a column
  assign value_o = ValueWidth'(mag_msb - MsbWidth'(column_shift_q));

  always_ff @(posedge clk_i) begin
    if (shift_load_i) begin
      out_shift_q <= OutShiftWidth'(ShiftWideWidth'(span_max_i) - ShiftWideWidth'(16) +
                                    ShiftWideWidth'(column_shift_q));
    end
  end

  // rnd(x, s) for s in [-6, 7] as one rounding shift of x * 2^7
  assign pass_word = pass_odd_i ? odd_i : even_i;
  assign pass_shift = (OutShiftWidth + 1)'(out_shift_q + OutShiftWidth'(7));
  assign pass_i_wide = ((PassWidth'(pass_word.i) <<< 7) +
                        (PassWidth'(1) <<< (pass_shift - 1'b1))) >>> pass_shift;
  assign pass_q_wide = ((PassWidth'(pass_word.q) <<< 7) +
                        (PassWidth'(1) <<< (pass_shift - 1'b1))) >>> pass_shift;

  always_ff @(posedge clk_i) begin
    if (pass_i) begin
      if (active_i && (Lane <= pass_row_i)) begin
        linv_q.i <= MantWidth'(pass_i_wide);
        linv_q.q <= MantWidth'(pass_q_wide);
      end else begin
        linv_q <= '0;
      end
    end
  end

  assign linv_o = linv_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MTN_ASSERT(
      lane_column_range,
      shift_load_i |-> (!active_i || ((mag_msb >= MsbWidth'(10)) && (column_shift_q >= RootShiftWidth'(2)))))
  `MTN_ASSERT(
      lane_out_shift_range,
      pass_i |-> (!active_i || ((out_shift_q >= -OutShiftWidth'(6)) && (out_shift_q <= OutShiftWidth'(7)))))
  `MTN_ASSERT(
      lane_linv_fits,
      pass_i |-> (!active_i || (Lane > pass_row_i) || ((pass_i_wide < PassWidth'(131072)) && (pass_i_wide > -PassWidth'(131072)) && (pass_q_wide < PassWidth'(131072)) && (pass_q_wide > -PassWidth'(131072)))))

endmodule
