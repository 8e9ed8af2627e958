// =============================================================================
// mtn_re_assembly.sv
// Sample beats to tagged REs, one slice per cycle
// =============================================================================

`include "mtn_assert.svh"

module mtn_re_assembly
  import mtn_pkg::*;
  import mtn_apply_pkg::*;
#(
    parameter int unsigned MaxN      = MaxAntennas,
    parameter int unsigned MaxM      = MaxLayers,
    parameter int unsigned LaneCount = Lanes,
    parameter int unsigned MaxMode   = 2
) (
    input logic     clk_i,
    input logic     rst_ni,
    input logic     clear_i,
    input logic     start_i,
    // Only the geometry fields of the job context are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input job_ctx_t job_ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic                    smp_valid_i,
    input  logic [AxiDataWidth-1:0] smp_data_i,
    output logic                    smp_ready_o,

    // Array admission
    input  logic                 head_valid_i,
    input  logic [BankWidth-1:0] head_bank_i,
    input  logic                 credit_i,
    output logic                 issue_o,
    output logic                 issue_last_of_group_o,

    // Current slice
    output logic                        downlink_o,
    output logic        [LaneCount-1:0] lane_mask_o,
    output logic        [ModeWidth-1:0] mode_o,
    output slice_meta_t                 meta_o,
    output cplx16_t                     samples_o  [MaxN]
);

  localparam int unsigned MaxBeats = MaxN / LaneCount;
  localparam int unsigned FillBeats = (MaxBeats > 1) ? MaxBeats - 1 : 1;
  localparam int unsigned LaneLog = $clog2(LaneCount);
  localparam int unsigned MaxMLog = $clog2(MaxM);
  localparam int unsigned CountWidth = AntennaIndexWidth + 1;

  function automatic int unsigned fill_slot(int unsigned beat);
    return (beat < FillBeats) ? beat : 0;
  endfunction

  // Geometry of the running job
  logic                          downlink_q;
  logic    [      ModeWidth-1:0] mode_q;
  logic    [     SliceWidth-1:0] last_beat_q;
  logic    [     SliceWidth-1:0] last_slice_q;
  logic    [      LaneCount-1:0] lane_mask_q;
  logic    [ GroupSizeWidth-1:0] last_sub_q;
  logic    [ GroupSizeWidth-1:0] last_sub_final_q;
  logic    [ GroupSizeWidth-1:0] group_size_q;
  logic    [    SymbolWidth-1:0] last_symbol_q;
  logic    [       SeqWidth-1:0] last_group_q;
  logic                          active_q;

  // Position of the next beat
  logic    [     SliceWidth-1:0] beat_q;
  logic    [ GroupSizeWidth-1:0] sub_q;
  logic    [    SymbolWidth-1:0] symbol_q;
  logic    [       SeqWidth-1:0] group_q;
  logic    [SubcarrierWidth-1:0] subcarrier_q;
  logic    [SubcarrierWidth-1:0] base_q;

  // Slice issue
  logic                          busy_q;
  logic    [     SliceWidth-1:0] slice_q;
  re_tag_t                       tag_q;
  cplx16_t                       samples_q        [     MaxN];
  cplx16_t                       fill_q           [FillBeats] [LaneCount];
  cplx16_t                       beat_lanes       [LaneCount];
  logic                          slice_go;

  logic                          final_group;
  logic    [ GroupSizeWidth-1:0] last_sub;
  logic                          last_beat;
  logic                          end_chunk;
  logic                          end_group;
  logic                          end_job;
  logic                          array_free;
  logic                          accept;
  logic    [      ModeWidth-1:0] start_mode;
  logic    [     SliceWidth-1:0] start_last_beat;
  logic    [     SliceWidth-1:0] start_last_slice;
  logic    [      LaneCount-1:0] start_lane_mask;
  logic    [SubcarrierWidth-1:0] next_base;

  // ===========================================================================
  // Job geometry
  // ===========================================================================

  always_comb begin
    if (job_ctx_i.antenna_count >= CountWidth'(64) && MaxMode >= 2) begin
      start_mode = ModeWidth'(2);
    end else if (job_ctx_i.antenna_count >= CountWidth'(32) && MaxMode >= 1) begin
      start_mode = ModeWidth'(1);
    end else begin
      start_mode = '0;
    end
  end

  // A downlink RE is one beat of layer symbols, held for one slice per
  // block of MaxM antennas. Lanes of layers at or above M are zeroed here
  // and in the coefficient select, because memory may hold any words there
  // and the bank keeps stale coefficients for those layers.
  always_comb begin
    if (job_ctx_i.tmpl.direction == DIR_DOWNLINK) begin
      start_last_beat  = '0;
      start_last_slice = SliceWidth'(((LaneCount << start_mode) >> MaxMLog) - 1);
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        start_lane_mask[lane] = (LayerCountWidth'(lane) < job_ctx_i.tmpl.layers);
      end
    end else begin
      start_last_beat  = SliceWidth'((1 << start_mode) - 1);
      start_last_slice = start_last_beat;
      start_lane_mask  = '1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      downlink_q       <= 1'b0;
      mode_q           <= '0;
      last_beat_q      <= '0;
      last_slice_q     <= '0;
      lane_mask_q      <= '0;
      last_sub_q       <= '0;
      last_sub_final_q <= '0;
      group_size_q     <= '0;
      last_symbol_q    <= '0;
      last_group_q     <= '0;
    end else if (start_i) begin
      downlink_q       <= (job_ctx_i.tmpl.direction == DIR_DOWNLINK);
      mode_q           <= start_mode;
      last_beat_q      <= start_last_beat;
      last_slice_q     <= start_last_slice;
      lane_mask_q      <= start_lane_mask;
      last_sub_q       <= job_ctx_i.tmpl.group_size - 1'b1;
      last_sub_final_q <= job_ctx_i.last_group_size - 1'b1;
      group_size_q     <= job_ctx_i.tmpl.group_size;
      last_symbol_q    <= job_ctx_i.desc.symbol_count - 1'b1;
      last_group_q     <= job_ctx_i.group_count - 1'b1;
    end
  end

  assign mode_o = mode_q;
  assign downlink_o = downlink_q;
  assign lane_mask_o = lane_mask_q;

  // ===========================================================================
  // Beat position
  // ===========================================================================

  assign final_group = (group_q == last_group_q);
  assign last_sub = final_group ? last_sub_final_q : last_sub_q;
  assign last_beat = (beat_q == last_beat_q);
  assign end_chunk = (sub_q == last_sub);
  assign end_group = end_chunk && (symbol_q == last_symbol_q);
  assign end_job = end_group && final_group;
  assign next_base = base_q + SubcarrierWidth'(group_size_q);

  // The last beat of an RE loads the issue register directly. It waits for
  // the array, the group's bank and an output credit. A downlink RE leaves
  // one output per slice, so there each slice waits for its own credit.
  assign slice_go = busy_q && (!downlink_q || credit_i);
  assign array_free = !busy_q || ((slice_q == last_slice_q) && slice_go);
  assign smp_ready_o = active_q && (!last_beat || (array_free && head_valid_i &&
                                                   (downlink_q || credit_i)));
  assign accept = smp_valid_i && smp_ready_o;

  assign issue_o = accept && last_beat;
  assign issue_last_of_group_o = end_group;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      beat_q       <= '0;
      sub_q        <= '0;
      symbol_q     <= '0;
      group_q      <= '0;
      subcarrier_q <= '0;
      base_q       <= '0;
    end else if (clear_i || start_i) begin
      active_q     <= start_i && !clear_i;
      beat_q       <= '0;
      sub_q        <= '0;
      symbol_q     <= '0;
      group_q      <= '0;
      subcarrier_q <= '0;
      base_q       <= '0;
    end else if (accept) begin
      if (!last_beat) begin
        beat_q <= beat_q + 1'b1;
      end else begin
        beat_q <= '0;
        if (!end_chunk) begin
          sub_q        <= sub_q + 1'b1;
          subcarrier_q <= subcarrier_q + 1'b1;
        end else if (!end_group) begin
          sub_q        <= '0;
          symbol_q     <= symbol_q + 1'b1;
          subcarrier_q <= base_q;
        end else begin
          sub_q        <= '0;
          symbol_q     <= '0;
          group_q      <= group_q + 1'b1;
          base_q       <= next_base;
          subcarrier_q <= next_base;
        end
        if (end_job) begin
          active_q <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // RE buffers
  // ===========================================================================

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      beat_lanes[lane] = lane_mask_q[lane] ? smp_data_i[lane*2*SampleWidth+:2*SampleWidth] : '0;
    end
  end

  if (MaxBeats > 1) begin : g_fill
    always_ff @(posedge clk_i) begin
      if (accept && !last_beat) begin
        fill_q[beat_q] <= beat_lanes;
      end
    end
  end else begin : g_no_fill
    always_comb begin
      fill_q[0] = '{default: '0};
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_o) begin
      for (int unsigned antenna = 0; antenna < MaxN; antenna++) begin
        if (SliceWidth'(antenna >> LaneLog) == last_beat_q || MaxBeats == 1) begin
          samples_q[antenna] <= beat_lanes[antenna&(LaneCount-1)];
        end else begin
          samples_q[antenna] <= fill_q[fill_slot(antenna>>LaneLog)][antenna&(LaneCount-1)];
        end
      end
      tag_q.symbol        <= symbol_q;
      tag_q.subcarrier    <= subcarrier_q;
      tag_q.seq           <= group_q;
      tag_q.bank          <= head_bank_i;
      tag_q.last_of_chunk <= end_chunk;
      tag_q.last_of_group <= end_group;
      tag_q.last_of_job   <= end_job;
    end
  end

  assign samples_o = samples_q;

  // ===========================================================================
  // Slice sequencing
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      slice_q <= '0;
    end else if (clear_i) begin
      busy_q  <= 1'b0;
      slice_q <= '0;
    end else if (issue_o) begin
      busy_q  <= 1'b1;
      slice_q <= '0;
    end else if (slice_go) begin
      busy_q  <= (slice_q != last_slice_q);
      slice_q <= slice_q + 1'b1;
    end
  end

  always_comb begin
    meta_o.valid      = slice_go;
    meta_o.slice      = slice_q;
    meta_o.last_slice = (slice_q == last_slice_q);
    meta_o.tag        = tag_q;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic smp_stalled;
  logic geometry_valid;
  logic last_group_fits;

  assign smp_stalled = smp_valid_i && !smp_ready_o && !clear_i;
  assign geometry_valid  = job_ctx_i.tmpl.group_size != '0 && job_ctx_i.last_group_size != '0 &&
                           job_ctx_i.desc.symbol_count != '0 && job_ctx_i.group_count != '0;
  assign last_group_fits = job_ctx_i.last_group_size <= job_ctx_i.tmpl.group_size;
`endif

  `MTN_ASSERT(beats_only_in_job, smp_valid_i |-> active_q || start_i || clear_i)
  `MTN_ASSERT(smp_handshake_known, !$isunknown({smp_valid_i, smp_ready_o}))
  `MTN_ASSERT(job_geometry_valid, start_i |-> geometry_valid && last_group_fits)

  // The hold check excuses a clear, which may withdraw a pending beat
  `MTN_ASSERT(smp_hold, smp_stalled |=> (smp_valid_i && $stable(smp_data_i)) || clear_i)
  `MTN_ASSERT(slice_in_range, busy_q |-> slice_q <= last_slice_q)
  `MTN_ASSERT(downlink_single_beat, active_q && downlink_q |-> last_beat)
  `MTN_ASSERT(sub_in_range, active_q |-> sub_q <= last_sub)

  `MTN_COVER(cover_issue_on_last_slice, issue_o && busy_q)
  `MTN_COVER(cover_wait_for_bank, smp_valid_i && last_beat && array_free && !head_valid_i)
  `MTN_COVER(cover_wait_for_credit, smp_valid_i && last_beat && array_free && !credit_i)
  `MTN_COVER(cover_slice_wait, busy_q && downlink_q && !credit_i)

endmodule
