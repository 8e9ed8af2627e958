// =============================================================================
// mtn_template_bank.sv
// Staging and live copies of the job templates
// =============================================================================

`include "mtn_assert.svh"

module mtn_template_bank
  import mtn_pkg::*;
  import mtn_regs_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               write_en_i,
    input  logic      [TemplateIndexWidth-1:0] write_index_i,
    input  logic      [ TemplateWordWidth-1:0] write_word_i,
    input  logic      [      ApbDataWidth-1:0] write_data_i,
    input  logic                               commit_en_i,
    input  logic      [TemplateIndexWidth-1:0] commit_index_i,
    input  logic      [TemplateIndexWidth-1:0] read_index_i,
    input  logic      [ TemplateWordWidth-1:0] read_word_i,
    output logic      [      ApbDataWidth-1:0] read_data_o,
    input  logic      [TemplateIndexWidth-1:0] live_index_i,
    output template_t                          live_o
);

  template_words_t staging_q[Templates];
  template_t       live_q   [Templates];

  // Staging copy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int index = 0; index < Templates; index++) begin
        staging_q[index] <= '0;
      end
    end else if (write_en_i) begin
      staging_q[write_index_i][write_word_i] <= write_data_i;
    end
  end

  // Live copy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int index = 0; index < Templates; index++) begin
        live_q[index] <= '0;
      end
    end else if (commit_en_i) begin
      live_q[commit_index_i] <= decode_template(staging_q[commit_index_i]);
    end
  end

  // The word index spans 16 words, of which the staging copy holds nine.
  // The others read as zero, so that no read passes the end of the array.
  assign read_data_o = (read_word_i < TemplateWordWidth'(TemplateWords)) ?
                       staging_q[read_index_i][read_word_i] : '0;
  assign live_o = live_q[live_index_i];

  // A write and a commit come from separate APB accesses
  `MTN_ASSERT(template_write_or_commit, !(write_en_i && commit_en_i))
  `MTN_ASSERT(template_word_mapped,
              write_en_i |-> (write_word_i < TemplateWordWidth'(TemplateWords)))
  `MTN_ASSERT_KNOWN(template_live_known, live_o)

endmodule
