// =============================================================================
// mtn_covariance_walker.sv
// Covariance burst walker, one span at a time
// =============================================================================

`include "mtn_assert.svh"

module mtn_covariance_walker
  import mtn_pkg::*;
  import mtn_dma_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  job_start_i,
    input logic                  job_clear_i,
    // Each walker reads only its own fields of the shared structures
    /* verilator lint_off UNUSEDSIGNAL */
    input job_ctx_t              job_ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [SeqWidth:0] cov_taken_i,

    output logic      req_valid_o,
    output read_req_t req_o,
    input  logic      req_ready_i
);

  // ===========================================================================
  // Walk state
  // ===========================================================================

  typedef struct packed {
    logic                       active;
    logic [SeqWidth-1:0]        span;
    logic [SeqWidth:0]          next_group;
    logic [SeqWidth:0]          group_count;
    logic [SpanLengthWidth-1:0] span_length;
    logic [AxiAddrWidth-1:0]    span_addr;
    logic [AxiAddrWidth-1:0]    burst_addr;
    logic [AxiAddrWidth-1:0]    stride;
    logic [CovBeatsWidth-1:0]   remain;
    logic [CovBeatsWidth-1:0]   span_beats;
  } walk_t;

  localparam walk_t WalkIdle = '0;

  walk_t                       walk_q;
  logic                        due_q;

  logic                        start_active;
  logic  [ChunkBeatsWidth-1:0] remain_capped;
  logic  [BurstBeatsWidth-1:0] beats;
  logic                        span_end;
  logic                        last_span;
  logic                        advance;
  logic                        accept;

  assign start_active = job_ctx_i.tmpl.irc_enable && (job_ctx_i.group_count != '0);

  assign remain_capped = (walk_q.remain > CovBeatsWidth'(AxiMaxBurst)) ?
                         ChunkBeatsWidth'(AxiMaxBurst) : ChunkBeatsWidth'(walk_q.remain);
  assign beats = burst_beats(walk_q.burst_addr[BeatShift+:PageBeatWidth], remain_capped);
  assign span_end = (CovBeatsWidth'(beats) == walk_q.remain);
  assign last_span = (walk_q.next_group >= walk_q.group_count);

  assign req_valid_o = due_q;
  assign req_o.addr = walk_q.burst_addr;
  assign req_o.beats = beats;
  assign req_o.kind = READ_COVARIANCE;
  assign accept = req_valid_o && req_ready_i;
  assign advance = accept && span_end;

  // ===========================================================================
  // Span release
  // ===========================================================================

  // Span s is due once the factor unit has taken s spans out of its R
  // buffer. The compare is registered, for the span now walked and for the
  // next, so that the request valid leaves a flop and can steer the
  // descriptor and estimate multiplexer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q <= 1'b0;
    end else if (job_clear_i) begin
      due_q <= 1'b0;
    end else if (job_start_i) begin
      due_q <= start_active;
    end else if (advance) begin
      due_q <= !last_span && ({1'b0, walk_q.span} < cov_taken_i);
    end else begin
      due_q <= walk_q.active && ({1'b0, walk_q.span} <= cov_taken_i);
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
      walk_q.active      <= start_active;
      walk_q.span        <= '0;
      walk_q.next_group  <= (SeqWidth + 1)'(job_ctx_i.tmpl.span_length);
      walk_q.group_count <= {1'b0, job_ctx_i.group_count};
      walk_q.span_length <= job_ctx_i.tmpl.span_length;
      walk_q.span_addr   <= job_ctx_i.desc.covariance_base;
      walk_q.burst_addr  <= job_ctx_i.desc.covariance_base;
      walk_q.stride      <= job_ctx_i.desc.span_stride;
      walk_q.remain      <= cov_span_beats(job_ctx_i.antenna_count);
      walk_q.span_beats  <= cov_span_beats(job_ctx_i.antenna_count);
    end else if (accept) begin
      if (span_end) begin
        walk_q.span       <= walk_q.span + 1'b1;
        walk_q.next_group <= walk_q.next_group + (SeqWidth + 1)'(walk_q.span_length);
        walk_q.span_addr  <= walk_q.span_addr + walk_q.stride;
        walk_q.burst_addr <= walk_q.span_addr + walk_q.stride;
        walk_q.remain     <= walk_q.span_beats;
        if (last_span) begin
          walk_q.active <= 1'b0;
        end
      end else begin
        walk_q.burst_addr <= walk_q.burst_addr + (AxiAddrWidth'(beats) << BeatShift);
        walk_q.remain     <= walk_q.remain - CovBeatsWidth'(beats);
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MTN_ASSERT_HANDSHAKE(covariance_req, req_valid_o, req_ready_i, req_o)
  `MTN_ASSERT_KNOWN(covariance_req_valid_known, req_valid_o)
  `MTN_ASSERT(covariance_valid_active, req_valid_o |-> walk_q.active)
  `MTN_ASSERT(covariance_span_length, walk_q.active |-> (walk_q.span_length != '0))
  `MTN_ASSERT(covariance_taken_issued, walk_q.active |-> (cov_taken_i <= {1'b0, walk_q.span}))
  `MTN_ASSERT(
      covariance_burst_in_page,
      req_valid_o |-> ({1'b0, req_o.addr[BeatShift+:PageBeatWidth]} + (PageBeatWidth + 1)'(req_o.beats) <= (PageBeatWidth + 1)'(PageBeats)))
  `MTN_COVER(covariance_span_waits, walk_q.active && !due_q && !job_start_i)

endmodule
