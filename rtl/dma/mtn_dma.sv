// =============================================================================
// mtn_dma.sv
// DMA unit with two read engines and one write engine
// =============================================================================

`include "mtn_assert.svh"

module mtn_dma
  import mtn_pkg::*;
  import mtn_dma_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Job control
    input logic     job_start_i,
    input logic     job_active_i,
    input logic     job_abort_i,
    input logic     job_clear_i,
    input job_ctx_t job_ctx_i,
    input ctrl_t    ctrl_i,

    // AXI4 read master 0
    output axi_ax_t rd0_ar_o,
    output logic    rd0_arvalid_o,
    input  logic    rd0_arready_i,
    input  axi_r_t  rd0_r_i,
    input  logic    rd0_rvalid_i,
    output logic    rd0_rready_o,

    // AXI4 read master 1
    output axi_ax_t rd1_ar_o,
    output logic    rd1_arvalid_o,
    input  logic    rd1_arready_i,
    input  axi_r_t  rd1_r_i,
    input  logic    rd1_rvalid_i,
    output logic    rd1_rready_o,

    // AXI4 write master
    output axi_ax_t wr_aw_o,
    output logic    wr_awvalid_o,
    input  logic    wr_awready_i,
    output axi_w_t  wr_w_o,
    output logic    wr_wvalid_o,
    input  logic    wr_wready_i,
    input  axi_b_t  wr_b_i,
    input  logic    wr_bvalid_i,
    output logic    wr_bready_o,

    // Descriptor fetch
    input  logic                    desc_req_valid_i,
    input  logic [AxiAddrWidth-1:0] desc_req_addr_i,
    output logic                    desc_req_ready_o,
    output logic                    desc_rsp_valid_o,
    output logic [AxiDataWidth-1:0] desc_rsp_data_o,
    output logic                    desc_rsp_error_o,

    // Estimate stream
    output logic      est_valid_o,
    output est_beat_t est_o,
    input  logic      est_ready_i,
    input  logic      hslot_release_i,

    // Covariance stream and factor progress
    output logic                              cov_valid_o,
    output cov_beat_t                         cov_o,
    input  logic                              cov_ready_i,
    input  logic      [           SeqWidth:0] cov_taken_i,
    input  logic      [           SeqWidth:0] linv_ready_i,
    input  logic      [CovRemainingWidth-1:0] factor_remaining_i,

    // Sample stream
    output logic                     smp_valid_o,
    output logic  [AxiDataWidth-1:0] smp_data_o,
    input  logic                     smp_ready_i,
    input  pace_t                    pace_i,

    // Write beats
    input  logic     wr_llr_valid_i,
    input  wr_beat_t wr_llr_i,
    output logic     wr_llr_ready_o,
    input  logic     wr_rep_valid_i,
    input  wr_beat_t wr_rep_i,
    output logic     wr_rep_ready_o,

    // Status
    output logic idle_o,
    output logic write_idle_o,
    output logic abort_done_o,
    output logic read_error_o,
    output logic write_error_o
);

  // ===========================================================================
  // Sample path
  // ===========================================================================

  logic       sample_req_valid;
  read_req_t  sample_req;
  logic       sample_req_ready;
  logic       sample_error;
  read_kind_e sample_kind;
  logic       sample_idle;
  logic       sample_outstanding;
  logic       sample_quiet;
  logic       sample_read_error;

  mtn_sample_walker u_sample_walker (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .job_start_i(job_start_i),
      .job_clear_i(job_clear_i),
      .job_ctx_i  (job_ctx_i),
      .ctrl_i     (ctrl_i),
      .pace_i     (pace_i),
      .req_valid_o(sample_req_valid),
      .req_o      (sample_req),
      .req_ready_i(sample_req_ready)
  );

  mtn_read_engine #(
      .RobDepth(Rob0Depth),
      .Bursts  (ReadBursts)
  ) u_sample_engine (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (job_clear_i),
      .abort_i      (job_abort_i),
      .req_valid_i  (sample_req_valid),
      .req_i        (sample_req),
      .req_ready_o  (sample_req_ready),
      .ar_o         (rd0_ar_o),
      .arvalid_o    (rd0_arvalid_o),
      .arready_i    (rd0_arready_i),
      .r_i          (rd0_r_i),
      .rvalid_i     (rd0_rvalid_i),
      .rready_o     (rd0_rready_o),
      .out_valid_o  (smp_valid_o),
      .out_data_o   (smp_data_o),
      .out_error_o  (sample_error),
      .out_kind_o   (sample_kind),
      .out_ready_i  (smp_ready_i),
      .idle_o       (sample_idle),
      .outstanding_o(sample_outstanding),
      .quiet_o      (sample_quiet),
      .error_o      (sample_read_error)
  );

  // ===========================================================================
  // Estimate, covariance and descriptor path
  // ===========================================================================

  logic                          estimate_req_valid;
  read_req_t                     estimate_req;
  logic                          estimate_req_ready;
  logic                          cov_req_valid;
  read_req_t                     cov_req;
  logic                          cov_req_ready;
  logic                          engine1_req_valid;
  read_req_t                     engine1_req;
  logic                          engine1_req_ready;
  logic                          engine1_valid;
  logic                          engine1_ready;
  logic                          engine1_error;
  read_kind_e                    engine1_kind;
  logic       [AxiDataWidth-1:0] engine1_data;
  logic                          estimate_idle;
  logic                          estimate_outstanding;
  logic                          estimate_quiet;
  logic                          estimate_read_error;

  mtn_estimate_walker u_estimate_walker (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_start_i       (job_start_i),
      .job_clear_i       (job_clear_i),
      .job_ctx_i         (job_ctx_i),
      .ctrl_i            (ctrl_i),
      .pace_i            (pace_i),
      .hslot_release_i   (hslot_release_i),
      .linv_ready_i      (linv_ready_i),
      .factor_remaining_i(factor_remaining_i),
      .req_valid_o       (estimate_req_valid),
      .req_o             (estimate_req),
      .req_ready_i       (estimate_req_ready)
  );

  mtn_covariance_walker u_covariance_walker (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .job_start_i(job_start_i),
      .job_clear_i(job_clear_i),
      .job_ctx_i  (job_ctx_i),
      .cov_taken_i(cov_taken_i),
      .req_valid_o(cov_req_valid),
      .req_o      (cov_req),
      .req_ready_i(cov_req_ready)
  );

  // Descriptor fetch goes first, then covariance bursts, then estimates
  always_comb begin
    if (desc_req_valid_i) begin
      engine1_req.addr  = desc_req_addr_i;
      engine1_req.beats = BurstBeatsWidth'(1);
      engine1_req.kind  = READ_DESCRIPTOR;
    end else if (cov_req_valid) begin
      engine1_req = cov_req;
    end else begin
      engine1_req = estimate_req;
    end
  end

  assign engine1_req_valid  = desc_req_valid_i || cov_req_valid || estimate_req_valid;
  assign desc_req_ready_o   = desc_req_valid_i && engine1_req_ready;
  assign cov_req_ready      = !desc_req_valid_i && engine1_req_ready;
  assign estimate_req_ready = !desc_req_valid_i && !cov_req_valid && engine1_req_ready;

  mtn_read_engine #(
      .RobDepth(Rob1Depth),
      .Bursts  (ReadBursts)
  ) u_estimate_engine (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (job_clear_i),
      .abort_i      (job_abort_i),
      .req_valid_i  (engine1_req_valid),
      .req_i        (engine1_req),
      .req_ready_o  (engine1_req_ready),
      .ar_o         (rd1_ar_o),
      .arvalid_o    (rd1_arvalid_o),
      .arready_i    (rd1_arready_i),
      .r_i          (rd1_r_i),
      .rvalid_i     (rd1_rvalid_i),
      .rready_o     (rd1_rready_o),
      .out_valid_o  (engine1_valid),
      .out_data_o   (engine1_data),
      .out_error_o  (engine1_error),
      .out_kind_o   (engine1_kind),
      .out_ready_i  (engine1_ready),
      .idle_o       (estimate_idle),
      .outstanding_o(estimate_outstanding),
      .quiet_o      (estimate_quiet),
      .error_o      (estimate_read_error)
  );

  // Descriptor beats have no ready and leave at once
  assign desc_rsp_valid_o = engine1_valid && (engine1_kind == READ_DESCRIPTOR);
  assign desc_rsp_data_o  = engine1_data;
  assign desc_rsp_error_o = engine1_error;
  assign est_valid_o      = engine1_valid && (engine1_kind == READ_DATA);
  assign cov_valid_o      = engine1_valid && (engine1_kind == READ_COVARIANCE);

  always_comb begin
    case (engine1_kind)
      READ_DESCRIPTOR: engine1_ready = 1'b1;
      READ_COVARIANCE: engine1_ready = cov_ready_i;
      default:         engine1_ready = est_ready_i;
    endcase
  end

  // ===========================================================================
  // Estimate beat tags
  // ===========================================================================

  logic [         SeqWidth-1:0] est_seq_q;
  logic [AntennaIndexWidth-1:0] est_row_q;
  logic [AntennaIndexWidth-1:0] est_last_row_q;
  logic                         est_fire;

  assign est_fire   = est_valid_o && est_ready_i;
  assign est_o.seq  = est_seq_q;
  assign est_o.row  = est_row_q;
  assign est_o.last = (est_row_q == est_last_row_q);
  assign est_o.irc  = '0;
  assign est_o.data = beat16_t'(engine1_data);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      est_seq_q      <= '0;
      est_row_q      <= '0;
      est_last_row_q <= '0;
    end else if (job_clear_i) begin
      est_seq_q      <= '0;
      est_row_q      <= '0;
      est_last_row_q <= '0;
    end else if (job_start_i) begin
      est_seq_q      <= '0;
      est_row_q      <= '0;
      est_last_row_q <= AntennaIndexWidth'(job_ctx_i.antenna_count - 1'b1);
    end else if (est_fire) begin
      if (est_o.last) begin
        est_seq_q <= est_seq_q + 1'b1;
        est_row_q <= '0;
      end else begin
        est_row_q <= est_row_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Covariance beat tags
  // ===========================================================================

  logic [     SeqWidth-1:0] cov_span_q;
  logic [CovBeatsWidth-1:0] cov_beat_q;
  logic [CovBeatsWidth-1:0] cov_last_beat_q;
  logic                     cov_fire;

  assign cov_fire   = cov_valid_o && cov_ready_i;
  assign cov_o.span = cov_span_q;
  assign cov_o.last = (cov_beat_q == cov_last_beat_q);
  assign cov_o.data = beat16_t'(engine1_data);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cov_span_q      <= '0;
      cov_beat_q      <= '0;
      cov_last_beat_q <= '0;
    end else if (job_clear_i) begin
      cov_span_q      <= '0;
      cov_beat_q      <= '0;
      cov_last_beat_q <= '0;
    end else if (job_start_i) begin
      cov_span_q      <= '0;
      cov_beat_q      <= '0;
      cov_last_beat_q <= cov_span_beats(job_ctx_i.antenna_count) - 1'b1;
    end else if (cov_fire) begin
      if (cov_o.last) begin
        cov_span_q <= cov_span_q + 1'b1;
        cov_beat_q <= '0;
      end else begin
        cov_beat_q <= cov_beat_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Write path
  // ===========================================================================

  logic write_outstanding;
  logic write_quiet;

  mtn_write_engine u_write_engine (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (job_clear_i),
      .abort_i      (job_abort_i),
      .llr_valid_i  (wr_llr_valid_i),
      .llr_i        (wr_llr_i),
      .llr_ready_o  (wr_llr_ready_o),
      .rep_valid_i  (wr_rep_valid_i),
      .rep_i        (wr_rep_i),
      .rep_ready_o  (wr_rep_ready_o),
      .aw_o         (wr_aw_o),
      .awvalid_o    (wr_awvalid_o),
      .awready_i    (wr_awready_i),
      .w_o          (wr_w_o),
      .wvalid_o     (wr_wvalid_o),
      .wready_i     (wr_wready_i),
      .b_i          (wr_b_i),
      .bvalid_i     (wr_bvalid_i),
      .bready_o     (wr_bready_o),
      .idle_o       (write_idle_o),
      .outstanding_o(write_outstanding),
      .quiet_o      (write_quiet),
      .error_o      (write_error_o)
  );

  // ===========================================================================
  // Status
  // ===========================================================================

  // Read errors are flagged as the beat arrives, not when it is consumed.
  // Covariance beats count as estimates.
  assign read_error_o = sample_read_error || estimate_read_error;
  assign idle_o       = sample_idle && estimate_idle && write_idle_o;
  assign abort_done_o = sample_quiet && estimate_quiet && write_quiet;

  // The error bit of a sample beat is not used, since the read error is
  // flagged on arrival
  logic unused_sample_error;
  assign unused_sample_error = sample_error;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MTN_ASSERT_HANDSHAKE(dma_est, est_valid_o, est_ready_i || job_clear_i, est_o)
  `MTN_ASSERT_HANDSHAKE(dma_smp, smp_valid_o, smp_ready_i || job_clear_i, smp_data_o)
  `MTN_ASSERT_HANDSHAKE(dma_desc_req, desc_req_valid_i, desc_req_ready_o, desc_req_addr_i)
  `MTN_ASSERT_HANDSHAKE(dma_cov, cov_valid_o, cov_ready_i || job_clear_i, cov_o)
  `MTN_ASSERT_KNOWN(dma_est_valid_known, est_valid_o)
  `MTN_ASSERT_KNOWN(dma_cov_valid_known, cov_valid_o)
  `MTN_ASSERT(dma_cov_in_irc, cov_valid_o |-> job_ctx_i.tmpl.irc_enable)
  `MTN_ASSERT_KNOWN(dma_smp_valid_known, smp_valid_o)
  `MTN_ASSERT_KNOWN(dma_desc_rsp_valid_known, desc_rsp_valid_o)
  `MTN_ASSERT(dma_desc_aligned, desc_req_valid_i |-> (desc_req_addr_i[BeatShift-1:0] == '0))
  `MTN_ASSERT(dma_sample_kind, smp_valid_o |-> (sample_kind == READ_DATA))
  `MTN_ASSERT(dma_clear_quiet, job_clear_i |-> abort_done_o)
  `MTN_ASSERT(dma_clear_idle_unless_abort,
              job_clear_i && !$past(job_abort_i)
              |-> !sample_outstanding && !estimate_outstanding && !write_outstanding)
  `MTN_ASSERT(dma_abort_in_job, job_abort_i |-> job_active_i)
  `MTN_ASSERT(dma_no_desc_in_abort, job_abort_i |-> !desc_req_valid_i)
  `MTN_ASSERT(dma_start_inactive, job_start_i |-> !job_active_i || $past(!job_active_i))
  `MTN_COVER(dma_desc_fetch, desc_rsp_valid_o)
  `MTN_COVER(dma_cov_before_estimate, cov_req_valid && estimate_req_valid)

endmodule
