// =============================================================================
// mtn_soft_lookup.sv
// Codes to t, assembled into whole records
// =============================================================================

`include "mtn_assert.svh"

module mtn_soft_lookup
  import mtn_pkg::*;
  import mtn_soft_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            clear_i,
    input  logic        [     CodeCount-1:0][TMagWidth-1:0] table_i,
    input  logic                                            slice_valid_i,
    input  logic        [     BeatBytes-1:0][          7:0] slice_i,
    input  logic                                            slice_half_i,
    input  logic                                            slice_end_i,
    input  soft_tag_t                                       slice_tag_i,
    output logic                                            record_valid_o,
    output logic signed [RecordMaxBytes-1:0][   TWidth-1:0] record_o,
    output soft_tag_t                                       record_tag_o
);

  // ===========================================================================
  // Lanes
  // ===========================================================================

  logic signed [BeatBytes-1:0][TWidth-1:0] lane_t;

  always_comb begin
    for (int b = 0; b < BeatBytes; b++) begin
      logic [CodeWidth-1:0] magnitude;
      logic [TMagWidth-1:0] value;
      // -128 reads as -127
      if (slice_i[b] == 8'h80) begin
        magnitude = CodeWidth'(CodeCount - 1);
      end else if (slice_i[b][7]) begin
        magnitude = CodeWidth'(-slice_i[b]);
      end else begin
        magnitude = slice_i[b][CodeWidth-1:0];
      end
      value     = table_i[magnitude];
      lane_t[b] = slice_i[b][7] ? -TWidth'(value) : TWidth'(value);
    end
  end

  // ===========================================================================
  // Record halves
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_o <= 1'b0;
    end else if (clear_i) begin
      record_valid_o <= 1'b0;
    end else begin
      record_valid_o <= slice_valid_i && slice_end_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slice_valid_i) begin
      if (slice_half_i) begin
        record_o[RecordMaxBytes-1:BeatBytes] <= lane_t;
      end else begin
        record_o[BeatBytes-1:0] <= lane_t;
      end
      record_tag_o <= slice_tag_i;
    end
  end

  `MTN_ASSERT_KNOWN(lookup_valid_known, record_valid_o)
  `MTN_ASSERT(lookup_slice_known, slice_valid_i |-> !$isunknown(slice_i))

endmodule
