// =============================================================================
// mtn_scheduler.sv
// Job queue, descriptor fetch and job sequencing
// =============================================================================

`include "mtn_assert.svh"

module mtn_scheduler
  import mtn_pkg::*;
  import mtn_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Registers
    input  logic                 push_valid_i,
    input  push_t                push_i,
    output logic                 push_ready_o,
    output logic  [         5:0] jobs_outstanding_o,
    input  ctrl_t                ctrl_i,
    input  logic                 abort_valid_i,
    input  logic  [TagWidth-1:0] abort_tag_i,
    input  logic                 flush_i,

    // Descriptor fetch
    output logic                    desc_req_valid_o,
    output logic [AxiAddrWidth-1:0] desc_req_addr_o,
    input  logic                    desc_req_ready_i,
    input  logic                    desc_rsp_valid_i,
    input  logic [AxiDataWidth-1:0] desc_rsp_data_i,
    input  logic                    desc_rsp_error_i,

    // Job control
    output logic     job_start_o,
    output logic     job_active_o,
    output logic     job_clear_o,
    output job_ctx_t job_ctx_o,

    // Datapath status
    input logic         dma_idle_i,
    input logic         write_idle_i,
    input logic         read_error_i,
    input logic         write_error_i,
    input logic         output_done_i,
    input logic         group_event_valid_i,
    input group_flags_t group_event_flags_i,

    // Completion and status
    output logic          completion_valid_o,
    output completion_t   completion_o,
    output sched_status_t status_o,
    output events_t       events_o
);

  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);

  // ===========================================================================
  // Job queue
  // ===========================================================================

  logic                        queue_ready;
  logic                        queue_valid;
  logic                        queue_pop;
  push_t                       queue_head;
  logic  [QueueCountWidth-1:0] queue_count;

  mtn_job_queue u_job_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid_i),
      .push_i      (push_i),
      .push_ready_o(queue_ready),
      .pop_i       (queue_pop),
      .head_valid_o(queue_valid),
      .head_o      (queue_head),
      .count_o     (queue_count)
  );

  assign push_ready_o = queue_ready && !ctrl_i.drain;

  // ===========================================================================
  // Job state
  // ===========================================================================

  sched_state_e                       state_d;
  sched_state_e                       state_q;
  push_t                              job_q;
  descriptor_t                        desc_q;
  job_status_e                        status_d;
  job_status_e                        status_q;
  job_status_e                        check_status;
  logic                               started_q;
  logic                               done_seen_q;
  logic                               bus_error_q;
  logic                               geometry_start;
  logic                               geometry_done;

  logic         [AntennaIndexWidth:0] antenna_count;
  logic         [       SeqWidth-1:0] group_count;
  logic         [ GroupSizeWidth-1:0] last_group_size;
  logic         [    RecordWidth-1:0] record_bytes;

  logic         [     JobIdWidth-1:0] job_id_q;
  job_ctx_t                           job_ctx_q;

  logic                               job_running;
  logic                               job_end;
  logic                               desc_load;

  assign job_running = (state_q == SCHED_START) || (state_q == SCHED_RUN);
  assign job_end     = (state_q == SCHED_RUN) && (done_seen_q || output_done_i) &&
                       write_idle_i && dma_idle_i;
  assign queue_pop = (state_q == SCHED_IDLE) && queue_valid && !ctrl_i.quiesce;
  assign desc_load = (state_q == SCHED_WAIT) && desc_rsp_valid_i && !desc_rsp_error_i;

  // Next state
  always_comb begin
    state_d        = state_q;
    status_d       = status_q;
    geometry_start = 1'b0;

    unique case (state_q)
      SCHED_IDLE: begin
        if (queue_pop) begin
          if (queue_head.descriptor_addr[AlignBits-1:0] == '0) begin
            state_d  = SCHED_FETCH;
            status_d = JOB_OK;
          end else begin
            state_d  = SCHED_FINISH;
            status_d = JOB_DESC_ERROR;
          end
        end
      end
      SCHED_FETCH: begin
        if (desc_req_ready_i) begin
          state_d = SCHED_WAIT;
        end
      end
      SCHED_WAIT: begin
        if (desc_rsp_valid_i) begin
          if (desc_rsp_error_i) begin
            state_d  = SCHED_FINISH;
            status_d = JOB_BUS_ERROR;
          end else begin
            state_d = SCHED_CHECK;
          end
        end
      end
      SCHED_CHECK: begin
        if (check_status != JOB_OK) begin
          state_d  = SCHED_FINISH;
          status_d = check_status;
        end else begin
          state_d        = SCHED_GEOMETRY;
          geometry_start = 1'b1;
        end
      end
      SCHED_GEOMETRY: begin
        if (geometry_done) begin
          state_d = SCHED_START;
        end
      end
      SCHED_START: begin
        state_d = SCHED_RUN;
      end
      SCHED_RUN: begin
        if (job_end) begin
          state_d  = SCHED_FINISH;
          status_d = (bus_error_q || read_error_i || write_error_i) ? JOB_BUS_ERROR : JOB_OK;
        end
      end
      SCHED_FINISH: begin
        state_d = SCHED_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= SCHED_IDLE;
      status_q    <= JOB_OK;
      started_q   <= 1'b0;
      done_seen_q <= 1'b0;
      bus_error_q <= 1'b0;
      job_id_q    <= '0;
    end else begin
      state_q  <= state_d;
      status_q <= status_d;
      if (state_q == SCHED_FINISH) begin
        started_q <= 1'b0;
      end
      if (queue_pop) begin
        done_seen_q <= 1'b0;
        bus_error_q <= 1'b0;
      end
      if (state_q == SCHED_START) begin
        started_q <= 1'b1;
        job_id_q  <= job_id_q + 1'b1;
      end
      if (job_running) begin
        done_seen_q <= done_seen_q || output_done_i;
        bus_error_q <= bus_error_q || read_error_i || write_error_i;
      end
    end
  end

  // Job entry and descriptor
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q  <= '0;
      desc_q <= '0;
    end else begin
      if (queue_pop) begin
        job_q <= queue_head;
      end
      if (desc_load) begin
        desc_q <= decode_descriptor(desc_rsp_data_i);
      end
    end
  end

  // ===========================================================================
  // Checks and geometry
  // ===========================================================================

  mtn_desc_check u_desc_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .load_i        (desc_load),
      .desc_i        (decode_descriptor(desc_rsp_data_i)),
      .antennas_i    (job_q.tmpl.antennas),
      .layers_i      (job_q.tmpl.layers),
      .group_size_i  (job_q.tmpl.group_size),
      .inverse_mode_i(job_q.tmpl.inverse_mode),
      .status_o      (check_status)
  );

  mtn_job_geometry u_job_geometry (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (geometry_start),
      .subcarrier_count_i(desc_q.subcarrier_count),
      .antennas_i        (job_q.tmpl.antennas),
      .layers_i          (job_q.tmpl.layers),
      .group_size_i      (job_q.tmpl.group_size),
      .modulation_i      (job_q.tmpl.modulation),
      .done_o            (geometry_done),
      .antenna_count_o   (antenna_count),
      .group_count_o     (group_count),
      .last_group_size_o (last_group_size),
      .record_bytes_o    (record_bytes)
  );

  // ===========================================================================
  // Job context
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_ctx_q <= '0;
    end else if ((state_q == SCHED_GEOMETRY) && geometry_done) begin
      job_ctx_q.job_id          <= job_id_q;
      job_ctx_q.tag             <= job_q.tag;
      job_ctx_q.tmpl            <= job_q.tmpl;
      job_ctx_q.desc            <= desc_q;
      job_ctx_q.antenna_count   <= antenna_count;
      job_ctx_q.group_count     <= group_count;
      job_ctx_q.last_group_size <= last_group_size;
      job_ctx_q.record_bytes    <= record_bytes;
      // Downlink runs the uplink matrix stream with Es = 1.0 and N0 = alpha
      if (job_q.tmpl.direction == DIR_DOWNLINK) begin
        job_ctx_q.tmpl.es <= 16'h8000;
      end
    end
  end

  assign job_start_o  = (state_q == SCHED_START);
  assign job_active_o = job_running;
  assign job_clear_o  = (state_q == SCHED_FINISH) && started_q;
  assign job_ctx_o    = job_ctx_q;

  assign desc_req_valid_o = (state_q == SCHED_FETCH);
  assign desc_req_addr_o  = job_q.descriptor_addr;

  // ===========================================================================
  // Group events
  // ===========================================================================

  logic [SeqWidth:0] groups_q;
  logic [      15:0] retries_q;
  logic [      15:0] failures_q;
  logic              flag_retry_q;
  logic              flag_failed_q;
  logic              flag_erased_q;
  logic              flag_divergent_q;
  logic              flag_fallback_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      groups_q         <= '0;
      retries_q        <= '0;
      failures_q       <= '0;
      flag_retry_q     <= 1'b0;
      flag_failed_q    <= 1'b0;
      flag_erased_q    <= 1'b0;
      flag_divergent_q <= 1'b0;
      flag_fallback_q  <= 1'b0;
    end else if (queue_pop) begin
      groups_q         <= '0;
      retries_q        <= '0;
      failures_q       <= '0;
      flag_retry_q     <= 1'b0;
      flag_failed_q    <= 1'b0;
      flag_erased_q    <= 1'b0;
      flag_divergent_q <= 1'b0;
      flag_fallback_q  <= 1'b0;
    end else if (group_event_valid_i && job_running) begin
      groups_q         <= groups_q + 1'b1;
      retries_q        <= retries_q + 16'(group_event_flags_i.retries);
      failures_q       <= failures_q + 16'(group_event_flags_i.failed);
      flag_retry_q     <= flag_retry_q || (group_event_flags_i.retries != '0);
      flag_failed_q    <= flag_failed_q || group_event_flags_i.failed;
      flag_erased_q    <= flag_erased_q || group_event_flags_i.erased || group_event_flags_i.failed;
      flag_divergent_q <= flag_divergent_q || group_event_flags_i.divergent;
      flag_fallback_q  <= flag_fallback_q || group_event_flags_i.fallback;
    end
  end

  // ===========================================================================
  // Completion, events and status
  // ===========================================================================

  always_comb begin
    completion_o                       = '0;
    completion_o.tag                   = job_q.tag;
    completion_o.status                = status_q;
    completion_o.flags[FlagRetry]      = flag_retry_q;
    completion_o.flags[FlagFailed]     = flag_failed_q;
    completion_o.flags[FlagLowMu]      = flag_erased_q;
    completion_o.flags[FlagDivergence] = flag_divergent_q;
    completion_o.flags[FlagFallback]   = flag_fallback_q;
    completion_o.groups                = groups_q;
    completion_o.retries               = retries_q;
    completion_o.failures              = failures_q;
  end

  assign completion_valid_o = (state_q == SCHED_FINISH);

  always_comb begin
    events_o = '0;
    events_o.job_done = completion_valid_o;
    events_o.job_error = completion_valid_o && (status_q != JOB_OK);
    events_o.desc_error = completion_valid_o && (status_q == JOB_DESC_ERROR);
    events_o.read_error  = read_error_i ||
                           ((state_q == SCHED_WAIT) && desc_rsp_valid_i && desc_rsp_error_i);
    events_o.write_error = write_error_i;
    events_o.retry = group_event_valid_i && (group_event_flags_i.retries != '0);
    events_o.failure = group_event_valid_i && group_event_flags_i.failed;
    events_o.fallback = group_event_valid_i && group_event_flags_i.fallback;
  end

  assign jobs_outstanding_o = 6'(queue_count) + 6'(state_q != SCHED_IDLE);

  always_comb begin
    status_o             = '0;
    status_o.busy        = (state_q != SCHED_IDLE);
    status_o.drained     = ctrl_i.drain && (queue_count == '0) && (state_q == SCHED_IDLE);
    status_o.quiesced    = ctrl_i.quiesce && (state_q == SCHED_IDLE) && dma_idle_i;
    status_o.queue_count = 5'(queue_count);
    status_o.outstanding = jobs_outstanding_o;
    status_o.running_tag = job_q.tag;
  end

  // Abort, flush and deadlines are not acted on in this release
  logic unused_inputs;
  assign unused_inputs = ^{abort_valid_i, abort_tag_i, flush_i, ctrl_i.sample_lead,
                           ctrl_i.estimate_lead_cholesky, ctrl_i.estimate_lead_neumann,
                           job_q.template_index, job_q.deadline, group_event_flags_i.mode};

  // ===========================================================================
  // Checks
  // ===========================================================================

  `MTN_ASSERT(queue_occupancy, queue_count <= QueueCountWidth'(QueueDepth))
  `MTN_ASSERT(push_always_taken, push_valid_i |-> push_ready_o)
  `MTN_ASSERT(one_job_at_a_time, job_start_o |-> !started_q)
  `MTN_ASSERT(job_ctx_stable, (job_active_o && !job_start_o) |-> $stable(job_ctx_o))
  `MTN_ASSERT(clear_with_completion, job_clear_o |-> completion_valid_o)
  `MTN_ASSERT(started_completes, (started_q && !job_active_o) |-> completion_valid_o)
  `MTN_ASSERT(completion_once, completion_valid_o |=> !completion_valid_o)
  `MTN_ASSERT(pop_only_when_idle, queue_pop |-> !started_q && !job_running)
  `MTN_ASSERT(desc_rsp_expected, desc_rsp_valid_i |-> (state_q == SCHED_WAIT))
  `MTN_ASSERT(group_event_in_job, group_event_valid_i |-> job_active_o)
  `MTN_ASSERT(output_done_in_job, output_done_i |-> job_active_o)
  `MTN_ASSERT(outstanding_range, jobs_outstanding_o <= 6'(QueueDepth + 1))
  `MTN_ASSERT_HANDSHAKE(desc_req, desc_req_valid_o, desc_req_ready_i, desc_req_addr_o)
  `MTN_ASSERT_KNOWN(job_start_known, job_start_o)
  `MTN_ASSERT_KNOWN(completion_valid_known, completion_valid_o)
  `MTN_COVER(cover_job_start, job_start_o)
  `MTN_COVER(cover_desc_error, completion_valid_o && (status_q == JOB_DESC_ERROR))
  `MTN_COVER(cover_queue_full, queue_count == QueueCountWidth'(QueueDepth))

`ifndef SYNTHESIS
  // Every job taken from the queue writes exactly one completion record
  int unsigned jobs_taken_q;
  int unsigned records_written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jobs_taken_q      <= 0;
      records_written_q <= 0;
    end else begin
      jobs_taken_q      <= jobs_taken_q + 32'(queue_pop);
      records_written_q <= records_written_q + 32'(completion_valid_o);
    end
  end

  `MTN_ASSERT(record_per_job, completion_valid_o |-> (jobs_taken_q == records_written_q + 1))
  `MTN_ASSERT(record_balance, (jobs_taken_q - records_written_q) <= 1)
`endif

endmodule
