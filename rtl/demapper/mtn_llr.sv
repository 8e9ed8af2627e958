// =============================================================================
// mtn_llr.sv
// Max-log LLRs of one layer for one RE
// =============================================================================

`include "mtn_assert.svh"

// Stage n reads the bank constants of the RE in stage n - 1, so every field
// arrives from the parent already selected by that stage's bank.
module mtn_llr
  import mtn_pkg::*;
  import mtn_demap_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       enable_i,
    input logic        [ReStages-1:0] stage_valid_i,
    input modulation_e                modulation_i,

    input cplx40_t                        z_i,
    input logic signed [  ShiftWidth-1:0] scale_shift_i,
    input logic        [   MantWidth-1:0] scale_mant_i,
    input logic        [LlrMantWidth-1:0] llr_mant_i,
    input logic signed [  ShiftWidth-1:0] llr_shift_i,
    input logic                           erase_i,

    output layer_llr_t llr_o
);

  localparam int unsigned Levels = 4;
  localparam int unsigned Parts = 2;
  localparam int unsigned UFrac = 12;
  localparam int unsigned MulWidth = ZsWidth + MantWidth;
  localparam int unsigned Prior = Levels - 1;

  typedef logic signed [ProdWidth-1:0] prod_t;

  logic signed [            19:0] shifted_q     [ Parts];
  logic signed [     ZsWidth-1:0] zs_q          [ Parts];
  logic signed [    MulWidth-1:0] scaled_high_q [ Parts];
  logic signed [    MulWidth-1:0] scaled_low_q  [ Parts];
  logic signed [      UWidth-1:0] u_q           [ Parts];
  prod_t                          level_q       [Levels] [ Parts] [Levels];
  logic        [LlrMantWidth-1:0] mant_q        [Levels];
  logic        [LlrMantWidth-1:0] last_mant_q;
  prod_t                          flipped_q     [ Parts];
  logic                           carry_q       [ Parts];
  prod_t                          held_q        [ Parts] [ Prior];
  prod_t                          partial_high_q[ Parts];
  prod_t                          partial_low_q [ Parts];
  logic signed [  ShiftWidth-1:0] llr_shift_q;
  logic signed [             9:0] step_q        [ Parts] [Levels];
  logic        [             2:0] order;

  // Synthesis would join the equal copies of each part, so they are kept
  (* keep *)logic        [LlrMantWidth-1:0] llr_mant_q    [ Parts];
  (* keep *)logic        [   MantWidth-1:0] scale_mant_q  [ Parts];

  assign order = 3'($unsigned(modulation_i)) + 3'd1;

  for (genvar p = 0; p < Parts; p++) begin : g_part
    logic signed [  ZWidth-1:0] z_part;
    logic signed [        20:0] halved;
    logic signed [MulWidth-1:0] scaled_round;

    assign z_part = (p == 0) ? z_i.i : z_i.q;

    // Rounding shift onto 18 bits
    always_ff @(posedge clk_i) begin
      if (enable_i) begin
        shifted_q[p] <= z_shift(z_part, scale_shift_i);
      end
    end

    assign halved = (21'(shifted_q[p]) + 21'sd1) >>> 1;

    always_ff @(posedge clk_i) begin
      if (enable_i) begin
        if (halved > 21'sd131071) begin
          zs_q[p] <= 18'sd131071;
        end else if (halved < -21'sd131072) begin
          zs_q[p] <= -18'sd131072;
        end else begin
          zs_q[p] <= halved[ZsWidth-1:0];
        end
      end
    end

    // Grid scale in two partial products, summed with the rounding
    always_ff @(posedge clk_i) begin
      if (enable_i) begin
        scaled_high_q[p] <= zs_q[p] * $signed({1'b0, scale_mant_q[p][16:9]});
        scaled_low_q[p]  <= zs_q[p] * $signed({1'b0, scale_mant_q[p][8:0]});
      end
    end

    assign scaled_round = ((scaled_high_q[p] <<< 9) + scaled_low_q[p] + (MulWidth'(1) <<< 16)) >>> 17;

    always_ff @(posedge clk_i) begin
      if (enable_i) begin
        u_q[p] <= scaled_round[UWidth-1:0];
      end
    end

    `MTN_ASSERT(llr_u_in_range,
                stage_valid_i[3] |-> (scaled_round <= MulWidth'(131071))
                && (scaled_round >= -MulWidth'(131071)))

    // u times the LLR mantissa in two partial products
    always_ff @(posedge clk_i) begin
      if (enable_i) begin
        partial_high_q[p] <= u_q[p] * $signed({1'b0, llr_mant_q[p][15:8]});
        partial_low_q[p]  <= u_q[p] * $signed({1'b0, llr_mant_q[p][7:0]});
      end
    end

    // Nested Gray forms, already multiplied by the LLR mantissa
    always_ff @(posedge clk_i) begin
      if (enable_i) begin
        level_q[0][p][0] <= (partial_high_q[p] <<< 8) + partial_low_q[p];
      end
    end

    for (genvar k = 1; k < Prior; k++) begin : g_level
      prod_t previous;
      prod_t offset;

      assign previous = level_q[k-1][p][k-1];
      assign offset   = prod_t'({1'b0, mant_q[k]}) <<< (5'(order) - 5'(k) + 5'(UFrac));

      always_ff @(posedge clk_i) begin
        if (enable_i) begin
          level_q[k][p][k] <= previous[ProdWidth-1] ? offset + previous : offset - previous;
          for (int j = 0; j < k; j++) begin
            level_q[k][p][j] <= level_q[k-1][p][j];
          end
        end
      end
    end

    // Last level over two stages
    // The sign of level 2 is applied as an inversion and a carry in the first
    // stage, because its fan-out ahead of the carry chain missed the clock.
    prod_t last_previous;
    prod_t last_offset;

    assign last_previous = level_q[Prior-1][p][Prior-1];
    assign last_offset   = prod_t'({1'b0, last_mant_q}) <<< (5'(order) - 5'(Prior) + 5'(UFrac));

    always_ff @(posedge clk_i) begin
      if (enable_i) begin
        flipped_q[p] <= last_previous[ProdWidth-1] ? last_previous : ~last_previous;
        carry_q[p]   <= !last_previous[ProdWidth-1];
        for (int j = 0; j < Prior; j++) begin
          held_q[p][j] <= level_q[Prior-1][p][j];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (enable_i) begin
        level_q[Levels-1][p][Levels-1] <= last_offset + flipped_q[p] + prod_t'(carry_q[p]);
        for (int j = 0; j < Prior; j++) begin
          level_q[Levels-1][p][j] <= held_q[p][j];
        end
      end
    end

    // Rounding shift and saturation
    for (genvar k = 0; k < Levels; k++) begin : g_out
      logic signed [10:0] rounded;

      always_ff @(posedge clk_i) begin
        if (enable_i) begin
          step_q[p][k] <= llr_shift_step(level_q[Levels-1][p][k], llr_shift_q);
        end
      end

      assign rounded = (11'(step_q[p][k]) + 11'sd1) >>> 1;

      always_ff @(posedge clk_i) begin
        if (enable_i) begin
          if (erase_i || (k >= int'(order))) begin
            llr_o[2*k+p] <= '0;
          end else if (rounded > 11'sd127) begin
            llr_o[2*k+p] <= 8'sd127;
          end else if (rounded < -11'sd127) begin
            llr_o[2*k+p] <= -8'sd127;
          end else begin
            llr_o[2*k+p] <= rounded[LlrWidth-1:0];
          end
        end
      end
    end
  end

  // Mantissas are taken a stage ahead of their multipliers, one copy for
  // each part to halve the load on the multiplier inputs
  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      for (int p = 0; p < Parts; p++) begin
        scale_mant_q[p] <= scale_mant_i;
        llr_mant_q[p]   <= llr_mant_i;
      end
    end
  end

  // The LLR shift arrives a stage ahead of its shifters and is held here,
  // so that the bank select and the shifters fall in different stages
  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      llr_shift_q <= llr_shift_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      mant_q[0] <= llr_mant_q[0];
      for (int k = 1; k < Levels; k++) begin
        mant_q[k] <= mant_q[k-1];
      end
      last_mant_q <= mant_q[Levels-1];
    end
  end

  // Bank constants are checked only under a valid RE, because a bank that was
  // never committed holds whatever it powered up with
  `MTN_ASSERT(llr_scale_mant_width, stage_valid_i[1] |-> !scale_mant_i[MantWidth-1])

endmodule
