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
  localparam int unsigned StepWidth = 3;
  localparam int unsigned HalfMant = LlrMantWidth / 2;

  typedef logic signed [UWidth-1:0] distance_t;
  typedef logic signed [WeightWidth-1:0] weight_t;
  typedef logic signed [ProdWidth-1:0] prod_t;

  logic signed [            19:0] shifted_q     [Parts];
  logic signed [     ZsWidth-1:0] zs_q          [Parts];
  logic signed [    MulWidth-1:0] scaled_high_q [Parts];
  logic signed [    MulWidth-1:0] scaled_low_q  [Parts];
  distance_t                      u_q           [Parts];
  distance_t                      distance      [Parts] [Levels];
  weight_t                        weight        [Parts] [Levels];
  prod_t                          partial_high_q[Parts] [Levels];
  prod_t                          partial_low_q [Parts] [Levels];
  prod_t                          product_q     [Parts] [Levels];
  logic signed [  ShiftWidth-1:0] llr_shift_q;
  logic signed [             9:0] step_q        [Parts] [Levels];
  logic        [             2:0] order;

  // Synthesis would join the equal copies, so they are kept
  (* keep *)logic        [LlrMantWidth-1:0] llr_mant_q    [Parts] [Levels];
  (* keep *)logic        [   MantWidth-1:0] scale_mant_q  [Parts];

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

    // Nested distances to the bit boundaries, one level per stage
    assign distance[p][0] = u_q[p];

    for (genvar k = 1; k < Levels; k++) begin : g_level
      distance_t previous;
      distance_t offset;
      distance_t distance_q;

      assign previous = distance[p][k-1];
      assign offset   = distance_t'(1) <<< (5'(order) - 5'(k) + 5'(UFrac));

      always_ff @(posedge clk_i) begin
        if (enable_i) begin
          distance_q <= previous[UWidth-1] ? offset + previous : offset - previous;
        end
      end

      assign distance[p][k] = distance_q;
    end

    // Points to the boundary and the max-log weight of each level
    // A negative distance takes its one's complement for the point count,
    // which is one short only where |L| is a multiple of 2^13. The weight is
    // continuous there, so the result does not change.
    for (genvar k = 0; k < Levels - 1; k++) begin : g_weight
      logic      [          3:0] coarse;
      logic      [StepWidth-1:0] limit;
      logic      [StepWidth-1:0] steps;
      distance_t                 shift_back;
      logic      [  StepWidth:0] count_q;
      distance_t                 near_q;
      weight_t                   weight_q;

      assign coarse     = distance[p][k][UWidth-2-:4] ^ {4{distance[p][k][UWidth-1]}};
      assign limit      = (int'(order) > k + 1) ? StepWidth'((1 << (int'(order) - k - 1)) - 1) : '0;
      assign steps      = (coarse > 4'(limit)) ? limit : coarse[StepWidth-1:0];
      assign shift_back = distance_t'(steps) <<< UFrac;

      always_ff @(posedge clk_i) begin
        if (enable_i) begin
          count_q <= (StepWidth + 1)'(steps) + 1'b1;
          near_q  <= distance[p][k][UWidth-1] ? distance[p][k] + shift_back
                                              : distance[p][k] - shift_back;
        end
      end

      always_ff @(posedge clk_i) begin
        if (enable_i) begin
          weight_q <= near_q * $signed({1'b0, count_q});
        end
      end

      // Aligned with the last weight
      weight_t aligned[Levels-1-k];

      assign aligned[0] = weight_q;

      for (genvar d = 1; d < Levels - 1 - k; d++) begin : g_hold
        weight_t hold_q;

        always_ff @(posedge clk_i) begin
          if (enable_i) begin
            hold_q <= aligned[d-1];
          end
        end

        assign aligned[d] = hold_q;
      end

      assign weight[p][k] = aligned[Levels-2-k];
    end

    // The last level of an axis counts one point, so its weight is its
    // distance, held one stage to meet the others
    weight_t last_q;

    always_ff @(posedge clk_i) begin
      if (enable_i) begin
        last_q <= weight_t'(distance[p][Levels-1]);
      end
    end

    assign weight[p][Levels-1] = last_q;

    for (genvar k = 0; k < Levels; k++) begin : g_out
      logic signed [10:0] rounded;

      // Weight times the LLR mantissa in two partial products
      always_ff @(posedge clk_i) begin
        if (enable_i) begin
          partial_high_q[p][k] <= weight[p][k] * $signed(
              {1'b0, llr_mant_q[p][k][LlrMantWidth-1:HalfMant]}
          );
          partial_low_q[p][k] <= weight[p][k] * $signed({1'b0, llr_mant_q[p][k][HalfMant-1:0]});
        end
      end

      always_ff @(posedge clk_i) begin
        if (enable_i) begin
          product_q[p][k] <= (partial_high_q[p][k] <<< HalfMant) + partial_low_q[p][k];
        end
      end

      // Rounding shift and saturation
      always_ff @(posedge clk_i) begin
        if (enable_i) begin
          step_q[p][k] <= llr_shift_step(product_q[p][k], llr_shift_q);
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
  // each multiplier pair to keep the load on the multiplier inputs low
  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      for (int p = 0; p < Parts; p++) begin
        scale_mant_q[p] <= scale_mant_i;
        for (int k = 0; k < Levels; k++) begin
          llr_mant_q[p][k] <= llr_mant_i;
        end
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

  // Bank constants are checked only under a valid RE, because a bank that was
  // never committed holds whatever it powered up with
  `MTN_ASSERT(llr_scale_mant_width, stage_valid_i[1] |-> !scale_mant_i[MantWidth-1])

endmodule
