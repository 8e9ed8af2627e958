// =============================================================================
// mtn_gram_exp.sv
// Block exponents from the largest diagonal
// =============================================================================

`include "mtn_assert.svh"

module mtn_gram_exp
  import mtn_pkg::*;
  import mtn_gram_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           clear_i,
    input  logic                                           valid_i,
    input  logic                                           bank_i,
    input  logic        [        Lanes-1:0][GramWidth-1:0] diag_i,
    input  logic        [      EsWidth-1:0]                es_i,
    input  logic        [   NoiseWidth-1:0]                noise_i,
    output logic                                           valid_o,
    output logic                                           bank_o,
    output logic signed [   ShiftWidth-1:0]                shift_a_o,
    output logic signed [   ShiftWidth-1:0]                shift_g_o,
    output logic signed [ExponentWidth-1:0]                exponent_o,
    output logic signed [ExponentWidth-1:0]                g_exponent_o
);

  localparam int unsigned Stages = 8;
  localparam int unsigned MsbWidth = $clog2(ScaledWidth);

  function automatic logic [MsbWidth-1:0] msb(logic [ScaledWidth-1:0] value);
    logic [MsbWidth-1:0] position;
    position = '0;
    for (int b = 0; b < ScaledWidth; b++) begin
      if (value[b]) begin
        position = MsbWidth'(b);
      end
    end
    return position;
  endfunction

  // ===========================================================================
  // Valid and bank pipeline
  // ===========================================================================

  logic [Stages-1:0] valid_q;
  logic [Stages-1:0] bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      bank_q  <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
      bank_q  <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
      bank_q  <= {bank_q[Stages-2:0], bank_i};
    end
  end

  assign valid_o = valid_q[Stages-1];
  assign bank_o  = bank_q[Stages-1];

  // ===========================================================================
  // Maximum tree
  // ===========================================================================

  logic [GramWidth-1:0] level1_q[8];
  logic [GramWidth-1:0] level2_q[4];
  logic [GramWidth-1:0] level3_q[2];
  logic [GramWidth-1:0] top_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      for (int n = 0; n < 8; n++) begin
        level1_q[n] <= (diag_i[2*n] > diag_i[2*n+1]) ? diag_i[2*n] : diag_i[2*n+1];
      end
    end
    if (valid_q[0]) begin
      for (int n = 0; n < 4; n++) begin
        level2_q[n] <= (level1_q[2*n] > level1_q[2*n+1]) ? level1_q[2*n] : level1_q[2*n+1];
      end
    end
    if (valid_q[1]) begin
      for (int n = 0; n < 2; n++) begin
        level3_q[n] <= (level2_q[2*n] > level2_q[2*n+1]) ? level2_q[2*n] : level2_q[2*n+1];
      end
    end
    if (valid_q[2]) begin
      top_q <= (level3_q[0] > level3_q[1]) ? level3_q[0] : level3_q[1];
    end
  end

  // ===========================================================================
  // Regularized maximum, es * Dg + noise * 2^7
  // ===========================================================================

  logic [         GramWidth-1:0] top5_q;
  logic [ChunkWidth+EsWidth-1:0] low5_q;
  logic [ChunkWidth+EsWidth-1:0] mid5_q;
  logic [ HighWidth+EsWidth-1:0] high5_q;
  logic [         GramWidth-1:0] top6_q;
  logic [       ScaledWidth-1:0] partial6_q;
  logic [ HighWidth+EsWidth-1:0] high6_q;
  logic [         GramWidth-1:0] top7_q;
  logic [       ScaledWidth-1:0] regular7_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      top5_q  <= top_q;
      low5_q  <= top_q[ChunkWidth-1:0] * es_i;
      mid5_q  <= top_q[2*ChunkWidth-1:ChunkWidth] * es_i;
      high5_q <= top_q[GramWidth-1:2*ChunkWidth] * es_i;
    end
    if (valid_q[4]) begin
      top6_q     <= top5_q;
      partial6_q <= ScaledWidth'(low5_q) + (ScaledWidth'(mid5_q) << ChunkWidth);
      high6_q    <= high5_q;
    end
    if (valid_q[5]) begin
      top7_q <= top6_q;
      regular7_q <= partial6_q + (ScaledWidth'(high6_q) << (2 * ChunkWidth)) +
                    (ScaledWidth'(noise_i) << NoiseShift);
    end
  end

  // ===========================================================================
  // Shifts and exponents
  // ===========================================================================

  logic signed [ShiftWidth-1:0] shift_a;
  logic signed [ShiftWidth-1:0] shift_g;

  assign shift_a = ShiftWidth'(msb(regular7_q)) - ShiftWidth'(16);
  assign shift_g = ShiftWidth'(msb(ScaledWidth'(top7_q))) - ShiftWidth'(16);

  always_ff @(posedge clk_i) begin
    if (valid_q[6]) begin
      if (regular7_q == '0) begin
        shift_a_o  <= '0;
        exponent_o <= '0;
      end else begin
        shift_a_o  <= shift_a;
        exponent_o <= ExponentWidth'(shift_a) - ExponentWidth'(15);
      end
      if (top7_q == '0) begin
        shift_g_o    <= '0;
        g_exponent_o <= '0;
      end else begin
        shift_g_o    <= shift_g;
        g_exponent_o <= ExponentWidth'(shift_g);
      end
    end
  end

  `MTN_ASSERT_KNOWN(exp_valid_known, valid_o)
  `MTN_ASSERT(exp_diag_nonnegative, valid_i |-> (diag_i[0][GramWidth-1] == 1'b0))

endmodule
