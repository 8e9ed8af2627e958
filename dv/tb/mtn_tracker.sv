// =============================================================================
// mtn_tracker.sv
// Port traffic counts and latency measurements
// =============================================================================

module mtn_tracker
  import mtn_pkg::*;
  import mtn_tb_pkg::*;
(
  mtn_ports_if.monitor ports
);

  typedef struct {
    int unsigned addr;
    int unsigned len;
    int unsigned beat;
  } burst_t;

  typedef struct {
    longint unsigned         cycle;
    logic [AxiStrbWidth-1:0] strb;
  } write_beat_t;

  // ===========================================================================
  // Traffic counts
  // ===========================================================================

  int unsigned rd0_bursts = 0;
  int unsigned rd0_last_addr = 0;
  int unsigned rd0_last_span = 0;
  int unsigned rd1_bursts = 0;
  int unsigned rd0_beats = 0;
  int unsigned rd1_beats = 0;
  int unsigned write_bursts = 0;
  int unsigned write_beats = 0;
  int unsigned write_answers = 0;
  int unsigned write_peak = 0;
  int unsigned commits = 0;

  function automatic void clear_counts();
    rd0_bursts    = 0;
    rd1_bursts    = 0;
    rd0_beats     = 0;
    rd1_beats     = 0;
    write_bursts  = 0;
    write_beats   = 0;
    write_answers = 0;
    write_peak    = 0;
    commits       = 0;
  endfunction

  // Bursts in flight on each read master, AR handshakes less R beats with
  // RLAST, and the largest count since the last clear
  int unsigned rd0_in_flight = 0;
  int unsigned rd1_in_flight = 0;
  int unsigned rd0_in_flight_peak = 0;
  int unsigned rd1_in_flight_peak = 0;

  function automatic void clear_in_flight_peaks();
    rd0_in_flight_peak = rd0_in_flight;
    rd1_in_flight_peak = rd1_in_flight;
  endfunction

  // ===========================================================================
  // Measurement maps
  // ===========================================================================

  mtn_job          job;
  bit              armed = 1'b0;
  bit              measure_res = 1'b0;
  longint unsigned job_start = 0;
  longint unsigned job_end = 0;
  bit              job_started = 1'b0;
  bit              job_ended = 1'b0;
  int unsigned     sample_last        [int unsigned];
  int unsigned     record_last        [int unsigned];
  int unsigned     estimate_last      [int unsigned];
  longint unsigned sample_cycle       [int unsigned];
  longint unsigned record_cycle       [int unsigned];
  longint unsigned estimate_cycle     [int unsigned];
  longint unsigned commit_cycle       [$];

  // Covariance and estimate times of an IRC job
  longint unsigned cov_last_cycle     [int unsigned];
  int unsigned     cov_beats          [int unsigned];
  longint unsigned estimate_first     [int unsigned];
  longint unsigned estimate_request   [int unsigned];
  longint unsigned first_cov_request = 0;
  longint unsigned first_estimate_request = 0;
  bit              cov_requested = 1'b0;
  bit              estimate_requested = 1'b0;

  // Groups that a test leaves out of the filter-ready figures
  bit              ready_excluded     [int unsigned];

  // Maps the last sample beat and the last LLR byte of every RE, and the
  // last estimate beat of every group, back to the RE or group.
  function automatic void arm(mtn_job armed_job, bit with_res);
    int unsigned re_bytes = armed_job.input_bytes();
    int unsigned rows = armed_job.antennas();

    job         = armed_job;
    armed       = 1'b1;
    measure_res = with_res;
    job_started = 1'b0;
    job_ended   = 1'b0;
    sample_last.delete();
    record_last.delete();
    estimate_last.delete();
    sample_cycle.delete();
    record_cycle.delete();
    estimate_cycle.delete();
    commit_cycle.delete();
    cov_last_cycle.delete();
    cov_beats.delete();
    estimate_first.delete();
    estimate_request.delete();
    ready_excluded.delete();
    cov_requested      = 1'b0;
    estimate_requested = 1'b0;

    for (int unsigned g = 0; g < job.group_count(); g++)
    estimate_last[job.estimate_base+g*job.group_stride+AxiBeatBytes*(rows-1)] = g;
    if (with_res)
      for (int unsigned t = 0; t < job.symbol_count; t++)
      for (int unsigned k = 0; k < job.subcarrier_count; k++) begin
        int unsigned re = t * job.subcarrier_count + k;
        sample_last[job.sample_addr(t, k)+re_bytes-AxiBeatBytes] = re;
        record_last[job.record_addr(t, k)+job.record_bytes()-1]  = re;
      end
  endfunction

  // ===========================================================================
  // Read bursts by ID
  // ===========================================================================

  burst_t          rd0_open            [64] [$];
  burst_t          rd1_open            [64] [$];
  burst_t          write_open          [ $];
  write_beat_t     write_data          [ $];
  longint unsigned cycle = 0;
  logic            irq_previous = 1'b0;
  bit              reset_seen = 1'b0;

  function automatic int unsigned next_read_addr(ref burst_t open[64][$], input int unsigned id,
                                                 input string port);
    int unsigned addr;
    if (open[id].size() == 0) begin
      tb_error($sformatf("%s R beat on ID %0d with no open burst", port, id));
      return 0;
    end
    addr = open[id][0].addr + AxiBeatBytes * open[id][0].beat;
    open[id][0].beat++;
    if (open[id][0].beat > open[id][0].len) void'(open[id].pop_front());
    return addr;
  endfunction

  function automatic void pair_writes();
    while (write_open.size() != 0 && write_data.size() != 0) begin
      write_beat_t beat = write_data.pop_front();
      int unsigned addr = write_open[0].addr + AxiBeatBytes * write_open[0].beat;
      write_open[0].beat++;
      if (write_open[0].beat > write_open[0].len) void'(write_open.pop_front());
      check_owner(addr, beat.strb);
      if (armed && measure_res)
        for (int b = 0; b < AxiStrbWidth; b++)
        if (beat.strb[b] && record_last.exists(addr + b)) begin
          int unsigned re = record_last[addr+b];
          if (!record_cycle.exists(re)) record_cycle[re] = beat.cycle;
        end
    end
  endfunction

  // ===========================================================================
  // Running job, outstanding bursts and the abort watch
  // ===========================================================================

  mtn_job          running_job;
  int unsigned     descriptor_fetches = 0;
  int unsigned     empty_write_beats = 0;
  int unsigned     foreign_bytes = 0;
  int unsigned     write_outstanding = 0;
  bit              abort_watch = 1'b0;
  longint unsigned abort_cycle = 0;
  int unsigned     requests_after_abort = 0;
  bit              rd0_ar_waiting = 1'b0;
  bit              rd1_ar_waiting = 1'b0;
  bit              wr_aw_waiting = 1'b0;

  bit              wr_w_waiting = 1'b0;
  int unsigned     abort_beats_owed = 0;
  longint          abort_to_fetch = -1;

  // The abort sequence starts at most this many cycles after the abort cycle
  localparam int unsigned AbortStartCycles = 3;

  // Port events of the latest job start and ABORT write
  localparam logic [11:0] AbortRegister = 12'h02C;
  longint unsigned descriptor_ar_cycle = 0;
  longint unsigned descriptor_beat_cycle = 0;
  longint unsigned irq_rise_cycle = 0;
  longint unsigned abort_write_cycle = 0;
  longint unsigned first_request_cycle = 0;

  function automatic int unsigned read_outstanding(ref burst_t open[64][$]);
    int unsigned total = 0;
    foreach (open[i]) total += open[i].size();
    return total;
  endfunction

  function automatic int unsigned rd0_outstanding();
    return read_outstanding(rd0_open);
  endfunction

  function automatic int unsigned rd1_outstanding();
    return read_outstanding(rd1_open);
  endfunction

  // Beats still owed on each port, for the time bound of the abort
  // sequence. The largest count up to the latest start of the sequence is
  // kept, because the bound counts them when the sequence starts.
  function automatic int unsigned read_beats_owed(ref burst_t open[64][$]);
    int unsigned total = 0;
    foreach (open[i])
    for (int j = 0; j < open[i].size(); j++) total += open[i][j].len + 1 - open[i][j].beat;
    return total;
  endfunction

  function automatic int unsigned write_beats_owed();
    int unsigned total = 0;
    foreach (write_open[i]) total += write_open[i].len + 1 - write_open[i].beat;
    return total;
  endfunction

  function automatic void note_beats_owed();
    int unsigned rd0 = read_beats_owed(rd0_open);
    int unsigned rd1 = read_beats_owed(rd1_open);
    int unsigned wr = write_beats_owed();

    if (rd0 > abort_beats_owed) abort_beats_owed = rd0;
    if (rd1 > abort_beats_owed) abort_beats_owed = rd1;
    if (wr > abort_beats_owed) abort_beats_owed = wr;
  endfunction

  // Watches for new AR, AW or strobed W from the start of the abort
  // sequence until the next descriptor fetch. The abort cycle is the
  // current one unless given.
  function automatic void watch_abort(longint unsigned at = 0);
    abort_watch          = 1'b1;
    abort_cycle          = at != 0 ? at : cycle;
    abort_beats_owed     = 0;
    note_beats_owed();
    abort_to_fetch       = -1;
    requests_after_abort = 0;
  endfunction

  function automatic bit in_abort_sequence(int unsigned margin);
    return abort_watch && cycle >= abort_cycle + margin;
  endfunction

  function automatic void new_request(string port, int unsigned addr);
    if (!in_abort_sequence(AbortStartCycles)) return;
    requests_after_abort++;
    tb_error($sformatf(
             "%s request at 0x%08x %0d cycles after the abort", port, addr, cycle - abort_cycle));
  endfunction

  // A W beat first presented after the sequence started carries no strobe
  function automatic void new_write_beat(logic [AxiStrbWidth-1:0] strb);
    if (!in_abort_sequence(AbortStartCycles + 1) || strb == '0) return;
    tb_error($sformatf("W beat with strobes presented %0d cycles after the abort",
                       cycle - abort_cycle));
  endfunction

  // Every byte a job writes must lie in its own records or reports
  function automatic void check_owner(int unsigned addr, logic [AxiStrbWidth-1:0] strb);
    int first = -1;
    int last = -1;

    if (strb == '0) begin
      empty_write_beats++;
      return;
    end
    for (int b = 0; b < AxiStrbWidth; b++)
    if (strb[b]) begin
      if (first < 0) first = b;
      last = b;
    end
    if (running_job != null && running_job.owns_span(addr + first, addr + last)) return;
    for (int b = first; b <= last; b++)
    if (strb[b] && (running_job == null || !running_job.owns_output(addr + b))) begin
      foreign_bytes++;
      if (foreign_bytes <= 8)
        tb_error($sformatf(
                 "byte 0x%08x written outside the records and reports of %s",
                 addr + b,
                 running_job == null ? "any fetched job" : running_job.describe()
                 ));
    end
  endfunction

  // ===========================================================================
  // Covariance and estimate traffic of the armed job
  // ===========================================================================

  function automatic void irc_request(int unsigned addr, int unsigned len);
    int first;
    int last;

    if (job.covariance_span(addr) >= 0 && !cov_requested) begin
      cov_requested     = 1'b1;
      first_cov_request = cycle;
    end
    first = job.estimate_group(addr);
    last  = job.estimate_group(addr + AxiBeatBytes * len);
    if (first < 0) return;
    if (last < first) last = first;
    if (!estimate_requested) begin
      estimate_requested     = 1'b1;
      first_estimate_request = cycle;
    end
    for (int g = first; g <= last; g++)
    if (!estimate_request.exists(g)) estimate_request[g] = cycle;
  endfunction

  function automatic void irc_beat(int unsigned addr);
    int span = job.covariance_span(addr);
    int group = job.estimate_group(addr);

    if (span >= 0) begin
      if (!cov_beats.exists(span)) cov_beats[span] = 0;
      cov_beats[span]++;
      if ((addr - job.covariance_base) % job.span_stride == AxiBeatBytes * (job.span_beats() - 1))
        cov_last_cycle[span] = cycle;
    end
    if (group >= 0 && !estimate_first.exists(group)) estimate_first[group] = cycle;
  endfunction

  // Spans of the running job with a covariance burst open on rd1
  function automatic int unsigned cov_bursts_open();
    int unsigned total = 0;

    if (running_job == null || !running_job.irc_enable) return 0;
    foreach (rd1_open[i])
    for (int j = 0; j < rd1_open[i].size(); j++)
    if (running_job.covariance_span(rd1_open[i][j].addr) >= 0) total++;
    return total;
  endfunction

  // Highest span of the running job with a covariance burst open, or -1
  function automatic int open_cov_span();
    int span = -1;

    if (running_job == null) return -1;
    foreach (rd1_open[i])
    for (int j = 0; j < rd1_open[i].size(); j++)
    if (running_job.covariance_span(rd1_open[i][j].addr) > span)
      span = running_job.covariance_span(rd1_open[i][j].addr);
    return span;
  endfunction

  // First estimate request of any group of a span, or 0 if none was seen
  function automatic longint unsigned span_estimate_request(int unsigned span);
    longint unsigned first = 0;
    int unsigned     last_group = job.span_first_group(span) + job.span_length;

    if (last_group > job.group_count()) last_group = job.group_count();
    for (int unsigned g = job.span_first_group(span); g < last_group; g++)
    if (estimate_request.exists(g) && (first == 0 || estimate_request[g] < first))
      first = estimate_request[g];
    return first;
  endfunction

  // Descriptor fetch: the previous job must have no burst left open
  function automatic void descriptor_fetch(int unsigned addr);
    int unsigned rd0 = rd0_outstanding();
    int unsigned rd1 = rd1_outstanding();

    descriptor_fetches++;
    descriptor_ar_cycle = cycle;
    running_job         = jobs_by_descriptor[addr];
    if (abort_watch) abort_to_fetch = cycle - abort_cycle;
    abort_watch = 1'b0;
    if (rd0 != 0 || rd1 != 0 || write_outstanding != 0 || write_data.size() != 0)
      tb_error($sformatf(
               "descriptor of %s fetched with %0d sample, %0d estimate and %0d write bursts open",
               running_job.describe(),
               rd0,
               rd1,
               write_outstanding
               ));
  endfunction

  // ===========================================================================
  // Observation
  // ===========================================================================

  always @(posedge ports.clk_i) begin
    cycle++;
    if (ports.rst_ni !== 1'b1) begin
      reset_seen = 1'b1;
      foreach (rd0_open[i]) rd0_open[i].delete();
      foreach (rd1_open[i]) rd1_open[i].delete();
      write_open.delete();
      write_data.delete();
      running_job       = null;
      write_outstanding = 0;
      rd0_in_flight     = 0;
      rd1_in_flight     = 0;
      abort_watch       = 1'b0;
      rd0_ar_waiting    = 1'b0;
      rd1_ar_waiting    = 1'b0;
      wr_aw_waiting     = 1'b0;
      wr_w_waiting      = 1'b0;
    end else if (reset_seen) begin
      // New requests, a valid that was not waiting in the cycle before
      if (ports.rd0_arvalid && !rd0_ar_waiting) new_request("rd0 AR", ports.rd0_ar.addr);
      if (ports.rd1_arvalid && !rd1_ar_waiting && !jobs_by_descriptor.exists(ports.rd1_ar.addr))
        new_request("rd1 AR", ports.rd1_ar.addr);
      if (ports.wr_awvalid && !wr_aw_waiting) new_request("AW", ports.wr_aw.addr);
      if (ports.wr_wvalid && !wr_w_waiting) new_write_beat(ports.wr_w.strb);
      rd0_ar_waiting = ports.rd0_arvalid && !ports.rd0_arready;
      rd1_ar_waiting = ports.rd1_arvalid && !ports.rd1_arready;
      wr_aw_waiting  = ports.wr_awvalid && !ports.wr_awready;
      wr_w_waiting   = ports.wr_wvalid && !ports.wr_wready;

      // Beats owed when the sequence starts, at the latest three cycles in
      if (abort_watch && cycle <= abort_cycle + AbortStartCycles) note_beats_owed();

      // An error response starts the abort sequence of its job. Its abort
      // cycle is the second cycle after a failing R beat and the cycle
      // after a failing B response.
      if (!abort_watch &&
          ((ports.rd0_rvalid && ports.rd0_rready && ports.rd0_r.resp != AxiRespOkay) ||
           (ports.rd1_rvalid && ports.rd1_rready && ports.rd1_r.resp != AxiRespOkay)))
        watch_abort(cycle + 2);
      else if (!abort_watch && ports.wr_bvalid && ports.wr_bready && ports.wr_b.resp != AxiRespOkay)
        watch_abort(cycle + 1);

      // Read master 0, samples
      if (ports.rd0_arvalid && ports.rd0_arready) begin
        if (first_request_cycle <= descriptor_ar_cycle) first_request_cycle = cycle;
        rd0_bursts++;
        rd0_last_addr = ports.rd0_ar.addr;
        rd0_last_span = (ports.rd0_ar.len + 1) * AxiBeatBytes;
        rd0_open[ports.rd0_ar.id].push_back(
            '{addr: ports.rd0_ar.addr, len: ports.rd0_ar.len, beat: 0});
      end
      if (ports.rd0_rvalid && ports.rd0_rready) begin
        automatic int unsigned addr = next_read_addr(rd0_open, ports.rd0_r.id, "rd0");
        rd0_beats++;
        if (armed && measure_res && sample_last.exists(addr))
          sample_cycle[sample_last[addr]] = cycle;
      end

      // Read master 1, descriptors and estimates
      if (ports.rd1_arvalid && ports.rd1_arready) begin
        if (jobs_by_descriptor.exists(ports.rd1_ar.addr)) descriptor_fetch(ports.rd1_ar.addr);
        else if (first_request_cycle <= descriptor_ar_cycle) first_request_cycle = cycle;
        rd1_bursts++;
        rd1_open[ports.rd1_ar.id].push_back(
            '{addr: ports.rd1_ar.addr, len: ports.rd1_ar.len, beat: 0});
        if (armed && !job_started && ports.rd1_ar.addr == job.descriptor_addr) begin
          job_started = 1'b1;
          job_start   = cycle;
        end
        if (armed && job_started && job.irc_enable)
          irc_request(ports.rd1_ar.addr, ports.rd1_ar.len);
      end
      if (ports.rd1_rvalid && ports.rd1_rready) begin
        automatic int unsigned addr = next_read_addr(rd1_open, ports.rd1_r.id, "rd1");
        rd1_beats++;
        if (running_job != null && addr == running_job.descriptor_addr)
          descriptor_beat_cycle = cycle;
        if (armed && estimate_last.exists(addr)) estimate_cycle[estimate_last[addr]] = cycle;
        if (armed && job_started && job.irc_enable) irc_beat(addr);
      end

      // Bursts in flight per read master
      if (ports.rd0_arvalid && ports.rd0_arready) rd0_in_flight++;
      if (ports.rd0_rvalid && ports.rd0_rready && ports.rd0_r.last) begin
        if (rd0_in_flight == 0) tb_error("rd0 RLAST with no burst in flight");
        else rd0_in_flight--;
      end
      if (ports.rd1_arvalid && ports.rd1_arready) rd1_in_flight++;
      if (ports.rd1_rvalid && ports.rd1_rready && ports.rd1_r.last) begin
        if (rd1_in_flight == 0) tb_error("rd1 RLAST with no burst in flight");
        else rd1_in_flight--;
      end
      if (rd0_in_flight > rd0_in_flight_peak) rd0_in_flight_peak = rd0_in_flight;
      if (rd1_in_flight > rd1_in_flight_peak) rd1_in_flight_peak = rd1_in_flight;

      // Write master
      if (ports.wr_awvalid && ports.wr_awready) begin
        write_outstanding++;
        write_bursts++;
        if (write_outstanding > write_peak) write_peak = write_outstanding;
        write_open.push_back('{addr: ports.wr_aw.addr, len: ports.wr_aw.len, beat: 0});
      end
      if (ports.wr_wvalid && ports.wr_wready) begin
        write_beats++;
        write_data.push_back('{cycle: cycle, strb: ports.wr_w.strb});
      end
      pair_writes();
      if (ports.wr_bvalid && ports.wr_bready) begin
        write_answers++;
        if (write_outstanding == 0) tb_error("B response with no write burst outstanding");
        else write_outstanding--;
      end

      // Filter commits, in group order
      if (ports.commit_valid) begin
        commits++;
        if (armed) commit_cycle.push_back(cycle);
      end

      // The abort cycle of an ABORT write is the cycle after its access phase
      if (ports.psel && ports.penable && ports.pwrite && ports.paddr == AbortRegister)
        abort_write_cycle = cycle + 1;
      if (ports.irq && !irq_previous) irq_rise_cycle = cycle;

      // Completion interrupt
      if (armed && job_started && !job_ended && ports.irq && !irq_previous) begin
        job_ended = 1'b1;
        job_end   = cycle;
      end
    end
    irq_previous = ports.irq;
  end

  // ===========================================================================
  // Reports
  // ===========================================================================

  function automatic void report_job_cycles(real limit);
    if (!job_started || !job_ended) begin
      tb_error("job cycles not measured: no descriptor fetch or no completion interrupt");
      return;
    end
    void'(measure("job_cycles", real'(job_end - job_start), limit));
  endfunction

  // Last estimate beat to filter commit of one group, or -1
  function automatic longint filter_ready_of(int unsigned group);
    if (!estimate_cycle.exists(group) || group >= commit_cycle.size()) return -1;
    return longint'(commit_cycle[group]) - longint'(estimate_cycle[group]);
  endfunction

  function automatic void report_filter_ready(real limit);
    longint unsigned worst = 0;
    real             total = 0.0;
    int unsigned     missing = 0;
    int unsigned     groups = job.group_count() - ready_excluded.num();
    int unsigned     worst_group = 0;
    int unsigned     over = 0;

    for (int unsigned g = 0; g < job.group_count(); g++) begin
      bit measured = estimate_cycle.exists(g) && g < commit_cycle.size();
      if (ready_excluded.exists(g)) continue;
      if (!measured || commit_cycle[g] < estimate_cycle[g]) begin
        missing++;
        continue;
      end
      total += real'(commit_cycle[g] - estimate_cycle[g]);
      if (real'(commit_cycle[g] - estimate_cycle[g]) > limit) over++;
      if (commit_cycle[g] - estimate_cycle[g] > worst) begin
        worst       = commit_cycle[g] - estimate_cycle[g];
        worst_group = g;
      end
    end
    tb_info($sformatf(
            "filter-ready latency worst at group %0d, %0d groups above the limit, %0d left out",
            worst_group,
            over,
            ready_excluded.num()
            ));
    if (missing != 0)
      tb_error($sformatf("filter-ready latency missing for %0d of %0d groups", missing, groups));
    void'(measure("filter_ready_max", real'(worst), limit));
    void'(measure("filter_ready_mean", groups > missing ? total / (groups - missing) : 0.0, limit));
  endfunction

  function automatic void report_re_latency(real limit);
    longint unsigned worst = 0;
    real             total = 0.0;
    int unsigned     missing = 0;
    int unsigned     res = job.resource_elements();

    for (int unsigned re = 0; re < res; re++) begin
      bit measured = sample_cycle.exists(re) && record_cycle.exists(re);
      if (!measured || record_cycle[re] < sample_cycle[re]) begin
        missing++;
        continue;
      end
      total += real'(record_cycle[re] - sample_cycle[re]);
      if (record_cycle[re] - sample_cycle[re] > worst) worst = record_cycle[re] - sample_cycle[re];
    end
    if (missing != 0) tb_error($sformatf("RE latency missing for %0d of %0d REs", missing, res));
    void'(measure("re_latency_max", real'(worst), limit));
    void'(measure("re_latency_mean", res > missing ? total / (res - missing) : 0.0, limit));
  endfunction

  // ===========================================================================
  // Covariance reports
  // ===========================================================================

  // Span 0 is requested before any estimate, and every span of a job that
  // ran to its end is read exactly once, because retries start from the
  // kept covariance.
  function automatic void check_covariance_reads();
    if (!cov_requested || !estimate_requested || first_cov_request > first_estimate_request)
      tb_error($sformatf(
               "%s: first covariance request at %0d, first estimate request at %0d",
               job.describe(),
               first_cov_request,
               first_estimate_request
               ));
    for (int unsigned span = 0; span < job.span_count(); span++) begin
      int unsigned beats = cov_beats.exists(span) ? cov_beats[span] : 0;
      if (beats != job.span_beats())
        tb_error($sformatf(
                 "%s: span %0d read in %0d beats, expected %0d once",
                 job.describe(),
                 span,
                 beats,
                 job.span_beats()
                 ));
    end
  endfunction

  // Last covariance beat of a span to the first estimate beat of its first
  // group. The walker issues that group once the span's L^-1 is due within
  // FACTOR_LEAD, so the figure bounds the factor time from above only when
  // nothing else holds the group back, as at job start for span 0.
  function automatic bit cov_to_estimate_seen(int unsigned span);
    return cov_last_cycle.exists(span) && estimate_first.exists(job.span_first_group(span));
  endfunction

  function automatic longint cov_to_estimate(int unsigned span);
    return longint'(estimate_first[job.span_first_group(span)]) - longint'(cov_last_cycle[span]);
  endfunction

  function automatic void report_cov_to_estimate(real limit);
    longint first;
    longint worst = -1;
    int     worst_span = 0;

    if (!cov_to_estimate_seen(0)) begin
      tb_error("covariance to estimate time of span 0 not measured");
      return;
    end
    first = cov_to_estimate(0);
    if (first < 0)
      tb_error($sformatf(
               "the first estimate beat of group 0 came %0d cycles before span 0's last covariance beat",
               -first
               ));
    for (int unsigned span = 1; span < job.span_count(); span++)
    if (cov_to_estimate_seen(span) && cov_to_estimate(span) > worst) begin
      worst      = cov_to_estimate(span);
      worst_span = span;
    end
    if (worst >= 0)
      tb_info($sformatf(
              "covariance to estimate, later spans: worst %0d cycles at span %0d", worst, worst_span
              ));
    void'(measure("cov_to_estimate_span0", real'(first), limit));
  endfunction

endmodule
