// =============================================================================
// mtn_mimo.sv
// Matane-MIMO detector and precoder top level
// =============================================================================

`include "mtn_assert.svh"

module mtn_mimo
  import mtn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [ApbAddrWidth-1:0] paddr_i,
    input  logic [ApbDataWidth-1:0] pwdata_i,
    input  logic [             3:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic                    pready_o,
    output logic [ApbDataWidth-1:0] prdata_o,
    output logic                    pslverr_o,

    // AXI4 read master 0, samples or layer symbols
    output axi_ax_t rd0_ar_o,
    output logic    rd0_arvalid_o,
    input  logic    rd0_arready_i,
    input  axi_r_t  rd0_r_i,
    input  logic    rd0_rvalid_i,
    output logic    rd0_rready_o,

    // AXI4 read master 1, channel estimates and descriptors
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

    output logic irq_o
);

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  // Registers and scheduler
  logic                                  push_valid;
  push_t                                 push;
  logic                                  push_ready;
  logic          [                  5:0] jobs_outstanding;
  ctrl_t                                 ctrl;
  logic                                  abort_valid;
  logic          [         TagWidth-1:0] abort_tag;
  logic                                  flush;
  logic                                  completion_valid;
  completion_t                           completion;
  sched_status_t                         sched_status;
  events_t                               events;

  // Job control
  logic                                  job_start;
  logic                                  job_active;
  logic                                  job_abort;
  logic                                  job_clear;
  job_ctx_t                              job_ctx;

  // Descriptor fetch
  logic                                  desc_req_valid;
  logic          [     AxiAddrWidth-1:0] desc_req_addr;
  logic                                  desc_req_ready;
  logic                                  desc_rsp_valid;
  logic          [     AxiDataWidth-1:0] desc_rsp_data;
  logic                                  desc_rsp_error;

  // DMA status
  logic                                  dma_idle;
  logic                                  write_idle;
  logic                                  abort_done;
  logic                                  read_error;
  logic                                  write_error;

  // Estimate stream and H buffer
  logic                                  est_valid;
  est_beat_t                             est;
  logic                                  est_ready;
  logic                                  hbuf_write_en;
  logic          [       HSlotWidth-1:0] hbuf_write_slot;
  logic          [AntennaIndexWidth-1:0] hbuf_write_row;
  beat16_t                               hbuf_write_data;
  logic                                  hbuf_read_en;
  logic          [       HSlotWidth-1:0] hbuf_read_slot;
  logic          [AntennaIndexWidth-1:0] hbuf_read_row;
  beat16_t                               hbuf_read_data;
  logic                                  hslot_release;

  // Covariance factor and whitening
  logic                                  cov_valid;
  cov_beat_t                             cov;
  logic                                  cov_ready;
  logic          [           SeqWidth:0] cov_taken;
  logic          [           SeqWidth:0] linv_ready;
  logic          [CovRemainingWidth-1:0] factor_remaining;
  logic          [      LinvBuffers-1:0] linv_valid;
  linv_info_t    [      LinvBuffers-1:0] linv_info;
  logic                                  linv_release;
  logic          [  LinvBufferWidth-1:0] linv_release_buf;
  logic                                  linv_read_en;
  logic          [  LinvBufferWidth-1:0] linv_read_buf;
  logic          [AntennaIndexWidth-1:0] linv_read_row;
  logic          [   LinvChunkWidth-1:0] linv_read_chunk;
  row18_t                                linv_read_data;
  logic                                  cov_retry;
  logic                                  white_valid;
  est_beat_t                             white;
  logic                                  white_ready;
  logic                                  gram_hbuf_write_en;
  logic          [       HSlotWidth-1:0] gram_hbuf_write_slot;
  logic          [AntennaIndexWidth-1:0] gram_hbuf_write_row;
  beat16_t                               gram_hbuf_write_data;
  logic                                  white_hbuf_write_en;
  logic          [       HSlotWidth-1:0] white_hbuf_write_slot;
  logic          [AntennaIndexWidth-1:0] white_hbuf_write_row;
  beat16_t                               white_hbuf_write_data;
  logic                                  bdone_valid;
  bdone_t                                bdone;
  logic                                  bdone_ready;
  logic                                  irc_job;

  // Matrix stream
  logic                                  gram_a_valid;
  gram_row_t                             gram_a;
  logic                                  gram_a_ready;
  logic                                  gram_g_valid;
  gram_row_t                             gram_g;
  logic                                  gram_g_ready;
  logic                                  chol_a_valid;
  gram_row_t                             chol_a;
  logic                                  chol_a_ready;
  logic                                  former_g_valid;
  gram_row_t                             former_g;
  logic                                  former_g_ready;
  logic                                  neu_a_valid;
  gram_row_t                             neu_a;
  logic                                  neu_a_ready;
  logic                                  neu_g_valid;
  gram_row_t                             neu_g;
  logic                                  neu_g_ready;
  logic                                  neu_check_valid;
  group_check_t                          neu_check;
  logic                                  neu_check_ready;
  logic                                  chol_valid;
  chol_row_t                             chol;
  logic                                  chol_ready;
  logic                                  gain_valid;
  gain_row_t                             gain;
  logic                                  gain_ready;
  logic                                  info_valid;
  filter_info_t                          info;
  logic                                  info_ready;
  logic                                  inv_valid;
  inv_row_t                              inv;
  logic                                  inv_ready;

  // Filter banks
  logic                                  free_bank_valid;
  logic          [        BankWidth-1:0] free_bank;
  logic                                  bank_claim;
  logic                                  coef_write_valid;
  coef_write_t                           coef_write;
  logic                                  commit_valid;
  commit_t                               commit;
  group_const_t                          bank_const            [FilterBanks];
  logic                                  bank_release_valid;
  logic          [        BankWidth-1:0] bank_release;
  pace_t                                 pace;

  // RE stream
  logic                                  smp_valid;
  logic          [     AxiDataWidth-1:0] smp_data;
  logic                                  smp_ready;
  logic                                  re_valid;
  re_out_t                               re;
  logic          [                  1:0] re_block;
  logic                                  re_last_block;
  logic                                  re_ready;

  // Demapper and normalizer sides, chosen by the job direction
  logic                                  downlink;
  logic                                  demap_gain_valid;
  logic                                  demap_gain_ready;
  logic                                  demap_info_valid;
  logic                                  demap_info_ready;
  logic                                  demap_commit_valid;
  commit_t                               demap_commit;
  logic                                  demap_re_valid;
  logic                                  demap_re_ready;
  logic                                  demap_release_valid;
  logic          [        BankWidth-1:0] demap_release;
  logic                                  demap_llr_valid;
  wr_beat_t                              demap_llr;
  logic                                  demap_llr_ready;
  logic                                  demap_rep_valid;
  wr_beat_t                              demap_rep;
  logic                                  demap_rep_ready;
  logic                                  demap_done;
  logic                                  demap_event_valid;
  group_flags_t                          demap_event_flags;
  logic                                  norm_info_valid;
  logic                                  norm_info_ready;
  logic                                  norm_commit_valid;
  commit_t                               norm_commit;
  logic                                  norm_re_valid;
  logic                                  norm_re_ready;
  logic                                  norm_release_valid;
  logic          [        BankWidth-1:0] norm_release;
  logic                                  norm_smp_valid;
  wr_beat_t                              norm_smp;
  logic                                  norm_smp_ready;
  logic                                  norm_rep_valid;
  wr_beat_t                              norm_rep;
  logic                                  norm_rep_ready;
  logic                                  norm_done;
  logic                                  norm_event_valid;
  group_flags_t                          norm_event_flags;

  // Write side
  logic                                  wr_llr_valid;
  wr_beat_t                              wr_llr;
  logic                                  wr_llr_ready;
  logic                                  wr_rep_valid;
  wr_beat_t                              wr_rep;
  logic                                  wr_rep_ready;
  logic                                  output_done;
  logic                                  group_event_valid;
  group_flags_t                          group_event_flags;

  // ===========================================================================
  // Registers
  // ===========================================================================

  mtn_registers u_registers (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .psel_i            (psel_i),
      .penable_i         (penable_i),
      .pwrite_i          (pwrite_i),
      .paddr_i           (paddr_i),
      .pwdata_i          (pwdata_i),
      .pstrb_i           (pstrb_i),
      .pprot_i           (pprot_i),
      .pready_o          (pready_o),
      .prdata_o          (prdata_o),
      .pslverr_o         (pslverr_o),
      .push_valid_o      (push_valid),
      .push_o            (push),
      .push_ready_i      (push_ready),
      .jobs_outstanding_i(jobs_outstanding),
      .ctrl_o            (ctrl),
      .abort_valid_o     (abort_valid),
      .abort_tag_o       (abort_tag),
      .flush_o           (flush),
      .completion_valid_i(completion_valid),
      .completion_i      (completion),
      .status_i          (sched_status),
      .events_i          (events),
      .irq_o             (irq_o)
  );

  // ===========================================================================
  // Job scheduler
  // ===========================================================================

  mtn_scheduler u_scheduler (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .push_valid_i       (push_valid),
      .push_i             (push),
      .push_ready_o       (push_ready),
      .jobs_outstanding_o (jobs_outstanding),
      .ctrl_i             (ctrl),
      .abort_valid_i      (abort_valid),
      .abort_tag_i        (abort_tag),
      .flush_i            (flush),
      .desc_req_valid_o   (desc_req_valid),
      .desc_req_addr_o    (desc_req_addr),
      .desc_req_ready_i   (desc_req_ready),
      .desc_rsp_valid_i   (desc_rsp_valid),
      .desc_rsp_data_i    (desc_rsp_data),
      .desc_rsp_error_i   (desc_rsp_error),
      .job_start_o        (job_start),
      .job_active_o       (job_active),
      .job_abort_o        (job_abort),
      .job_clear_o        (job_clear),
      .job_ctx_o          (job_ctx),
      .dma_idle_i         (dma_idle),
      .abort_done_i       (abort_done),
      .write_idle_i       (write_idle),
      .read_error_i       (read_error),
      .write_error_i      (write_error),
      .output_done_i      (output_done),
      .group_event_valid_i(group_event_valid),
      .group_event_flags_i(group_event_flags),
      .cov_retry_i        (cov_retry),
      .completion_valid_o (completion_valid),
      .completion_o       (completion),
      .status_o           (sched_status),
      .events_o           (events)
  );

  // ===========================================================================
  // DMA
  // ===========================================================================

  mtn_dma u_dma (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_start_i       (job_start),
      .job_active_i      (job_active),
      .job_abort_i       (job_abort),
      .job_clear_i       (job_clear),
      .job_ctx_i         (job_ctx),
      .ctrl_i            (ctrl),
      .rd0_ar_o          (rd0_ar_o),
      .rd0_arvalid_o     (rd0_arvalid_o),
      .rd0_arready_i     (rd0_arready_i),
      .rd0_r_i           (rd0_r_i),
      .rd0_rvalid_i      (rd0_rvalid_i),
      .rd0_rready_o      (rd0_rready_o),
      .rd1_ar_o          (rd1_ar_o),
      .rd1_arvalid_o     (rd1_arvalid_o),
      .rd1_arready_i     (rd1_arready_i),
      .rd1_r_i           (rd1_r_i),
      .rd1_rvalid_i      (rd1_rvalid_i),
      .rd1_rready_o      (rd1_rready_o),
      .wr_aw_o           (wr_aw_o),
      .wr_awvalid_o      (wr_awvalid_o),
      .wr_awready_i      (wr_awready_i),
      .wr_w_o            (wr_w_o),
      .wr_wvalid_o       (wr_wvalid_o),
      .wr_wready_i       (wr_wready_i),
      .wr_b_i            (wr_b_i),
      .wr_bvalid_i       (wr_bvalid_i),
      .wr_bready_o       (wr_bready_o),
      .desc_req_valid_i  (desc_req_valid),
      .desc_req_addr_i   (desc_req_addr),
      .desc_req_ready_o  (desc_req_ready),
      .desc_rsp_valid_o  (desc_rsp_valid),
      .desc_rsp_data_o   (desc_rsp_data),
      .desc_rsp_error_o  (desc_rsp_error),
      .est_valid_o       (est_valid),
      .est_o             (est),
      .est_ready_i       (est_ready),
      .hslot_release_i   (hslot_release),
      .cov_valid_o       (cov_valid),
      .cov_o             (cov),
      .cov_ready_i       (cov_ready),
      .cov_taken_i       (cov_taken),
      .linv_ready_i      (linv_ready),
      .factor_remaining_i(factor_remaining),
      .smp_valid_o       (smp_valid),
      .smp_data_o        (smp_data),
      .smp_ready_i       (smp_ready),
      .pace_i            (pace),
      .wr_llr_valid_i    (wr_llr_valid),
      .wr_llr_i          (wr_llr),
      .wr_llr_ready_o    (wr_llr_ready),
      .wr_rep_valid_i    (wr_rep_valid),
      .wr_rep_i          (wr_rep),
      .wr_rep_ready_o    (wr_rep_ready),
      .idle_o            (dma_idle),
      .write_idle_o      (write_idle),
      .abort_done_o      (abort_done),
      .read_error_o      (read_error),
      .write_error_o     (write_error)
  );

  // ===========================================================================
  // Covariance factor and whitening
  // ===========================================================================

  mtn_covariance u_covariance (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_ctx_i         (job_ctx),
      .job_start_i       (job_start),
      .job_clear_i       (job_clear),
      .cov_valid_i       (cov_valid),
      .cov_i             (cov),
      .cov_ready_o       (cov_ready),
      .cov_taken_o       (cov_taken),
      .linv_ready_o      (linv_ready),
      .factor_remaining_o(factor_remaining),
      .linv_valid_o      (linv_valid),
      .linv_info_o       (linv_info),
      .linv_release_i    (linv_release),
      .linv_release_buf_i(linv_release_buf),
      .linv_read_en_i    (linv_read_en),
      .linv_read_buf_i   (linv_read_buf),
      .linv_read_row_i   (linv_read_row),
      .linv_read_chunk_i (linv_read_chunk),
      .linv_read_data_o  (linv_read_data),
      .cov_retry_o       (cov_retry)
  );

  mtn_whiten u_whiten (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_ctx_i         (job_ctx),
      .job_clear_i       (job_clear),
      .est_valid_i       (est_valid),
      .est_i             (est),
      .est_ready_o       (est_ready),
      .h_valid_o         (white_valid),
      .h_o               (white),
      .h_ready_i         (white_ready),
      .linv_valid_i      (linv_valid),
      .linv_info_i       (linv_info),
      .linv_release_o    (linv_release),
      .linv_release_buf_o(linv_release_buf),
      .linv_read_en_o    (linv_read_en),
      .linv_read_buf_o   (linv_read_buf),
      .linv_read_row_o   (linv_read_row),
      .linv_read_chunk_o (linv_read_chunk),
      .linv_read_data_i  (linv_read_data),
      .hbuf_write_en_o   (white_hbuf_write_en),
      .hbuf_write_slot_o (white_hbuf_write_slot),
      .hbuf_write_row_o  (white_hbuf_write_row),
      .hbuf_write_data_o (white_hbuf_write_data),
      .bdone_valid_o     (bdone_valid),
      .bdone_o           (bdone),
      .bdone_ready_i     (bdone_ready)
  );

  // The whitening array writes every H slot of an IRC job, B for whitened
  // groups and H for the groups of a failed span, so the Gram array's own
  // writes are dropped there
  assign irc_job         = job_ctx.tmpl.irc_enable;
  assign hbuf_write_en   = irc_job ? white_hbuf_write_en : gram_hbuf_write_en;
  assign hbuf_write_slot = irc_job ? white_hbuf_write_slot : gram_hbuf_write_slot;
  assign hbuf_write_row  = irc_job ? white_hbuf_write_row : gram_hbuf_write_row;
  assign hbuf_write_data = irc_job ? white_hbuf_write_data : gram_hbuf_write_data;

  // ===========================================================================
  // Matrix stream
  // ===========================================================================

  mtn_gram u_gram (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_ctx_i        (job_ctx),
      .job_clear_i      (job_clear),
      .est_valid_i      (white_valid),
      .est_i            (white),
      .est_ready_o      (white_ready),
      .hbuf_write_en_o  (gram_hbuf_write_en),
      .hbuf_write_slot_o(gram_hbuf_write_slot),
      .hbuf_write_row_o (gram_hbuf_write_row),
      .hbuf_write_data_o(gram_hbuf_write_data),
      .a_valid_o        (gram_a_valid),
      .a_o              (gram_a),
      .a_ready_i        (gram_a_ready),
      .g_valid_o        (gram_g_valid),
      .g_o              (gram_g),
      .g_ready_i        (gram_g_ready)
  );

  mtn_hbuf u_hbuf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_en_i  (hbuf_write_en),
      .write_slot_i(hbuf_write_slot),
      .write_row_i (hbuf_write_row),
      .write_data_i(hbuf_write_data),
      .read_en_i   (hbuf_read_en),
      .read_slot_i (hbuf_read_slot),
      .read_row_i  (hbuf_read_row),
      .read_data_o (hbuf_read_data)
  );

  mtn_monitor u_monitor (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_ctx_i        (job_ctx),
      .job_clear_i      (job_clear),
      .a_valid_i        (gram_a_valid),
      .a_i              (gram_a),
      .a_ready_o        (gram_a_ready),
      .g_valid_i        (gram_g_valid),
      .g_i              (gram_g),
      .g_ready_o        (gram_g_ready),
      .chol_valid_o     (chol_a_valid),
      .chol_o           (chol_a),
      .chol_ready_i     (chol_a_ready),
      .neu_a_valid_o    (neu_a_valid),
      .neu_a_o          (neu_a),
      .neu_a_ready_i    (neu_a_ready),
      .neu_g_valid_o    (neu_g_valid),
      .neu_g_o          (neu_g),
      .neu_g_ready_i    (neu_g_ready),
      .neu_check_valid_o(neu_check_valid),
      .neu_check_o      (neu_check),
      .neu_check_ready_i(neu_check_ready),
      .former_g_valid_o (former_g_valid),
      .former_g_o       (former_g),
      .former_g_ready_i (former_g_ready)
  );

  mtn_neumann u_neumann (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_ctx_i    (job_ctx),
      .job_clear_i  (job_clear),
      .a_valid_i    (neu_a_valid),
      .a_i          (neu_a),
      .a_ready_o    (neu_a_ready),
      .g_valid_i    (neu_g_valid),
      .g_i          (neu_g),
      .g_ready_o    (neu_g_ready),
      .check_valid_i(neu_check_valid),
      .check_i      (neu_check),
      .check_ready_o(neu_check_ready),
      .inv_valid_o  (inv_valid),
      .inv_o        (inv),
      .inv_ready_i  (inv_ready)
  );

  mtn_cholesky u_cholesky (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .job_ctx_i  (job_ctx),
      .job_clear_i(job_clear),
      .a_valid_i  (chol_a_valid),
      .a_i        (chol_a),
      .a_ready_o  (chol_a_ready),
      .l_valid_o  (chol_valid),
      .l_o        (chol),
      .l_ready_i  (chol_ready)
  );

  mtn_former u_former (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_ctx_i         (job_ctx),
      .job_clear_i       (job_clear),
      .l_valid_i         (chol_valid),
      .l_i               (chol),
      .l_ready_o         (chol_ready),
      .inv_valid_i       (inv_valid),
      .inv_i             (inv),
      .inv_ready_o       (inv_ready),
      .g_valid_i         (former_g_valid),
      .g_i               (former_g),
      .g_ready_o         (former_g_ready),
      .hbuf_read_en_o    (hbuf_read_en),
      .hbuf_read_slot_o  (hbuf_read_slot),
      .hbuf_read_row_o   (hbuf_read_row),
      .hbuf_read_data_i  (hbuf_read_data),
      .hslot_release_o   (hslot_release),
      .bdone_valid_i     (bdone_valid),
      .bdone_i           (bdone),
      .bdone_ready_o     (bdone_ready),
      .free_bank_valid_i (free_bank_valid),
      .free_bank_i       (free_bank),
      .bank_claim_o      (bank_claim),
      .coef_write_valid_o(coef_write_valid),
      .coef_write_o      (coef_write),
      .gain_valid_o      (gain_valid),
      .gain_o            (gain),
      .gain_ready_i      (gain_ready),
      .info_valid_o      (info_valid),
      .info_o            (info),
      .info_ready_i      (info_ready)
  );

  // ===========================================================================
  // RE stream
  // ===========================================================================

  mtn_apply u_apply (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .job_ctx_i           (job_ctx),
      .job_start_i         (job_start),
      .job_clear_i         (job_clear),
      .smp_valid_i         (smp_valid),
      .smp_data_i          (smp_data),
      .smp_ready_o         (smp_ready),
      .free_bank_valid_o   (free_bank_valid),
      .free_bank_o         (free_bank),
      .bank_claim_i        (bank_claim),
      .coef_write_valid_i  (coef_write_valid),
      .coef_write_i        (coef_write),
      .commit_valid_i      (commit_valid),
      .commit_i            (commit),
      .bank_const_o        (bank_const),
      .bank_release_valid_i(bank_release_valid),
      .bank_release_i      (bank_release),
      .re_valid_o          (re_valid),
      .re_o                (re),
      .re_block_o          (re_block),
      .re_last_block_o     (re_last_block),
      .re_ready_i          (re_ready),
      .pace_o              (pace)
  );

  // ===========================================================================
  // Direction choice
  // ===========================================================================

  // The job context holds still from job start until every write of the job
  // has its response, so the choice never changes under a unit's traffic
  assign downlink           = (job_ctx.tmpl.direction == DIR_DOWNLINK);

  // Gain rows have no reader in downlink and are dropped
  assign demap_gain_valid   = gain_valid && !downlink;
  assign gain_ready         = downlink || demap_gain_ready;
  assign demap_info_valid   = info_valid && !downlink;
  assign norm_info_valid    = info_valid && downlink;
  assign info_ready         = downlink ? norm_info_ready : demap_info_ready;
  assign demap_re_valid     = re_valid && !downlink;
  assign norm_re_valid      = re_valid && downlink;
  assign re_ready           = downlink ? norm_re_ready : demap_re_ready;

  assign commit_valid       = downlink ? norm_commit_valid : demap_commit_valid;
  assign commit             = downlink ? norm_commit : demap_commit;
  assign bank_release_valid = downlink ? norm_release_valid : demap_release_valid;
  assign bank_release       = downlink ? norm_release : demap_release;

  assign wr_llr_valid       = downlink ? norm_smp_valid : demap_llr_valid;
  assign wr_llr             = downlink ? norm_smp : demap_llr;
  assign norm_smp_ready     = downlink && wr_llr_ready;
  assign demap_llr_ready    = !downlink && wr_llr_ready;
  assign wr_rep_valid       = downlink ? norm_rep_valid : demap_rep_valid;
  assign wr_rep             = downlink ? norm_rep : demap_rep;
  assign norm_rep_ready     = downlink && wr_rep_ready;
  assign demap_rep_ready    = !downlink && wr_rep_ready;

  assign output_done        = downlink ? norm_done : demap_done;
  assign group_event_valid  = downlink ? norm_event_valid : demap_event_valid;
  assign group_event_flags  = downlink ? norm_event_flags : demap_event_flags;

  mtn_demapper u_demapper (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .job_ctx_i           (job_ctx),
      .job_start_i         (job_start),
      .job_clear_i         (job_clear),
      .gain_valid_i        (demap_gain_valid),
      .gain_i              (gain),
      .gain_ready_o        (demap_gain_ready),
      .info_valid_i        (demap_info_valid),
      .info_i              (info),
      .info_ready_o        (demap_info_ready),
      .commit_valid_o      (demap_commit_valid),
      .commit_o            (demap_commit),
      .re_valid_i          (demap_re_valid),
      .re_i                (re),
      .re_ready_o          (demap_re_ready),
      .bank_const_i        (bank_const),
      .bank_release_valid_o(demap_release_valid),
      .bank_release_o      (demap_release),
      .wr_llr_valid_o      (demap_llr_valid),
      .wr_llr_o            (demap_llr),
      .wr_llr_ready_i      (demap_llr_ready),
      .wr_rep_valid_o      (demap_rep_valid),
      .wr_rep_o            (demap_rep),
      .wr_rep_ready_i      (demap_rep_ready),
      .output_done_o       (demap_done),
      .group_event_valid_o (demap_event_valid),
      .group_event_flags_o (demap_event_flags)
  );

  mtn_normalizer u_normalizer (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .job_ctx_i           (job_ctx),
      .job_start_i         (job_start),
      .job_clear_i         (job_clear),
      .info_valid_i        (norm_info_valid),
      .info_i              (info),
      .info_ready_o        (norm_info_ready),
      .commit_valid_o      (norm_commit_valid),
      .commit_o            (norm_commit),
      .re_valid_i          (norm_re_valid),
      .re_i                (re),
      .re_block_i          (re_block),
      .re_last_block_i     (re_last_block),
      .re_ready_o          (norm_re_ready),
      .bank_const_i        (bank_const),
      .bank_release_valid_o(norm_release_valid),
      .bank_release_o      (norm_release),
      .wr_smp_valid_o      (norm_smp_valid),
      .wr_smp_o            (norm_smp),
      .wr_smp_ready_i      (norm_smp_ready),
      .wr_rep_valid_o      (norm_rep_valid),
      .wr_rep_o            (norm_rep),
      .wr_rep_ready_i      (norm_rep_ready),
      .output_done_o       (norm_done),
      .group_event_valid_o (norm_event_valid),
      .group_event_flags_o (norm_event_flags)
  );

  // ===========================================================================
  // Port checks
  // ===========================================================================

  `MTN_ASSERT_HANDSHAKE(rd0_ar, rd0_arvalid_o, rd0_arready_i, rd0_ar_o)
  `MTN_ASSERT_HANDSHAKE(rd1_ar, rd1_arvalid_o, rd1_arready_i, rd1_ar_o)
  `MTN_ASSERT_HANDSHAKE(wr_aw, wr_awvalid_o, wr_awready_i, wr_aw_o)
  `MTN_ASSERT_HANDSHAKE(wr_w, wr_wvalid_o, wr_wready_i, wr_w_o)
  `MTN_ASSERT_KNOWN(irq_known, irq_o)
  `MTN_ASSERT_KNOWN(pready_known, pready_o)

  // Only the side of the running direction talks to the banks and the writer
  `MTN_ASSERT(
      idle_side_quiet,
      downlink ? !(demap_commit_valid || demap_llr_valid || demap_rep_valid) : !(norm_commit_valid || norm_smp_valid || norm_rep_valid))

endmodule
