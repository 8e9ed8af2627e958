// =============================================================================
// mtn_recip.sv
// Seeded reciprocal with one Newton step
// =============================================================================

`include "mtn_assert.svh"

module mtn_recip
  import mtn_pkg::*;
  import mtn_lut_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 valid_i,
    input  logic [MantWidth-1:0] x_i,
    output logic [MantWidth-1:0] y_o
);

  localparam int unsigned IndexWidth = $clog2(RecipEntries);
  localparam int unsigned ProductWidth = 2 * MantWidth;
  localparam int unsigned Half = MantWidth / 2;
  localparam int unsigned PartWidth = MantWidth + Half;
  localparam int unsigned Frac = 17;

  logic [   MantWidth-1:0] x_q;
  logic [   MantWidth-1:0] seed_q;
  logic [  IndexWidth-1:0] index;
  logic [   PartWidth-1:0] xy_high_q;
  logic [   PartWidth-1:0] xy_low_q;
  logic [   MantWidth-1:0] seed_2_q;
  logic [ProductWidth-1:0] xy_rounded;
  logic [     MantWidth:0] t_rounded;
  logic [     MantWidth:0] t_q;
  logic [   MantWidth-1:0] seed_3_q;
  logic [   MantWidth-1:0] step_q;
  logic [   MantWidth-1:0] seed_4_q;
  logic [   PartWidth-1:0] refined_high_q;
  logic [   PartWidth-1:0] refined_low_q;
  logic [ProductWidth-1:0] refined_rounded;

  // Seed
  assign index = x_i[MantWidth-2-:IndexWidth];

  always_ff @(posedge clk_i) begin
    x_q    <= x_i;
    seed_q <= RecipSeed[index];
  end

  // x * y0 in two partial products
  always_ff @(posedge clk_i) begin
    xy_high_q <= x_q * seed_q[MantWidth-1:Half];
    xy_low_q  <= x_q * seed_q[Half-1:0];
    seed_2_q  <= seed_q;
  end

  assign xy_rounded = ((ProductWidth'(xy_high_q) << Half) + ProductWidth'(xy_low_q)
                       + (ProductWidth'(1) << (Frac - 1))) >> Frac;
  assign t_rounded = xy_rounded[MantWidth:0];

  always_ff @(posedge clk_i) begin
    t_q      <= t_rounded;
    seed_3_q <= seed_2_q;
  end

  // 2 - x * y0
  always_ff @(posedge clk_i) begin
    step_q   <= MantWidth'((MantWidth + 1)'(1 << (Frac + 1)) - t_q);
    seed_4_q <= seed_3_q;
  end

  // y0 * (2 - x * y0) in two partial products
  always_ff @(posedge clk_i) begin
    refined_high_q <= seed_4_q * step_q[MantWidth-1:Half];
    refined_low_q  <= seed_4_q * step_q[Half-1:0];
  end

  assign refined_rounded = ((ProductWidth'(refined_high_q) << Half) + ProductWidth'(refined_low_q)
                            + (ProductWidth'(1) << (Frac - 1))) >> Frac;

  always_ff @(posedge clk_i) begin
    y_o <= refined_rounded[MantWidth-1:0];
  end

`ifndef SYNTHESIS
  // The seed is good to 2^-8, so x * y0 stays near 1 for a normalized x
  logic [1:0] valid_q;
  logic       normalized_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    normalized_q <= x_q[MantWidth-1];
  end

  `MTN_ASSERT(
      recip_step_range,
      valid_q[1] && normalized_q |-> (t_rounded > (MantWidth + 1)'((1 << Frac) - (1 << 10))) && (t_rounded < (MantWidth + 1)'((1 << Frac) + (1 << 10))))
`endif

endmodule
