// =============================================================================
// mtn_soft_coord.sv
// Mean and variance of one coordinate
// =============================================================================

`include "mtn_assert.svh"

module mtn_soft_coord
  import mtn_pkg::*;
  import mtn_round_pkg::*;
  import mtn_soft_pkg::*;
  import mtn_soft_lut_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    valid_i,
    input  logic        [          2:0]             bits_i,
    input  logic signed [   Levels-1:0][TWidth-1:0] t_i,
    output logic        [ VarWidth-1:0]             var_o,
    output logic signed [XbarWidth-1:0]             xbar_o
);

  localparam int unsigned StepStages = 3;
  localparam int unsigned UrWidth = 18;
  localparam int unsigned ShiftedWidth = 35;

  // ===========================================================================
  // Innermost bit
  // ===========================================================================

  logic        [            2:0]             bits_q;
  logic                                      valid_q;
  logic signed [  MeanWidth-1:0]             mean_q;
  logic signed [MomentWidth-1:0]             moment_q;
  logic signed [     Levels-2:0][TWidth-1:0] t_q;

  always_ff @(posedge clk_i) begin
    bits_q   <= bits_i;
    mean_q   <= MeanWidth'($signed(t_i[2'(bits_i-1'b1)]));
    moment_q <= MomentWidth'(1) <<< TFrac;
    t_q      <= t_i[Levels-2:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  // ===========================================================================
  // Levels 2, 1 and 0, each with its operands delayed to meet it
  // ===========================================================================

  logic signed [  MeanWidth-1:0]             mean_level  [Levels];
  logic signed [MomentWidth-1:0]             moment_level[Levels];
  logic        [            2:0]             bits_line   [Levels];
  logic                                      valid_line  [Levels];
  logic signed [     Levels-2:0][TWidth-1:0] t_line      [Levels];

  assign mean_level[Levels-1]   = mean_q;
  assign moment_level[Levels-1] = moment_q;
  assign bits_line[Levels-1]    = bits_q;
  assign valid_line[Levels-1]   = valid_q;
  assign t_line[Levels-1]       = t_q;

  for (genvar level = Levels - 2; level >= 0; level--) begin : g_level
    logic        [StepStages-1:0][       2:0]             bits_d;
    logic        [StepStages-1:0]                         valid_d;
    logic signed [StepStages-1:0][Levels-2:0][TWidth-1:0] t_d;

    mtn_soft_step #(
        .Level(level)
    ) u_step (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (valid_line[level+1]),
        .bits_i  (bits_line[level+1]),
        .t_i     (t_line[level+1][level]),
        .mean_i  (mean_level[level+1]),
        .moment_i(moment_level[level+1]),
        .mean_o  (mean_level[level]),
        .moment_o(moment_level[level])
    );

    always_ff @(posedge clk_i) begin
      bits_d <= {bits_d[StepStages-2:0], bits_line[level+1]};
      t_d    <= {t_d[StepStages-2:0], t_line[level+1]};
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_d <= '0;
      end else begin
        valid_d <= {valid_d[StepStages-2:0], valid_line[level+1]};
      end
    end

    assign bits_line[level]  = bits_d[StepStages-1];
    assign valid_line[level] = valid_d[StepStages-1];
    assign t_line[level]     = t_d[StepStages-1];
  end

  // ===========================================================================
  // Rounded mean and shifted second moment
  // ===========================================================================

  // Three copies of ur, the square's two operands and the grid mean's, to
  // cut the load on each
  logic signed [     UrWidth-1:0] ur_q;
  logic signed [     UrWidth-1:0] ur_square_q;
  logic signed [     UrWidth-1:0] ur_grid_q;
  logic signed [ShiftedWidth-1:0] shifted_q;
  logic        [             1:0] index_q;
  logic                           valid_v_q;
  // The rounded mean fits 18 bits by range
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [   MeanWidth-1:0] ur;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    case (bits_line[0])
      3'd2:    ur = (mean_level[0] + MeanWidth'(1)) >>> 1;
      3'd3:    ur = (mean_level[0] + MeanWidth'(2)) >>> 2;
      3'd4:    ur = (mean_level[0] + MeanWidth'(4)) >>> 3;
      default: ur = mean_level[0];
    endcase
  end

  always_ff @(posedge clk_i) begin
    ur_q        <= UrWidth'(ur);
    ur_square_q <= UrWidth'(ur);
    ur_grid_q   <= UrWidth'(ur);
    shifted_q   <= ShiftedWidth'(moment_level[0]) <<< (5'd18 - {bits_line[0], 1'b0});
    index_q     <= 2'(bits_line[0] - 1'b1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_v_q <= 1'b0;
    end else begin
      valid_v_q <= valid_line[0];
    end
  end

  // ===========================================================================
  // Square and grid mean, each in two parts
  // ===========================================================================

  logic signed [   PartWidth-1:0] square_high_q;
  logic signed [   PartWidth-1:0] square_low_q;
  logic signed [   PartWidth-1:0] grid_high_q;
  logic signed [   PartWidth-1:0] grid_low_q;
  logic signed [ShiftedWidth-1:0] shifted_2_q;
  logic        [     UrWidth-1:0] scale;

  assign scale = MeanScale[index_q];

  always_ff @(posedge clk_i) begin
    square_high_q <= ur_q * $signed(ur_square_q[UrWidth-1:SplitBit]);
    square_low_q  <= ur_q * $signed({1'b0, ur_square_q[SplitBit-1:0]});
    grid_high_q   <= ur_grid_q * $signed({1'b0, scale[UrWidth-1:SplitBit]});
    grid_low_q    <= ur_grid_q * $signed({1'b0, scale[SplitBit-1:0]});
    shifted_2_q   <= shifted_q;
  end

  // ===========================================================================
  // Variance and soft coordinate
  // ===========================================================================

  logic        [SelectWidth-1:0] difference;
  logic        [SelectWidth-1:0] grid_sum;
  // The rounded mean is clamped to 12 bits, and its upper bits are sign copies
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [SelectWidth-1:0] grid_rounded;
  /* verilator lint_on UNUSEDSIGNAL */

  // pm 2^(18 - 2q) - ur^2, with the two parts of the square negated
  assign difference = select_add4(
      SelectWidth'(shifted_2_q),
      ~(SelectWidth'(square_high_q) << SplitBit),
      ~SelectWidth'(square_low_q),
      '0,
      2'b11
  );
  assign grid_sum = select_add4(
      SelectWidth'(grid_high_q) << SplitBit,
      SelectWidth'(grid_low_q),
      SelectWidth'(1) << 22,
      '0,
      2'b00
  );
  assign grid_rounded = $signed(grid_sum) >>> 23;

  always_ff @(posedge clk_i) begin
    var_o <= difference[SelectWidth-1] ? '0 : VarWidth'(difference);
    if (grid_rounded > SelectWidth'(XbarMax)) begin
      xbar_o <= XbarWidth'(XbarMax);
    end else if (grid_rounded < -SelectWidth'(XbarMax)) begin
      xbar_o <= -XbarWidth'(XbarMax);
    end else begin
      xbar_o <= XbarWidth'(grid_rounded);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MTN_ASSERT(coord_bits_range, valid_i |-> (bits_i >= 3'd1) && (bits_i <= 3'd4))
  `MTN_ASSERT(coord_mean_range, valid_v_q |-> (ur_q != -(UrWidth'(1) <<< (UrWidth - 1))))
  `MTN_ASSERT(
      coord_moment_range,
      valid_line[0] |-> (moment_level[0] > 0) && (moment_level[0] < (MomentWidth'(1) <<< 24)))

endmodule
