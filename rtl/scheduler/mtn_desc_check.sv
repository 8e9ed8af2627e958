// =============================================================================
// mtn_desc_check.sv
// Descriptor and template checks before a job starts
// =============================================================================

`include "mtn_assert.svh"

module mtn_desc_check
  import mtn_pkg::*;
  import mtn_sched_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                load_i,
    input  descriptor_t                         desc_i,
    input  direction_e                          direction_i,
    input  antennas_e                           antennas_i,
    input  logic          [LayerCountWidth-1:0] layers_i,
    input  logic          [ GroupSizeWidth-1:0] group_size_i,
    input  inverse_mode_e                       inverse_mode_i,
    input  logic                                irc_enable_i,
    input  logic          [SpanLengthWidth-1:0] span_length_i,
    output job_status_e                         status_o
);

  logic                       range_ok;
  logic                       symbols_ok;
  logic                       align_ok;
  logic                       template_ok;
  logic                       irc_ok;
  logic [  SubcarrierWidth:0] subcarrier_end;
  logic [AntennaIndexWidth:0] antenna_count;

  // Subcarrier range
  assign subcarrier_end = {1'b0, desc_i.first_subcarrier} + {1'b0, desc_i.subcarrier_count};
  assign range_ok       = (desc_i.subcarrier_count != '0) &&
                          (subcarrier_end <= (SubcarrierWidth + 1)'(MaxSubcarriers));

  // Symbols
  assign symbols_ok = (desc_i.symbol_count != '0) &&
                      (desc_i.symbol_count <= SymbolWidth'(MaxSymbols));

  // Bases and strides
  assign align_ok = (desc_i.sample_base[AlignBits-1:0] | desc_i.sample_stride[AlignBits-1:0] |
                     desc_i.estimate_base[AlignBits-1:0] | desc_i.group_stride[AlignBits-1:0] |
                     desc_i.output_base[AlignBits-1:0] | desc_i.output_stride[AlignBits-1:0] |
                     desc_i.report_base[AlignBits-1:0]) == '0;

  // Template
  assign antenna_count = antennas_to_count(antennas_i);

  assign template_ok = (antennas_i != ANT_RESERVED) &&
                       (layers_i != '0) &&
                       (layers_i <= LayerCountWidth'(MaxLayers)) &&
                       ((AntennaIndexWidth + 1)'(layers_i) <= antenna_count) &&
                       (group_size_i >= GroupSizeWidth'(MinGroupSize)) &&
                       (group_size_i <= GroupSizeWidth'(MaxGroupSize)) &&
                       (inverse_mode_i inside {INV_MATCHED, INV_NEUMANN,
                                                    INV_CHOLESKY, INV_AUTO});

  // Interference-rejection combining, checked only when enabled
  assign irc_ok = !irc_enable_i ||
                  ((direction_i == DIR_UPLINK) &&
                   (span_length_i != '0) &&
                   (span_length_i <= SpanLengthWidth'(MaxSpanGroups)) &&
                   ((desc_i.covariance_base[AlignBits-1:0] |
                     desc_i.span_stride[AlignBits-1:0]) == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_o <= JOB_OK;
    end else if (load_i) begin
      if (!(range_ok && symbols_ok && align_ok && template_ok && irc_ok)) begin
        status_o <= JOB_DESC_ERROR;
      end else begin
        status_o <= JOB_OK;
      end
    end
  end

  `MTN_ASSERT(check_status_range, status_o inside {JOB_OK, JOB_DESC_ERROR})

endmodule
