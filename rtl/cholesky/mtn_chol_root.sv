// =============================================================================
// mtn_chol_root.sv
// Pivot square root and inverse square root
// =============================================================================

`include "mtn_assert.svh"

module mtn_chol_root
  import mtn_pkg::*;
  import mtn_lut_pkg::*;
  import mtn_chol_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             clear_i,
    input  logic                             valid_i,
    input  logic signed [      AccWidth-1:0] pivot_i,
    output logic        [RootShiftWidth-1:0] shift_o,
    output logic                             valid_o,
    output logic        [     MantWidth-1:0] sqrt_o,
    output logic        [     RinvWidth-1:0] rsqrt_o,
    output logic signed [    ShiftWidth-1:0] rsqrt_exp_o
);

  localparam int unsigned Stages = RootStages;
  localparam int unsigned SquareWidth = 2 * MantWidth;
  localparam int unsigned IndexWidth = $clog2(RootEntries);
  localparam int unsigned WideWidth = 40;
  localparam logic [MantWidth-1:0] LjjMax = MantWidth'(131071);

  // Limits to [-2^17, 2^17 - 1]
  function automatic logic signed [MantWidth-1:0] clamp_signed(logic signed [WideWidth-1:0] value);
    if (value > WideWidth'(131071)) begin
      return MantWidth'(131071);
    end else if (value < -WideWidth'(131072)) begin
      return MantWidth'(131072);
    end
    return MantWidth'(value);
  endfunction

  // Limits to [0, 2^18 - 1]
  function automatic logic [MantWidth-1:0] clamp_unsigned(logic signed [WideWidth-1:0] value);
    if (value < 0) begin
      return '0;
    end else if (value > WideWidth'(262143)) begin
      return '1;
    end
    return MantWidth'(value);
  endfunction

  // Tables padded to a power of two, so no read can pass the end
  typedef logic [SeedWidth-1:0] table_t[2**IndexWidth];

  function automatic table_t pad_table(logic [SeedWidth-1:0] seeds[RootEntries]);
    table_t padded;
    for (int e = 0; e < 2 ** IndexWidth; e++) begin
      padded[e] = seeds[(e<RootEntries)?e : RootEntries-1];
    end
    return padded;
  endfunction

  localparam table_t RsqrtTable = pad_table(RsqrtSeed);
  localparam table_t SqrtTable = pad_table(SqrtSeed);

  // ===========================================================================
  // Valid pipeline
  // ===========================================================================

  logic [Stages-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[Stages-1];

  // ===========================================================================
  // Normalization
  // ===========================================================================

  logic [      MsbWidth-1:0] msb;
  logic [      AccWidth-1:0] pivot1_q;
  logic [      MsbWidth-1:0] msb1_q;
  logic [RootShiftWidth-1:0] shift;
  logic [     MantWidth-1:0] y2_q;
  logic [RootShiftWidth-1:0] shift2_q;

  always_comb begin
    msb = '0;
    for (int b = 0; b < AccWidth; b++) begin
      if (pivot_i[b]) begin
        msb = MsbWidth'(b);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      pivot1_q <= pivot_i;
      msb1_q   <= msb;
    end
  end

  // Pivots reaching this unit exceed 2^16, so msb1_q >= 16
  assign shift = RootShiftWidth'((msb1_q - MsbWidth'(16)) >> 1);

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      y2_q     <= MantWidth'(pivot1_q >> {shift, 1'b0});
      shift2_q <= shift;
    end
  end

  assign shift_o = shift2_q;

  // ===========================================================================
  // Seeds
  // ===========================================================================

  logic [    IndexWidth-1:0] index;
  logic [     MantWidth-1:0] y3_q;
  logic [RootShiftWidth-1:0] shift3_q;
  logic [     SeedWidth-1:0] rseed3_q;
  logic [     SeedWidth-1:0] sseed3_q;

  assign index = IndexWidth'((y2_q >> 9) - MantWidth'(128));

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      y3_q     <= y2_q;
      shift3_q <= shift2_q;
      rseed3_q <= RsqrtTable[index];
      sseed3_q <= SqrtTable[index];
    end
  end

  // ===========================================================================
  // Seed squares
  // ===========================================================================

  logic [     MantWidth-1:0] y4_q;
  logic [RootShiftWidth-1:0] shift4_q;
  logic [     SeedWidth-1:0] rseed4_q;
  logic [     SeedWidth-1:0] sseed4_q;
  logic [   SquareWidth-1:0] rsquare4_q;
  logic [   SquareWidth-1:0] ssquare4_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      y4_q       <= y3_q;
      shift4_q   <= shift3_q;
      rseed4_q   <= rseed3_q;
      sseed4_q   <= sseed3_q;
      rsquare4_q <= rseed3_q * rseed3_q;
      ssquare4_q <= sseed3_q * sseed3_q;
    end
  end

  // ===========================================================================
  // Rounded squares and square-root residual
  // ===========================================================================

  // Upper bits of the rounded values are zero or sign copies by range
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [   SquareWidth-1:0] t1_wide;
  logic signed [     WideWidth-1:0] residual;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [     MantWidth-1:0] residual_sat;
  logic        [     MantWidth-1:0] y5_q;
  logic        [RootShiftWidth-1:0] shift5_q;
  logic        [     SeedWidth-1:0] rseed5_q;
  logic        [     SeedWidth-1:0] sseed5_q;
  logic        [     MantWidth-1:0] t1_5_q;
  logic signed [     MantWidth-1:0] residual5_q;

  // y - rnd(s0^2, 16) folded into one subtraction
  assign t1_wide = (rsquare4_q + (SquareWidth'(1) << 16)) >> 17;
  assign residual = ($signed(
      WideWidth'({y4_q, 16'h7fff})
  ) - $signed(
      WideWidth'(ssquare4_q)
  )) >>> 16;
  assign residual_sat = clamp_signed(residual);

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      y5_q        <= y4_q;
      shift5_q    <= shift4_q;
      rseed5_q    <= rseed4_q;
      sseed5_q    <= sseed4_q;
      t1_5_q      <= MantWidth'(t1_wide);
      residual5_q <= MantWidth'(residual_sat);
    end
  end

  // ===========================================================================
  // Newton products
  // ===========================================================================

  logic        [   SquareWidth-1:0] t2_6_q;
  logic signed [     SquareWidth:0] sstep6_q;
  logic        [RootShiftWidth-1:0] shift6_q;
  logic        [     SeedWidth-1:0] rseed6_q;
  logic        [     SeedWidth-1:0] sseed6_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      t2_6_q   <= y5_q * t1_5_q;
      sstep6_q <= $signed({1'b0, rseed5_q}) * residual5_q;
      shift6_q <= shift5_q;
      rseed6_q <= rseed5_q;
      sseed6_q <= sseed5_q;
    end
  end

  // ===========================================================================
  // Inverse error and refined square root
  // ===========================================================================

  logic signed [     WideWidth-1:0] error;
  logic signed [     WideWidth-1:0] ssum;
  logic signed [     MantWidth-1:0] error7_q;
  logic        [     MantWidth-1:0] sroot7_q;
  logic        [RootShiftWidth-1:0] shift7_q;
  logic        [     SeedWidth-1:0] rseed7_q;

  // 2^17 - rnd(t2, 16) and s0 + rnd(w, 18), each as one addition
  assign error = ($signed(WideWidth'({1'b1, 33'h0000_07fff})) - $signed(WideWidth'(t2_6_q))) >>> 16;
  assign ssum = ($signed(WideWidth'({sseed6_q, 18'h20000})) + WideWidth'(sstep6_q)) >>> 18;

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      error7_q <= clamp_signed(error);
      sroot7_q <= clamp_unsigned(ssum);
      shift7_q <= shift6_q;
      rseed7_q <= rseed6_q;
    end
  end

  // ===========================================================================
  // Inverse correction and diagonal scaling
  // ===========================================================================

  logic signed [ SquareWidth:0] rstep8_q;
  logic        [ SeedWidth-1:0] rseed8_q;
  logic        [ MantWidth-1:0] ljj8_q;
  logic signed [ShiftWidth-1:0] rexp8_q;
  logic        [ MantWidth+8:0] ljj_wide;

  always_comb begin
    if (shift7_q <= RootShiftWidth'(8)) begin
      ljj_wide = ((MantWidth + 9)'(sroot7_q) + (((MantWidth + 9)'(1) << (8 - shift7_q)) >> 1))
                 >> (8 - shift7_q);
    end else begin
      ljj_wide = (MantWidth + 9)'(sroot7_q) << (shift7_q - RootShiftWidth'(8));
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[6]) begin
      rstep8_q <= $signed({1'b0, rseed7_q}) * error7_q;
      rseed8_q <= rseed7_q;
      ljj8_q   <= (ljj_wide > (MantWidth + 9)'(LjjMax)) ? LjjMax : MantWidth'(ljj_wide);
      rexp8_q  <= ShiftWidth'(8) - ShiftWidth'(shift7_q);
    end
  end

  // ===========================================================================
  // Results
  // ===========================================================================

  logic signed [WideWidth-1:0] rsum;

  assign rsum = ($signed(WideWidth'({rseed8_q, 18'h20000})) + WideWidth'(rstep8_q)) >>> 18;

  always_ff @(posedge clk_i) begin
    if (valid_q[7]) begin
      rsqrt_o     <= clamp_unsigned(rsum);
      sqrt_o      <= ljj8_q;
      rsqrt_exp_o <= rexp8_q;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MTN_ASSERT(root_pivot_positive, valid_i |-> (pivot_i > PivotLimit))
  `MTN_ASSERT(root_seed_range, valid_q[1] |-> (y2_q >= MantWidth'(1 << 16)))
  `MTN_ASSERT(root_index_range, valid_q[1] |-> (index < IndexWidth'(RootEntries)))
  `MTN_ASSERT_KNOWN(root_valid_known, valid_o)
  `MTN_ASSERT(root_result_known, valid_o |-> !$isunknown({sqrt_o, rsqrt_o, rsqrt_exp_o}))

endmodule
