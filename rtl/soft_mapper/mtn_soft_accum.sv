// =============================================================================
// mtn_soft_accum.sv
// Variance sums per layer over a group
// =============================================================================

`include "mtn_assert.svh"

module mtn_soft_accum
  import mtn_pkg::*;
  import mtn_soft_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       clear_i,
    // Only some fields of the job are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  soft_job_t                                  job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                       valid_i,
    input  logic        [MaxLayers-1:0][UnitWidth-1:0] unit_i,
    input  soft_tag_t                                  tag_i,
    output logic                                       sums_valid_o,
    output group_sums_t                                sums_o,
    input  logic                                       sums_ready_i
);

  localparam int unsigned QueueCountWidth = $clog2(SumGroups + 1);

  logic        [      MaxLayers-1:0][SumWidth-1:0] sum_q;
  logic        [      MaxLayers-1:0][SumWidth-1:0] sum_next;
  logic        [   ReCountWidth-1:0]               count_q;
  logic        [   ReCountWidth-1:0]               count_next;
  logic                                            push_ready;
  logic        [QueueCountWidth-1:0]               queued;
  group_sums_t                                     push_data;

  always_comb begin
    for (int m = 0; m < MaxLayers; m++) begin
      sum_next[m] = sum_q[m] + SumWidth'(unit_i[m]);
    end
  end

  assign count_next = count_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q   <= '0;
      count_q <= '0;
    end else if (clear_i) begin
      sum_q   <= '0;
      count_q <= '0;
    end else if (valid_i) begin
      sum_q   <= tag_i.last_of_group ? '0 : sum_next;
      count_q <= tag_i.last_of_group ? '0 : count_next;
    end
  end

  assign push_data = '{seq: tag_i.seq, count: count_next, sums: sum_next};

  logic [GroupSizeWidth-1:0] group_size;

  assign group_size = (tag_i.seq == job_i.last_group) ? job_i.last_group_size : job_i.group_size;

  // ===========================================================================
  // Queue towards the constant path
  // ===========================================================================

  mtn_fifo #(
      .Width($bits(group_sums_t)),
      .Depth(SumGroups)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (valid_i && tag_i.last_of_group),
      .in_ready_o (push_ready),
      .in_data_i  (push_data),
      .out_valid_o(sums_valid_o),
      .out_ready_i(sums_ready_i),
      .out_data_o (sums_o),
      .count_o    (queued)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The unpack's credits keep the queue from overflowing
  `MTN_ASSERT(accum_no_overflow, valid_i && tag_i.last_of_group |-> push_ready)
  `MTN_ASSERT(accum_count_range, valid_i |-> (count_next <= ReCountWidth'(MaxRes)))
  `MTN_ASSERT(
      accum_group_size,
      valid_i && tag_i.last_of_group |-> (count_next == ReCountWidth'(group_size) * ReCountWidth'(job_i.symbols)))
  `MTN_ASSERT(accum_queue_range, queued <= QueueCountWidth'(SumGroups))
  `MTN_ASSERT_KNOWN(accum_valid_known, sums_valid_o)

endmodule
