// =============================================================================
// mtn_sample_walker.sv
// Sample burst walker paced by the filter application
// =============================================================================

`include "mtn_assert.svh"

module mtn_sample_walker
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

    output logic      req_valid_o,
    output read_req_t req_o,
    input  logic      req_ready_i
);

  localparam int unsigned TokenCap = 24;
  localparam int unsigned TokenWidth = $clog2(TokenCap + 1);

  // ===========================================================================
  // Walk state
  // ===========================================================================

  logic                       active_q;
  logic [       SeqWidth-1:0] group_q;
  logic [       SeqWidth-1:0] last_group_q;
  logic [    SymbolWidth-1:0] symbol_q;
  logic [    SymbolWidth-1:0] last_symbol_q;
  logic [   AxiAddrWidth-1:0] group_addr_q;
  logic [   AxiAddrWidth-1:0] symbol_addr_q;
  logic [   AxiAddrWidth-1:0] burst_addr_q;
  logic [   AxiAddrWidth-1:0] stride_q;
  logic [ChunkBeatsWidth-1:0] remain_q;
  logic [ChunkBeatsWidth-1:0] chunk_beats_q;
  logic [ChunkBeatsWidth-1:0] full_chunk_beats_q;
  logic [ChunkBeatsWidth-1:0] short_chunk_beats_q;
  logic [ BeatIndexWidth-1:0] beat_index_q;
  logic [                1:0] beat_weight_q;
  logic [ChunkBeatsWidth-1:0] burst_cap_q;
  logic [     TokenWidth-1:0] tokens_q;

  // Pacing limits, one cycle behind the application, which only delays issue
  logic [   BeatIndexWidth:0] beat_limit_q;
  logic [         SeqWidth:0] committed_q;

  logic [ChunkBeatsWidth-1:0] start_full_beats;
  logic [ChunkBeatsWidth-1:0] start_short_beats;
  logic [                1:0] start_weight;
  logic [ChunkBeatsWidth-1:0] capped_remain;
  logic [     TokenWidth-1:0] cost;
  logic                       paced;
  logic [BurstBeatsWidth-1:0] beats;
  logic                       chunk_end;
  logic                       group_end;
  logic                       accept;
  logic [   AxiAddrWidth-1:0] next_group_addr;

  // Chunk beats per group: subcarriers times N/16 in uplink, one beat per
  // subcarrier in downlink
  always_comb begin
    case (job_ctx_i.antenna_count)
      Antennas32: begin
        start_weight = 2'd1;
      end
      Antennas64: begin
        start_weight = 2'd2;
      end
      default: begin
        start_weight = 2'd0;
      end
    endcase
  end

  always_comb begin
    if (job_ctx_i.tmpl.direction == DIR_DOWNLINK) begin
      start_full_beats  = ChunkBeatsWidth'(job_ctx_i.tmpl.group_size);
      start_short_beats = ChunkBeatsWidth'(job_ctx_i.last_group_size);
    end else begin
      start_full_beats  = ChunkBeatsWidth'(job_ctx_i.tmpl.group_size) << start_weight;
      start_short_beats = ChunkBeatsWidth'(job_ctx_i.last_group_size) << start_weight;
    end
  end

  // A downlink beat is taken only every N/16 cycles. Its bursts are cut to
  // 16 positions, and they are issued no faster than the application takes
  // beats, plus a bucket of TokenCap positions. Otherwise a burst that lands
  // at one beat a cycle waits in the reorder buffer for most of its own
  // length, and the RE latency grows with it.
  assign capped_remain = (remain_q < burst_cap_q) ? remain_q : burst_cap_q;
  assign beats = burst_beats(burst_addr_q[BeatShift+:PageBeatWidth], capped_remain);
  assign cost = TokenWidth'(beats) << beat_weight_q;
  assign paced = (beat_weight_q == '0) || (tokens_q >= cost);
  assign chunk_end = (ChunkBeatsWidth'(beats) == remain_q);
  assign group_end = chunk_end && (symbol_q == last_symbol_q);
  assign next_group_addr = group_addr_q + (AxiAddrWidth'(chunk_beats_q) << BeatShift);

  assign req_valid_o = active_q && paced &&
                       ({1'b0, beat_index_q} < beat_limit_q) &&
                       ({1'b0, group_q} < committed_q);
  assign req_o.addr = burst_addr_q;
  assign req_o.beats = beats;
  assign req_o.kind = READ_DATA;
  assign accept = req_valid_o && req_ready_i;

  // ===========================================================================
  // Pacing
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_limit_q <= '0;
      committed_q  <= '0;
    end else if (job_clear_i || job_start_i) begin
      beat_limit_q <= '0;
      committed_q  <= '0;
    end else begin
      beat_limit_q <= (BeatIndexWidth + 1)'(pace_i.beat_position)
                    + (BeatIndexWidth + 1)'(ctrl_i.sample_lead);
      committed_q <= pace_i.committed_groups;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tokens_q <= '0;
    end else if (job_clear_i || job_start_i) begin
      tokens_q <= TokenWidth'(TokenCap);
    end else begin
      tokens_q <= ((tokens_q < TokenWidth'(TokenCap)) ? tokens_q + 1'b1 : tokens_q) -
                  (accept ? cost : '0);
    end
  end

  // ===========================================================================
  // Walk
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q            <= 1'b0;
      group_q             <= '0;
      last_group_q        <= '0;
      symbol_q            <= '0;
      last_symbol_q       <= '0;
      group_addr_q        <= '0;
      symbol_addr_q       <= '0;
      burst_addr_q        <= '0;
      stride_q            <= '0;
      remain_q            <= '0;
      chunk_beats_q       <= '0;
      full_chunk_beats_q  <= '0;
      short_chunk_beats_q <= '0;
      beat_index_q        <= '0;
      beat_weight_q       <= '0;
      burst_cap_q         <= '0;
    end else if (job_clear_i) begin
      active_q            <= 1'b0;
      group_q             <= '0;
      last_group_q        <= '0;
      symbol_q            <= '0;
      last_symbol_q       <= '0;
      group_addr_q        <= '0;
      symbol_addr_q       <= '0;
      burst_addr_q        <= '0;
      stride_q            <= '0;
      remain_q            <= '0;
      chunk_beats_q       <= '0;
      full_chunk_beats_q  <= '0;
      short_chunk_beats_q <= '0;
      beat_index_q        <= '0;
      beat_weight_q       <= '0;
      burst_cap_q         <= '0;
    end else if (job_start_i) begin
      active_q            <= (job_ctx_i.group_count != '0);
      group_q             <= '0;
      last_group_q        <= job_ctx_i.group_count - 1'b1;
      symbol_q            <= '0;
      last_symbol_q       <= job_ctx_i.desc.symbol_count - 1'b1;
      group_addr_q        <= job_ctx_i.desc.sample_base;
      symbol_addr_q       <= job_ctx_i.desc.sample_base;
      burst_addr_q        <= job_ctx_i.desc.sample_base;
      stride_q            <= job_ctx_i.desc.sample_stride;
      full_chunk_beats_q  <= start_full_beats;
      short_chunk_beats_q <= start_short_beats;
      if (job_ctx_i.group_count == SeqWidth'(1)) begin
        remain_q      <= start_short_beats;
        chunk_beats_q <= start_short_beats;
      end else begin
        remain_q      <= start_full_beats;
        chunk_beats_q <= start_full_beats;
      end
      beat_index_q <= '0;
      // The application counts a downlink beat as N/16 positions, one per
      // cycle of its RE, so the leads keep their meaning in cycles
      if (job_ctx_i.tmpl.direction == DIR_DOWNLINK) begin
        beat_weight_q <= start_weight;
        burst_cap_q   <= ChunkBeatsWidth'(AxiMaxBurst) >> start_weight;
      end else begin
        beat_weight_q <= '0;
        burst_cap_q   <= ChunkBeatsWidth'(AxiMaxBurst);
      end
    end else if (accept) begin
      beat_index_q <= beat_index_q + (BeatIndexWidth'(beats) << beat_weight_q);
      if (group_end) begin
        // Next group starts one chunk further on, at symbol 0
        group_q       <= group_q + 1'b1;
        symbol_q      <= '0;
        group_addr_q  <= next_group_addr;
        symbol_addr_q <= next_group_addr;
        burst_addr_q  <= next_group_addr;
        if (group_q == last_group_q) begin
          active_q <= 1'b0;
        end
        if ((group_q + 1'b1) == last_group_q) begin
          remain_q      <= short_chunk_beats_q;
          chunk_beats_q <= short_chunk_beats_q;
        end else begin
          remain_q <= full_chunk_beats_q;
        end
      end else if (chunk_end) begin
        symbol_q      <= symbol_q + 1'b1;
        symbol_addr_q <= symbol_addr_q + stride_q;
        burst_addr_q  <= symbol_addr_q + stride_q;
        remain_q      <= chunk_beats_q;
      end else begin
        burst_addr_q <= burst_addr_q + (AxiAddrWidth'(beats) << BeatShift);
        remain_q     <= remain_q - ChunkBeatsWidth'(beats);
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MTN_ASSERT_HANDSHAKE(sample_req, req_valid_o, req_ready_i, req_o)
  `MTN_ASSERT_KNOWN(sample_req_valid_known, req_valid_o)
  `MTN_ASSERT(sample_burst_nonzero, req_valid_o |-> (req_o.beats != '0))
  `MTN_ASSERT(
      sample_burst_in_page,
      req_valid_o |-> ({1'b0, req_o.addr[BeatShift+:PageBeatWidth]} + (PageBeatWidth + 1)'(req_o.beats) <= (PageBeatWidth + 1)'(PageBeats)))
  `MTN_ASSERT(sample_start_idle, job_start_i |-> !active_q)
  `MTN_ASSERT(sample_tokens_cover, accept && beat_weight_q != '0 |-> tokens_q >= cost)
  `MTN_COVER(
      sample_page_split,
      accept && !chunk_end && (ChunkBeatsWidth'(beats) < remain_q) && (beats < BurstBeatsWidth'(AxiMaxBurst)))

endmodule
