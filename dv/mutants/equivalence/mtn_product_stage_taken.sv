// =============================================================================
// mtn_product_stage_taken.sv
// Product stage with write data seen only when valid
// =============================================================================

module mtn_product_stage_taken
  import mtn_pkg::*;
  import mtn_former_pkg::*;
(
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                clear_i,
    input  logic         [  AntennaIndexWidth:0]                antennas_i,
    input  logic         [  LayerCountWidth-1:0]                layers_i,
    input  logic                                                irc_enable_i,
    input  logic                                                bdone_valid_i,
    input  bdone_t                                              bdone_i,
    output logic                                                bdone_ready_o,
    input  logic                                                slot_head_i,
    input  logic                                                slot_valid_i,
    input  cplx18_t      [        MaxLayers-1:0][MaxLayers-1:0] slot_matrix_i,
    input  slot_meta_t                                          slot_meta_i,
    output logic                                                slot_release_o,
    output logic                                                hbuf_read_en_o,
    output logic         [       HSlotWidth-1:0]                hbuf_read_slot_o,
    output logic         [AntennaIndexWidth-1:0]                hbuf_read_row_o,
    input  beat16_t                                             hbuf_read_data_i,
    output logic                                                hslot_release_o,
    input  logic                                                free_bank_valid_i,
    input  logic         [        BankWidth-1:0]                free_bank_i,
    output logic                                                bank_claim_o,
    output logic                                                coef_write_valid_o,
    output coef_write_t                                         coef_write_o,
    output logic                                                info_valid_o,
    output filter_info_t                                        info_o,
    input  logic                                                info_ready_i
);

  coef_write_t coef_write;

  mtn_product_stage u_stage (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear_i),
      .antennas_i        (antennas_i),
      .layers_i          (layers_i),
      .irc_enable_i      (irc_enable_i),
      .bdone_valid_i     (bdone_valid_i),
      .bdone_i           (bdone_i),
      .bdone_ready_o     (bdone_ready_o),
      .slot_head_i       (slot_head_i),
      .slot_valid_i      (slot_valid_i),
      .slot_matrix_i     (slot_matrix_i),
      .slot_meta_i       (slot_meta_i),
      .slot_release_o    (slot_release_o),
      .hbuf_read_en_o    (hbuf_read_en_o),
      .hbuf_read_slot_o  (hbuf_read_slot_o),
      .hbuf_read_row_o   (hbuf_read_row_o),
      .hbuf_read_data_i  (hbuf_read_data_i),
      .hslot_release_o   (hslot_release_o),
      .free_bank_valid_i (free_bank_valid_i),
      .free_bank_i       (free_bank_i),
      .bank_claim_o      (bank_claim_o),
      .coef_write_valid_o(coef_write_valid_o),
      .coef_write_o      (coef_write),
      .info_valid_o      (info_valid_o),
      .info_o            (info_o),
      .info_ready_i      (info_ready_i)
  );

  // The filter banks ignore a write's address and data while its valid is
  // low, so the proof compares them only with the valid
  assign coef_write_o = coef_write_valid_o ? coef_write : '0;

endmodule
