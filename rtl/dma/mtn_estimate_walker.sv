// =============================================================================
// mtn_estimate_walker.sv
// Channel-estimate burst walker with slot and span gating
// =============================================================================

`include "mtn_assert.svh"

module mtn_estimate_walker
  import mtn_pkg::*;
  import mtn_dma_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     job_start_i,
    input logic     job_clear_i,
    // Each walker reads only its own fields of the shared structures
    /* verilator lint_off UNUSEDSIGNAL */
    input job_ctx_t job_ctx_i,
    input ctrl_t    ctrl_i,
    input pace_t    pace_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     hslot_release_i,

    // Factor progress of the covariance unit
    input logic [           SeqWidth:0] linv_ready_i,
    input logic [CovRemainingWidth-1:0] factor_remaining_i,

    output logic      req_valid_o,
    output read_req_t req_o,
    input  logic      req_ready_i
);

  // ===========================================================================
  // Walk state
  // ===========================================================================

  typedef struct packed {
    logic                       active;
    logic                       neumann_lead;
    logic                       irc;
    logic [SeqWidth-1:0]        group;
    logic [SeqWidth-1:0]        last_group;
    logic [AxiAddrWidth-1:0]    group_addr;
    logic [AxiAddrWidth-1:0]    burst_addr;
    logic [AxiAddrWidth-1:0]    stride;
    logic [ChunkBeatsWidth-1:0] remain;
    logic [ChunkBeatsWidth-1:0] rows;
    logic [GroupBeatsWidth-1:0] group_beats;
    logic [BeatIndexWidth-1:0]  first_beat;
    logic [SeqWidth-1:0]        span;
    logic [SpanLengthWidth-1:0] span_group;
    logic [SpanLengthWidth-1:0] span_last_group;
  } walk_t;

  localparam walk_t WalkIdle = '0;

  walk_t                       walk_q;
  logic  [         SeqWidth:0] released_q;
  logic  [   BeatIndexWidth:0] beat_limit_q;
  logic                        slot_free_q;
  logic  [   SpacingWidth-1:0] spacing_q;
  logic  [   SpacingWidth-1:0] spacing_reload_q;
  logic                        starting_q;
  logic  [ChunkBeatsWidth-1:0] start_chunk_beats_q;
  logic  [    SymbolWidth-1:0] start_symbols_q;
  logic  [         SeqWidth:0] linv_ready_q;
  logic                        factor_near_q;
  logic                        presented_q;

  logic  [ChunkBeatsWidth-1:0] start_chunk_beats;
  logic                        start_neumann;
  logic  [BurstBeatsWidth-1:0] beats;
  logic                        group_end;
  logic                        group_start;
  logic                        spaced;
  logic                        gate_open;
  logic                        span_end;
  logic                        factored;
  logic                        accept;
  logic  [      LeadWidth-1:0] mode_lead;
  logic  [      LeadWidth-1:0] lead;
  logic  [         SeqWidth:0] groups_held;
  logic  [   SpacingWidth-1:0] layer_spacing;
  logic  [   SpacingWidth-1:0] whiten_interval;
  logic  [   SpacingWidth-1:0] start_spacing;

  always_comb begin
    case (job_ctx_i.antenna_count)
      Antennas32: begin
        start_chunk_beats = ChunkBeatsWidth'(job_ctx_i.tmpl.group_size) << 1;
      end
      Antennas64: begin
        start_chunk_beats = ChunkBeatsWidth'(job_ctx_i.tmpl.group_size) << 2;
      end
      default: begin
        start_chunk_beats = ChunkBeatsWidth'(job_ctx_i.tmpl.group_size);
      end
    endcase
  end

  // Neumann lead only where the group can never fall back to Cholesky
  assign start_neumann = !job_ctx_i.tmpl.fallback_enable &&
                         ((job_ctx_i.tmpl.inverse_mode == INV_NEUMANN) ||
                          (job_ctx_i.tmpl.inverse_mode == INV_MATCHED));

  always_comb begin
    if (walk_q.irc) begin
      mode_lead = walk_q.neumann_lead ? ctrl_i.irc_lead_neumann : ctrl_i.irc_lead_cholesky;
    end else begin
      mode_lead = walk_q.neumann_lead ? ctrl_i.estimate_lead_neumann :
                                        ctrl_i.estimate_lead_cholesky;
    end
  end

  // A lead of zero counts as one beat, as in the sample walker, because
  // group 0 would otherwise wait for a position that never moves
  assign lead = (mode_lead == '0) ? LeadWidth'(1) : mode_lead;

  assign groups_held = {1'b0, walk_q.group} - released_q;

  assign beats = burst_beats(walk_q.burst_addr[BeatShift+:PageBeatWidth], walk_q.remain);
  assign group_end = (ChunkBeatsWidth'(beats) == walk_q.remain);

  assign group_start = (walk_q.remain == walk_q.rows);
  assign spaced = !group_start || (spacing_q == '0);

  // A group of an IRC job starts once its span's L^-1 is ready or due
  // within the factor lead. The gate is checked before each group's first
  // burst, so a restart of the factorization holds every group that has not
  // started. A request already presented is kept until its handshake, and a
  // started group goes on to its last burst.
  assign gate_open = ({1'b0, walk_q.span} < linv_ready_q) ||
                     (({1'b0, walk_q.span} == linv_ready_q) && factor_near_q);
  assign span_end = group_end && (walk_q.span_group == walk_q.span_last_group);
  assign factored = !walk_q.irc || !group_start || gate_open || presented_q;

  assign req_valid_o = walk_q.active && slot_free_q && spaced && factored &&
                       ({1'b0, walk_q.first_beat} < beat_limit_q);
  assign req_o.addr = walk_q.burst_addr;
  assign req_o.beats = beats;
  assign req_o.kind = READ_DATA;
  assign accept = req_valid_o && req_ready_i;

  // ===========================================================================
  // Pacing and H slots
  // ===========================================================================

  // The slot check is registered. A group issued this cycle is counted one
  // cycle later, so the check also holds back while the group number moves.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_limit_q <= '0;
      released_q   <= '0;
      slot_free_q  <= 1'b0;
    end else if (job_clear_i || job_start_i) begin
      beat_limit_q <= '0;
      released_q   <= '0;
      slot_free_q  <= 1'b0;
    end else begin
      beat_limit_q <= (BeatIndexWidth + 1)'(pace_i.beat_position) + (BeatIndexWidth + 1)'(lead);
      released_q   <= released_q + (SeqWidth + 1)'(hslot_release_i);
      slot_free_q  <= (groups_held < (SeqWidth + 1)'(HSlots)) && !(accept && group_end);
    end
  end

  // Groups that the lead releases together at job start would otherwise
  // queue in front of the Cholesky array and count against the filter-ready
  // bound, so group starts are spaced by the matrix stream's interval. In an
  // IRC job the whitening array's interval is used where it is the longer.
  assign layer_spacing = SpacingWidth'(job_ctx_i.tmpl.layers) << SpacingPerLayerShift;
  assign whiten_interval = whiten_spacing(job_ctx_i.antenna_count);
  assign start_spacing = (job_ctx_i.tmpl.irc_enable && (whiten_interval > layer_spacing)) ?
                         whiten_interval : layer_spacing;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spacing_q        <= '0;
      spacing_reload_q <= '0;
    end else if (job_clear_i) begin
      spacing_q        <= '0;
      spacing_reload_q <= '0;
    end else if (job_start_i) begin
      spacing_q        <= '0;
      spacing_reload_q <= start_spacing;
    end else if (accept && group_start) begin
      spacing_q <= spacing_reload_q;
    end else if (spacing_q != '0) begin
      spacing_q <= spacing_q - 1'b1;
    end
  end

  // Factor progress, registered like the pacing inputs. Both counts are
  // taken in the same cycle, because the remaining cycles belong to the
  // span that linv_ready_i names. An all-ones count means that span is not
  // being factored and never opens it, even at a FACTOR_LEAD of all ones,
  // because its estimates would then sit in the reorder buffer ahead of
  // the covariance they wait for.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      linv_ready_q  <= '0;
      factor_near_q <= 1'b0;
    end else if (job_clear_i || job_start_i) begin
      linv_ready_q  <= '0;
      factor_near_q <= 1'b0;
    end else begin
      linv_ready_q <= linv_ready_i;
      factor_near_q <= (factor_remaining_i != '1) &&
                       (factor_remaining_i <= CovRemainingWidth'(ctrl_i.factor_lead));
    end
  end

  // Request waiting for its handshake
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      presented_q <= 1'b0;
    end else if (job_clear_i || job_start_i) begin
      presented_q <= 1'b0;
    end else begin
      presented_q <= req_valid_o && !req_ready_i;
    end
  end

  // ===========================================================================
  // Walk
  // ===========================================================================

  // The beats of a group are multiplied out in the cycle after job start,
  // from registered factors, to keep the multiply off the job context port.
  // No burst can be taken in that cycle, because the start clears the slot
  // check.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starting_q <= 1'b0;
    end else begin
      starting_q <= job_start_i && !job_clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_start_i) begin
      start_chunk_beats_q <= start_chunk_beats;
      start_symbols_q     <= job_ctx_i.desc.symbol_count;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q <= WalkIdle;
    end else if (job_clear_i) begin
      walk_q <= WalkIdle;
    end else if (job_start_i) begin
      walk_q.active          <= (job_ctx_i.group_count != '0);
      walk_q.neumann_lead    <= start_neumann;
      walk_q.irc             <= job_ctx_i.tmpl.irc_enable;
      walk_q.group           <= '0;
      walk_q.last_group      <= job_ctx_i.group_count - 1'b1;
      walk_q.group_addr      <= job_ctx_i.desc.estimate_base;
      walk_q.burst_addr      <= job_ctx_i.desc.estimate_base;
      walk_q.stride          <= job_ctx_i.desc.group_stride;
      walk_q.remain          <= ChunkBeatsWidth'(job_ctx_i.antenna_count);
      walk_q.rows            <= ChunkBeatsWidth'(job_ctx_i.antenna_count);
      walk_q.group_beats     <= '0;
      walk_q.first_beat      <= '0;
      walk_q.span            <= '0;
      walk_q.span_group      <= '0;
      walk_q.span_last_group <= job_ctx_i.tmpl.span_length - 1'b1;
    end else if (starting_q) begin
      walk_q.group_beats <= GroupBeatsWidth'(start_chunk_beats_q) *
                            GroupBeatsWidth'(start_symbols_q);
    end else if (accept) begin
      if (group_end) begin
        walk_q.group      <= walk_q.group + 1'b1;
        walk_q.group_addr <= walk_q.group_addr + walk_q.stride;
        walk_q.burst_addr <= walk_q.group_addr + walk_q.stride;
        walk_q.remain     <= walk_q.rows;
        walk_q.first_beat <= walk_q.first_beat + BeatIndexWidth'(walk_q.group_beats);
        if (span_end) begin
          walk_q.span       <= walk_q.span + 1'b1;
          walk_q.span_group <= '0;
        end else begin
          walk_q.span_group <= walk_q.span_group + 1'b1;
        end
        if (walk_q.group == walk_q.last_group) begin
          walk_q.active <= 1'b0;
        end
      end else begin
        walk_q.burst_addr <= walk_q.burst_addr + (AxiAddrWidth'(beats) << BeatShift);
        walk_q.remain     <= walk_q.remain - ChunkBeatsWidth'(beats);
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MTN_ASSERT_HANDSHAKE(estimate_req, req_valid_o, req_ready_i, req_o)
  `MTN_ASSERT_KNOWN(estimate_req_valid_known, req_valid_o)
  `MTN_ASSERT(estimate_idle_while_starting, starting_q |-> !req_valid_o)
  `MTN_ASSERT(estimate_slot_limit, req_valid_o |-> (groups_held < (SeqWidth + 1)'(HSlots)))
  `MTN_ASSERT(estimate_release_order, hslot_release_i |-> (released_q < {1'b0, walk_q.group}))
  `MTN_ASSERT(
      estimate_burst_in_page,
      req_valid_o |-> ({1'b0, req_o.addr[BeatShift+:PageBeatWidth]} + (PageBeatWidth + 1)'(req_o.beats) <= (PageBeatWidth + 1)'(PageBeats)))
  `MTN_ASSERT(estimate_span_reached,
              req_valid_o && group_start && walk_q.irc |-> ({1'b0, walk_q.span} <= linv_ready_q))
  `MTN_COVER(estimate_span_waits, walk_q.active && walk_q.irc && group_start && !gate_open)
  `MTN_COVER(estimate_held_past_gate, req_valid_o && walk_q.irc && group_start && !gate_open)
  `MTN_COVER(estimate_slots_full, walk_q.active && (groups_held == (SeqWidth + 1)'(HSlots)))

endmodule
