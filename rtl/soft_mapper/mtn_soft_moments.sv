// =============================================================================
// mtn_soft_moments.sv
// Layer gather and the 16 layer lanes
// =============================================================================

`include "mtn_assert.svh"

module mtn_soft_moments
  import mtn_pkg::*;
  import mtn_soft_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             clear_i,
    // Only some fields of the job are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  soft_job_t                                        job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                             record_valid_i,
    input  logic signed  [RecordMaxBytes-1:0][   TWidth-1:0] record_i,
    input  soft_tag_t                                        record_tag_i,
    output logic                                             valid_o,
    output soft_symbol_t                                     xbar_o,
    output logic         [     MaxLayers-1:0][UnitWidth-1:0] unit_o,
    output soft_tag_t                                        tag_o
);

  localparam int unsigned LayerStages = 16;
  localparam int unsigned Latency = LayerStages + 1;

  // ===========================================================================
  // Gather: the bytes of layer m start at record byte f_m, between 2m and 8m
  // ===========================================================================

  logic signed [MaxLayers-1:0][LayerBytes-1:0][TWidth-1:0] gather_q;
  logic        [MaxLayers-1:0]                             active_q;
  logic                                                    gather_valid_q;

  always_ff @(posedge clk_i) begin
    for (int m = 0; m < MaxLayers; m++) begin
      logic [FirstByteWidth-1:0] offset;
      logic                      layer_on;
      offset   = (job_i.first_byte[m] >> 1) - FirstByteWidth'(m);
      layer_on = (LayerCountWidth'(m) < job_i.layers);
      active_q[m] <= layer_on;
      for (int b = 0; b < LayerBytes; b++) begin
        gather_q[m][b] <= '0;
        for (int r = 0; r <= 3 * m; r++) begin
          if (layer_on && (offset == FirstByteWidth'(r)) && (b < 2 * int'(job_i.bits[m]))) begin
            gather_q[m][b] <= record_i[2*m+2*r+b];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_valid_q <= 1'b0;
    end else if (clear_i) begin
      gather_valid_q <= 1'b0;
    end else begin
      gather_valid_q <= record_valid_i;
    end
  end

  // ===========================================================================
  // Layers
  // ===========================================================================

  for (genvar m = 0; m < MaxLayers; m++) begin : g_layer
    mtn_soft_layer u_layer (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (gather_valid_q),
        .active_i(active_q[m]),
        .bits_i  (job_i.bits[m]),
        .t_i     (gather_q[m]),
        .xbar_o  (xbar_o[m]),
        .unit_o  (unit_o[m])
    );
  end

  // ===========================================================================
  // Valid and tag
  // ===========================================================================

  logic      [Latency-1:0] valid_d;
  soft_tag_t [Latency-1:0] tag_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_d <= '0;
    end else if (clear_i) begin
      valid_d <= '0;
    end else begin
      valid_d <= {valid_d[Latency-2:0], record_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_d <= {tag_d[Latency-2:0], record_tag_i};
  end

  assign valid_o = valid_d[Latency-1];
  assign tag_o   = tag_d[Latency-1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MTN_ASSERT(
      moments_layers,
      record_valid_i |-> (job_i.layers != '0) && (job_i.layers <= LayerCountWidth'(MaxLayers)))
  `MTN_ASSERT(moments_outputs_known, valid_o |-> !$isunknown({xbar_o, unit_o, tag_o}))

endmodule
