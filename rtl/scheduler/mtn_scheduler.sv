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
    output logic     job_abort_o,
    output logic     job_clear_o,
    output job_ctx_t job_ctx_o,

    // Datapath status
    input logic         dma_idle_i,
    input logic         abort_done_i,
    input logic         write_idle_i,
    input logic         read_error_i,
    input logic         write_error_i,
    input logic         output_done_i,
    input logic         group_event_valid_i,
    input group_flags_t group_event_flags_i,
    input logic         cov_retry_i,

    // Completion and status
    output logic          completion_valid_o,
    output completion_t   completion_o,
    output sched_status_t status_o,
    output events_t       events_o
);

  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);

  // ===========================================================================
  // Time base and job queue
  // ===========================================================================

  localparam int unsigned NowHalf = DeadlineWidth / 2;

  logic [DeadlineWidth-1:0] now_q;
  logic [      NowHalf-1:0] now_low_q;
  logic [      NowHalf-1:0] now_high_q;
  logic                     low_full_q;

  // The counter is kept in two halves, and the carry into the upper half is
  // decoded a cycle ahead, so no 32-bit carry chain lies between two flops.
  // Expiry times are compared for equality, so wrapping is harmless.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_low_q  <= '0;
      now_high_q <= '0;
      low_full_q <= 1'b0;
    end else begin
      now_low_q  <= now_low_q + 1'b1;
      low_full_q <= (now_low_q == NowHalf'({NowHalf{1'b1}} - 1'b1));
      if (low_full_q) begin
        now_high_q <= now_high_q + 1'b1;
      end
    end
  end

  assign now_q = {now_high_q, now_low_q};

  logic                              queue_ready;
  logic                              queue_valid;
  logic                              queue_pop;
  push_t                             queue_head;
  logic                              queue_head_timed;
  logic        [  DeadlineWidth-1:0] queue_head_expiry;
  logic                              queue_head_due;
  logic        [QueueCountWidth-1:0] queue_count;
  logic                              retire_valid;
  logic        [       TagWidth-1:0] retire_tag;
  job_status_e                       retire_status;
  logic                              retire_ready;

  mtn_job_queue u_job_queue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .now_i          (now_q),
      .push_valid_i   (push_valid_i),
      .push_i         (push_i),
      .push_ready_o   (queue_ready),
      .pop_i          (queue_pop),
      .head_valid_o   (queue_valid),
      .head_o         (queue_head),
      .head_timed_o   (queue_head_timed),
      .head_expiry_o  (queue_head_expiry),
      .head_due_o     (queue_head_due),
      .count_o        (queue_count),
      .flush_i        (flush_i),
      .retire_valid_o (retire_valid),
      .retire_tag_o   (retire_tag),
      .retire_status_o(retire_status),
      .retire_ready_i (retire_ready)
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
  logic                               geometry_start;
  logic                               geometry_done;

  logic         [AntennaIndexWidth:0] antenna_count;
  logic         [       SeqWidth-1:0] group_count;
  logic         [ GroupSizeWidth-1:0] last_group_size;
  logic         [    RecordWidth-1:0] record_bytes;

  logic         [     JobIdWidth-1:0] job_id_q;
  job_ctx_t                           job_ctx_q;

  logic                               job_taken;
  logic                               job_open;
  logic                               job_running;
  logic                               job_end;
  logic                               desc_load;
  logic                               finish;

  assign job_taken = (state_q != SCHED_IDLE);
  assign job_open = job_taken && (state_q != SCHED_FINISH);
  assign job_running = (state_q == SCHED_START) || (state_q == SCHED_RUN) ||
                       (state_q == SCHED_ABORT);
  assign job_end     = (state_q == SCHED_RUN) && (done_seen_q || output_done_i) &&
                       write_idle_i && dma_idle_i;
  // No pop in the cycle of a flush, so the head is flushed with the queue
  assign queue_pop = (state_q == SCHED_IDLE) && queue_valid && !ctrl_i.quiesce && !flush_i;
  assign desc_load = (state_q == SCHED_WAIT) && desc_rsp_valid_i && !desc_rsp_error_i;
  assign finish = (state_q == SCHED_FINISH);

  // ===========================================================================
  // Deadline of the running job
  // ===========================================================================

  logic                     run_timed_q;
  logic [DeadlineWidth-1:0] run_expiry_q;
  logic                     late_q;
  logic                     late;

  // The expiry time is the first late cycle, so the compare itself makes the
  // job late in that cycle. The head's own compare covers the cycle of the
  // pop.
  assign late = late_q || (job_taken && run_timed_q && (now_q == run_expiry_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_timed_q  <= 1'b0;
      run_expiry_q <= '0;
      late_q       <= 1'b0;
    end else if (queue_pop) begin
      run_timed_q  <= queue_head_timed;
      run_expiry_q <= queue_head_expiry;
      late_q       <= queue_head_due;
    end else begin
      late_q <= late;
    end
  end

  // ===========================================================================
  // Early end
  // ===========================================================================

  logic        abort_match;
  logic        flush_hit;
  logic        error_hit;
  logic        late_hit;
  logic        cause_now;
  job_status_e cause_status;
  logic        end_q;
  job_status_e end_status_q;
  logic        ending;
  job_status_e end_status;

  // The first cause decides the status, and causes of one cycle are ranked
  assign abort_match = abort_valid_i && job_open && (abort_tag_i == job_q.tag);
  assign flush_hit = flush_i && job_open;
  assign error_hit = job_open && (read_error_i || write_error_i);
  assign late_hit = job_open && late && !job_q.tmpl.deadline_flag_only;
  assign cause_now = abort_match || flush_hit || error_hit || late_hit;
  assign cause_status = error_hit ? JOB_BUS_ERROR :
                        flush_hit ? JOB_FLUSHED :
                        abort_match ? JOB_ABORTED : JOB_DEADLINE_MISS;
  assign ending = end_q || cause_now;
  assign end_status = end_q ? end_status_q : cause_status;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_q        <= 1'b0;
      end_status_q <= JOB_OK;
    end else if (queue_pop) begin
      end_q        <= 1'b0;
      end_status_q <= JOB_OK;
    end else if (cause_now && !end_q) begin
      end_q        <= 1'b1;
      end_status_q <= cause_status;
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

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
            status_d = end_q ? end_status_q : JOB_BUS_ERROR;
          end else begin
            state_d = SCHED_CHECK;
          end
        end
      end
      SCHED_CHECK: begin
        if (ending) begin
          state_d  = SCHED_FINISH;
          status_d = end_status;
        end else if (check_status != JOB_OK) begin
          state_d  = SCHED_FINISH;
          status_d = check_status;
        end else begin
          state_d        = SCHED_GEOMETRY;
          geometry_start = 1'b1;
        end
      end
      SCHED_GEOMETRY: begin
        if (geometry_done) begin
          if (ending) begin
            state_d  = SCHED_FINISH;
            status_d = end_status;
          end else begin
            state_d = SCHED_START;
          end
        end
      end
      SCHED_START: begin
        state_d = SCHED_RUN;
      end
      SCHED_RUN: begin
        if (ending) begin
          state_d  = SCHED_ABORT;
          status_d = end_status;
        end else if (job_end) begin
          state_d  = SCHED_FINISH;
          status_d = JOB_OK;
        end
      end
      SCHED_ABORT: begin
        if (abort_done_i) begin
          state_d = SCHED_FINISH;
        end
      end
      SCHED_FINISH: begin
        state_d = SCHED_IDLE;
      end
      default: begin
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
      job_id_q    <= '0;
    end else begin
      state_q  <= state_d;
      status_q <= status_d;
      if (finish) begin
        started_q <= 1'b0;
      end
      if (queue_pop) begin
        done_seen_q <= 1'b0;
      end
      if (state_q == SCHED_START) begin
        started_q <= 1'b1;
        job_id_q  <= job_id_q + 1'b1;
      end
      if (job_running) begin
        done_seen_q <= done_seen_q || output_done_i;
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
      .direction_i   (job_q.tmpl.direction),
      .antennas_i    (job_q.tmpl.antennas),
      .layers_i      (job_q.tmpl.layers),
      .group_size_i  (job_q.tmpl.group_size),
      .inverse_mode_i(job_q.tmpl.inverse_mode),
      .irc_enable_i  (job_q.tmpl.irc_enable),
      .span_length_i (job_q.tmpl.span_length),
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

  assign job_start_o      = (state_q == SCHED_START);
  assign job_active_o     = job_running;
  assign job_abort_o      = (state_q == SCHED_ABORT);
  assign job_clear_o      = finish && started_q;
  assign job_ctx_o        = job_ctx_q;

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
  logic              flag_cov_retry_q;
  logic              flag_cov_fail_q;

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
      flag_cov_retry_q <= 1'b0;
      flag_cov_fail_q  <= 1'b0;
    end else if (queue_pop) begin
      groups_q         <= '0;
      retries_q        <= '0;
      failures_q       <= '0;
      flag_retry_q     <= 1'b0;
      flag_failed_q    <= 1'b0;
      flag_erased_q    <= 1'b0;
      flag_divergent_q <= 1'b0;
      flag_fallback_q  <= 1'b0;
      flag_cov_retry_q <= 1'b0;
      flag_cov_fail_q  <= 1'b0;
    end else if (group_event_valid_i && job_running) begin
      groups_q         <= groups_q + 1'b1;
      retries_q        <= retries_q + 16'(group_event_flags_i.retries);
      failures_q       <= failures_q + 16'(group_event_flags_i.failed);
      flag_retry_q     <= flag_retry_q || (group_event_flags_i.retries != '0);
      flag_failed_q    <= flag_failed_q || group_event_flags_i.failed;
      flag_erased_q    <= flag_erased_q || group_event_flags_i.erased || group_event_flags_i.failed;
      flag_divergent_q <= flag_divergent_q || group_event_flags_i.divergent;
      flag_fallback_q  <= flag_fallback_q || group_event_flags_i.fallback;
      flag_cov_retry_q <= flag_cov_retry_q || group_event_flags_i.cov_retried;
      flag_cov_fail_q  <= flag_cov_fail_q || group_event_flags_i.cov_failed;
    end
  end

  // ===========================================================================
  // Completion, events and status
  // ===========================================================================

  completion_t job_record;
  completion_t retire_record;

  // A job that ran on under deadline_flag_only, or whose record comes one
  // cycle after its expiry, is reported as late
  always_comb begin
    job_record = '0;
    job_record.tag = job_q.tag;
    job_record.status = ((status_q == JOB_OK) && late) ? JOB_DEADLINE_MISS : status_q;
    job_record.flags[FlagRetry] = flag_retry_q;
    job_record.flags[FlagFailed] = flag_failed_q;
    job_record.flags[FlagLowMu] = flag_erased_q;
    job_record.flags[FlagDivergence] = flag_divergent_q;
    job_record.flags[FlagFallback] = flag_fallback_q;
    job_record.flags[FlagDeadlineLate] = late && job_q.tmpl.deadline_flag_only;
    job_record.flags[FlagCovRetry] = flag_cov_retry_q;
    job_record.flags[FlagCovFailed] = flag_cov_fail_q;
    job_record.groups = groups_q;
    job_record.retries = retries_q;
    job_record.failures = failures_q;

    retire_record = '0;
    retire_record.tag = retire_tag;
    retire_record.status = retire_status;
  end

  // The running job's record goes first and a queue retirement waits a cycle
  assign retire_ready       = !finish;
  assign completion_valid_o = finish || retire_valid;
  assign completion_o       = finish ? job_record : retire_record;

  always_comb begin
    events_o = '0;
    events_o.job_done = completion_valid_o;
    events_o.job_error = completion_valid_o && (completion_o.status != JOB_OK);
    events_o.desc_error = finish && (status_q == JOB_DESC_ERROR);
    events_o.read_error    = read_error_i ||
                             ((state_q == SCHED_WAIT) && desc_rsp_valid_i && desc_rsp_error_i);
    events_o.write_error = write_error_i;
    events_o.deadline_miss = completion_valid_o &&
                             ((completion_o.status == JOB_DEADLINE_MISS) ||
                              completion_o.flags[FlagDeadlineLate]);
    events_o.abort_ignored = abort_valid_i && !abort_match;
    events_o.retry = group_event_valid_i && (group_event_flags_i.retries != '0);
    events_o.failure = group_event_valid_i && group_event_flags_i.failed;
    events_o.fallback = group_event_valid_i && group_event_flags_i.fallback;
    events_o.cov_retry = cov_retry_i;
    events_o.cov_fallback = group_event_valid_i && group_event_flags_i.cov_failed;
  end

  // A retired job waiting for the completion port still holds its entry
  assign jobs_outstanding_o = 6'(queue_count) + 6'(job_taken) + 6'(retire_valid);

  always_comb begin
    status_o             = '0;
    status_o.busy        = job_taken;
    status_o.drained     = ctrl_i.drain && (queue_count == '0) && !job_taken && !retire_valid;
    status_o.quiesced    = ctrl_i.quiesce && !job_taken && dma_idle_i;
    status_o.queue_count = 5'(queue_count);
    status_o.outstanding = jobs_outstanding_o;
    status_o.running_tag = job_q.tag;
  end

  // Leads go to the walkers and the group mode is not recorded
  logic unused_inputs;
  assign unused_inputs = ^{ctrl_i.sample_lead, ctrl_i.estimate_lead_cholesky,
                           ctrl_i.estimate_lead_neumann, ctrl_i.irc_lead_cholesky,
                           ctrl_i.irc_lead_neumann, ctrl_i.factor_lead, job_q.template_index,
                           job_q.deadline, group_event_flags_i.mode};

  // ===========================================================================
  // Checks
  // ===========================================================================

  `MTN_ASSERT(time_base_counts, 1'b1 |=> (now_q == $past(now_q) + 1'b1))
  `MTN_ASSERT(queue_occupancy, queue_count <= QueueCountWidth'(QueueDepth))
  `MTN_ASSERT(push_always_taken, push_valid_i |-> push_ready_o)
  `MTN_ASSERT(one_job_at_a_time, job_start_o |-> !started_q)
  `MTN_ASSERT(job_ctx_stable, (job_active_o && !job_start_o) |-> $stable(job_ctx_o))
  `MTN_ASSERT(clear_with_completion, job_clear_o |-> completion_valid_o)
  `MTN_ASSERT(started_completes, (started_q && !job_active_o) |-> finish)
  `MTN_ASSERT(finish_once, finish |=> !finish)
  `MTN_ASSERT(pop_only_when_idle, queue_pop |-> !started_q && !job_running)
  `MTN_ASSERT(desc_rsp_expected, desc_rsp_valid_i |-> (state_q == SCHED_WAIT))
  // The units run on until the clear in the finish cycle of an aborted job
  `MTN_ASSERT(group_event_in_job, group_event_valid_i |-> (job_active_o || finish))
  `MTN_ASSERT(output_done_in_job, output_done_i |-> (job_active_o || finish))
  `MTN_ASSERT(cov_retry_in_job, cov_retry_i |-> (job_active_o || finish))
  `MTN_ASSERT(outstanding_range, jobs_outstanding_o <= 6'(QueueDepth + 1))
  `MTN_ASSERT(abort_has_cause, job_abort_o |-> end_q)
  `MTN_ASSERT(abort_after_start, job_abort_o |-> started_q)
  `MTN_ASSERT(clear_quiet, job_clear_o |-> abort_done_i)
  `MTN_ASSERT(ok_not_late, finish && (completion_o.status == JOB_OK) |-> !late)
  `MTN_ASSERT(error_in_job, (read_error_i || write_error_i) |-> job_running)
  `MTN_ASSERT_HANDSHAKE(desc_req, desc_req_valid_o, desc_req_ready_i, desc_req_addr_o)
  `MTN_ASSERT_KNOWN(job_start_known, job_start_o)
  `MTN_ASSERT_KNOWN(completion_valid_known, completion_valid_o)
  `MTN_COVER(cover_job_start, job_start_o)
  `MTN_COVER(cover_desc_error, finish && (status_q == JOB_DESC_ERROR))
  `MTN_COVER(cover_queue_full, queue_count == QueueCountWidth'(QueueDepth))
  `MTN_COVER(cover_abort, job_abort_o && !$past(job_abort_o))
  `MTN_COVER(cover_abort_before_start, finish && end_q && !started_q)
  `MTN_COVER(cover_retire_at_finish, finish && retire_valid)
  `MTN_COVER(cover_late_flag, finish && job_record.flags[FlagDeadlineLate])
  `MTN_COVER(cover_cov_failed_flag, finish && job_record.flags[FlagCovFailed])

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
      records_written_q <= records_written_q + 32'(finish);
    end
  end

  `MTN_ASSERT(record_per_job, finish |-> (jobs_taken_q == records_written_q + 1))
  `MTN_ASSERT(record_balance, (jobs_taken_q - records_written_q) <= 1)
`endif

  // ===========================================================================
  // Abort time
  // ===========================================================================

  // The proof asserts these flags as they are. The cost of an abort counts
  // the cycles from the abort cycle, leaving out those spent in ABORT while
  // the DMA is still owed beats or responses, whose number the DMA bounds.
`ifndef SYNTHESIS
  localparam int unsigned AbortStartCycles = 3;
  localparam int unsigned AbortRecordCycles = 3;
  localparam int unsigned AbortFetchCycles = 5;

  logic       sequence_cause;
  logic       abort_waiting;
  logic       no_next_fetch;
  logic       abort_pending_q;
  logic [1:0] abort_wait_q;
  logic       abort_track_q;
  logic [2:0] abort_cost_q;
  logic       abort_starts_in_time;
  logic       abort_record_in_time;
  logic       abort_fetch_in_time;

  // Tracking ends at the next descriptor request, or when no job can be
  // popped, or when the popped job fails its address check
  assign no_next_fetch = (state_q == SCHED_IDLE) &&
      (!queue_valid || ctrl_i.quiesce || flush_i || (state_d == SCHED_FINISH));
  assign sequence_cause = cause_now && !end_q &&
      ((state_q == SCHED_START) || (state_q == SCHED_RUN));
  assign abort_waiting = (state_q == SCHED_ABORT) && !abort_done_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_pending_q <= 1'b0;
      abort_wait_q    <= '0;
      abort_track_q   <= 1'b0;
      abort_cost_q    <= '0;
    end else begin
      if (sequence_cause) begin
        abort_pending_q <= 1'b1;
        abort_wait_q    <= 2'd1;
      end else if (job_abort_o) begin
        abort_pending_q <= 1'b0;
      end else if (abort_pending_q && (abort_wait_q != '1)) begin
        abort_wait_q <= abort_wait_q + 1'b1;
      end

      if (sequence_cause) begin
        abort_track_q <= 1'b1;
        abort_cost_q  <= 3'd1;
      end else if (abort_track_q) begin
        if (desc_req_valid_o || no_next_fetch) begin
          abort_track_q <= 1'b0;
        end else if (!abort_waiting && (abort_cost_q != '1)) begin
          abort_cost_q <= abort_cost_q + 1'b1;
        end
      end
    end
  end

  assign abort_starts_in_time = !abort_pending_q || job_abort_o ||
      (32'(abort_wait_q) < AbortStartCycles);
  assign abort_record_in_time = !(abort_track_q && finish) ||
      (32'(abort_cost_q) <= AbortRecordCycles);
  assign abort_fetch_in_time = !(abort_track_q && desc_req_valid_o) ||
      (32'(abort_cost_q) <= AbortFetchCycles);
`endif

  `MTN_ASSERT(abort_start_bound, abort_starts_in_time)
  `MTN_ASSERT(abort_record_bound, abort_record_in_time)
  `MTN_ASSERT(abort_fetch_bound, abort_fetch_in_time)

endmodule
