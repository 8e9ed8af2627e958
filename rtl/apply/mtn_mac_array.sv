// =============================================================================
// mtn_mac_array.sv
// Complex multipliers and adder trees
// =============================================================================

`include "mtn_assert.svh"

module mtn_mac_array
  import mtn_pkg::*;
  import mtn_apply_pkg::*;
#(
    parameter  int unsigned MaxN      = MaxAntennas,
    parameter  int unsigned MaxM      = MaxLayers,
    parameter  int unsigned LaneCount = Lanes,
    parameter  int unsigned MaxMode   = 2,
    localparam int unsigned MacCount  = MaxM * LaneCount,
    localparam int unsigned Taps      = MaxMode + 1
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 clear_i,
    input logic [ModeWidth-1:0] mode_i,

    // Slice in the issue register
    input slice_meta_t meta_i,
    input cplx16_t     samples_i[MaxN],

    // Coefficients, registered one stage after the slice
    input cplx16_t coef_i[MacCount],

    // Slice sums at the tap level of the mode
    output slice_meta_t meta_o,
    output cplx40_t     tap_o [Taps][MaxM]
);

  localparam int unsigned LaneLog = $clog2(LaneCount);
  localparam int unsigned Levels = $clog2(MaxN);

  // Operands, products, one stage per tree level, then the tap
  localparam int unsigned ProductStage = 2;
  localparam int unsigned Stages = ProductStage + Levels + 1;
  localparam int unsigned LowWidth = ProductWidth / 2;

  slice_meta_t                    meta_q     [1:Stages];
  cplx16_t                        sample_q   [MacCount];
  logic signed [ProductWidth-1:0] real_real_q[MacCount];
  logic signed [ProductWidth-1:0] imag_imag_q[MacCount];
  logic signed [ProductWidth-1:0] real_imag_q[MacCount];
  logic signed [ProductWidth-1:0] imag_real_q[MacCount];
  term_t                          term_low   [MacCount];
  term_t                          term_high  [MacCount];

  // ===========================================================================
  // Slice metadata
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 1; stage <= Stages; stage++) begin
        meta_q[stage] <= '0;
      end
    end else if (clear_i) begin
      for (int unsigned stage = 1; stage <= Stages; stage++) begin
        meta_q[stage] <= '0;
      end
    end else begin
      meta_q[1] <= meta_i;
      for (int unsigned stage = 2; stage <= Stages; stage++) begin
        meta_q[stage] <= meta_q[stage-1];
      end
    end
  end

  always_comb begin
    meta_o = '0;
    for (int unsigned mode = 0; mode <= MaxMode; mode++) begin
      if (mode_i == ModeWidth'(mode)) begin
        meta_o = meta_q[ProductStage+LaneLog+mode+1];
      end
    end
  end

  // ===========================================================================
  // Sample operands
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    for (int unsigned mac = 0; mac < MacCount; mac++) begin
      sample_q[mac] <= samples_i[mac&(LaneCount-1)];
      for (int unsigned mode = 1; mode <= MaxMode; mode++) begin
        if (mode_i == ModeWidth'(mode)) begin
          sample_q[mac] <= samples_i[mac&((LaneCount<<mode)-1)];
        end
      end
    end
  end

  // ===========================================================================
  // Products
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    for (int unsigned mac = 0; mac < MacCount; mac++) begin
      real_real_q[mac] <= coef_i[mac].i * sample_q[mac].i;
      imag_imag_q[mac] <= coef_i[mac].q * sample_q[mac].q;
      real_imag_q[mac] <= coef_i[mac].i * sample_q[mac].q;
      imag_real_q[mac] <= coef_i[mac].q * sample_q[mac].i;
    end
  end

  // ===========================================================================
  // Complex terms
  // ===========================================================================

  // Each term is split as high * 2^LowWidth + low, so that no adder up to the
  // taps carries across a whole product. The terms are not registered but
  // summed in pairs by the first tree level, because the output credits of the
  // filter application cover no further stage at one slice per RE.
  always_comb begin
    for (int unsigned mac = 0; mac < MacCount; mac++) begin
      term_low[mac].i  = TermWidth'({1'b0, real_real_q[mac][LowWidth-1:0]}) +
                         TermWidth'({1'b0, ~imag_imag_q[mac][LowWidth-1:0]}) + TermWidth'(1);
      term_low[mac].q  = TermWidth'({1'b0, real_imag_q[mac][LowWidth-1:0]}) +
                         TermWidth'({1'b0, imag_real_q[mac][LowWidth-1:0]});
      term_high[mac].i = TermWidth'(signed'(real_real_q[mac][ProductWidth-1:LowWidth])) +
                         TermWidth'(signed'(~imag_imag_q[mac][ProductWidth-1:LowWidth]));
      term_high[mac].q = TermWidth'(signed'(real_imag_q[mac][ProductWidth-1:LowWidth])) +
                         TermWidth'(signed'(imag_real_q[mac][ProductWidth-1:LowWidth]));
    end
  end

  // ===========================================================================
  // Adder trees
  // ===========================================================================

  mtn_adder_tree #(
      .Inputs  (MacCount),
      .Levels  (Levels),
      .TapFirst(LaneLog),
      .Taps    (Taps),
      .TapRows (MaxM),
      .LowWidth(LowWidth)
  ) u_adder_tree (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (meta_q[ProductStage].valid),
      .term_low_i (term_low),
      .term_high_i(term_high),
      .tap_o      (tap_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MTN_ASSERT(mode_in_range, meta_i.valid |-> 32'(mode_i) <= MaxMode)
  `MTN_ASSERT(sample_known, meta_q[1].valid |-> !$isunknown(sample_q[0]))
  `MTN_ASSERT(meta_known, !$isunknown(meta_o.valid))

endmodule
