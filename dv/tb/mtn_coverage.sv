// =============================================================================
// mtn_coverage.sv
// Functional cover points seen at the block ports
// =============================================================================

module mtn_coverage
  import mtn_pkg::*;
  import mtn_tb_pkg::*;
(
  mtn_ports_if.monitor ports
);

  // ===========================================================================
  // Bin codes
  // ===========================================================================

  typedef enum int {
    PhaseNoJob,
    PhaseQueued,
    PhaseDescriptor,
    PhaseInputs,
    PhaseOutputs,
    PhaseResponses,
    PhaseEnding
  } phase_e;

  typedef enum int {
    PortRd0,
    PortRd1,
    PortWr
  } port_e;

  typedef enum int {
    TargetDescriptor,
    TargetSamples,
    TargetEstimates,
    TargetOutputs,
    TargetCovariance
  } target_e;

  typedef enum int {
    ChannelRd0Ar,
    ChannelRd0R,
    ChannelRd1Ar,
    ChannelRd1R,
    ChannelWrAw,
    ChannelWrW,
    ChannelWrB
  } channel_e;

  typedef enum int {
    ReportRetry,
    ReportFallback,
    ReportDivergent,
    ReportFailed,
    ReportDownlinkErased
  } report_e;

  typedef enum int {
    SpanClean,
    SpanRetriedOnce,
    SpanRetriedTwice,
    SpanFailed
  } span_outcome_e;

  typedef enum int {
    SpansWithinJob,
    SpansAcrossJobs
  } span_sequence_e;

  typedef enum int {
    AbortCovFirstSpan,
    AbortCovLaterSpan
  } abort_cov_e;

  typedef enum int {
    ExpiryQueued,
    ExpiryRunning,
    ExpiryRanOn
  } expiry_e;

  localparam logic [1:0] RespDecerr = 2'b11;
  localparam int unsigned QueueDepth = 16;
  localparam int unsigned CompletionDepth = 32;

  // Cycles past the memory's largest B latency before a missing response
  // counts as held back
  localparam int unsigned ResponseMargin = 4;

  // ===========================================================================
  // Covergroups
  // ===========================================================================

  covergroup cg_job with function sample (
      bit downlink, int unsigned mode, int unsigned antenna_code, int unsigned layers,
      int unsigned size
  );
    direction: coverpoint downlink {bins uplink = {0}; bins downlink = {1};}
    inverse_mode: coverpoint mode {
      bins matched = {0}; bins neumann = {1}; bins cholesky = {2}; bins auto_mode = {3};
    }
    antennas: coverpoint antenna_code {bins n16 = {0}; bins n32 = {1}; bins n64 = {2};}
    direction_mode_antennas: cross direction, inverse_mode, antennas;
    // One named bin per value, because Verilator numbers the bins of an
    // array from zero
    layer_count: coverpoint layers {
      bins m1 = {1}; bins m2 = {2}; bins m3 = {3}; bins m4 = {4};
      bins m5 = {5}; bins m6 = {6}; bins m7 = {7}; bins m8 = {8};
      bins m9 = {9}; bins m10 = {10}; bins m11 = {11}; bins m12 = {12};
      bins m13 = {13}; bins m14 = {14}; bins m15 = {15}; bins m16 = {16};
    }
    group_size: coverpoint size {
      bins s2 = {2}; bins s3 = {3}; bins s4 = {4}; bins s5 = {5}; bins s6 = {6}; bins s7 = {7};
      bins s8 = {8}; bins s9 = {9}; bins s10 = {10}; bins s11 = {11}; bins s12 = {12};
    }
  endgroup

  covergroup cg_modulation with function sample (int unsigned code);
    layer_modulation: coverpoint code {
      bins qpsk = {0}; bins qam16 = {1}; bins qam64 = {2}; bins qam256 = {3}; bins mixed = {4};
    }
  endgroup

  covergroup cg_report with function sample (int unsigned kind);
    group_report: coverpoint kind {
      bins retry = {ReportRetry};
      bins fallback = {ReportFallback};
      bins divergent = {ReportDivergent};
      bins failed = {ReportFailed};
      bins downlink_erased = {ReportDownlinkErased};
    }
  endgroup

  covergroup cg_bus_error with function sample (
      int unsigned port, logic [1:0] resp, int unsigned target
  );
    error_port: coverpoint port {bins rd0 = {PortRd0}; bins rd1 = {PortRd1}; bins wr = {PortWr};}
    error_kind: coverpoint resp {bins slverr = {AxiRespSlverr}; bins decerr = {RespDecerr};}
    bus_error: cross error_port, error_kind;
    error_target: coverpoint target {
      bins descriptor = {TargetDescriptor};
      bins samples = {TargetSamples};
      bins estimates = {TargetEstimates};
      bins outputs = {TargetOutputs};
      bins covariance = {TargetCovariance};
    }
  endgroup

  covergroup cg_abort with function sample (int unsigned phase);
    abort_phase: coverpoint phase {
      bins no_job = {PhaseNoJob};
      bins queued = {PhaseQueued};
      bins descriptor = {PhaseDescriptor};
      bins inputs = {PhaseInputs};
      bins outputs = {PhaseOutputs};
      bins responses = {PhaseResponses};
      bins ending = {PhaseEnding};
    }
  endgroup

  covergroup cg_abort_late with function sample (bit aborted);
    abort_at_completion: coverpoint aborted {bins completed = {0}; bins aborted = {1};}
  endgroup

  covergroup cg_deadline with function sample (int unsigned kind);
    deadline_expiry: coverpoint kind {
      bins queued = {ExpiryQueued}; bins running = {ExpiryRunning}; bins ran_on = {ExpiryRanOn};
    }
  endgroup

  covergroup cg_flush with function sample (int unsigned queued, int unsigned reserved);
    flush_queue: coverpoint queued {
      bins empty = {0}; bins partial = {[1 : QueueDepth - 1]}; bins full = {QueueDepth};
    }
    flush_completions: coverpoint reserved {
      bins free = {[0 : CompletionDepth - 1]}; bins full = {CompletionDepth};
    }
    flush_both_full: coverpoint queued == QueueDepth && reserved == CompletionDepth {
      bins full = {1};
    }
  endgroup

  covergroup cg_channel with function sample (int unsigned channel);
    axi_backpressure: coverpoint channel {
      bins rd0_ar = {ChannelRd0Ar};
      bins rd0_r = {ChannelRd0R};
      bins rd1_ar = {ChannelRd1Ar};
      bins rd1_r = {ChannelRd1R};
      bins wr_aw = {ChannelWrAw};
      bins wr_w = {ChannelWrW};
      bins wr_b = {ChannelWrB};
    }
  endgroup

  covergroup cg_reorder with function sample (int unsigned port);
    axi_reorder: coverpoint port {bins rd0 = {PortRd0}; bins rd1 = {PortRd1}; bins wr = {PortWr};}
  endgroup

  covergroup cg_saturation with function sample (bit negative);
    llr_saturated: coverpoint negative {bins positive = {0}; bins negative = {1};}
  endgroup

  covergroup cg_channel_kind with function sample (int kind, bit downlink);
    channel_case: coverpoint kind {
      bins zero_column = {ChannelZeroCol}; bins collinear = {ChannelCollinear};
    }
    channel_direction: coverpoint downlink {bins uplink = {0}; bins downlink = {1};}
    singular_channel: cross channel_case, channel_direction;
  endgroup

  covergroup cg_irc_job with function sample (
      int unsigned span, bit short_span, int unsigned mode, int unsigned antenna_code
  );
    span_length: coverpoint span {
      bins one = {1}; bins two_to_fifteen = {[2 : 15]}; bins sixteen = {16};
    }
    short_last_span: coverpoint short_span {bins short = {1};}
    irc_inverse_mode: coverpoint mode {
      bins matched = {0}; bins neumann = {1}; bins cholesky = {2}; bins auto_mode = {3};
    }
    irc_antennas: coverpoint antenna_code {bins n16 = {0}; bins n32 = {1}; bins n64 = {2};}
    irc_mode_antennas: cross irc_inverse_mode, irc_antennas;
  endgroup

  covergroup cg_irc_span with function sample (int unsigned outcome);
    span_retries: coverpoint outcome {
      bins none = {SpanClean};
      bins once = {SpanRetriedOnce};
      bins twice = {SpanRetriedTwice};
      bins failed = {SpanFailed};
    }
  endgroup

  covergroup cg_irc_sequence with function sample (int unsigned kind);
    back_to_back_spans: coverpoint kind {
      bins within_job = {SpansWithinJob}; bins across_jobs = {SpansAcrossJobs};
    }
  endgroup

  covergroup cg_irc_abort with function sample (int unsigned kind);
    abort_cov_fetch: coverpoint kind {
      bins first_span = {AbortCovFirstSpan}; bins later_span = {AbortCovLaterSpan};
    }
  endgroup

  cg_job          job_cover = new();
  cg_modulation   modulation_cover = new();
  cg_report       report_cover = new();
  cg_bus_error    bus_error_cover = new();
  cg_abort        abort_cover = new();
  cg_abort_late   abort_late_cover = new();
  cg_deadline     deadline_cover = new();
  cg_flush        flush_cover = new();
  cg_channel      channel_cover = new();
  cg_reorder      reorder_cover = new();
  cg_saturation   saturation_cover = new();
  cg_channel_kind channel_kind_cover = new();
  cg_irc_job      irc_job_cover = new();
  cg_irc_span     irc_span_cover = new();
  cg_irc_sequence irc_sequence_cover = new();
  cg_irc_abort    irc_abort_cover = new();

  // ===========================================================================
  // Pushed jobs
  // ===========================================================================

  class pushed_job;
    mtn_job          job;
    int unsigned     tag;
    int unsigned     descriptor_addr;
    longint unsigned push_cycle;
    int unsigned     deadline;
    bit              fetched = 1'b0;
    bit              described = 1'b0;
    bit              ending = 1'b0;
    bit              retired = 1'b0;
    int unsigned     written_bytes = 0;
    int              abort_phase = -1;
    bit              saturated_positive = 1'b0;
    bit              saturated_negative = 1'b0;
    longint unsigned cov_last           [int unsigned];
    longint unsigned estimate_last      [int unsigned];

    function bit expired(longint unsigned now);
      return deadline != 0 && now > push_cycle + deadline;
    endfunction

    function bit queued(longint unsigned now);
      return !fetched && !retired && descriptor_addr % AxiBeatBytes == 0 && !expired(now);
    endfunction

    function int unsigned total_bytes();
      return job == null ? 0 : job.output_bytes();
    endfunction
  endclass

  pushed_job       by_tag         [int unsigned];
  pushed_job       push_order     [$];
  pushed_job       running;
  longint unsigned cycle = 0;
  logic     [31:0] push_config = '0;
  logic     [31:0] push_deadline = '0;
  logic     [31:0] record_words   [3];
  int unsigned     reserved = 0;
  int              descriptor_id = -1;
  pushed_job       previous_fetched;

  function automatic int unsigned queued_jobs();
    int unsigned total = 0;
    foreach (push_order[i]) if (push_order[i].queued(cycle)) total++;
    return total;
  endfunction

  function automatic void forget_jobs();
    by_tag.delete();
    push_order.delete();
    running          = null;
    previous_fetched = null;
    reserved         = 0;
    descriptor_id    = -1;
  endfunction

  function automatic void pushed(int unsigned addr);
    pushed_job entry = new();
    entry.tag             = push_config[31:16];
    entry.descriptor_addr = addr;
    entry.push_cycle      = cycle;
    entry.deadline        = push_deadline;
    if (jobs_by_descriptor.exists(addr)) entry.job = jobs_by_descriptor[addr];
    by_tag[entry.tag] = entry;
    push_order.push_back(entry);
    reserved++;
  endfunction

  // The descriptor fetch starts the oldest queued job of that address
  function automatic void fetch_started(int unsigned addr);
    foreach (push_order[i])
    if (push_order[i].queued(cycle) && push_order[i].descriptor_addr == addr) begin
      if (is_irc(push_order[i]) && previous_fetched != null && is_irc(previous_fetched))
        irc_sequence_cover.sample(SpansAcrossJobs);
      running          = push_order[i];
      running.fetched  = 1'b1;
      previous_fetched = running;
      return;
    end
  endfunction

  function automatic phase_e abort_phase(int unsigned tag);
    pushed_job entry;

    if (!by_tag.exists(tag)) return PhaseNoJob;
    entry = by_tag[tag];
    if (!entry.fetched) return PhaseQueued;
    if (entry.ending) return PhaseEnding;
    if (!entry.described) return PhaseDescriptor;
    if (entry.written_bytes == 0) return PhaseInputs;
    if (entry.written_bytes < entry.total_bytes()) return PhaseOutputs;
    return PhaseResponses;
  endfunction

  function automatic bit is_irc(pushed_job entry);
    return entry.job != null && entry.job.irc_enable && !entry.job.downlink;
  endfunction

  function automatic void aborted(int unsigned tag);
    phase_e phase = abort_phase(tag);

    abort_cover.sample(phase);
    if (running != null && running.tag == tag && !running.ending && open_cov_span() >= 0)
      irc_abort_cover.sample(open_cov_span() == 0 ? AbortCovFirstSpan : AbortCovLaterSpan);
    if (!by_tag.exists(tag)) return;
    if (by_tag[tag].abort_phase < 0) by_tag[tag].abort_phase = phase;
    if (phase inside {PhaseDescriptor, PhaseInputs, PhaseOutputs, PhaseResponses})
      by_tag[tag].ending = 1'b1;
  endfunction

  function automatic void flushed();
    flush_cover.sample(queued_jobs(), reserved);
    foreach (push_order[i]) if (push_order[i].queued(cycle)) push_order[i].retired = 1'b1;
    if (running != null) running.ending = 1'b1;
  endfunction

  // ===========================================================================
  // Completion records
  // ===========================================================================

  function automatic void sample_reports(mtn_job job);
    for (int unsigned g = 0; g < job.group_count(); g++) begin
      byte unsigned flags = mtn_mem_read_byte(job.report_base + 64 * g + ReportFlagsByte);
      if (flags[5:4] != 0) report_cover.sample(ReportRetry);
      if (flags[3]) report_cover.sample(ReportFallback);
      if (flags[7]) report_cover.sample(ReportDivergent);
      if (flags[ReportFailedBit]) report_cover.sample(ReportFailed);

      // A kept downlink group with an erased layer
      if (job.downlink && !flags[ReportFailedBit] &&
          (mtn_mem_read_byte(job.report_base + 64 * g + ReportMaskByte) != 0 ||
           mtn_mem_read_byte(job.report_base + 64 * g + ReportMaskByte + 1) != 0))
        report_cover.sample(ReportDownlinkErased);
    end
  endfunction

  // Span outcomes from byte 48 of the first report of each span, and spans
  // whose successor's covariance arrived before their last estimate beat
  function automatic void sample_irc(pushed_job entry);
    mtn_job job = entry.job;
    bit     overlapped = 1'b0;

    irc_job_cover.sample(job.span_length, job.group_count() % job.span_length != 0,
                         job.inverse_mode, job.antenna_code);
    if (job.report_base != 0)
      for (int unsigned span = 0; span < job.span_count(); span++) begin
        byte unsigned irc = mtn_mem_read_byte(
            job.report_base + 64 * job.span_first_group(span) + ReportIrcByte
        );
        if (irc[ReportIrcFailed]) irc_span_cover.sample(SpanFailed);
        else
          case (irc[ReportIrcRetryLo+:2])
            0:       irc_span_cover.sample(SpanClean);
            1:       irc_span_cover.sample(SpanRetriedOnce);
            default: irc_span_cover.sample(SpanRetriedTwice);
          endcase
      end
    for (int unsigned span = 0; span + 1 < job.span_count(); span++)
    if (entry.cov_last.exists(span + 1) && entry.estimate_last.exists(span) &&
        entry.cov_last[span+1] < entry.estimate_last[span])
      overlapped = 1'b1;
    if (overlapped) irc_sequence_cover.sample(SpansWithinJob);
  endfunction

  function automatic void sample_finished(pushed_job entry);
    mtn_job job = entry.job;
    bit     mixed = 1'b0;

    job_cover.sample(job.downlink, job.inverse_mode, job.antenna_code, job.layers,
                     job.group_size);
    if (!job.downlink) begin
      for (int unsigned m = 0; m < job.layers && m < 16; m++) begin
        modulation_cover.sample(job.modulation[m]);
        if (job.modulation[m] != job.modulation[0]) mixed = 1'b1;
      end
      if (mixed) modulation_cover.sample(4);
      if (entry.saturated_positive) saturation_cover.sample(1'b0);
      if (entry.saturated_negative) saturation_cover.sample(1'b1);
    end
    if (job.channel_kind == ChannelZeroCol || job.channel_kind == ChannelCollinear)
      channel_kind_cover.sample(job.channel_kind, job.downlink);
    if (job.report_base != 0) sample_reports(job);
    if (is_irc(entry)) sample_irc(entry);
  endfunction

  function automatic void popped();
    int unsigned tag = record_words[0][15:0];
    int unsigned status = record_words[0][19:16];
    logic [11:0] flags = record_words[0][31:20];
    pushed_job   entry;

    if (reserved != 0) reserved--;
    if (!by_tag.exists(tag)) return;
    entry = by_tag[tag];
    by_tag.delete(tag);
    foreach (push_order[i])
    if (push_order[i] == entry) begin
      push_order.delete(i);
      break;
    end

    if (status == JOB_DEADLINE_MISS)
      deadline_cover.sample(
          flags[FlagDeadlineLate] ? ExpiryRanOn : entry.fetched ? ExpiryRunning : ExpiryQueued);
    if (entry.abort_phase == PhaseResponses) abort_late_cover.sample(status == JOB_ABORTED);
    if (entry.job != null && status == JOB_OK) sample_finished(entry);
  endfunction

  // ===========================================================================
  // Register accesses
  // ===========================================================================

  function automatic void register_access();
    if (ports.pwrite) begin
      case (ports.paddr)
        RegPushConfig:   push_config = ports.pwdata;
        RegPushDeadline: push_deadline = ports.pwdata;
        RegPushDescriptor: if (!ports.pslverr) pushed(ports.pwdata);
        RegAbort:        aborted(ports.pwdata[15:0]);
        RegCtrl:         if (ports.pwdata[CtrlFlush]) flushed();
        RegCompletionPop: if (!ports.pslverr) popped();
        default:         ;
      endcase
    end else begin
      case (ports.paddr)
        RegCompletionWord0: record_words[0] = ports.prdata;
        RegCompletionWord1: record_words[1] = ports.prdata;
        RegCompletionWord2: record_words[2] = ports.prdata;
        default:            ;
      endcase
    end
  endfunction

  // ===========================================================================
  // Read ports
  // ===========================================================================

  // Open bursts of a port as serial numbers by ID, with the beats left
  typedef struct {
    int unsigned serial;
    int unsigned left;
    int unsigned len;
    int unsigned addr;
  } burst_t;

  burst_t      rd0_open         [64] [$];
  burst_t      rd1_open         [64] [$];
  int unsigned rd0_order        [$];
  int unsigned rd1_order        [$];
  int unsigned rd0_partial = 0;
  int unsigned rd1_partial = 0;
  int unsigned serial_next = 0;

  function automatic void read_address(ref burst_t open[64][$], ref int unsigned order[$],
                                       input axi_ax_t ar);
    open[ar.id].push_back('{serial: serial_next, left: ar.len + 1, len: ar.len, addr: ar.addr});
    order.push_back(serial_next);
    serial_next++;
  endfunction

  // Highest span of the running job with a covariance burst open on rd1
  function automatic int open_cov_span();
    int span = -1;

    if (running == null || !is_irc(running)) return -1;
    foreach (rd1_open[i])
    for (int j = 0; j < rd1_open[i].size(); j++)
    if (running.job.covariance_span(rd1_open[i][j].addr) > span)
      span = running.job.covariance_span(rd1_open[i][j].addr);
    return span;
  endfunction

  // Returns 1 when the beat belongs to a burst younger than the oldest open one
  function automatic bit read_beat(ref burst_t open[64][$], ref int unsigned order[$],
                                   ref int unsigned partial, input axi_r_t r,
                                   output int unsigned addr);
    bit overtaking;

    addr = 0;
    if (open[r.id].size() == 0) return 1'b0;
    addr = open[r.id][0].addr + AxiBeatBytes * (open[r.id][0].len + 1 - open[r.id][0].left);
    overtaking = order.size() != 0 && order[0] != open[r.id][0].serial;
    if (open[r.id][0].left == open[r.id][0].len + 1 && open[r.id][0].len != 0) partial++;
    open[r.id][0].left--;
    if (open[r.id][0].left == 0) begin
      if (open[r.id][0].len != 0) partial--;
      foreach (order[i])
      if (order[i] == open[r.id][0].serial) begin
        order.delete(i);
        break;
      end
      void'(open[r.id].pop_front());
    end
    return overtaking;
  endfunction

  // ===========================================================================
  // Write port
  // ===========================================================================

  typedef struct {
    int unsigned     id;
    int unsigned     addr;
    int unsigned     len;
    int unsigned     beat;
    longint unsigned done_cycle;
  } write_burst_t;

  typedef struct {
    logic [AxiStrbWidth-1:0] strb;
    logic [AxiDataWidth-1:0] data;
  } write_beat_t;

  write_burst_t write_open   [$];
  write_beat_t  write_data   [$];
  write_burst_t write_answer [$];

  // A strobed byte of 0x7F or 0x81 in a record of an uplink job is a
  // saturated LLR. Reports are skipped by the region check.
  function automatic void look_for_saturation(int unsigned addr, write_beat_t beat);
    mtn_job job;

    if (running == null || running.job == null || running.job.downlink) return;
    if (running.saturated_positive && running.saturated_negative) return;
    job = running.job;
    for (int b = 0; b < AxiStrbWidth; b++) begin
      logic [7:0] value = beat.data[8*b+:8];
      if (!beat.strb[b] || !(value == 8'h7F || value == 8'h81)) continue;
      if (job.output_region(addr + b) < 0) continue;
      if (value == 8'h7F) running.saturated_positive = 1'b1;
      else running.saturated_negative = 1'b1;
    end
  endfunction

  function automatic void pair_writes();
    while (write_open.size() != 0 && write_data.size() != 0) begin
      write_beat_t beat = write_data.pop_front();
      int unsigned addr = write_open[0].addr + AxiBeatBytes * write_open[0].beat;

      if (running != null) running.written_bytes += $countones(beat.strb);
      look_for_saturation(addr, beat);
      write_open[0].beat++;
      if (write_open[0].beat > write_open[0].len) begin
        write_burst_t done = write_open.pop_front();
        done.done_cycle = cycle;
        write_answer.push_back(done);
      end
    end
  endfunction

  function automatic void write_response(axi_b_t b);
    foreach (write_answer[i])
    if (write_answer[i].id == b.id) begin
      if (i != 0) reorder_cover.sample(PortWr);
      write_answer.delete(i);
      return;
    end
  endfunction

  // A response is held back when every burst older than the latency bound
  // of the memory is still waiting and no B is presented
  function automatic bit response_held();
    return !ports.wr_bvalid && write_answer.size() != 0 &&
        cycle > write_answer[0].done_cycle + tb_top.u_mem.latency_max + ResponseMargin;
  endfunction

  // ===========================================================================
  // Observation
  // ===========================================================================

  bit reset_seen = 1'b0;

  always @(posedge ports.clk_i) begin
    cycle++;
    if (ports.rst_ni !== 1'b1) begin
      reset_seen = 1'b1;
      forget_jobs();
      foreach (rd0_open[i]) rd0_open[i].delete();
      foreach (rd1_open[i]) rd1_open[i].delete();
      rd0_order.delete();
      rd1_order.delete();
      rd0_partial = 0;
      rd1_partial = 0;
      write_open.delete();
      write_data.delete();
      write_answer.delete();
    end else if (reset_seen) begin
      // Registers
      if (ports.psel && ports.penable && ports.pready) register_access();

      // Back-pressure of the memory
      if (ports.rd0_arvalid && !ports.rd0_arready) channel_cover.sample(ChannelRd0Ar);
      if (ports.rd1_arvalid && !ports.rd1_arready) channel_cover.sample(ChannelRd1Ar);
      if (ports.wr_awvalid && !ports.wr_awready) channel_cover.sample(ChannelWrAw);
      if (ports.wr_wvalid && !ports.wr_wready) channel_cover.sample(ChannelWrW);
      if (!ports.rd0_rvalid && rd0_partial != 0) channel_cover.sample(ChannelRd0R);
      if (!ports.rd1_rvalid && rd1_partial != 0) channel_cover.sample(ChannelRd1R);
      if (response_held()) channel_cover.sample(ChannelWrB);

      // Descriptor fetch, from the cycle its AR is presented
      if (ports.rd1_arvalid && (running == null || running.described || !running.fetched ||
                                running.descriptor_addr != ports.rd1_ar.addr))
        fetch_started(ports.rd1_ar.addr);
      if (ports.rd1_arvalid && ports.rd1_arready && running != null && !running.described &&
          running.descriptor_addr == ports.rd1_ar.addr && descriptor_id < 0)
        descriptor_id = ports.rd1_ar.id;

      // Read master 0
      if (ports.rd0_arvalid && ports.rd0_arready) read_address(rd0_open, rd0_order, ports.rd0_ar);
      if (ports.rd0_rvalid && ports.rd0_rready) begin
        automatic int unsigned addr;
        if (read_beat(rd0_open, rd0_order, rd0_partial, ports.rd0_r, addr))
          reorder_cover.sample(PortRd0);
        if (ports.rd0_r.resp != AxiRespOkay) begin
          bus_error_cover.sample(PortRd0, ports.rd0_r.resp, TargetSamples);
          if (running != null) running.ending = 1'b1;
        end
      end

      // Read master 1
      if (ports.rd1_arvalid && ports.rd1_arready) read_address(rd1_open, rd1_order, ports.rd1_ar);
      if (ports.rd1_rvalid && ports.rd1_rready) begin
        automatic bit descriptor = descriptor_id >= 0 && ports.rd1_r.id == descriptor_id;
        automatic int unsigned addr;
        automatic int span = -1;
        automatic int group = -1;
        if (read_beat(rd1_open, rd1_order, rd1_partial, ports.rd1_r, addr))
          reorder_cover.sample(PortRd1);
        if (!descriptor && running != null && is_irc(running)) begin
          span  = running.job.covariance_span(addr);
          group = running.job.estimate_group(addr);
          if (span >= 0) running.cov_last[span] = cycle;
          if (group >= 0) running.estimate_last[running.job.span_of_group(group)] = cycle;
        end
        if (ports.rd1_r.resp != AxiRespOkay) begin
          bus_error_cover.sample(PortRd1, ports.rd1_r.resp,
                                 descriptor ? TargetDescriptor :
                                 span >= 0 ? TargetCovariance : TargetEstimates);
          if (running != null) running.ending = 1'b1;
        end
        if (descriptor) begin
          if (running != null) running.described = 1'b1;
          descriptor_id = -1;
        end
      end

      // Write master
      if (ports.wr_awvalid && ports.wr_awready)
        write_open.push_back('{id: ports.wr_aw.id, addr: ports.wr_aw.addr, len: ports.wr_aw.len,
                               beat: 0, done_cycle: 0});
      if (ports.wr_wvalid && ports.wr_wready)
        write_data.push_back('{strb: ports.wr_w.strb, data: ports.wr_w.data});
      pair_writes();
      if (ports.wr_bvalid && ports.wr_bready) begin
        write_response(ports.wr_b);
        if (ports.wr_b.resp != AxiRespOkay) begin
          bus_error_cover.sample(PortWr, ports.wr_b.resp, TargetOutputs);
          if (running != null) running.ending = 1'b1;
        end
      end
    end
  end

endmodule
