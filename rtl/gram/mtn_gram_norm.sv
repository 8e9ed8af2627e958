// =============================================================================
// mtn_gram_norm.sv
// Row scaling by Es, noise and block exponents
// =============================================================================

`include "mtn_assert.svh"

module mtn_gram_norm
  import mtn_pkg::*;
  import mtn_gram_pkg::*;
#(
    parameter int unsigned MaxM = MaxLayers
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        clear_i,
    input  logic                        valid_i,
    input  cplx_gram_t [      MaxM-1:0] line_i,
    input  row_meta_t                   meta_i,
    input  logic       [   EsWidth-1:0] es_i,
    input  logic       [NoiseWidth-1:0] noise_i,
    output logic                        valid_o,
    output gram_row_t                   row_o,
    output logic       [           1:0] ports_o
);

  localparam int unsigned Stages = 5;
  localparam int unsigned Parts = 2 * MaxM;
  localparam int unsigned LowWidth = ChunkWidth + EsWidth;
  localparam int unsigned HighProd = HighWidth + EsWidth + 1;
  localparam int unsigned WideWidth = 64;
  localparam logic signed [PreWidth-1:0] MantMax = PreWidth'(131071);
  localparam logic signed [PreWidth-1:0] MantMin = -PreWidth'(131072);

  typedef logic signed [GramWidth-1:0] part_t[Parts];
  typedef logic signed [ScaledWidth-1:0] scaled_t[Parts];
  typedef logic signed [PreWidth-1:0] pre_t[Parts];

  // Shift right by s - 1, or left by 1 - s, keeping one bit for the rounding
  function automatic logic signed [PreWidth-1:0] pre_shift(logic signed [ScaledWidth-1:0] value,
                                                           logic signed [ShiftWidth-1:0] shift);
    logic signed [WideWidth-1:0] wide;
    wide = WideWidth'(value);
    if (shift >= ShiftWidth'(1)) begin
      wide = wide >>> (shift - ShiftWidth'(1));
    end else begin
      wide = wide <<< (ShiftWidth'(1) - shift);
    end
    return PreWidth'(wide);
  endfunction

  function automatic logic signed [MantWidth-1:0] round_sat(logic signed [PreWidth-1:0] value);
    logic signed [PreWidth-1:0] rounded;
    rounded = (value + PreWidth'(1)) >>> 1;
    if (rounded > MantMax) begin
      return MantMax[MantWidth-1:0];
    end else if (rounded < MantMin) begin
      return MantMin[MantWidth-1:0];
    end
    return rounded[MantWidth-1:0];
  endfunction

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
  // Es partial products
  // ===========================================================================

  cplx_gram_t  [    MaxM-1:0] line0_q;
  row_meta_t                  meta0_q;
  part_t                      parts;
  part_t                      g1_q;
  logic        [LowWidth-1:0] low1_q  [Parts];
  logic        [LowWidth-1:0] mid1_q  [Parts];
  logic signed [HighProd-1:0] high1_q [Parts];
  row_meta_t                  meta1_q;

  // Entries left of the diagonal are conjugated
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      for (int c = 0; c < MaxM; c++) begin
        line0_q[c].i <= line_i[c].i;
        line0_q[c].q <= (c < int'(meta_i.row)) ? -line_i[c].q : line_i[c].q;
      end
      meta0_q <= meta_i;
    end
  end

  for (genvar p = 0; p < MaxM; p++) begin : g_parts
    assign parts[2*p]   = line0_q[p].i;
    assign parts[2*p+1] = line0_q[p].q;
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      for (int p = 0; p < Parts; p++) begin
        g1_q[p]    <= parts[p];
        low1_q[p]  <= parts[p][ChunkWidth-1:0] * es_i;
        mid1_q[p]  <= parts[p][2*ChunkWidth-1:ChunkWidth] * es_i;
        high1_q[p] <= $signed(parts[p][GramWidth-1:2*ChunkWidth]) * $signed({1'b0, es_i});
      end
      meta1_q <= meta0_q;
    end
  end

  // ===========================================================================
  // Partial sums and noise
  // ===========================================================================

  part_t                        g2_q;
  scaled_t                      sum2_q;
  logic signed [  HighProd-1:0] high2_q     [Parts];
  row_meta_t                    meta2_q;
  part_t                        g3_q;
  scaled_t                      x3_q;
  row_meta_t                    meta3_q;
  logic        [NoiseWidth-1:0] group_noise;

  // A whitened group takes the noise level of the whitened channel
  assign group_noise = meta2_q.tag.irc.irc ? WhitenedNoise : noise_i;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      for (int p = 0; p < Parts; p++) begin
        sum2_q[p]  <= ScaledWidth'(low1_q[p]) + (ScaledWidth'(mid1_q[p]) << ChunkWidth);
        high2_q[p] <= high1_q[p];
      end
      g2_q    <= g1_q;
      meta2_q <= meta1_q;
    end
    if (valid_q[2]) begin
      for (int p = 0; p < Parts; p++) begin
        x3_q[p] <= sum2_q[p] + (ScaledWidth'(high2_q[p]) <<< (2 * ChunkWidth)) +
                   ((p == 2 * int'(meta2_q.row)) ? (ScaledWidth'(group_noise) << NoiseShift) : '0);
      end
      g3_q    <= g2_q;
      meta3_q <= meta2_q;
    end
  end

  // ===========================================================================
  // Normalization
  // ===========================================================================

  pre_t      a4_q;
  pre_t      g4_q;
  // The shift fields are spent at the stage before
  /* verilator lint_off UNUSEDSIGNAL */
  row_meta_t meta4_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      for (int p = 0; p < Parts; p++) begin
        a4_q[p] <= pre_shift(x3_q[p], meta3_q.shift_a);
        g4_q[p] <= pre_shift(ScaledWidth'(g3_q[p]), meta3_q.shift_g);
      end
      meta4_q <= meta3_q;
    end
  end

  // The rounded row is left unregistered, because the queue RAM behind it
  // registers its write data
  always_comb begin
    row_o            = '0;
    row_o.tag        = meta4_q.tag;
    row_o.g_exponent = meta4_q.g_exponent;
    row_o.row        = meta4_q.row;
    row_o.last       = meta4_q.last;
    for (int c = 0; c < MaxM; c++) begin
      row_o.a[c].i = round_sat(a4_q[2*c]);
      row_o.a[c].q = round_sat(a4_q[2*c+1]);
      row_o.g[c].i = round_sat(g4_q[2*c]);
      row_o.g[c].q = round_sat(g4_q[2*c+1]);
    end
  end

  assign ports_o = meta4_q.ports;

  `MTN_ASSERT_KNOWN(norm_valid_known, valid_o)
  `MTN_ASSERT(norm_result_known, valid_o |-> !$isunknown({row_o, ports_o}))

endmodule
