// =============================================================================
// mtn_former.sv
// Filter former unit top
// =============================================================================

`include "mtn_assert.svh"

module mtn_former
  import mtn_pkg::*;
  import mtn_former_pkg::*;
(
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
    // H buffer
    output logic                                 hbuf_read_en_o,
    output logic         [       HSlotWidth-1:0] hbuf_read_slot_o,
    output logic         [AntennaIndexWidth-1:0] hbuf_read_row_o,
    input  beat16_t                              hbuf_read_data_i,
    output logic                                 hslot_release_o,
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

  localparam int unsigned GainCountWidth = $clog2(GainDepth + 1);

  logic [LayerCountWidth-1:0] layers;
  logic [AntennaIndexWidth:0] antennas;
  logic [               15:0] es;

  assign layers   = job_ctx_i.tmpl.layers;
  assign antennas = job_ctx_i.antenna_count;
  assign es       = job_ctx_i.tmpl.es;

  // ===========================================================================
  // G store
  // ===========================================================================

  logic                               g_pop;
  logic                               g_pop_valid;
  row18_t                             g_pop_row;
  logic signed [   ExponentWidth-1:0] g_pop_exponent;
  logic        [GStoreCountWidth-1:0] g_count;

  mtn_g_store u_g_store (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (job_clear_i),
      .g_valid_i     (g_valid_i),
      .g_i           (g_i),
      .g_ready_o     (g_ready_o),
      .pop_i         (g_pop),
      .pop_valid_o   (g_pop_valid),
      .pop_row_o     (g_pop_row),
      .pop_exponent_o(g_pop_exponent),
      .count_o       (g_count)
  );

  // ===========================================================================
  // Triangular stage
  // ===========================================================================

  logic                               gain_push;
  gain_row_t                          gain_row;
  logic                               gain_in_ready;
  logic         [ GainCountWidth-1:0] gain_count;
  logic                               slot_free;
  matrix18_t                          slot_write_matrix;
  logic                               slot_row_write;
  logic         [LayerIndexWidth-1:0] slot_row_index;
  row18_t                             slot_row_data;
  logic                               slot_layer_write;
  logic         [LayerIndexWidth-1:0] slot_layer_index;
  logic         [     ShiftWidth-1:0] slot_layer_w_exp;
  logic         [    AmountWidth-1:0] slot_layer_shift;
  logic                               slot_commit;
  group_tag_t                         slot_commit_tag;
  group_flags_t                       slot_commit_flags;

  mtn_tri_stage u_tri_stage (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (job_clear_i),
      .layers_i           (layers),
      .es_i               (es),
      .l_valid_i          (l_valid_i),
      .l_i                (l_i),
      .l_ready_o          (l_ready_o),
      .g_pop_o            (g_pop),
      .g_pop_valid_i      (g_pop_valid),
      .g_pop_row_i        (g_pop_row),
      .g_pop_exponent_i   (g_pop_exponent),
      .g_count_i          (g_count),
      .gain_push_o        (gain_push),
      .gain_row_o         (gain_row),
      .gain_empty_i       (gain_count == '0),
      .slot_free_i        (slot_free),
      .slot_matrix_i      (slot_write_matrix),
      .slot_row_write_o   (slot_row_write),
      .slot_row_index_o   (slot_row_index),
      .slot_row_data_o    (slot_row_data),
      .slot_layer_write_o (slot_layer_write),
      .slot_layer_index_o (slot_layer_index),
      .slot_layer_w_exp_o (slot_layer_w_exp),
      .slot_layer_shift_o (slot_layer_shift),
      .slot_commit_o      (slot_commit),
      .slot_commit_tag_o  (slot_commit_tag),
      .slot_commit_flags_o(slot_commit_flags)
  );

  // ===========================================================================
  // Gain rows
  // ===========================================================================

  mtn_fifo #(
      .Width($bits(gain_row_t)),
      .Depth(GainDepth)
  ) u_gain_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (job_clear_i),
      .in_valid_i (gain_push),
      .in_ready_o (gain_in_ready),
      .in_data_i  (gain_row),
      .out_valid_o(gain_valid_o),
      .out_ready_i(gain_ready_i),
      .out_data_o (gain_o),
      .count_o    (gain_count)
  );

  // ===========================================================================
  // Y slots
  // ===========================================================================

  logic       slot_read_valid;
  matrix18_t  slot_read_matrix;
  slot_meta_t slot_read_meta;
  logic       slot_release;

  mtn_y_slots u_y_slots (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (job_clear_i),
      .write_free_o  (slot_free),
      .row_write_i   (slot_row_write),
      .row_index_i   (slot_row_index),
      .row_data_i    (slot_row_data),
      .layer_write_i (slot_layer_write),
      .layer_index_i (slot_layer_index),
      .layer_w_exp_i (slot_layer_w_exp),
      .layer_shift_i (slot_layer_shift),
      .commit_i      (slot_commit),
      .commit_tag_i  (slot_commit_tag),
      .commit_flags_i(slot_commit_flags),
      .write_matrix_o(slot_write_matrix),
      .read_valid_o  (slot_read_valid),
      .read_matrix_o (slot_read_matrix),
      .read_meta_o   (slot_read_meta),
      .release_i     (slot_release)
  );

  // ===========================================================================
  // Product stage
  // ===========================================================================

  mtn_product_stage u_product_stage (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (job_clear_i),
      .antennas_i        (antennas),
      .layers_i          (layers),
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
  logic both_accepted;

  assign l_stall       = l_valid_i && !l_ready_o && !job_clear_i;
  assign g_stall       = g_valid_i && !g_ready_o && !job_clear_i;
  assign gain_stall    = gain_valid_o && !gain_ready_i && !job_clear_i;
  assign info_stall    = info_valid_o && !info_ready_i && !job_clear_i;
  assign both_accepted = l_valid_i && l_ready_o && g_valid_i && g_ready_o && !job_clear_i;
`endif

  `MTN_ASSERT(former_l_in_hold, l_stall |=> l_valid_i && $stable(l_i))
  `MTN_ASSERT(former_g_in_hold, g_stall |=> g_valid_i && $stable(g_i))
  `MTN_ASSERT(former_gain_out_hold, gain_stall |=> gain_valid_o && $stable(gain_o))
  `MTN_ASSERT(former_info_out_hold, info_stall |=> info_valid_o && $stable(info_o))
  `MTN_ASSERT(former_gain_no_overflow, gain_push |-> gain_in_ready)
  `MTN_ASSERT(former_g_not_behind, both_accepted |-> (l_i.tag.seq <= g_i.tag.seq))
  `MTN_ASSERT_KNOWN(former_known_controls, {l_ready_o, g_ready_o, gain_valid_o, info_valid_o,
                                            coef_write_valid_o, bank_claim_o, hslot_release_o,
                                            hbuf_read_en_o})
  `MTN_COVER(former_gain_stall, gain_valid_o && !gain_ready_i)
  `MTN_COVER(former_g_ahead, g_count > GStoreCountWidth'(2 * MaxLayers))

endmodule
