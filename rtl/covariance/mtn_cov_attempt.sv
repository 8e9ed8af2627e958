// =============================================================================
// mtn_cov_attempt.sv
// Normalization and loading constants of one attempt
// =============================================================================

`include "mtn_assert.svh"

module mtn_cov_attempt
  import mtn_pkg::*;
  import mtn_chol_pkg::*;
  import mtn_cov_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             enable_i,
    input  logic        [               1:0] phase_i,
    input  logic        [  AttemptWidth-1:0] attempt_i,
    input  logic        [              15:0] load_step_i,
    input  logic signed [   SampleWidth-1:0] diag_max_i,
    input  logic signed [ ExponentWidth-1:0] span_exp_i,
    output logic        [NormShiftWidth-1:0] norm_shift_o,
    output logic        [InitShiftWidth-1:0] init_shift_o,
    output logic        [     LoadWidth-1:0] load_o,
    output logic signed [  ExpWideWidth-1:0] v_o
);

  localparam int unsigned DiagWidth = SampleWidth + 16;
  localparam int unsigned LoadedWidth = LoadWidth + 2;

  // g = 28 + o - 2 t_r, the 44 fraction bits of a_hat
  localparam int unsigned InitBase = 28;

  // p = msb(D), o = (e_R + p) mod 2, d_r, t_r and g = 28 + o - 2 t_r, over
  // four phases
  logic        [      MsbWidth-1:0] diag_msb;
  logic        [      MsbWidth-1:0] p_q;
  logic                             parity_q;
  logic signed [     MantWidth-1:0] diag_mant_q;
  logic signed [   LoadedWidth-1:0] loaded_q;
  logic        [      MsbWidth-1:0] loaded_msb;
  logic signed [  ExpWideWidth-1:0] v_base;
  logic        [      MsbWidth-2:0] scale_t;
  logic        [NormShiftWidth-1:0] norm_shift_q;
  logic        [InitShiftWidth-1:0] init_shift_q;
  logic        [     LoadWidth-1:0] load_q;
  logic signed [  ExpWideWidth-1:0] v_q;
  logic signed [     DiagWidth-1:0] diag_shifted;

  always_comb begin
    diag_msb = '0;
    for (int b = 0; b < SampleWidth - 1; b++) begin
      if (diag_max_i[b]) begin
        diag_msb = MsbWidth'(b);
      end
    end
    loaded_msb = '0;
    for (int b = 0; b < LoadedWidth - 1; b++) begin
      if (loaded_q[b]) begin
        loaded_msb = MsbWidth'(b);
      end
    end
  end

  assign diag_shifted = DiagWidth'(diag_max_i) <<< (5'd16 - 5'(p_q));
  assign scale_t = (MsbWidth - 1)'((loaded_msb - MsbWidth'(16)) >> 1);
  assign v_base = ($signed(
      ExpWideWidth'(span_exp_i)
  ) + $signed(
      ExpWideWidth'(p_q)
  ) - $signed(
      ExpWideWidth'(parity_q)
  )) >>> 1;

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      unique case (phase_i)
        2'd0: begin
          p_q      <= (diag_max_i > 0) ? diag_msb : '0;
          parity_q <= span_exp_i[0] ^ ((diag_max_i > 0) ? diag_msb[0] : 1'b0);
          load_q   <= (attempt_i == '0) ? '0 : LoadWidth'(load_step_i) << {attempt_i, 2'b00};
        end
        2'd1: begin
          norm_shift_q <= NormShiftWidth'(5'd16 - 5'(p_q));
          diag_mant_q  <= (diag_shifted > DiagWidth'(131071)) ? MantWidth'(131071) :
                          (diag_shifted < -DiagWidth'(131072)) ? -MantWidth'(131072) :
                          MantWidth'(diag_shifted);
        end
        2'd2: begin
          loaded_q <= (LoadedWidth'(diag_mant_q) + LoadedWidth'({1'b0, load_q})) <<< parity_q;
        end
        default: begin
          if (loaded_q < LoadedWidth'(1 << 18)) begin
            init_shift_q <= InitShiftWidth'(MsbWidth'(InitBase) + MsbWidth'(parity_q));
            v_q          <= v_base;
          end else begin
            init_shift_q <= InitShiftWidth'(MsbWidth'(InitBase) + MsbWidth'(parity_q) - {scale_t, 1'b0});
            v_q <= v_base + $signed(ExpWideWidth'(scale_t));
          end
        end
      endcase
    end
  end

  assign norm_shift_o = norm_shift_q;
  assign init_shift_o = init_shift_q;
  assign load_o       = load_q;
  assign v_o          = v_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // t_r is at most 4, so g stays at or above 20 and the loading is exact
  `MTN_ASSERT(
      attempt_scale_range,
      (enable_i && (phase_i == 2'd3) && (loaded_q >= LoadedWidth'(1 << 18))) |-> (scale_t <= (MsbWidth - 1)'(4)))
  `MTN_ASSERT(attempt_p_range, (enable_i && (phase_i == 2'd1)) |-> (p_q <= MsbWidth'(14)))

endmodule
