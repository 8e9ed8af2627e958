// =============================================================================
// mtn_soft_layer.sv
// Soft symbol and unit variance of one layer
// =============================================================================

`include "mtn_assert.svh"

module mtn_soft_layer
  import mtn_pkg::*;
  import mtn_round_pkg::*;
  import mtn_soft_pkg::*;
  import mtn_soft_lut_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     valid_i,
    input  logic                                     active_i,
    input  logic        [           2:0]             bits_i,
    input  logic signed [LayerBytes-1:0][TWidth-1:0] t_i,
    output cplx12_t                                  xbar_o,
    output logic        [ UnitWidth-1:0]             unit_o
);

  localparam int unsigned CoordStages = 13;
  localparam int unsigned ReducedWidth = 18;

  // ===========================================================================
  // Coordinates
  // ===========================================================================

  logic signed [   Levels-1:0][TWidth-1:0] t_re;
  logic signed [   Levels-1:0][TWidth-1:0] t_im;
  logic        [ VarWidth-1:0]             var_re;
  logic        [ VarWidth-1:0]             var_im;
  logic signed [XbarWidth-1:0]             xbar_re;
  logic signed [XbarWidth-1:0]             xbar_im;

  always_comb begin
    for (int level = 0; level < Levels; level++) begin
      t_re[level] = t_i[2*level];
      t_im[level] = t_i[2*level+1];
    end
  end

  mtn_soft_coord u_coord_re (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .bits_i (bits_i),
      .t_i    (t_re),
      .var_o  (var_re),
      .xbar_o (xbar_re)
  );

  mtn_soft_coord u_coord_im (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .bits_i (bits_i),
      .t_i    (t_im),
      .var_o  (var_im),
      .xbar_o (xbar_im)
  );

  // The layer's modulation and activity meet the coordinate results
  logic [CoordStages-1:0][2:0] bits_d;
  logic [CoordStages-1:0]      active_d;

  always_ff @(posedge clk_i) begin
    bits_d   <= {bits_d[CoordStages-2:0], bits_i};
    active_d <= {active_d[CoordStages-2:0], active_i};
  end

  // ===========================================================================
  // Sum of the two coordinates, rounded to 18 bits
  // ===========================================================================

  logic    [ SelectWidth-1:0] sum;
  logic    [ReducedWidth-1:0] reduced_q;
  logic    [             1:0] index_q;
  logic                       active_1_q;
  cplx12_t                    xbar_1_q;

  assign sum = select_add4(
      SelectWidth'(var_re), SelectWidth'(var_im), SelectWidth'(1) << 16, '0, 2'b00
  );

  always_ff @(posedge clk_i) begin
    reduced_q  <= ReducedWidth'(sum >> 17);
    index_q    <= 2'(bits_d[CoordStages-1] - 1'b1);
    active_1_q <= active_d[CoordStages-1];
    xbar_1_q   <= '{q: xbar_im, i: xbar_re};
  end

  // ===========================================================================
  // Unit-energy scale
  // ===========================================================================

  localparam int unsigned ScalePartWidth = ReducedWidth + SplitBit;

  logic    [ScalePartWidth-1:0] scaled_high_q;
  logic    [ScalePartWidth-1:0] scaled_low_q;
  logic    [               1:0] index_2_q;
  logic                         active_2_q;
  cplx12_t                      xbar_2_q;
  logic    [    ConstWidth-1:0] energy_scale;

  assign energy_scale = EnergyScale[index_q];

  always_ff @(posedge clk_i) begin
    scaled_high_q <= reduced_q * energy_scale[ConstWidth-1:SplitBit];
    scaled_low_q  <= reduced_q * energy_scale[SplitBit-1:0];
    index_2_q     <= index_q;
    active_2_q    <= active_1_q;
    xbar_2_q      <= xbar_1_q;
  end

  logic        [SelectWidth-1:0] scaled;
  // The unit variance lies below 2^18 by range
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [SelectWidth-1:0] unit_rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  int unsigned                   unit_shift;

  assign unit_shift = EnergyShift[index_2_q];
  assign scaled = select_add4(
      SelectWidth'(scaled_high_q) << SplitBit,
      SelectWidth'(scaled_low_q),
      SelectWidth'(1) << (unit_shift - 1),
      '0,
      2'b00
  );
  assign unit_rounded = scaled >> unit_shift;

  always_ff @(posedge clk_i) begin
    unit_o <= active_2_q ? UnitWidth'(unit_rounded) : '0;
    xbar_o <= active_2_q ? xbar_2_q : '0;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [CoordStages+1:0] valid_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_d <= '0;
    end else begin
      valid_d <= {valid_d[CoordStages:0], valid_i};
    end
  end

  `MTN_ASSERT(layer_reduced_range, valid_d[CoordStages-1] |-> (sum < (SelectWidth'(1) << 35)))
  `MTN_ASSERT(layer_unit_range, valid_d[CoordStages+1] |-> (unit_rounded < SelectWidth'(173479)))

endmodule
