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

  typedef struct packed {
    logic                       active;
    logic [SeqWidth-1:0]        group;
    logic [SeqWidth-1:0]        last_group;
    logic [SymbolWidth-1:0]     symbol;
    logic [SymbolWidth-1:0]     last_symbol;
    logic [AxiAddrWidth-1:0]    group_addr;
    logic [AxiAddrWidth-1:0]    symbol_addr;
    logic [AxiAddrWidth-1:0]    burst_addr;
    logic [AxiAddrWidth-1:0]    stride;
    logic [ChunkBeatsWidth-1:0] remain;
    logic [ChunkBeatsWidth-1:0] chunk_beats;
    logic [ChunkBeatsWidth-1:0] full_chunk_beats;
    logic [ChunkBeatsWidth-1:0] short_chunk_beats;
    logic [BeatIndexWidth-1:0]  beat_index;
    logic [1:0]                 beat_weight;
    logic [ChunkBeatsWidth-1:0] burst_cap;
  } walk_t;

  localparam walk_t WalkIdle = '0;

  walk_t                       walk_q;
  logic  [     TokenWidth-1:0] tokens_q;

  // Pacing limits, one cycle behind the application, which only delays issue
  logic  [   BeatIndexWidth:0] beat_limit_q;
  logic  [         SeqWidth:0] committed_q;

  logic  [ChunkBeatsWidth-1:0] start_full_beats;
  logic  [ChunkBeatsWidth-1:0] start_short_beats;
  logic  [                1:0] start_weight;
  logic  [ChunkBeatsWidth-1:0] capped_remain;
  logic  [     TokenWidth-1:0] cost;
  logic  [      LeadWidth-1:0] lead;
  logic                        paced;
  logic  [BurstBeatsWidth-1:0] beats;
  logic                        chunk_end;
  logic                        group_end;
  logic                        accept;
  logic  [   AxiAddrWidth-1:0] next_group_addr;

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
  assign capped_remain = (walk_q.remain < walk_q.burst_cap) ? walk_q.remain : walk_q.burst_cap;
  assign beats = burst_beats(walk_q.burst_addr[BeatShift+:PageBeatWidth], capped_remain);
  assign cost = TokenWidth'(beats) << walk_q.beat_weight;
  assign paced = (walk_q.beat_weight == '0) || (tokens_q >= cost);
  assign chunk_end = (ChunkBeatsWidth'(beats) == walk_q.remain);
  assign group_end = chunk_end && (walk_q.symbol == walk_q.last_symbol);
  assign next_group_addr = walk_q.group_addr + (AxiAddrWidth'(walk_q.chunk_beats) << BeatShift);

  // A lead of zero counts as one beat. The position stays at zero until a
  // beat has been applied, so the first burst would otherwise never issue.
  assign lead = (ctrl_i.sample_lead == '0) ? LeadWidth'(1) : ctrl_i.sample_lead;

  assign req_valid_o = walk_q.active && paced &&
                       ({1'b0, walk_q.beat_index} < beat_limit_q) &&
                       ({1'b0, walk_q.group} < committed_q);
  assign req_o.addr = walk_q.burst_addr;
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
      beat_limit_q <= (BeatIndexWidth + 1)'(pace_i.beat_position) + (BeatIndexWidth + 1)'(lead);
      committed_q  <= pace_i.committed_groups;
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
      walk_q <= WalkIdle;
    end else if (job_clear_i) begin
      walk_q <= WalkIdle;
    end else if (job_start_i) begin
      walk_q.active            <= (job_ctx_i.group_count != '0);
      walk_q.group             <= '0;
      walk_q.last_group        <= job_ctx_i.group_count - 1'b1;
      walk_q.symbol            <= '0;
      walk_q.last_symbol       <= job_ctx_i.desc.symbol_count - 1'b1;
      walk_q.group_addr        <= job_ctx_i.desc.sample_base;
      walk_q.symbol_addr       <= job_ctx_i.desc.sample_base;
      walk_q.burst_addr        <= job_ctx_i.desc.sample_base;
      walk_q.stride            <= job_ctx_i.desc.sample_stride;
      walk_q.full_chunk_beats  <= start_full_beats;
      walk_q.short_chunk_beats <= start_short_beats;
      if (job_ctx_i.group_count == SeqWidth'(1)) begin
        walk_q.remain      <= start_short_beats;
        walk_q.chunk_beats <= start_short_beats;
      end else begin
        walk_q.remain      <= start_full_beats;
        walk_q.chunk_beats <= start_full_beats;
      end
      walk_q.beat_index <= '0;
      // The application counts a downlink beat as N/16 positions, one per
      // cycle of its RE, so the leads keep their meaning in cycles
      if (job_ctx_i.tmpl.direction == DIR_DOWNLINK) begin
        walk_q.beat_weight <= start_weight;
        walk_q.burst_cap   <= ChunkBeatsWidth'(AxiMaxBurst) >> start_weight;
      end else begin
        walk_q.beat_weight <= '0;
        walk_q.burst_cap   <= ChunkBeatsWidth'(AxiMaxBurst);
      end
    end else if (accept) begin
      walk_q.beat_index <= walk_q.beat_index + (BeatIndexWidth'(beats) << walk_q.beat_weight);
      if (group_end) begin
        // Next group starts one chunk further on, at symbol 0
        walk_q.group       <= walk_q.group + 1'b1;
        walk_q.symbol      <= '0;
        walk_q.group_addr  <= next_group_addr;
        walk_q.symbol_addr <= next_group_addr;
        walk_q.burst_addr  <= next_group_addr;
        if (walk_q.group == walk_q.last_group) begin
          walk_q.active <= 1'b0;
        end
        if ((walk_q.group + 1'b1) == walk_q.last_group) begin
          walk_q.remain      <= walk_q.short_chunk_beats;
          walk_q.chunk_beats <= walk_q.short_chunk_beats;
        end else begin
          walk_q.remain <= walk_q.full_chunk_beats;
        end
      end else if (chunk_end) begin
        walk_q.symbol      <= walk_q.symbol + 1'b1;
        walk_q.symbol_addr <= walk_q.symbol_addr + walk_q.stride;
        walk_q.burst_addr  <= walk_q.symbol_addr + walk_q.stride;
        walk_q.remain      <= walk_q.chunk_beats;
      end else begin
        walk_q.burst_addr <= walk_q.burst_addr + (AxiAddrWidth'(beats) << BeatShift);
        walk_q.remain     <= walk_q.remain - ChunkBeatsWidth'(beats);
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
  `MTN_ASSERT(sample_start_idle, job_start_i |-> !walk_q.active)
  `MTN_ASSERT(sample_tokens_cover, accept && walk_q.beat_weight != '0 |-> tokens_q >= cost)
  `MTN_COVER(
      sample_page_split,
      accept && !chunk_end && (ChunkBeatsWidth'(beats) < walk_q.remain) && (beats < BurstBeatsWidth'(AxiMaxBurst)))

endmodule
