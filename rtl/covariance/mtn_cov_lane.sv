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
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             active_i,
    // Window of 16 covariance words of the lane's row
    input  logic                             win_write_i,
    input  beat16_t                          win_data_i,
    // Attempt constants
    input  logic        [NormShiftWidth-1:0] norm_shift_i,
    input  logic        [InitShiftWidth-1:0] init_shift_i,
    input  logic        [     LoadWidth-1:0] load_i,
    // Term pipeline, of which stages 1, 3, 6 and 7 need the step
    /* verilator lint_off UNUSEDSIGNAL */
    input  issue_t                           st1_i,
    input  issue_t                           st3_i,
    input  issue_t                           st6_i,
    input  issue_t                           st7_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             st2_valid_i,
    input  logic                             st4_valid_i,
    input  logic                             st5_valid_i,
    input  logic                             st8_valid_i,
    input  logic                             st8_first_i,
    input  logic                             st8_last_i,
    input  cplx_wide_t                       even_i,
    input  cplx_wide_t                       odd_i,
    input  cplx_bcast_t                      bcast0_i,
    input  cplx_bcast_t                      bcast1_i,
    output cplx_sum_t                        hold_o,
    // Scaling
    input  logic        [     StepWidth-1:0] scale_step_i,
    input  logic                             shift_en_i,
    input  logic                             m_en_i,
    input  logic                             root_en_i,
    input  logic                             prod_en_i,
    input  logic                             lower_en_i,
    input  logic                             combine_en_i,
    input  logic                             out_en_i,
    input  logic                             write_i,
    input  logic        [RootShiftWidth-1:0] root_shift_i,
    input  logic        [     RinvWidth-1:0] rsqrt_i,
    output cplx_wide_t                       out_o,
    output logic                             saturated_o,
    // Normalization and copy-out
    input  logic                             norm_clear_i,
    input  logic                             value_en_i,
    output logic        [    ValueWidth-1:0] value_o,
    input  logic                             shift_load_i,
    input  logic        [    ValueWidth-1:0] span_max_i,
    input  logic                             pass_i,
    input  logic                             pass_odd_i,
    input  logic        [     StepWidth-1:0] pass_row_i,
    output cplx18_t                          linv_o
);

  localparam int unsigned ProductsPerMac = 4;
  localparam int unsigned Macs = 2;
  localparam int unsigned ScaledHighWidth = MantWidth + RinvWidth + 1;
  localparam int unsigned ScaledLowWidth = LowWidth + RinvWidth;
  localparam int unsigned ScaledWidth = WideWidth + RinvWidth;
  localparam int unsigned ScaledSplit = ScaledLowWidth - 1;
  localparam int unsigned ScaledUpperWidth = ScaledWidth - ScaledSplit;
  localparam int unsigned RawWidth = SampleWidth + 16;
  localparam int unsigned LoadedWidth = LoadWidth + 1;
  localparam int unsigned MagWidth = WideWidth;
  localparam int unsigned CarryBits = MantWidth;
  localparam int unsigned MinShift = 16;
  localparam int unsigned ShiftedWidth = SumWidth - MinShift;
  localparam int PassShift = 2;
  localparam int unsigned PassWidth = WideWidth + PassShift + 1;
  localparam int unsigned ShiftWideWidth = 8;
  localparam logic signed [MantWidth-1:0] MantMax = MantWidth'(131071);
  localparam logic signed [MantWidth-1:0] MantMin = -MantWidth'(131072);
  localparam logic signed [SumWidth-1:0] NarrowMax = SumWidth'((64'(1) << (BcastWidth - 1)) - 1);
  localparam logic signed [SumWidth-1:0] NarrowMin = -NarrowMax;
  localparam logic signed [SumWidth-1:0] WorkMax = SumWidth'((64'(1) << (WorkLimitWidth - 1)) - 1);
  localparam logic signed [SumWidth-1:0] WorkMin = -SumWidth'(64'(1) << (WorkLimitWidth - 1));
  localparam logic signed [ScaledWidth-1:0] WideMax = ScaledWidth'((64'(1) << (WideWidth - 1)) - 1);
  localparam logic signed [ScaledWidth-1:0] WideMin = -ScaledWidth'(64'(1) << (WideWidth - 1));
  localparam logic signed [PassWidth-1:0] LinvMax = PassWidth'(131071);
  localparam logic [StepWidth-1:0] Lane = StepWidth'(Index);

  // sym24 for entries of L
  function automatic logic signed [WideWidth-1:0] limit_narrow(logic signed [SumWidth-1:0] value);
    if (value > NarrowMax) begin
      return WideWidth'(NarrowMax);
    end else if (value < NarrowMin) begin
      return WideWidth'(NarrowMin);
    end
    return WideWidth'(value);
  endfunction

  // n of L^-1 outside its range saturates the attempt, and is then held at
  // the range only to keep the rest of the attempt defined
  function automatic logic outside_work(logic signed [SumWidth-1:0] value);
    return (value > WorkMax) || (value < WorkMin);
  endfunction

  function automatic logic signed [WideWidth-1:0] limit_work(logic signed [SumWidth-1:0] value);
    if (value > WorkMax) begin
      return WideWidth'(WorkMax);
    end else if (value < WorkMin) begin
      return WideWidth'(WorkMin);
    end
    return WideWidth'(value);
  endfunction

  function automatic logic signed [MantWidth-1:0] sat_raw(logic signed [RawWidth-1:0] value);
    if (value > RawWidth'(MantMax)) begin
      return MantMax;
    end else if (value < RawWidth'(MantMin)) begin
      return MantMin;
    end
    return MantWidth'(value);
  endfunction

  function automatic logic outside_raw(logic signed [RawWidth-1:0] value);
    return (value > RawWidth'(MantMax)) || (value < RawWidth'(MantMin));
  endfunction

  function automatic logic [MagWidth-1:0] magnitude(logic signed [WideWidth-1:0] value);
    logic signed [WideWidth:0] wide;
    wide = (WideWidth + 1)'(value);
    return MagWidth'((wide < 0) ? -wide : wide);
  endfunction

  // hh << 20 + hl << 14 + lh << 6 + ll, lower bits with their carry
  function automatic term_half_t split_term(
      logic signed [HhTermWidth-1:0] hh, logic signed [HlTermWidth-1:0] hl,
      logic signed [LhTermWidth-1:0] lh, logic signed [LlTermWidth-1:0] ll);
    logic signed [TermWidth-1:0] hh_full;
    logic signed [TermWidth-1:0] hl_full;
    logic signed [TermWidth-1:0] lh_full;
    logic signed [TermWidth-1:0] ll_full;
    term_half_t                  half;
    hh_full = TermWidth'(hh) <<< (LowWidth + BcastLowWidth);
    hl_full = TermWidth'(hl) <<< LowWidth;
    lh_full = TermWidth'(lh) <<< BcastLowWidth;
    ll_full = TermWidth'(ll);
    half.low   = (TermLowWidth + 2)'(hh_full[TermLowWidth-1:0]) +
                 (TermLowWidth + 2)'(hl_full[TermLowWidth-1:0]) +
                 (TermLowWidth + 2)'(lh_full[TermLowWidth-1:0]) +
                 (TermLowWidth + 2)'(ll_full[TermLowWidth-1:0]);
    half.high  = TermHighWidth'(hh_full >>> TermLowWidth) +
                 TermHighWidth'(hl_full >>> TermLowWidth) +
                 TermHighWidth'(lh_full >>> TermLowWidth) +
                 TermHighWidth'(ll_full >>> TermLowWidth);
    return half;
  endfunction

  // Upper bits, taking the carry of the lower bits
  function automatic logic signed [TermWidth-1:0] join_term(term_half_t half);
    logic signed [TermHighWidth-1:0] high;
    high = half.high + TermHighWidth'(half.low[TermLowWidth+:2]);
    return {high, half.low[TermLowWidth-1:0]};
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
  logic        [ StepWidth-1:0] term0;
  logic        [ StepWidth-1:0] term1;
  logic                         own0;
  logic                         own1;
  cplx_wide_t                   own_q       [Macs];
  logic        [      Macs-1:0] own_valid_q;
  cplx18_t                      high_q      [Macs];
  cplx_low_t                    low_q       [Macs];
  cplx_bcast_t                  opnd_b_q    [Macs];
  logic signed [BcastWidth-1:0] opnd_nq_q   [Macs];
  logic                         conjugate_q;

  assign term0 = {st1_i.term[StepWidth-2:0], 1'b0};
  assign term1 = {st1_i.term[StepWidth-2:0], 1'b1};
  assign own0  = active_i && st1_i.term0 && ((Lane >= st1_i.step) || (term0 >= Lane));
  assign own1  = active_i && st1_i.term1 && ((Lane >= st1_i.step) || (term1 >= Lane));

  // Rows of L take own * conj(L_ck) and columns of L^-1 take L_ck * own, so
  // the broadcast entry is conjugated for a row before its products. Its
  // imaginary part is also kept negated, so that the real part of the
  // product is a sum and no pair adder subtracts. The symmetric clamp of L
  // keeps every negated part within 24 bits.
  function automatic cplx_bcast_t operand(cplx_bcast_t bcast, logic conjugate);
    cplx_bcast_t result;
    result.i = bcast.i;
    result.q = conjugate ? -bcast.q : bcast.q;
    return result;
  endfunction

  function automatic logic signed [BcastWidth-1:0] negated(logic signed [BcastWidth-1:0] part,
                                                           logic conjugate);
    return conjugate ? part : -part;
  endfunction

  // A lane that does not own the term takes a zero broadcast operand. The
  // product is the same, and the difference keeps synthesis from merging the
  // operand registers of all lanes into one that drives every multiplier.
  always_ff @(posedge clk_i) begin
    if (st1_i.valid) begin
      own_q[0]       <= own0 ? even_i : '0;
      own_q[1]       <= own1 ? odd_i : '0;
      own_valid_q[0] <= own0;
      own_valid_q[1] <= own1;
      conjugate_q    <= (Lane >= st1_i.step);
    end
    if (st2_valid_i) begin
      for (int m = 0; m < Macs; m++) begin
        high_q[m].i <= MantWidth'(own_q[m].i >>> LowWidth);
        high_q[m].q <= MantWidth'(own_q[m].q >>> LowWidth);
        low_q[m].i  <= own_q[m].i[LowWidth-1:0];
        low_q[m].q  <= own_q[m].q[LowWidth-1:0];
      end
      opnd_b_q[0]  <= own_valid_q[0] ? operand(bcast0_i, conjugate_q) : '0;
      opnd_b_q[1]  <= own_valid_q[1] ? operand(bcast1_i, conjugate_q) : '0;
      opnd_nq_q[0] <= own_valid_q[0] ? negated(bcast0_i.q, conjugate_q) : '0;
      opnd_nq_q[1] <= own_valid_q[1] ? negated(bcast1_i.q, conjugate_q) : '0;
    end
  end

  // ===========================================================================
  // Products and term sum
  // ===========================================================================

  logic signed [    MantWidth-1:0] own_high    [Macs] [ProductsPerMac];
  logic        [     LowWidth-1:0] own_low     [Macs] [ProductsPerMac];
  logic signed [    MantWidth-1:0] bcast_high  [Macs] [ProductsPerMac];
  logic        [BcastLowWidth-1:0] bcast_low   [Macs] [ProductsPerMac];
  logic signed [      HhWidth-1:0] hh_prod_q   [Macs] [ProductsPerMac];
  logic signed [      HlWidth-1:0] hl_prod_q   [Macs] [ProductsPerMac];
  logic signed [      LhWidth-1:0] lh_prod_q   [Macs] [ProductsPerMac];
  logic signed [      LlWidth-1:0] ll_prod_q   [Macs] [ProductsPerMac];
  part_pair_t                      pair_q      [Macs];
  part_term_t                      term_q;
  cplx_half_t                      term_half_q;
  cplx_term_t                      term_sum_q;

  // Products k = 0 to 3 are own.i b.i, -own.q b.q, own.q b.i and own.i b.q,
  // each of own's upper 18 and lower 14 bits with b's upper 18 and lower 6
  always_comb begin
    for (int m = 0; m < Macs; m++) begin
      for (int k = 0; k < ProductsPerMac; k++) begin
        logic signed [BcastWidth-1:0] bcast;
        bcast            = (k == 1) ? opnd_nq_q[m] : ((k == 3) ? opnd_b_q[m].q : opnd_b_q[m].i);
        own_high[m][k]   = ((k == 0) || (k == 3)) ? high_q[m].i : high_q[m].q;
        own_low[m][k]    = ((k == 0) || (k == 3)) ? low_q[m].i : low_q[m].q;
        bcast_high[m][k] = MantWidth'(bcast >>> BcastLowWidth);
        bcast_low[m][k]  = bcast[BcastLowWidth-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int m = 0; m < Macs; m++) begin
      if (st3_i.valid) begin
        for (int k = 0; k < ProductsPerMac; k++) begin
          hh_prod_q[m][k] <= own_high[m][k] * bcast_high[m][k];
          hl_prod_q[m][k] <= own_high[m][k] * $signed({1'b0, bcast_low[m][k]});
          lh_prod_q[m][k] <= $signed({1'b0, own_low[m][k]}) * bcast_high[m][k];
          ll_prod_q[m][k] <= LlWidth'($signed(
              {1'b0, own_low[m][k]}
          ) * $signed(
              {1'b0, bcast_low[m][k]}
          ));
        end
      end
      if (st4_valid_i) begin
        pair_q[m].hh.i <= HhPairWidth'(hh_prod_q[m][0]) + HhPairWidth'(hh_prod_q[m][1]);
        pair_q[m].hh.q <= HhPairWidth'(hh_prod_q[m][2]) + HhPairWidth'(hh_prod_q[m][3]);
        pair_q[m].hl.i <= HlPairWidth'(hl_prod_q[m][0]) + HlPairWidth'(hl_prod_q[m][1]);
        pair_q[m].hl.q <= HlPairWidth'(hl_prod_q[m][2]) + HlPairWidth'(hl_prod_q[m][3]);
        pair_q[m].lh.i <= LhPairWidth'(lh_prod_q[m][0]) + LhPairWidth'(lh_prod_q[m][1]);
        pair_q[m].lh.q <= LhPairWidth'(lh_prod_q[m][2]) + LhPairWidth'(lh_prod_q[m][3]);
        pair_q[m].ll.i <= LlPairWidth'(ll_prod_q[m][0]) + LlPairWidth'(ll_prod_q[m][1]);
        pair_q[m].ll.q <= LlPairWidth'(ll_prod_q[m][2]) + LlPairWidth'(ll_prod_q[m][3]);
      end
    end
    if (st5_valid_i) begin
      term_q.hh.i <= HhTermWidth'(pair_q[0].hh.i) + HhTermWidth'(pair_q[1].hh.i);
      term_q.hh.q <= HhTermWidth'(pair_q[0].hh.q) + HhTermWidth'(pair_q[1].hh.q);
      term_q.hl.i <= HlTermWidth'(pair_q[0].hl.i) + HlTermWidth'(pair_q[1].hl.i);
      term_q.hl.q <= HlTermWidth'(pair_q[0].hl.q) + HlTermWidth'(pair_q[1].hl.q);
      term_q.lh.i <= LhTermWidth'(pair_q[0].lh.i) + LhTermWidth'(pair_q[1].lh.i);
      term_q.lh.q <= LhTermWidth'(pair_q[0].lh.q) + LhTermWidth'(pair_q[1].lh.q);
      term_q.ll.i <= LlTermWidth'(pair_q[0].ll.i) + LlTermWidth'(pair_q[1].ll.i);
      term_q.ll.q <= LlTermWidth'(pair_q[0].ll.q) + LlTermWidth'(pair_q[1].ll.q);
    end
    if (st6_i.valid) begin
      term_half_q.i <= split_term(term_q.hh.i, term_q.hl.i, term_q.lh.i, term_q.ll.i);
      term_half_q.q <= split_term(term_q.hh.q, term_q.hl.q, term_q.lh.q, term_q.ll.q);
    end
    if (st7_i.valid) begin
      term_sum_q.i <= join_term(term_half_q.i);
      term_sum_q.q <= join_term(term_half_q.q);
    end
  end

  // ===========================================================================
  // Initial sums
  // ===========================================================================

  // The first pair of a step reads the window at stage 6 and forms the
  // initial sum at stage 7, both in step with the pipeline
  cplx16_t                       word;
  logic signed [   RawWidth-1:0] raw_i;
  logic signed [   RawWidth-1:0] raw_q;
  cplx18_t                       r_q;
  logic                          diag6;
  logic                          diag7;
  logic signed [LoadedWidth-1:0] loaded;
  cplx_sum_t                     init_q;

  assign word  = window_q[st6_i.step[WindowWidth-1:0]];
  assign diag6 = (Lane == st6_i.step);
  assign diag7 = (Lane == st7_i.step);
  assign raw_i = RawWidth'(word.i) <<< norm_shift_i;
  assign raw_q = RawWidth'(word.q) <<< norm_shift_i;

  always_ff @(posedge clk_i) begin
    if (st6_i.valid && st6_i.first) begin
      r_q.i <= sat_raw(raw_i);
      r_q.q <= diag6 ? '0 : sat_raw(raw_q);
    end
  end

  // A clamped word of the lower triangle is an input saturation
  logic input_sat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      input_sat_q <= 1'b0;
    end else begin
      input_sat_q <= st6_i.valid && st6_i.first && active_i && (Lane >= st6_i.step) &&
          (outside_raw(raw_i) || (!diag6 && outside_raw(raw_q)));
    end
  end

  assign loaded = LoadedWidth'(r_q.i) + (diag7 ? LoadedWidth'({1'b0, load_i}) : '0);

  always_ff @(posedge clk_i) begin
    if (st7_i.valid && st7_i.first) begin
      if (active_i && (Lane >= st7_i.step)) begin
        init_q.i <= SumWidth'(loaded) <<< init_shift_i;
        init_q.q <= SumWidth'(r_q.q) <<< init_shift_i;
      end else begin
        init_q <= '0;
      end
    end
  end

  // ===========================================================================
  // Column sums
  // ===========================================================================

  cplx_sum_t acc_q;
  cplx_sum_t hold_q;
  cplx_sum_t base;
  cplx_sum_t sum;

  assign base  = st8_first_i ? init_q : acc_q;
  assign sum.i = base.i - SumWidth'(term_sum_q.i);
  assign sum.q = base.q - SumWidth'(term_sum_q.q);

  always_ff @(posedge clk_i) begin
    if (st8_valid_i) begin
      if (st8_last_i) begin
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

  // m = sat24(rnd(sum, 15 + k)) and sat24(rnd(m * rr, 16)) for L, the
  // checked n = rnd(sum, 15 + k) and rnd(n * rr, 16) for L^-1. The product is
  // formed from m's high 18 bits and its low 14 bits and added in two
  // stages, the lower 31 bits and their carry first.
  logic signed [    ShiftedWidth-1:0] shifted_i_q;
  logic signed [    ShiftedWidth-1:0] shifted_q_q;
  logic signed [        SumWidth-1:0] m_i;
  logic signed [        SumWidth-1:0] m_q_wide;
  logic                               work_sat_q;
  cplx_wide_t                         m_q;
  logic        [       RinvWidth-1:0] rsqrt_q;
  logic signed [ ScaledHighWidth-1:0] scaled_high_i_q;
  logic signed [ ScaledHighWidth-1:0] scaled_high_q_q;
  logic signed [  ScaledLowWidth-1:0] scaled_low_i_q;
  logic signed [  ScaledLowWidth-1:0] scaled_low_q_q;
  logic        [       ScaledSplit:0] lower_i_q;
  logic        [       ScaledSplit:0] lower_q_q;
  logic signed [ScaledUpperWidth-1:0] upper_i_q;
  logic signed [ScaledUpperWidth-1:0] upper_q_q;
  logic signed [     ScaledWidth-1:0] scaled_i_q;
  logic signed [     ScaledWidth-1:0] scaled_q_q;
  cplx_wide_t                         out_q;
  logic        [  RootShiftWidth-1:0] column_shift_q;
  logic        [        MagWidth-1:0] mag_q;
  logic signed [     ScaledWidth-1:0] rounded_i;
  logic signed [     ScaledWidth-1:0] rounded_q;
  logic signed [         RinvWidth:0] rsqrt_signed;
  logic        [       RinvWidth-1:0] diag_entry;
  logic                               scale_diag;
  logic                               scale_left;
  logic                               scale_narrow;

  assign scale_diag = (Lane == scale_step_i);
  assign scale_left = (Lane <= scale_step_i);
  assign scale_narrow = (Lane >= scale_step_i);
  assign rsqrt_signed = $signed({1'b0, rsqrt_q});
  assign rounded_i = (scaled_i_q + ScaledWidth'(1 << 15)) >>> 16;
  assign rounded_q = (scaled_q_q + ScaledWidth'(1 << 15)) >>> 16;
  assign diag_entry = RinvWidth'(((RinvWidth + 1)'(rsqrt_q) + (RinvWidth + 1)'(1 << (DiagShift - 1)))
                                 >> DiagShift);

  // The shift is at least 16, because k >= 2
  assign m_i = (SumWidth'(shifted_i_q) + SumWidth'(1)) >>> 1;
  assign m_q_wide = (SumWidth'(shifted_q_q) + SumWidth'(1)) >>> 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      work_sat_q <= 1'b0;
    end else begin
      work_sat_q <= m_en_i && active_i && !scale_narrow &&
          (outside_work(m_i) || outside_work(m_q_wide));
    end
  end

  always_ff @(posedge clk_i) begin
    if (shift_en_i) begin
      shifted_i_q <= ShiftedWidth'(hold_q.i >>> ({1'b0, root_shift_i} + 5'd14));
      shifted_q_q <= ShiftedWidth'(hold_q.q >>> ({1'b0, root_shift_i} + 5'd14));
    end
    if (m_en_i) begin
      m_q.i <= scale_narrow ? limit_narrow(m_i) : limit_work(m_i);
      m_q.q <= scale_narrow ? limit_narrow(m_q_wide) : limit_work(m_q_wide);
    end
    // Every lane copies the inverse root before its products. An inactive
    // lane takes zero, which keeps synthesis from merging the copies.
    if (root_en_i) begin
      rsqrt_q <= active_i ? rsqrt_i : '0;
    end
    if (prod_en_i) begin
      scaled_high_i_q <= MantWidth'(m_q.i >>> LowWidth) * rsqrt_signed;
      scaled_high_q_q <= MantWidth'(m_q.q >>> LowWidth) * rsqrt_signed;
      scaled_low_i_q  <= $signed({1'b0, m_q.i[LowWidth-1:0]}) * rsqrt_signed;
      scaled_low_q_q  <= $signed({1'b0, m_q.q[LowWidth-1:0]}) * rsqrt_signed;
    end
    // Lower half with its carry, upper half less the sign of the low product
    if (lower_en_i) begin
      lower_i_q <= {1'b0, scaled_high_i_q[ScaledSplit-LowWidth-1:0], LowWidth'(0)} +
                   {1'b0, scaled_low_i_q[ScaledSplit-1:0]};
      lower_q_q <= {1'b0, scaled_high_q_q[ScaledSplit-LowWidth-1:0], LowWidth'(0)} +
                   {1'b0, scaled_low_q_q[ScaledSplit-1:0]};
      upper_i_q <= ScaledUpperWidth'(scaled_high_i_q >>> (ScaledSplit - LowWidth)) -
                   ScaledUpperWidth'(scaled_low_i_q[ScaledLowWidth-1]);
      upper_q_q <= ScaledUpperWidth'(scaled_high_q_q >>> (ScaledSplit - LowWidth)) -
                   ScaledUpperWidth'(scaled_low_q_q[ScaledLowWidth-1]);
    end
    if (combine_en_i) begin
      scaled_i_q <= {
        upper_i_q + ScaledUpperWidth'(lower_i_q[ScaledSplit]), lower_i_q[ScaledSplit-1:0]
      };
      scaled_q_q <= {
        upper_q_q + ScaledUpperWidth'(lower_q_q[ScaledSplit]), lower_q_q[ScaledSplit-1:0]
      };
    end
    if (out_en_i) begin
      if (!active_i) begin
        out_q <= '0;
      end else if (scale_diag) begin
        out_q.i <= WideWidth'(diag_entry);
        out_q.q <= '0;
      end else if (scale_narrow) begin
        out_q.i <= limit_narrow(SumWidth'(rounded_i));
        out_q.q <= limit_narrow(SumWidth'(rounded_q));
      end else begin
        out_q.i <= WideWidth'(rounded_i);
        out_q.q <= WideWidth'(rounded_q);
      end
    end
  end

  assign out_o       = out_q;
  assign saturated_o = input_sat_q || work_sat_q;

  // Column exponent and largest part of this lane's column of L^-1
  logic [MagWidth-1:0] part_i_q;
  logic [MagWidth-1:0] part_q_q;
  logic                part_valid_q;
  logic                take_i;
  logic                take_q;

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      part_i_q <= magnitude(out_q.i);
      part_q_q <= magnitude(out_q.q);
    end
  end

  assign take_i = (part_i_q >= part_q_q) && (part_i_q > mag_q);
  assign take_q = (part_q_q > part_i_q) && (part_q_q > mag_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      column_shift_q <= '0;
      mag_q          <= '0;
      part_valid_q   <= 1'b0;
    end else if (norm_clear_i) begin
      column_shift_q <= '0;
      mag_q          <= '0;
      part_valid_q   <= 1'b0;
    end else begin
      if (out_en_i && scale_diag) begin
        column_shift_q <= root_shift_i;
      end
      part_valid_q <= write_i && active_i && scale_left;
      if (part_valid_q && take_i) begin
        mag_q <= part_i_q;
      end else if (part_valid_q && take_q) begin
        mag_q <= part_q_q;
      end
    end
  end

  // ===========================================================================
  // Normalization and copy-out
  // ===========================================================================

  logic        [     MsbWidth-1:0] mag_msb;
  logic        [    CarryBits-1:0] mag_top;
  logic                            carry;
  logic        [   ValueWidth-1:0] value_q;
  logic signed [OutShiftWidth-1:0] out_shift_q;
  cplx_wide_t                      pass_word;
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

  // q - k, where q is msb(z) raised by one when rounding z to 17
  // significant bits would carry into the next bit
  assign mag_top = CarryBits'(mag_q >> (mag_msb - MsbWidth'(CarryBits - 1)));
  assign carry   = (mag_msb >= MsbWidth'(CarryBits - 1)) && (&mag_top);

  always_ff @(posedge clk_i) begin
    if (value_en_i) begin
      value_q <= ValueWidth'(mag_msb + MsbWidth'(carry) - MsbWidth'(column_shift_q));
    end
  end

  assign value_o = value_q;

  always_ff @(posedge clk_i) begin
    if (shift_load_i) begin
      out_shift_q <= OutShiftWidth'(ShiftWideWidth'(span_max_i) - ShiftWideWidth'(16) +
                                    ShiftWideWidth'(column_shift_q));
    end
  end

  // rnd(x, s) for s in [-1, 21] as one rounding shift of x * 2^2
  assign pass_word = pass_odd_i ? odd_i : even_i;
  assign pass_shift = (OutShiftWidth + 1)'(out_shift_q + OutShiftWidth'(PassShift));
  assign pass_i_wide = ((PassWidth'(pass_word.i) <<< PassShift) +
                        (PassWidth'(1) <<< (pass_shift - 1'b1))) >>> pass_shift;
  assign pass_q_wide = ((PassWidth'(pass_word.q) <<< PassShift) +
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
      shift_load_i |-> (!active_i || ((mag_msb >= MsbWidth'(15)) && (column_shift_q >= RootShiftWidth'(2)))))
  `MTN_ASSERT(
      lane_out_shift_range,
      pass_i |-> (!active_i || ((out_shift_q >= -OutShiftWidth'(1)) && (out_shift_q <= OutShiftWidth'(21)))))
  // Every output part fits without a clamp
  `MTN_ASSERT(
      lane_linv_fits,
      pass_i |-> (!active_i || (Lane > pass_row_i) || ((pass_i_wide <= LinvMax) && (pass_i_wide >= -LinvMax) && (pass_q_wide <= LinvMax) && (pass_q_wide >= -LinvMax))))
  // n within its range keeps x within the word
  `MTN_ASSERT(
      lane_wide_fits,
      (out_en_i && active_i && !scale_narrow) |-> ((rounded_i <= WideMax) && (rounded_i >= WideMin) && (rounded_q <= WideMax) && (rounded_q >= WideMin)))
  `MTN_ASSERT(lane_shift_fits, shift_en_i |-> (!active_i || (root_shift_i >= RootShiftWidth'(2))))
  `MTN_ASSERT(lane_diag_entry,
              (out_en_i && active_i && scale_diag) |-> (diag_entry[RinvWidth-1:15] != '0))

endmodule
