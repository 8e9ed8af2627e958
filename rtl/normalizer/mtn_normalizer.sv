// =============================================================================
// mtn_normalizer.sv
// Downlink precoder normalizer top
// =============================================================================

`include "mtn_assert.svh"

module mtn_normalizer
  import mtn_pkg::*;
  import mtn_norm_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input job_ctx_t job_ctx_i,
    input logic     job_start_i,
    input logic     job_clear_i,

    // Filter information from the former
    input  logic         info_valid_i,
    input  filter_info_t info_i,
    output logic         info_ready_o,

    // Commit to the filter application
    output logic    commit_valid_o,
    output commit_t commit_o,

    // Antenna blocks
    input  logic                          re_valid_i,
    input  re_out_t                       re_i,
    input  logic         [BlockWidth-1:0] re_block_i,
    input  logic                          re_last_block_i,
    output logic                          re_ready_o,
    input  group_const_t                  bank_const_i        [FilterBanks],
    output logic                          bank_release_valid_o,
    output logic         [ BankWidth-1:0] bank_release_o,

    // Write side
    output logic         wr_smp_valid_o,
    output wr_beat_t     wr_smp_o,
    input  logic         wr_smp_ready_i,
    output logic         wr_rep_valid_o,
    output wr_beat_t     wr_rep_o,
    input  logic         wr_rep_ready_i,
    output logic         output_done_o,
    output logic         group_event_valid_o,
    output group_flags_t group_event_flags_o
);

  logic last_commit;
  logic report_last_done;

  // ===========================================================================
  // Group scale
  // ===========================================================================

  mtn_norm_scale u_scale (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (job_clear_i),
      .start_i            (job_start_i),
      .layers_i           (job_ctx_i.tmpl.layers),
      .power_target_i     (job_ctx_i.tmpl.power_target),
      .report_base_i      (job_ctx_i.desc.report_base),
      .info_valid_i       (info_valid_i),
      .info_i             (info_i),
      .info_ready_o       (info_ready_o),
      .commit_valid_o     (commit_valid_o),
      .commit_o           (commit_o),
      .group_event_valid_o(group_event_valid_o),
      .group_event_flags_o(group_event_flags_o),
      .last_commit_o      (last_commit),
      .wr_rep_valid_o     (wr_rep_valid_o),
      .wr_rep_o           (wr_rep_o),
      .wr_rep_ready_i     (wr_rep_ready_i),
      .report_last_done_o (report_last_done)
  );

  // ===========================================================================
  // Antenna samples
  // ===========================================================================

  mtn_norm_samples u_samples (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .clear_i             (job_clear_i),
      .start_i             (job_start_i),
      .job_ctx_i           (job_ctx_i),
      .re_valid_i          (re_valid_i),
      .re_i                (re_i),
      .re_block_i          (re_block_i),
      .re_last_block_i     (re_last_block_i),
      .re_ready_o          (re_ready_o),
      .bank_const_i        (bank_const_i),
      .bank_release_valid_o(bank_release_valid_o),
      .bank_release_o      (bank_release_o),
      .wr_valid_o          (wr_smp_valid_o),
      .wr_o                (wr_smp_o),
      .wr_ready_i          (wr_smp_ready_i)
  );

  // ===========================================================================
  // Output done
  // ===========================================================================

  logic samples_done_q;
  logic reports_done_q;
  logic done_sent_q;
  logic no_reports_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      no_reports_q <= 1'b0;
    end else if (job_start_i) begin
      no_reports_q <= (job_ctx_i.desc.report_base == '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      samples_done_q <= 1'b0;
      reports_done_q <= 1'b0;
      done_sent_q    <= 1'b0;
    end else if (job_clear_i || job_start_i) begin
      samples_done_q <= 1'b0;
      reports_done_q <= 1'b0;
      done_sent_q    <= 1'b0;
    end else begin
      if (wr_smp_valid_o && wr_smp_ready_i && wr_smp_o.last) begin
        samples_done_q <= 1'b1;
      end
      if (report_last_done || (last_commit && no_reports_q)) begin
        reports_done_q <= 1'b1;
      end
      if (samples_done_q && reports_done_q && !done_sent_q) begin
        done_sent_q <= 1'b1;
      end
    end
  end

  assign output_done_o = samples_done_q && reports_done_q && !done_sent_q;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `MTN_ASSERT(normalizer_re_hold,
              re_valid_i && !re_ready_o && !job_clear_i |=> (re_valid_i && $stable
              ({re_i, re_block_i, re_last_block_i})) || job_clear_i)
  `MTN_ASSERT_KNOWN(normalizer_done_known, output_done_o)
  `MTN_ASSERT(
      normalizer_job_end_is_chunk_end,
      re_valid_i && re_ready_o && re_i.tag.last_of_job |-> re_i.tag.last_of_group && re_i.tag.last_of_chunk)

endmodule
