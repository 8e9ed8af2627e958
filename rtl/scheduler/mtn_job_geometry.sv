// =============================================================================
// mtn_job_geometry.sv
// Group count, last group size and record length
// =============================================================================

`include "mtn_assert.svh"

module mtn_job_geometry
  import mtn_pkg::*;
  import mtn_sched_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              start_i,
    input  logic        [SubcarrierWidth-1:0] subcarrier_count_i,
    input  antennas_e                         antennas_i,
    input  logic        [LayerCountWidth-1:0] layers_i,
    input  logic        [ GroupSizeWidth-1:0] group_size_i,
    input  modulation_e [      MaxLayers-1:0] modulation_i,
    output logic                              done_o,
    output logic        [AntennaIndexWidth:0] antenna_count_o,
    output logic        [       SeqWidth-1:0] group_count_o,
    output logic        [ GroupSizeWidth-1:0] last_group_size_o,
    output logic        [    RecordWidth-1:0] record_bytes_o
);

  // One quotient bit per step, one layer per step
  localparam int unsigned Steps = MaxLayers;
  localparam int unsigned StepWidth = $clog2(Steps);
  localparam int unsigned DivSteps = SubcarrierWidth;

  logic                       busy_q;
  logic                       done_q;
  logic [      StepWidth-1:0] step_q;
  logic [SubcarrierWidth-1:0] dividend_q;
  logic [SubcarrierWidth-1:0] quotient_q;
  logic [ GroupSizeWidth-1:0] remainder_q;
  logic [    RecordWidth-1:0] record_q;
  logic [   GroupSizeWidth:0] partial;
  logic                       subtract;
  logic [                3:0] layer_bits;

  // Restoring division of K - 1 by S
  assign partial    = {remainder_q, dividend_q[SubcarrierWidth-1]};
  assign subtract   = partial >= {1'b0, group_size_i};
  assign layer_bits = ({1'b0, step_q} < layers_i) ? bits_per_symbol(modulation_i[step_q]) : 4'd0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      done_q      <= 1'b0;
      step_q      <= '0;
      dividend_q  <= '0;
      quotient_q  <= '0;
      remainder_q <= '0;
      record_q    <= '0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        busy_q      <= 1'b1;
        step_q      <= '0;
        dividend_q  <= subcarrier_count_i - 1'b1;
        quotient_q  <= '0;
        remainder_q <= '0;
        record_q    <= '0;
      end else if (busy_q) begin
        if (32'(step_q) < DivSteps) begin
          dividend_q <= dividend_q << 1;
          quotient_q <= {quotient_q[SubcarrierWidth-2:0], subtract};
          remainder_q <= subtract ? GroupSizeWidth'(partial - {1'b0, group_size_i}) :
                                    GroupSizeWidth'(partial);
        end
        record_q <= record_q + RecordWidth'(layer_bits);
        step_q   <= step_q + 1'b1;
        if (step_q == StepWidth'(Steps - 1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  assign antenna_count_o   = antennas_to_count(antennas_i);
  assign done_o            = done_q;
  assign group_count_o     = SeqWidth'(quotient_q) + 1'b1;
  assign last_group_size_o = remainder_q + 1'b1;
  assign record_bytes_o    = record_q;

  `MTN_ASSERT(geometry_no_restart, start_i |-> !busy_q)
  `MTN_ASSERT(geometry_count_nonzero, start_i |-> (subcarrier_count_i != '0))
  `MTN_ASSERT(geometry_size_legal, busy_q |-> (group_size_i >= GroupSizeWidth'(MinGroupSize)))
  `MTN_ASSERT(geometry_template_stable, busy_q |-> $stable({antennas_i, layers_i, group_size_i,
                                                            modulation_i}))
  `MTN_ASSERT(geometry_count_stable, busy_q |-> $stable(subcarrier_count_i))
  `MTN_ASSERT(geometry_remainder_below_size, busy_q |-> (remainder_q < group_size_i))

endmodule
