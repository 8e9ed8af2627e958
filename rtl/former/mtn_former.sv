// =============================================================================
// mtn_former.sv
// Filter former unit top
// =============================================================================

`include "mtn_assert.svh"

module mtn_former
  import mtn_pkg::*;
  import mtn_former_pkg::*;
  import mtn_round_pkg::*;
#(
    parameter int unsigned        MaxM       = MaxLayers,
    parameter logic        [31:0] NoiseLevel = WhitenedNoise
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  job_ctx_t                             job_ctx_i,
    input  logic                                 job_clear_i,
    // Cholesky rows
    input  logic                                 l_valid_i,
    input  chol_row_t                            l_i,
    output logic                                 l_ready_o,
    // Gram G rows
    input  logic                                 g_valid_i,
    input  gram_row_t                            g_i,
    output logic                                 g_ready_o,
    // Neumann and matched-filter rows
    input  logic                                 inv_valid_i,
    input  inv_row_t                             inv_i,
    output logic                                 inv_ready_o,
    // H buffer
    output logic                                 hbuf_read_en_o,
    output logic         [       HSlotWidth-1:0] hbuf_read_slot_o,
    output logic         [AntennaIndexWidth-1:0] hbuf_read_row_o,
    input  beat16_t                              hbuf_read_data_i,
    output logic                                 hslot_release_o,
    // Slot messages of the whitening array
    input  logic                                 bdone_valid_i,
    input  bdone_t                               bdone_i,
    output logic                                 bdone_ready_o,
    // Filter banks
    input  logic                                 free_bank_valid_i,
    input  logic         [        BankWidth-1:0] free_bank_i,
    output logic                                 bank_claim_o,
    output logic                                 coef_write_valid_o,
    output coef_write_t                          coef_write_o,
    // Demapper
    output logic                                 gain_valid_o,
    output gain_row_t                            gain_o,
    input  logic                                 gain_ready_i,
    output logic                                 info_valid_o,
    output filter_info_t                         info_o,
    input  logic                                 info_ready_i
);

  logic [LayerCountWidth-1:0] layers;
  logic [AntennaIndexWidth:0] antennas;
  logic [               15:0] es_q;
  logic [               31:0] noise_q;
  logic [               15:0] load_step_q;
  logic                       downlink;

  assign layers   = job_ctx_i.tmpl.layers;
  assign antennas = job_ctx_i.antenna_count;
  assign downlink = (job_ctx_i.tmpl.direction == DIR_DOWNLINK);

  // The triangular stage first multiplies by these a group of rows after the
  // job starts, so they are registered to keep the multiplies off the port.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      es_q        <= '0;
      noise_q     <= '0;
      load_step_q <= '0;
    end else begin
      es_q        <= job_ctx_i.tmpl.es;
      noise_q     <= job_ctx_i.tmpl.noise;
      load_step_q <= job_ctx_i.tmpl.load_step;
    end
  end

  // ===========================================================================
  // G store
  // ===========================================================================

  logic                               g_pop;
  cplx18_t     [            MaxM-1:0] g_pop_row;
  logic signed [   ExponentWidth-1:0] g_pop_exponent;
  logic        [GStoreCountWidth-1:0] g_count;

  mtn_g_store #(
      .MaxM(MaxM)
  ) u_g_store (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (job_clear_i),
      .g_valid_i     (g_valid_i),
      .g_i           (g_i),
      .g_ready_o     (g_ready_o),
      .pop_i         (g_pop),
      .pop_row_o     (g_pop_row),
      .pop_exponent_o(g_pop_exponent),
      .count_o       (g_count)
  );

  // ===========================================================================
  // Triangular stage
  // ===========================================================================

  logic                               tri_request;
  logic         [       SeqWidth-1:0] tri_seq;
  logic                               tri_grant;
  logic                               tri_row_valid;
  logic         [LayerIndexWidth-1:0] tri_row_index;
  cplx18_t      [           MaxM-1:0] tri_y_row;
  cplx18_t      [           MaxM-1:0] tri_k_row;
  logic                               tri_diag_valid;
  logic         [LayerIndexWidth-1:0] tri_diag_index;
  cplx18_t                            tri_diag;
  logic                               tri_layer_valid;
  logic         [LayerIndexWidth-1:0] tri_layer_index;
  logic         [     ShiftWidth-1:0] tri_layer_w_exp;
  logic         [    AmountWidth-1:0] tri_layer_shift;
  logic         [      MantWidth-1:0] tri_layer_noise_mant;
  logic         [  NoiseExpWidth-1:0] tri_layer_noise_exp;
  logic                               tri_commit;
  group_tag_t                         tri_commit_tag;
  group_flags_t                       tri_commit_flags;

  mtn_tri_stage #(
      .MaxM      (MaxM),
      .NoiseLevel(NoiseLevel)
  ) u_tri_stage (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (job_clear_i),
      .layers_i          (layers),
      .es_i              (es_q),
      .noise_i           (noise_q),
      .load_step_i       (load_step_q),
      .l_valid_i         (l_valid_i),
      .l_i               (l_i),
      .l_ready_o         (l_ready_o),
      .g_pop_o           (g_pop),
      .g_pop_row_i       (g_pop_row),
      .g_pop_exponent_i  (g_pop_exponent),
      .g_count_i         (g_count),
      .out_request_o     (tri_request),
      .out_seq_o         (tri_seq),
      .out_grant_i       (tri_grant),
      .row_valid_o       (tri_row_valid),
      .row_index_o       (tri_row_index),
      .y_row_o           (tri_y_row),
      .k_row_o           (tri_k_row),
      .diag_valid_o      (tri_diag_valid),
      .diag_index_o      (tri_diag_index),
      .diag_o            (tri_diag),
      .layer_valid_o     (tri_layer_valid),
      .layer_index_o     (tri_layer_index),
      .layer_w_exp_o     (tri_layer_w_exp),
      .layer_shift_o     (tri_layer_shift),
      .layer_noise_mant_o(tri_layer_noise_mant),
      .layer_noise_exp_o (tri_layer_noise_exp),
      .commit_o          (tri_commit),
      .commit_tag_o      (tri_commit_tag),
      .commit_flags_o    (tri_commit_flags)
  );

  // ===========================================================================
  // Group slots
  // ===========================================================================

  logic                            slot_read_head;
  logic                            slot_read_valid;
  cplx18_t    [MaxM-1:0][MaxM-1:0] slot_read_matrix;
  slot_meta_t                      slot_read_meta;
  logic                            slot_release;

  mtn_group_slots #(
      .MaxM(MaxM)
  ) u_group_slots (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .clear_i               (job_clear_i),
      .layers_i              (layers),
      .downlink_i            (downlink),
      .tri_request_i         (tri_request),
      .tri_seq_i             (tri_seq),
      .tri_grant_o           (tri_grant),
      .tri_row_valid_i       (tri_row_valid),
      .tri_row_index_i       (tri_row_index),
      .tri_y_row_i           (tri_y_row),
      .tri_k_row_i           (tri_k_row),
      .tri_diag_valid_i      (tri_diag_valid),
      .tri_diag_index_i      (tri_diag_index),
      .tri_diag_i            (tri_diag),
      .tri_layer_valid_i     (tri_layer_valid),
      .tri_layer_index_i     (tri_layer_index),
      .tri_layer_w_exp_i     (tri_layer_w_exp),
      .tri_layer_shift_i     (tri_layer_shift),
      .tri_layer_noise_mant_i(tri_layer_noise_mant),
      .tri_layer_noise_exp_i (tri_layer_noise_exp),
      .tri_commit_i          (tri_commit),
      .tri_commit_tag_i      (tri_commit_tag),
      .tri_commit_flags_i    (tri_commit_flags),
      .inv_valid_i           (inv_valid_i),
      .inv_i                 (inv_i),
      .inv_ready_o           (inv_ready_o),
      .read_head_o           (slot_read_head),
      .read_valid_o          (slot_read_valid),
      .read_matrix_o         (slot_read_matrix),
      .read_meta_o           (slot_read_meta),
      .release_i             (slot_release),
      .gain_valid_o          (gain_valid_o),
      .gain_o                (gain_o),
      .gain_ready_i          (gain_ready_i)
  );

  // ===========================================================================
  // Product stage
  // ===========================================================================

  mtn_product_stage #(
      .MaxM(MaxM)
  ) u_product_stage (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (job_clear_i),
      .antennas_i        (antennas),
      .layers_i          (layers),
      .irc_enable_i      (job_ctx_i.tmpl.irc_enable),
      .bdone_valid_i     (bdone_valid_i),
      .bdone_i           (bdone_i),
      .bdone_ready_o     (bdone_ready_o),
      .slot_head_i       (slot_read_head),
      .slot_valid_i      (slot_read_valid),
      .slot_matrix_i     (slot_read_matrix),
      .slot_meta_i       (slot_read_meta),
      .slot_release_o    (slot_release),
      .hbuf_read_en_o    (hbuf_read_en_o),
      .hbuf_read_slot_o  (hbuf_read_slot_o),
      .hbuf_read_row_o   (hbuf_read_row_o),
      .hbuf_read_data_i  (hbuf_read_data_i),
      .hslot_release_o   (hslot_release_o),
      .free_bank_valid_i (free_bank_valid_i),
      .free_bank_i       (free_bank_i),
      .bank_claim_o      (bank_claim_o),
      .coef_write_valid_o(coef_write_valid_o),
      .coef_write_o      (coef_write_o),
      .info_valid_o      (info_valid_o),
      .info_o            (info_o),
      .info_ready_i      (info_ready_i)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Every stream restarts on a job clear, so the hold checks skip that cycle
  logic l_stall;
  logic g_stall;
  logic gain_stall;
  logic info_stall;
  logic inv_stall;
  logic bdone_stall;

  assign l_stall     = l_valid_i && !l_ready_o && !job_clear_i;
  assign g_stall     = g_valid_i && !g_ready_o && !job_clear_i;
  assign gain_stall  = gain_valid_o && !gain_ready_i && !job_clear_i;
  assign info_stall  = info_valid_o && !info_ready_i && !job_clear_i;
  assign inv_stall   = inv_valid_i && !inv_ready_o && !job_clear_i;
  assign bdone_stall = bdone_valid_i && !bdone_ready_o && !job_clear_i;
`endif

  `MTN_ASSERT(former_l_in_hold, l_stall |=> l_valid_i && $stable(l_i))
  `MTN_ASSERT(former_g_in_hold, g_stall |=> g_valid_i && $stable(g_i))
  `MTN_ASSERT(former_gain_out_hold, gain_stall |=> gain_valid_o && $stable(gain_o))
  `MTN_ASSERT(former_info_out_hold, info_stall |=> info_valid_o && $stable(info_o))
  `MTN_ASSERT(former_inv_in_hold, inv_stall |=> inv_valid_i && $stable(inv_i))
  `MTN_ASSERT(former_bdone_in_hold, bdone_stall |=> bdone_valid_i && $stable(bdone_i))
  `MTN_ASSERT_KNOWN(former_known_controls, {l_ready_o, g_ready_o, gain_valid_o, info_valid_o,
                                            coef_write_valid_o, bank_claim_o, hslot_release_o,
                                            hbuf_read_en_o, inv_ready_o, bdone_ready_o})
  `MTN_COVER(former_gain_stall, gain_valid_o && !gain_ready_i)

endmodule
