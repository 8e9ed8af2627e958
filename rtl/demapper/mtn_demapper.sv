// =============================================================================
// mtn_demapper.sv
// SINR, demapper, LLR packer and group report
// =============================================================================

`include "mtn_assert.svh"

module mtn_demapper
  import mtn_pkg::*;
  import mtn_demap_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input job_ctx_t job_ctx_i,
    input logic     job_start_i,
    input logic     job_clear_i,

    // Per-group inputs from the former
    input  logic         gain_valid_i,
    input  gain_row_t    gain_i,
    output logic         gain_ready_o,
    input  logic         info_valid_i,
    input  filter_info_t info_i,
    output logic         info_ready_o,

    // Commit to the filter application
    output logic    commit_valid_o,
    output commit_t commit_o,

    // RE stream
    input  logic                         re_valid_i,
    input  re_out_t                      re_i,
    output logic                         re_ready_o,
    input  group_const_t                 bank_const_i        [FilterBanks],
    output logic                         bank_release_valid_o,
    output logic         [BankWidth-1:0] bank_release_o,

    // Write side
    output logic         wr_llr_valid_o,
    output wr_beat_t     wr_llr_o,
    input  logic         wr_llr_ready_i,
    output logic         wr_rep_valid_o,
    output wr_beat_t     wr_rep_o,
    input  logic         wr_rep_ready_i,
    output logic         output_done_o,
    output logic         group_event_valid_o,
    output group_flags_t group_event_flags_o
);

  typedef struct packed {
    logic [BankWidth-1:0]    bank;
    logic                    last_of_group;
    logic                    last_of_chunk;
    logic                    last_of_job;
    logic [AxiAddrWidth-1:0] addr;
  } stage_tag_t;

  // ===========================================================================
  // Job constants
  // ===========================================================================

  logic        [LayerCountWidth-1:0] layers_q;
  modulation_e [      MaxLayers-1:0] modulation_q;
  logic        [               15:0] es_q;
  logic        [               31:0] noise_q;
  logic        [               15:0] llr_scale_q;
  logic        [               15:0] mu_min_q;
  logic        [   AxiAddrWidth-1:0] report_base_q;
  logic        [   AxiAddrWidth-1:0] output_stride_q;
  logic        [                7:0] record_bytes_q;
  logic                              clear;

  assign clear = job_clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      layers_q        <= '0;
      modulation_q    <= '0;
      es_q            <= '0;
      noise_q         <= '0;
      llr_scale_q     <= '0;
      mu_min_q        <= '0;
      report_base_q   <= '0;
      output_stride_q <= '0;
      record_bytes_q  <= '0;
    end else begin
      layers_q        <= job_ctx_i.tmpl.layers;
      modulation_q    <= job_ctx_i.tmpl.modulation;
      es_q            <= job_ctx_i.tmpl.es;
      noise_q         <= job_ctx_i.tmpl.noise;
      llr_scale_q     <= job_ctx_i.tmpl.llr_scale;
      mu_min_q        <= job_ctx_i.tmpl.mu_min;
      report_base_q   <= job_ctx_i.desc.report_base;
      output_stride_q <= job_ctx_i.desc.output_stride;
      record_bytes_q  <= job_ctx_i.record_bytes;
    end
  end

  // ===========================================================================
  // Per-group part
  // ===========================================================================

  logic last_commit;
  logic report_last_done;

  mtn_sinr u_sinr (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (clear),
      .layers_i           (layers_q),
      .modulation_i       (modulation_q),
      .es_i               (es_q),
      .noise_i            (noise_q),
      .llr_scale_i        (llr_scale_q),
      .mu_min_i           (mu_min_q),
      .report_base_i      (report_base_q),
      .gain_valid_i       (gain_valid_i),
      .gain_i             (gain_i),
      .gain_ready_o       (gain_ready_o),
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
  // Record addresses
  // ===========================================================================

  // One copy of the advance enable for each LLR unit and its z register, and
  // one for the stage tags
  localparam int unsigned AdvanceCopies = MaxLayers + 1;

  logic [AdvanceCopies-1:0] advance_copies;
  logic                     advance;

  assign advance = advance_copies[MaxLayers];

  logic                    active_q;
  logic                    re_take;
  logic [AxiAddrWidth-1:0] record_addr_q;
  logic [AxiAddrWidth-1:0] chunk_start_q;
  logic [AxiAddrWidth-1:0] group_start_q;
  logic [AxiAddrWidth-1:0] group_next_q;

  // No RE is taken while the unit is in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign re_ready_o = advance && active_q;
  assign re_take    = re_valid_i && re_ready_o;

  // group_next_q holds the group start plus the chunk so far and one more
  // record, so that the next group starts without two adders in a row
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_addr_q <= '0;
      chunk_start_q <= '0;
      group_start_q <= '0;
      group_next_q  <= '0;
    end else if (job_start_i) begin
      record_addr_q <= job_ctx_i.desc.output_base;
      chunk_start_q <= job_ctx_i.desc.output_base;
      group_start_q <= job_ctx_i.desc.output_base;
      group_next_q  <= job_ctx_i.desc.output_base + AxiAddrWidth'(job_ctx_i.record_bytes);
    end else if (re_take) begin
      if (re_i.tag.last_of_group) begin
        record_addr_q <= group_next_q;
        chunk_start_q <= group_next_q;
        group_start_q <= group_next_q;
        group_next_q  <= group_next_q + AxiAddrWidth'(record_bytes_q);
      end else if (re_i.tag.last_of_chunk) begin
        record_addr_q <= chunk_start_q + output_stride_q;
        chunk_start_q <= chunk_start_q + output_stride_q;
        group_next_q  <= group_start_q + AxiAddrWidth'(record_bytes_q);
      end else begin
        record_addr_q <= record_addr_q + AxiAddrWidth'(record_bytes_q);
        group_next_q  <= group_next_q + AxiAddrWidth'(record_bytes_q);
      end
    end
  end

  // ===========================================================================
  // RE pipeline
  // ===========================================================================

  logic       [ ReStages-1:0] valid_q;
  stage_tag_t [ ReStages-1:0] tag_q;
  cplx40_t    [MaxLayers-1:0] z_q;
  layer_llr_t [MaxLayers-1:0] llr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else if (advance) begin
      valid_q <= {valid_q[ReStages-2:0], re_take};
    end
  end

  stage_tag_t entry;

  assign entry.bank          = re_i.tag.bank;
  assign entry.last_of_group = re_i.tag.last_of_group;
  assign entry.last_of_chunk = re_i.tag.last_of_chunk;
  assign entry.last_of_job   = re_i.tag.last_of_job;
  assign entry.addr          = record_addr_q;

  always_ff @(posedge clk_i) begin
    if (advance) begin
      tag_q <= {tag_q[ReStages-2:0], entry};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int layer = 0; layer < MaxLayers; layer++) begin
      if (advance_copies[layer]) begin
        z_q[layer] <= re_i.z[layer];
      end
    end
  end

  // Bank constants of the stages that read them
  localparam int unsigned Readers = 5;
  localparam int ReaderStage[Readers] = '{0, 1, 7, 9, 11};

  group_const_t stage_const[Readers];

  always_comb begin
    for (int r = 0; r < Readers; r++) begin
      unique case (tag_q[ReaderStage[r]].bank)
        2'd1:    stage_const[r] = bank_const_i[1];
        2'd2:    stage_const[r] = bank_const_i[2];
        default: stage_const[r] = bank_const_i[0];
      endcase
    end
  end

  for (genvar i = 0; i < MaxLayers; i++) begin : g_layer
    mtn_llr u_llr (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .enable_i     (advance_copies[i]),
        .stage_valid_i(valid_q),
        .modulation_i (modulation_q[i]),
        .z_i          (z_q[i]),
        .scale_shift_i(stage_const[0].layer[i].scale_shift),
        .scale_mant_i (stage_const[1].layer[i].scale_mant),
        .llr_mant_i   (stage_const[2].layer[i].llr_mant),
        .llr_shift_i  (stage_const[3].layer[i].llr_shift),
        .erase_i      (stage_const[4].layer[i].erase),
        .llr_o        (llr[i])
    );
  end

  // ===========================================================================
  // Bank release
  // ===========================================================================

  logic                 release_valid_q;
  logic [BankWidth-1:0] release_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= 1'b0;
      release_bank_q  <= '0;
    end else if (clear) begin
      release_valid_q <= 1'b0;
    end else begin
      release_valid_q <= advance && valid_q[11] && tag_q[11].last_of_group;
      release_bank_q  <= tag_q[11].bank;
    end
  end

  assign bank_release_valid_o = release_valid_q;
  assign bank_release_o       = release_bank_q;

  // ===========================================================================
  // Packer
  // ===========================================================================

  mtn_llr_packer #(
      .AdvanceCopies(AdvanceCopies)
  ) u_packer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear),
      .layers_i      (layers_q),
      .modulation_i  (modulation_q),
      .record_bytes_i(record_bytes_q),
      .in_valid_i    (valid_q[ReStages-1]),
      .in_llr_i      (llr),
      .in_addr_i     (tag_q[ReStages-1].addr),
      .in_chunk_end_i(tag_q[ReStages-1].last_of_chunk),
      .in_job_end_i  (tag_q[ReStages-1].last_of_job),
      .advance_o     (advance_copies),
      .wr_llr_valid_o(wr_llr_valid_o),
      .wr_llr_o      (wr_llr_o),
      .wr_llr_ready_i(wr_llr_ready_i)
  );

  // ===========================================================================
  // Output done
  // ===========================================================================

  logic llr_done_q;
  logic report_done_q;
  logic done_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      llr_done_q    <= 1'b0;
      report_done_q <= 1'b0;
      done_sent_q   <= 1'b0;
    end else if (clear || job_start_i) begin
      llr_done_q    <= 1'b0;
      report_done_q <= 1'b0;
      done_sent_q   <= 1'b0;
    end else begin
      if (wr_llr_valid_o && wr_llr_ready_i && wr_llr_o.last) begin
        llr_done_q <= 1'b1;
      end
      if (report_last_done || (last_commit && (report_base_q == '0))) begin
        report_done_q <= 1'b1;
      end
      if (llr_done_q && report_done_q && !done_sent_q) begin
        done_sent_q <= 1'b1;
      end
    end
  end

  assign output_done_o = llr_done_q && report_done_q && !done_sent_q;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `MTN_ASSERT_HANDSHAKE(re_in, re_valid_i, re_ready_o, re_i)
  `MTN_ASSERT_KNOWN(re_ready_known, re_ready_o)
  `MTN_ASSERT_KNOWN(commit_valid_known, commit_valid_o)
  `MTN_ASSERT_KNOWN(release_known, bank_release_valid_o)
  `MTN_ASSERT_KNOWN(done_known, output_done_o)
  `MTN_ASSERT(re_job_end_is_chunk_end,
              re_take && re_i.tag.last_of_job |-> re_i.tag.last_of_chunk && re_i.tag.last_of_group)
  `MTN_ASSERT(re_bank_in_range, re_take |-> 32'(re_i.tag.bank) < FilterBanks)
  `MTN_ASSERT(re_group_end_is_chunk_end,
              re_take && re_i.tag.last_of_group |-> re_i.tag.last_of_chunk)
  `MTN_COVER(re_stall, re_valid_i && !re_ready_o)

`ifndef SYNTHESIS
  // Incremental record address against the direct product
  logic [AxiAddrWidth-1:0] expected_addr;
  assign expected_addr = job_ctx_i.desc.output_base
                       + AxiAddrWidth'(re_i.tag.symbol) * job_ctx_i.desc.output_stride
                       + AxiAddrWidth'(re_i.tag.subcarrier) * AxiAddrWidth'(job_ctx_i.record_bytes);

  always_ff @(posedge clk_i) begin
    if (rst_ni && re_take && !job_start_i) begin
      re_record_address :
      assert (record_addr_q == expected_addr)
      else $error("record address %08h, expected %08h", record_addr_q, expected_addr);
    end
  end
`endif

endmodule
