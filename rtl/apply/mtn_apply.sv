// =============================================================================
// mtn_apply.sv
// Filter application unit top
// =============================================================================

`include "mtn_assert.svh"

module mtn_apply
  import mtn_pkg::*;
  import mtn_apply_pkg::*;
#(
    parameter int unsigned MaxN     = MaxAntennas,
    parameter int unsigned MaxM     = MaxLayers,
    parameter int unsigned OutDepth = 10
) (
    input logic clk_i,
    input logic rst_ni,

    // Job control
    input job_ctx_t job_ctx_i,
    input logic     job_start_i,
    input logic     job_clear_i,

    // Sample beats
    input  logic                    smp_valid_i,
    input  logic [AxiDataWidth-1:0] smp_data_i,
    output logic                    smp_ready_o,

    // Filter banks
    output logic                         free_bank_valid_o,
    output logic         [BankWidth-1:0] free_bank_o,
    input  logic                         bank_claim_i,
    input  logic                         coef_write_valid_i,
    input  coef_write_t                  coef_write_i,
    input  logic                         commit_valid_i,
    input  commit_t                      commit_i,
    output group_const_t                 bank_const_o        [FilterBanks],
    input  logic                         bank_release_valid_i,
    input  logic         [BankWidth-1:0] bank_release_i,

    // RE stream, one block of 16 antennas per output in downlink
    output logic                     re_valid_o,
    output re_out_t                  re_o,
    output logic    [SliceWidth-1:0] re_block_o,
    output logic                     re_last_block_o,
    input  logic                     re_ready_i,

    output pace_t pace_o
);

  // ===========================================================================
  // Array shape
  // ===========================================================================

  localparam int unsigned LaneCount = (MaxN < Lanes) ? MaxN : Lanes;
  localparam int unsigned MaxMode = $clog2(MaxN / LaneCount);
  localparam int unsigned MacCount = MaxM * LaneCount;
  localparam int unsigned Taps = MaxMode + 1;
  localparam int unsigned MaxMLog = $clog2(MaxM);
  localparam int unsigned CountWidth = $clog2(OutDepth + 1);
  localparam int unsigned OutWidth = $bits(re_out_t) + SliceWidth + 1;

  typedef struct packed {
    logic [SliceWidth-1:0] block;
    logic                  last_block;
    re_out_t               re;
  } out_entry_t;

  if ((1 << $clog2(MaxN)) != MaxN || (1 << MaxMLog) != MaxM) begin : g_power_check
    $error("MaxN and MaxM must be powers of two");
  end
  if (MaxN > MaxAntennas || MaxM > MaxLayers || (MaxM >> MaxMode) == 0) begin : g_size_check
    $error("unsupported MaxN and MaxM");
  end
  if (MaxN / MaxM > (1 << SliceWidth)) begin : g_slice_check
    $error("a downlink RE of MaxN antennas needs more slices than the slice field counts");
  end

  logic        [LayerCountWidth-1:0] layers_q;
  logic                              downlink;
  logic        [      LaneCount-1:0] lane_mask;
  logic        [      ModeWidth-1:0] mode;
  logic        [      ModeWidth-1:0] array_mode;
  logic                              credit_take;
  logic                              head_valid;
  logic        [      BankWidth-1:0] head_bank;
  logic                              issue;
  logic                              issue_last_of_group;
  logic                              credit;
  logic        [     CountWidth-1:0] outstanding_q;
  logic        [    FilterBanks-1:0] bank_in_use;
  slice_meta_t                       issue_meta;
  slice_meta_t                       tap_meta;
  cplx16_t                           samples             [    MaxN];
  cplx16_t                           coefs               [MacCount];
  cplx40_t                           taps                [    Taps] [MaxM];
  cplx40_t                           collect_q           [    MaxM];
  cplx40_t                           collect_d           [    MaxM];
  out_entry_t                        push_data;
  out_entry_t                        out_entry;
  logic                              push;
  logic                              push_ready;
  logic                              pop;
  logic        [     CountWidth-1:0] fifo_count;
  logic        [       OutWidth-1:0] fifo_out;
  logic        [  PositionWidth-1:0] beat_position_q;
  logic        [  PositionWidth-1:0] beat_step_q;
  logic        [         SeqWidth:0] committed_q;
  logic        [         SeqWidth:0] finished_q;

  // ===========================================================================
  // Banks
  // ===========================================================================

  mtn_filter_banks #(
      .MaxN     (MaxN),
      .MaxM     (MaxM),
      .LaneCount(LaneCount),
      .MaxMode  (MaxMode)
  ) u_filter_banks (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .clear_i              (job_clear_i),
      .free_bank_valid_o    (free_bank_valid_o),
      .free_bank_o          (free_bank_o),
      .bank_claim_i         (bank_claim_i),
      .coef_write_valid_i   (coef_write_valid_i),
      .coef_write_i         (coef_write_i),
      .commit_valid_i       (commit_valid_i),
      .commit_i             (commit_i),
      .bank_const_o         (bank_const_o),
      .bank_release_valid_i (bank_release_valid_i),
      .bank_release_i       (bank_release_i),
      .head_valid_o         (head_valid),
      .head_bank_o          (head_bank),
      .issue_i              (issue),
      .issue_last_of_group_i(issue_last_of_group),
      .downlink_i           (downlink),
      .lane_mask_i          (lane_mask),
      .mode_i               (mode),
      .read_slice_i         (issue_meta.slice),
      .read_bank_i          (issue_meta.tag.bank),
      .coef_o               (coefs),
      .bank_in_use_o        (bank_in_use)
  );

  // ===========================================================================
  // RE assembly
  // ===========================================================================

  mtn_re_assembly #(
      .MaxN     (MaxN),
      .MaxM     (MaxM),
      .LaneCount(LaneCount),
      .MaxMode  (MaxMode)
  ) u_re_assembly (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .clear_i              (job_clear_i),
      .start_i              (job_start_i),
      .job_ctx_i            (job_ctx_i),
      .smp_valid_i          (smp_valid_i),
      .smp_data_i           (smp_data_i),
      .smp_ready_o          (smp_ready_o),
      .head_valid_i         (head_valid),
      .head_bank_i          (head_bank),
      .credit_i             (credit),
      .issue_o              (issue),
      .issue_last_of_group_o(issue_last_of_group),
      .downlink_o           (downlink),
      .lane_mask_o          (lane_mask),
      .mode_o               (mode),
      .meta_o               (issue_meta),
      .samples_o            (samples)
  );

  // ===========================================================================
  // MAC array
  // ===========================================================================

  // Downlink sums over the layers of one antenna, which is the sample select
  // and the 16-input tap of the N = 16 uplink
  assign array_mode = downlink ? '0 : mode;

  mtn_mac_array #(
      .MaxN     (MaxN),
      .MaxM     (MaxM),
      .LaneCount(LaneCount),
      .MaxMode  (MaxMode)
  ) u_mac_array (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (job_clear_i),
      .mode_i   (array_mode),
      .meta_i   (issue_meta),
      .samples_i(samples),
      .coef_i   (coefs),
      .meta_o   (tap_meta),
      .tap_o    (taps)
  );

  // ===========================================================================
  // Output credits
  // ===========================================================================

  // Admission waits for an output credit because the array has no stall.
  // An uplink RE takes its credit as it is admitted, a downlink block as its
  // slice leaves the issue register.
  assign credit      = (outstanding_q < CountWidth'(OutDepth));
  assign credit_take = downlink ? issue_meta.valid : issue;
  assign pop         = re_valid_o && re_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (job_clear_i) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + CountWidth'(credit_take) - CountWidth'(pop);
    end
  end

  // ===========================================================================
  // Layer collection
  // ===========================================================================

  always_comb begin
    collect_d = collect_q;
    for (int unsigned layer = 0; layer < MaxM; layer++) begin
      for (int unsigned tap = 0; tap < Taps; tap++) begin
        if (array_mode == ModeWidth'(tap) &&
            tap_meta.slice == SliceWidth'(layer >> (MaxMLog - tap))) begin
          collect_d[layer] = taps[tap][layer&((MaxM>>tap)-1)];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tap_meta.valid) begin
      collect_q <= collect_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      layers_q <= '0;
    end else if (job_start_i) begin
      layers_q <= job_ctx_i.tmpl.layers;
    end
  end

  // Uplink collects the layers of an RE over its slices, downlink sends the
  // antenna block of every slice as it leaves the tap
  always_comb begin
    push_data.re.tag     = tap_meta.tag;
    push_data.re.z       = '0;
    push_data.block      = downlink ? tap_meta.slice : '0;
    push_data.last_block = !downlink || tap_meta.last_slice;
    for (int unsigned row = 0; row < MaxM; row++) begin
      if (downlink) begin
        push_data.re.z[row] = taps[0][row];
      end else if (LayerCountWidth'(row) < layers_q) begin
        push_data.re.z[row] = collect_d[row];
      end
    end
  end

  assign push = tap_meta.valid && (tap_meta.last_slice || downlink);

  mtn_re_fifo #(
      .Width(OutWidth),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (job_clear_i),
      .in_valid_i (push),
      .in_ready_o (push_ready),
      .in_data_i  (push_data),
      .out_valid_o(re_valid_o),
      .out_ready_i(re_ready_i),
      .out_data_o (fifo_out),
      .count_o    (fifo_count)
  );

  assign out_entry       = out_entry_t'(fifo_out);
  assign re_o            = out_entry.re;
  assign re_block_o      = out_entry.block;
  assign re_last_block_o = out_entry.last_block;

  // ===========================================================================
  // Pacing
  // ===========================================================================

  // A downlink beat holds the array for N/16 cycles and counts as that many
  // positions, so the DMA leads stay in cycles in both directions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_step_q <= PositionWidth'(1);
    end else if (job_start_i) begin
      if (job_ctx_i.tmpl.direction == DIR_DOWNLINK) begin
        beat_step_q <= PositionWidth'(job_ctx_i.antenna_count) >> $clog2(Lanes);
      end else begin
        beat_step_q <= PositionWidth'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_position_q <= '0;
      committed_q     <= '0;
      finished_q      <= '0;
    end else if (job_clear_i || job_start_i) begin
      beat_position_q <= '0;
      committed_q     <= '0;
      finished_q      <= '0;
    end else begin
      if (smp_valid_i && smp_ready_o) begin
        beat_position_q <= beat_position_q + beat_step_q;
      end
      if (commit_valid_i) begin
        committed_q <= committed_q + 1'b1;
      end
      if (pop && re_o.tag.last_of_group && re_last_block_o) begin
        finished_q <= finished_q + 1'b1;
      end
    end
  end

  assign pace_o.beat_position    = beat_position_q;
  assign pace_o.committed_groups = committed_q;
  assign pace_o.finished_groups  = finished_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic                re_stalled;
  logic [SeqWidth-1:0] committed_seq;
  logic [SeqWidth-1:0] re_bank_seq;

  assign re_stalled    = re_valid_o && !re_ready_i && !job_clear_i;
  assign committed_seq = committed_q[SeqWidth-1:0];
  assign re_bank_seq   = bank_const_o[re_o.tag.bank].seq;
`endif

  // The hold check excuses a clear, which may drop a pending RE
  `MTN_ASSERT(re_hold, re_stalled |=> (re_valid_o && $stable(re_o)) || job_clear_i)
  `MTN_ASSERT(out_fifo_no_overflow, push |-> push_ready)
  `MTN_ASSERT(credits_cover_fifo, 32'(fifo_count) <= 32'(outstanding_q))
  `MTN_ASSERT(commit_in_group_order, commit_valid_i |-> commit_i.consts.seq == committed_seq)
  `MTN_ASSERT(re_bank_in_use, re_valid_o |-> bank_in_use[re_o.tag.bank])
  `MTN_ASSERT(re_bank_matches_group, re_valid_o |-> re_bank_seq == re_o.tag.seq)
  `MTN_ASSERT(issue_bank_in_use, issue_meta.valid |-> bank_in_use[issue_meta.tag.bank])
  `MTN_ASSERT_KNOWN(re_valid_known, re_valid_o)
  `MTN_ASSERT_KNOWN(pace_known, pace_o)

  `MTN_COVER(cover_back_pressure, re_valid_o && !re_ready_i)
  `MTN_COVER(cover_group_boundary, pop && re_o.tag.last_of_group && !re_o.tag.last_of_job)
  `MTN_COVER(cover_downlink_block, pop && downlink && !re_last_block_o)
  `MTN_ASSERT(uplink_single_block, re_valid_o && !downlink |-> re_last_block_o)

  // ===========================================================================
  // Group order seen at the ports
  // ===========================================================================

  // The formal proof asserts these flags as they are, so each check stays a
  // single expression without sequence operators.
`ifndef SYNTHESIS
  logic [FilterBanks-1:0] port_held_q;
  logic [FilterBanks-1:0] port_done_q;
  logic [   SeqWidth-1:0] port_seq_q          [FilterBanks];
  logic [  BankWidth-1:0] slice_bank;
  logic                   slice_in_own_bank;
  logic                   re_in_own_bank;
  logic                   held_constants_kept;

  // A bank is held from its commit to its release, and done once the last
  // RE of its group has been taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_held_q <= '0;
      port_done_q <= '0;
    end else if (job_clear_i) begin
      port_held_q <= '0;
      port_done_q <= '0;
    end else begin
      if (commit_valid_i) begin
        port_held_q[commit_i.bank] <= 1'b1;
        port_done_q[commit_i.bank] <= 1'b0;
      end
      if (pop && re_o.tag.last_of_group && re_last_block_o) begin
        port_done_q[re_o.tag.bank] <= 1'b1;
      end
      if (bank_release_valid_i) begin
        port_held_q[bank_release_i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_valid_i) begin
      port_seq_q[commit_i.bank] <= commit_i.consts.seq;
    end
  end

  assign slice_bank = issue_meta.tag.bank;

  assign slice_in_own_bank = !issue_meta.valid ||
                             (32'(slice_bank) < FilterBanks && port_held_q[slice_bank] &&
                              !port_done_q[slice_bank] &&
                              port_seq_q[slice_bank] == issue_meta.tag.seq);

  assign re_in_own_bank = !re_valid_o ||
                          (32'(re_o.tag.bank) < FilterBanks && port_held_q[re_o.tag.bank] &&
                           !port_done_q[re_o.tag.bank] &&
                           port_seq_q[re_o.tag.bank] == re_o.tag.seq &&
                           bank_const_o[re_o.tag.bank].seq == re_o.tag.seq);

  always_comb begin
    held_constants_kept = 1'b1;
    for (int unsigned bank = 0; bank < FilterBanks; bank++) begin
      if (port_held_q[bank] && bank_const_o[bank].seq != port_seq_q[bank]) begin
        held_constants_kept = 1'b0;
      end
    end
  end
`endif

  // Every slice reads the bank committed for its group, before the release
  `MTN_ASSERT(slice_reads_own_bank, slice_in_own_bank)
  `MTN_ASSERT(re_leaves_with_own_bank, re_in_own_bank)

  // Constants of a held bank are those of its commit
  `MTN_ASSERT(held_bank_constants_kept, held_constants_kept)

endmodule
