// =============================================================================
// mtn_scoreboard.sv
// Completion records and outputs against the model
// =============================================================================

class mtn_scoreboard;

  mtn_job      queued[int unsigned];
  mtn_job      finished             [$];
  mtn_job      written              [$];
  int          checked_jobs              = 0;
  int unsigned last_status               = 0;
  int unsigned last_flags                = 0;
  int unsigned last_groups               = 0;
  int unsigned last_retries              = 0;
  int unsigned last_failures             = 0;
  mtn_job      last_job;
  int unsigned completion_tags      [$];
  int unsigned completion_statuses  [$];
  int unsigned completion_flags     [$];
  int unsigned partial_bytes             = 0;
  int unsigned partial_checked_bytes     = 0;

  // Covariance counters as last read, and what the model adds to them since
  int unsigned cov_retry_base            = 0;
  int unsigned cov_fallback_base         = 0;
  int unsigned cov_retries_expected      = 0;
  int unsigned cov_fallbacks_expected    = 0;
  int unsigned last_cov_restarts         = 0;
  int unsigned last_cov_fallbacks        = 0;

  // A push is stamped when its APB write returns, a few cycles after the
  // block took it, so late statuses are judged with this much margin.
  localparam int unsigned PushSlack = 4;

  // ===========================================================================
  // Push and completion
  // ===========================================================================

  function void pushed(mtn_job job);
    if (queued.exists(job.tag)) tb_error($sformatf("tag %0d pushed twice", job.tag));
    queued[job.tag] = job;
  endfunction

  function int outstanding();
    return queued.num();
  endfunction

  // Drops every job and the write counts, after a reset of the block
  function void forget_all();
    queued.delete();
    finished.delete();
    jobs_by_descriptor.delete();
    clear_write_counts();
  endfunction

  function void clear_write_counts();
    mtn_mem_clear_write_counts();
    written.delete();
    partial_bytes = 0;
  endfunction

  function int expected_status(mtn_job job);
    if (job.expected_status >= 0) return job.expected_status;
    if (job.handle < 0) return int'(JOB_DESC_ERROR);
    return mtn_scenario_expected_status(job.handle);
  endfunction

  // Checks one popped record. The record words are as read over APB.
  function void completed(logic [31:0] word0, logic [31:0] word1, logic [31:0] word2,
                          longint unsigned cycle);
    int unsigned     tag = word0[15:0];
    int unsigned     status = word0[19:16];
    int unsigned     flags = word0[31:20];
    int unsigned     groups = word1[12:0];
    int unsigned     retries = word2[15:0];
    int unsigned     failures = word2[31:16];
    longint unsigned elapsed;
    mtn_job          job;

    if (!queued.exists(tag)) begin
      tb_error($sformatf("completion record with unknown tag %0d", tag));
      return;
    end
    job = queued[tag];
    queued.delete(tag);
    elapsed       = cycle - job.push_cycle;

    last_status   = status;
    last_flags    = flags;
    last_groups   = groups;
    last_retries  = retries;
    last_failures = failures;
    last_job      = job;
    completion_tags.push_back(tag);
    completion_statuses.push_back(status);
    completion_flags.push_back(flags);

    // Status
    if (job.allowed_statuses != 0) begin
      if (!job.allowed_statuses[status])
        tb_error($sformatf(
                 "%s: status %0d, expected one of 0x%02x", job.describe(), status,
                 job.allowed_statuses
                 ));
    end else if (status != expected_status(job)) begin
      tb_error($sformatf(
               "%s: status %0d, expected %0d", job.describe(), status, expected_status(job)));
    end

    // Deadline. A record with OK was written within the deadline, and an
    // expired job or one that ran on was written after it.
    if (flags[FlagDeadlineLate] && !(job.deadline_flag_only && status == JOB_DEADLINE_MISS))
      tb_error($sformatf("%s: status %0d with the deadline flag", job.describe(), status));
    if (status == JOB_DEADLINE_MISS) begin
      if (job.deadline == 0 || elapsed + PushSlack <= job.deadline)
        tb_error($sformatf(
                 "%s: DEADLINE_MISS %0d cycles after the push, deadline %0d",
                 job.describe(),
                 elapsed,
                 job.deadline
                 ));
    end else if (job.deadline != 0 && elapsed > job.deadline) begin
      tb_error($sformatf(
               "%s: status %0d seen %0d cycles after its push, deadline %0d",
               job.describe(),
               status,
               elapsed,
               job.deadline
               ));
    end

    // Outputs. A job that ran on past its deadline writes all of them.
    if (status == JOB_OK || (status == JOB_DEADLINE_MISS && flags[FlagDeadlineLate])) begin
      check_summary(job, flags, groups, retries, failures);
      if (job.report_base != 0) check_reports(job, retries, failures);
      check_irc(job, flags);
      finished.push_back(job);
      written.push_back(job);
    end else if (job.writes_on_error) begin
      partial_bytes += job.written_output_bytes();
      if (status inside {JOB_ABORTED, JOB_FLUSHED, JOB_DEADLINE_MISS}) check_partial(job);
    end else begin
      check_untouched(job);
    end

    tb_info($sformatf(
            "%s: status %0d groups %0d retries %0d failures %0d flags 0x%03x after %0d cycles",
            job.describe(),
            status,
            groups,
            retries,
            failures,
            flags,
            elapsed
            ));
  endfunction

  // Flags of the record of one tag, or -1 when it was not popped
  function int flags_of(int unsigned tag);
    foreach (completion_tags[i]) if (completion_tags[i] == tag) return completion_flags[i];
    return -1;
  endfunction

  // Status of the record of one tag, or -1 when it was not popped
  function int status_of(int unsigned tag);
    foreach (completion_tags[i]) if (completion_tags[i] == tag) return completion_statuses[i];
    return -1;
  endfunction

  // ===========================================================================
  // Record fields against the model
  // ===========================================================================

  // Retry, failed group, erased layer, divergence and fallback
  localparam int unsigned ModelFlags = 5'h1F;

  function void check_summary(mtn_job job, int unsigned flags, int unsigned groups,
                              int unsigned retries, int unsigned failures);
    int model_groups, model_retries, model_failures, model_flags;

    if (job.handle < 0) begin
      tb_error($sformatf("%s: completed OK without a model scenario", job.describe()));
      return;
    end
    void'(mtn_scenario_summary(
        job.handle, model_groups, model_retries, model_failures, model_flags
    ));
    if (groups != job.group_count() || groups != model_groups)
      tb_error($sformatf("%s: %0d groups, expected %0d", job.describe(), groups, job.group_count()
               ));
    if (retries != model_retries || failures != model_failures)
      tb_error($sformatf(
               "%s: retries %0d failures %0d, model %0d and %0d",
               job.describe(),
               retries,
               failures,
               model_retries,
               model_failures
               ));
    if ((flags & ModelFlags) != (model_flags & ModelFlags))
      tb_error($sformatf("%s: flags 0x%03x, model 0x%x", job.describe(), flags, model_flags));
    if (flags[FlagRetry] != (retries != 0) || flags[FlagFailed] != (failures != 0))
      tb_error($sformatf("%s: flags 0x%03x disagree with the counts", job.describe(), flags));
  endfunction

  // ===========================================================================
  // Covariance spans against the model
  // ===========================================================================

  function int unsigned model_irc_byte(mtn_job job, int unsigned group);
    int unsigned words[16];

    if (mtn_scenario_group_report(job.handle, group, words) != 0) begin
      tb_error($sformatf("%s: the model has no report of group %0d", job.describe(), group));
      return 0;
    end
    return words[ReportIrcByte/4] & 8'hFF;
  endfunction

  // Byte 48 of every group as the model gives it, and of every report the
  // job wrote, with bytes 49 to 63 zero. A span counts the restarts that its
  // byte 48 shows: two for a span that failed by underflow, and those before
  // the attempt that saturated for a span that failed by saturation. Flags 6
  // and 7 follow the spans, and the counters are owed the job's restarts and
  // failed groups.
  function void check_irc(mtn_job job, int unsigned flags);
    int unsigned restarts = 0;
    int unsigned fallbacks = 0;
    bit          retried = 1'b0;
    bit          failed = 1'b0;

    for (int unsigned g = 0; g < job.group_count(); g++) begin
      byte unsigned expected = model_irc_byte(job, g);
      bit           span_failed = expected[ReportIrcFailed];
      int unsigned  span_retries = expected[ReportIrcRetryLo+:2];

      if (!job.irc_enable && expected != 0)
        tb_error($sformatf(
                 "%s: the model gives byte 48 0x%02x to group %0d of a job without IRC",
                 job.describe(),
                 expected,
                 g
                 ));
      if (job.irc_enable && expected[ReportIrcWhitened] == span_failed)
        tb_error($sformatf(
                 "%s: the model's byte 48 of group %0d is 0x%02x, whitened or failed expected",
                 job.describe(),
                 g,
                 expected
                 ));
      if (job.irc_enable && g % job.span_length == 0) restarts += span_retries;
      fallbacks += span_failed;
      retried |= span_retries != 0;
      failed |= span_failed;

      if (job.report_base != 0) begin
        int unsigned address = job.report_base + 64 * g;
        byte unsigned seen = mtn_mem_read_byte(address + ReportIrcByte);
        int unsigned tail = 0;
        for (int unsigned b = ReportIrcByte + 1; b < 64; b++)
        if (mtn_mem_read_byte(address + b) != 0) tail++;
        if (seen != expected || tail != 0)
          tb_error($sformatf(
                   "%s: report %0d byte 48 0x%02x with %0d nonzero bytes after it, model 0x%02x",
                   job.describe(),
                   g,
                   seen,
                   tail,
                   expected
                   ));
      end
    end

    if (flags[FlagCovRetry] != retried || flags[FlagCovFailed] != failed)
      tb_error($sformatf(
               "%s: flags 0x%03x, spans retried %0d and failed %0d in the model",
               job.describe(),
               flags,
               retried,
               failed
               ));
    last_cov_restarts  = restarts;
    last_cov_fallbacks = fallbacks;
    cov_retries_expected += restarts;
    cov_fallbacks_expected += fallbacks;
  endfunction

  // ===========================================================================
  // Pivots: every group factorized or flagged
  // ===========================================================================

  // A group that is not flagged failed must have had positive pivots, which
  // the bit-true LLR comparison proves. A failed group must carry erasures
  // only, so every LLR byte of it is read back here.
  function void check_reports(mtn_job job, int unsigned retries, int unsigned failures);
    int unsigned report_retries = 0;
    int unsigned report_failed = 0;

    for (int unsigned g = 0; g < job.group_count(); g++) begin
      int unsigned  address = job.report_base + 64 * g;
      int unsigned  index = mtn_mem_read_byte(address) | (mtn_mem_read_byte(address + 1) << 8);
      byte unsigned flags = mtn_mem_read_byte(address + ReportFlagsByte);

      if (index != g)
        tb_error($sformatf("%s: report %0d holds group %0d", job.describe(), g, index));
      report_retries += (flags >> ReportRetryLo) & 2'b11;
      if (flags[ReportFailedBit]) begin
        report_failed++;
        check_erased_group(job, g);
      end
    end

    if (report_retries != retries || report_failed != failures)
      tb_error($sformatf(
               "%s: reports give %0d retries and %0d failures, record %0d and %0d",
               job.describe(),
               report_retries,
               report_failed,
               retries,
               failures
               ));
  endfunction

  function void check_erased_group(mtn_job job, int unsigned group);
    int unsigned first = group * job.group_size;
    int unsigned last = first + job.group_size;
    int          nonzero = 0;

    if (last > job.subcarrier_count) last = job.subcarrier_count;
    for (int unsigned t = 0; t < job.symbol_count; t++)
    for (int unsigned k = first; k < last; k++)
    for (int unsigned b = 0; b < job.record_bytes(); b++)
    if (mtn_mem_read_byte(job.record_addr(t, k) + b) != 0) nonzero++;
    if (nonzero != 0)
      tb_error($sformatf("%s: failed group %0d has %0d nonzero LLRs", job.describe(), group, nonzero
               ));
  endfunction

  // ===========================================================================
  // Jobs that end without output
  // ===========================================================================

  function void check_untouched(mtn_job job);
    int written = 0;

    for (int unsigned t = 0; t < job.symbol_count && t < MaxSymbols; t++)
    for (int unsigned k = 0; k < job.subcarrier_count && k < MaxSubcarriers; k++)
    for (int unsigned b = 0; b < job.record_bytes(); b++)
    if (mtn_mem_write_count(job.record_addr(t, k) + b) != 0) written++;
    if (job.report_base != 0 && job.group_size != 0)
      for (int unsigned g = 0; g < job.group_count() && g < MaxSubcarriers; g++)
      for (int unsigned b = 0; b < 64; b++)
      if (mtn_mem_write_count(job.report_base + 64 * g + b) != 0) written++;
    if (written != 0)
      tb_error($sformatf(
               "%s: %0d output bytes written by a job that failed", job.describe(), written));
  endfunction

  // ===========================================================================
  // Jobs that end early with part of their output
  // ===========================================================================

  // Every byte that the job wrote must hold the job's own value, written
  // once. Bytes not written are allowed in any record or report. BUS_ERROR
  // leaves the bytes undefined and is not compared.
  function void check_partial(mtn_job job);
    int unsigned bytes = job.written_output_bytes();
    int          mismatches;

    if (job.handle < 0) begin
      tb_error($sformatf("%s: ended early without a model scenario", job.describe()));
      return;
    end
    mismatches = mtn_scenario_check_partial(job.handle);
    partial_checked_bytes += bytes;
    if (mismatches != 0)
      tb_error(
          $sformatf(
          "%s: %0d of %0d written bytes differ from the model", job.describe(), mismatches, bytes));
    else tb_info($sformatf("%s: %0d written bytes match the model", job.describe(), bytes));
  endfunction

  // ===========================================================================
  // Outputs against the bit-true model
  // ===========================================================================

  // Runs the model over every finished job since the last call, with no job
  // running. The model also proves each requested byte written exactly
  // once, and it counts the outputs of every other job written since the
  // counts were cleared as stray writes, so that many are expected.
  function void check_outputs();
    while (finished.size() != 0) begin
      mtn_job job = finished.pop_front();
      int     mismatches = mtn_scenario_check(job.handle);
      int     others = 0;

      foreach (written[i]) if (written[i] != job) others += written[i].output_bytes();
      others += partial_bytes;
      checked_jobs++;
      if (mismatches != others)
        tb_error($sformatf(
                 "%s: %0d mismatches against the model, %0d of them expected from other jobs",
                 job.describe(),
                 mismatches,
                 others
                 ));
      else
        tb_info($sformatf(
                "%s: every LLR and report byte matches the model%s",
                job.describe(),
                others != 0 ? $sformatf(
                    ", %0d bytes of other jobs seen as stray", others
                ) : ""
                ));
    end
  endfunction

endclass
