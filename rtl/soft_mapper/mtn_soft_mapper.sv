// =============================================================================
// mtn_soft_mapper.sv
// Soft mapper of soft-input PIC jobs
// =============================================================================

`include "mtn_assert.svh"

module mtn_soft_mapper
  import mtn_pkg::*;
  import mtn_soft_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // The job's PIC, layer, group and symbol fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_ctx_t                            job_ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                job_start_i,
    input  logic                                job_clear_i,
    input  logic                                prior_valid_i,
    input  prior_beat_t                         prior_i,
    output logic                                prior_ready_o,
    input  logic                                reserve_i,
    output logic                                reserve_ready_o,
    output logic          [       SeqWidth-1:0] reserve_seq_o,
    output logic          [ SoftCountWidth-1:0] fifo_free_o,
    output logic          [StoreCountWidth-1:0] store_count_o,
    input  logic                                free_i,
    input  logic          [       SeqWidth-1:0] free_seq_i,
    input  logic                                scale_read_en_i,
    input  logic          [       SeqWidth-1:0] scale_read_seq_i,
    output logic                                scale_valid_o,
    output scale_consts_t                       scale_o,
    input  logic                                inv_read_en_i,
    input  logic          [       SeqWidth-1:0] inv_read_seq_i,
    output logic                                inv_valid_o,
    output inv_consts_t                         inv_o,
    input  logic                                ratio_read_en_i,
    input  logic          [       SeqWidth-1:0] ratio_read_seq_i,
    output logic                                ratio_valid_o,
    output ratio_consts_t                       ratio_o,
    output logic                                soft_valid_o,
    output soft_symbol_t                        soft_o,
    output logic          [       SeqWidth-1:0] soft_seq_o,
    output logic                                soft_last_o,
    input  logic                                soft_ready_i,
    output logic                                const_done_o,
    output logic          [       SeqWidth-1:0] const_done_seq_o
);

  // ===========================================================================
  // Job
  // ===========================================================================

  soft_job_t                            job_q;
  logic                                 running_q;
  logic      [      MaxLayers-1:0][2:0] bits;
  logic      [LayerIndexWidth-1:0]      prefix_layer_q;
  logic                                 prefix_done_q;

  always_comb begin
    for (int m = 0; m < MaxLayers; m++) begin
      bits[m] = coord_bits(job_ctx_i.tmpl.modulation[m]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q      <= 1'b0;
      prefix_layer_q <= '0;
      prefix_done_q  <= 1'b0;
    end else if (job_clear_i) begin
      running_q      <= 1'b0;
      prefix_layer_q <= '0;
      prefix_done_q  <= 1'b0;
    end else if (job_start_i) begin
      running_q      <= job_ctx_i.tmpl.pic_enable;
      prefix_layer_q <= '0;
      prefix_done_q  <= 1'b0;
    end else if (running_q && !prefix_done_q) begin
      prefix_layer_q <= prefix_layer_q + 1'b1;
      prefix_done_q  <= (prefix_layer_q == LayerIndexWidth'(MaxLayers - 2));
    end
  end

  // The first record byte of every layer, one layer a cycle after job start,
  // well before the job table is filled
  always_ff @(posedge clk_i) begin
    if (job_start_i) begin
      job_q.pic             <= job_ctx_i.tmpl.pic_enable;
      job_q.layers          <= job_ctx_i.tmpl.layers;
      job_q.bits            <= bits;
      job_q.first_byte[0]   <= '0;
      job_q.record_bytes    <= RecordWidth'(job_ctx_i.record_bytes);
      job_q.group_size      <= job_ctx_i.tmpl.group_size;
      job_q.last_group_size <= job_ctx_i.last_group_size;
      job_q.symbols         <= job_ctx_i.desc.symbol_count;
      job_q.last_group      <= job_ctx_i.group_count - 1'b1;
    end else if (running_q && !prefix_done_q) begin
      job_q.first_byte[prefix_layer_q+1'b1] <= job_q.first_byte[prefix_layer_q] +
          ((LayerCountWidth'(prefix_layer_q) < job_q.layers) ?
           FirstByteWidth'({job_q.bits[prefix_layer_q], 1'b0}) : '0);
    end
  end

`ifndef SYNTHESIS
  logic [RecordWidth-1:0] record_total;

  always_comb begin
    record_total = '0;
    for (int m = 0; m < MaxLayers; m++) begin
      if (LayerCountWidth'(m) < job_ctx_i.tmpl.layers) begin
        record_total = record_total + RecordWidth'({bits[m], 1'b0});
      end
    end
  end
`endif

  // ===========================================================================
  // Job table
  // ===========================================================================

  logic                                table_ready;
  logic [CodeCount-1:0][TMagWidth-1:0] code_table;

  mtn_soft_table u_table (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(job_clear_i),
      .start_i(job_start_i && job_ctx_i.tmpl.pic_enable),
      .scale_i(job_ctx_i.tmpl.prior_scale),
      .ready_o(table_ready),
      .table_o(code_table)
  );

  // ===========================================================================
  // Records
  // ===========================================================================

  logic                           credit_return;
  logic                           slice_valid;
  logic      [BeatBytes-1:0][7:0] slice;
  logic                           slice_half;
  logic                           slice_end;
  soft_tag_t                      slice_tag;

  mtn_soft_unpack u_unpack (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (job_clear_i),
      .job_i          (job_q),
      .enable_i       (running_q && table_ready && prefix_done_q),
      .reserve_seq_i  (reserve_seq_o),
      .prior_valid_i  (prior_valid_i),
      .prior_i        (prior_i),
      .prior_ready_o  (prior_ready_o),
      .credit_return_i(credit_return),
      .slice_valid_o  (slice_valid),
      .slice_o        (slice),
      .slice_half_o   (slice_half),
      .slice_end_o    (slice_end),
      .slice_tag_o    (slice_tag)
  );

  logic                                         record_valid;
  logic signed [RecordMaxBytes-1:0][TWidth-1:0] record_t;
  soft_tag_t                                    record_tag;

  mtn_soft_lookup u_lookup (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (job_clear_i),
      .table_i       (code_table),
      .slice_valid_i (slice_valid),
      .slice_i       (slice),
      .slice_half_i  (slice_half),
      .slice_end_i   (slice_end),
      .slice_tag_i   (slice_tag),
      .record_valid_o(record_valid),
      .record_o      (record_t),
      .record_tag_o  (record_tag)
  );

  // ===========================================================================
  // Soft symbols and variances
  // ===========================================================================

  logic                                        re_valid;
  soft_symbol_t                                re_xbar;
  logic         [MaxLayers-1:0][UnitWidth-1:0] re_unit;
  soft_tag_t                                   re_tag;

  mtn_soft_moments u_moments (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (job_clear_i),
      .job_i         (job_q),
      .record_valid_i(record_valid),
      .record_i      (record_t),
      .record_tag_i  (record_tag),
      .valid_o       (re_valid),
      .xbar_o        (re_xbar),
      .unit_o        (re_unit),
      .tag_o         (re_tag)
  );

  // ===========================================================================
  // Group sums and constants
  // ===========================================================================

  logic        sums_valid;
  group_sums_t sums;

  mtn_soft_accum u_accum (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (job_clear_i),
      .job_i       (job_q),
      .valid_i     (re_valid),
      .unit_i      (re_unit),
      .tag_i       (re_tag),
      .sums_valid_o(sums_valid),
      .sums_o      (sums),
      .sums_ready_i(credit_return)
  );

  logic                               sums_ready;
  logic                               write_valid;
  logic         [       SeqWidth-1:0] write_seq;
  logic         [LayerIndexWidth-1:0] write_layer;
  logic                               write_last;
  logic         [     ScaleWidth-1:0] write_scale;
  inv_const_t                         write_inv;
  ratio_const_t                       write_ratio;

  assign credit_return = sums_valid && sums_ready;

  mtn_soft_const u_const (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (job_clear_i),
      .layers_i     (job_q.layers),
      .sums_valid_i (sums_valid),
      .sums_i       (sums),
      .sums_ready_o (sums_ready),
      .write_valid_o(write_valid),
      .write_seq_o  (write_seq),
      .write_layer_o(write_layer),
      .write_last_o (write_last),
      .write_scale_o(write_scale),
      .write_inv_o  (write_inv),
      .write_ratio_o(write_ratio)
  );

  // ===========================================================================
  // Reservation of a group: one store entry and its REs in the FIFO
  // ===========================================================================

  logic                      store_ok;
  logic [GroupSizeWidth-1:0] reserve_size;
  logic [  ReCountWidth-1:0] reserve_count;

  assign reserve_size    = (reserve_seq_o == job_q.last_group) ? job_q.last_group_size :
      job_q.group_size;
  assign reserve_count = ReCountWidth'(reserve_size) * ReCountWidth'(job_q.symbols);
  assign reserve_ready_o = running_q && store_ok && (fifo_free_o >= SoftCountWidth'(reserve_count));

  mtn_soft_store u_store (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (job_clear_i),
      .group_count_i   (job_q.last_group + 1'b1),
      .layers_i        (job_q.layers),
      .reserve_i       (reserve_i),
      .store_ok_o      (store_ok),
      .reserve_seq_o   (reserve_seq_o),
      .count_o         (store_count_o),
      .free_i          (free_i),
      .free_seq_i      (free_seq_i),
      .write_valid_i   (write_valid),
      .write_seq_i     (write_seq),
      .write_layer_i   (write_layer),
      .write_last_i    (write_last),
      .write_scale_i   (write_scale),
      .write_inv_i     (write_inv),
      .write_ratio_i   (write_ratio),
      .done_o          (const_done_o),
      .done_seq_o      (const_done_seq_o),
      .scale_read_en_i (scale_read_en_i),
      .scale_read_seq_i(scale_read_seq_i),
      .scale_valid_o   (scale_valid_o),
      .scale_o         (scale_o),
      .inv_read_en_i   (inv_read_en_i),
      .inv_read_seq_i  (inv_read_seq_i),
      .inv_valid_o     (inv_valid_o),
      .inv_o           (inv_o),
      .ratio_read_en_i (ratio_read_en_i),
      .ratio_read_seq_i(ratio_read_seq_i),
      .ratio_valid_o   (ratio_valid_o),
      .ratio_o         (ratio_o)
  );

  mtn_soft_fifo u_fifo (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (job_clear_i),
      .job_i          (job_q),
      .reserve_i      (reserve_i),
      .reserve_count_i(reserve_count),
      .free_o         (fifo_free_o),
      .write_valid_i  (re_valid),
      .write_data_i   (re_xbar),
      .write_tag_i    (re_tag),
      .soft_valid_o   (soft_valid_o),
      .soft_o         (soft_o),
      .soft_seq_o     (soft_seq_o),
      .soft_last_o    (soft_last_o),
      .soft_ready_i   (soft_ready_i)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MTN_ASSERT(mapper_reserve_ready, reserve_i |-> reserve_ready_o)
  `MTN_ASSERT(mapper_free_running, free_i |-> running_q)
  `MTN_ASSERT(mapper_prior_running, prior_valid_i |-> running_q)
  `MTN_ASSERT(mapper_start_idle, job_start_i |-> !running_q)
  `MTN_ASSERT(mapper_record_size, running_q |-> (job_q.record_bytes == record_total))
  `MTN_ASSERT(mapper_job_known, running_q && prefix_done_q |-> !$isunknown(job_q))
  `MTN_ASSERT_KNOWN(mapper_prior_valid_known, prior_valid_i)
  `MTN_ASSERT_KNOWN(mapper_soft_ready_known, soft_ready_i)

endmodule
