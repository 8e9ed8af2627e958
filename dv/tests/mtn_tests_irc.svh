// =============================================================================
// mtn_tests_irc.svh
// Interference-rejection combining tests
// =============================================================================

// IRC targets at the ports
localparam real IrcFilterReadyLimit = 1_200.0;
localparam real IrcNeumannFilterReadyLimit = 450.0;
localparam real IrcFactorLimit = 2_300.0;

// The first estimate beat of span 0 may follow the fixed memory latency and,
// on the in-order memory, the beats of span 1's covariance, which go first
localparam real IrcCovToEstimateLimit = IrcFactorLimit + 200.0 + 160.0;

// Agreement of IRC at R = N0 I with the plain job, SINR in hundredths of a dB
localparam int unsigned IdentityLlrSlack = 2;
localparam int unsigned IdentityLlrFraction = 32;
localparam real IdentitySinrLimit = 10.0;


// ===========================================================================
// IRC jobs and counters
// ===========================================================================

function automatic mtn_job irc_job(string name, int unsigned mode, int unsigned antenna_code,
                                   int unsigned layers, int unsigned group_size,
                                   int unsigned modulation, int unsigned symbols,
                                   int unsigned subcarriers, int unsigned span_length);
  mtn_job job = mode_job(
      name, mode, antenna_code, layers, group_size, modulation, symbols, subcarriers
  );
  job.irc_enable    = 1'b1;
  job.span_length   = span_length;
  job.cov_load_step = IrcCovLoadStep;
  job.interferers   = IrcInterferers;
  job.inr_centi_db  = IrcInrCentiDb;
  return job;
endfunction

// The plain job of the same seed, geometry and interference. The model
// draws the interferers of each span from span_length, which a plain job
// ignores, so the twin keeps it to get the same samples.
function automatic mtn_job plain_twin(string name, mtn_job job);
  mtn_job twin = mode_job(
      name,
      job.inverse_mode,
      job.antenna_code,
      job.layers,
      job.group_size,
      ModQpsk,
      job.symbol_count,
      job.subcarrier_count
  );
  twin.seed             = job.seed;
  twin.modulation       = job.modulation;
  twin.snr_centi_db     = job.snr_centi_db;
  twin.neumann_terms    = job.neumann_terms;
  twin.fallback_enable  = job.fallback_enable;
  twin.first_subcarrier = job.first_subcarrier;
  twin.interferers      = job.interferers;
  twin.inr_centi_db     = job.inr_centi_db;
  twin.cov_kind         = job.cov_kind;
  twin.span_length      = job.span_length;
  twin.cov_load_step    = job.cov_load_step;
  return twin;
endfunction

// The counters are cleared by reset only, so a test takes them as they
// stand after a job whose restarts the model cannot give, such as one
// ended by an abort or an error.
task automatic sync_cov_counters();
  logic [31:0] retries;
  logic [31:0] fallbacks;

  u_apb.read(RegCovRetryCount, retries);
  u_apb.read(RegCovFallbackCount, fallbacks);
  scoreboard.cov_retry_base         = retries;
  scoreboard.cov_fallback_base      = fallbacks;
  scoreboard.cov_retries_expected   = 0;
  scoreboard.cov_fallbacks_expected = 0;
endtask

task automatic expect_cov_counters(string when);
  logic [31:0] retries;
  logic [31:0] fallbacks;

  u_apb.read(RegCovRetryCount, retries);
  u_apb.read(RegCovFallbackCount, fallbacks);
  if (retries != scoreboard.cov_retry_base + scoreboard.cov_retries_expected ||
      fallbacks != scoreboard.cov_fallback_base + scoreboard.cov_fallbacks_expected)
    tb_error($sformatf(
             "%s: COV_RETRY_COUNT %0d and COV_FALLBACK_COUNT %0d, expected %0d and %0d",
             when,
             retries,
             fallbacks,
             scoreboard.cov_retry_base + scoreboard.cov_retries_expected,
             scoreboard.cov_fallback_base + scoreboard.cov_fallbacks_expected
             ));
endtask

task automatic run_irc_job(mtn_job job, output mode_counts_t counts,
                           input bit measure_res = 1'b0);
  run_mode_job(job, counts, measure_res);
  expect_cov_counters(job.describe());
endtask

typedef struct {
  int unsigned whitened;
  int unsigned failed;
  int unsigned retried_spans;
  int unsigned twice_spans;
  int unsigned failed_spans;
} irc_counts_t;

function automatic byte unsigned report_irc(mtn_job job, int unsigned group);
  return report_byte(job, group, ReportIrcByte);
endfunction

// Groups and spans by byte 48 of the reports in memory
function automatic irc_counts_t irc_report_counts(mtn_job job);
  irc_counts_t counts = '{default: 0};

  for (int unsigned g = 0; g < job.group_count(); g++) begin
    byte unsigned irc = report_irc(job, g);
    counts.whitened += irc[ReportIrcWhitened];
    counts.failed += irc[ReportIrcFailed];
    if (g % job.span_length != 0) continue;
    if (irc[ReportIrcFailed]) counts.failed_spans++;
    else if (irc[ReportIrcRetryLo+:2] == 1) counts.retried_spans++;
    else if (irc[ReportIrcRetryLo+:2] == 2) counts.twice_spans++;
  end
  tb_info($sformatf(
          "%s: %0d groups whitened, %0d in failed spans, spans %0d once, %0d twice retried, %0d failed",
          job.describe(),
          counts.whitened,
          counts.failed,
          counts.retried_spans,
          counts.twice_spans,
          counts.failed_spans
          ));
  return counts;
endfunction

// A covariance that is estimated, exact or N0 I never fails
function automatic void expect_all_whitened(mtn_job job);
  irc_counts_t counts = irc_report_counts(job);
  if (counts.whitened != job.group_count())
    tb_error($sformatf(
             "%s: %0d of %0d groups whitened", job.describe(), counts.whitened, job.group_count()));
endfunction

// ===========================================================================
// Image comparisons
// ===========================================================================

function automatic int signed_byte(byte unsigned value);
  return value >= 128 ? int'(value) - 256 : int'(value);
endfunction

// The twin premise: both scenarios hold the same samples and the same
// channel estimates of the layers in use
function automatic void expect_same_inputs(mtn_job first, mtn_job second);
  int unsigned differ = 0;

  for (int unsigned t = 0; t < first.symbol_count; t++)
  for (int unsigned k = 0; k < first.subcarrier_count; k++)
  for (int unsigned b = 0; b < first.input_bytes(); b++)
  if (mtn_mem_read_byte(first.sample_addr(t, k) + b) !=
      mtn_mem_read_byte(second.sample_addr(t, k) + b))
    differ++;
  for (int unsigned g = 0; g < first.group_count(); g++)
  for (int unsigned n = 0; n < first.antennas(); n++)
  for (int unsigned b = 0; b < 4 * first.layers; b++)
  if (mtn_mem_read_byte(first.estimate_base + g * first.group_stride + 64 * n + b) !=
      mtn_mem_read_byte(second.estimate_base + g * second.group_stride + 64 * n + b))
    differ++;
  if (differ != 0)
    tb_error($sformatf(
             "%s and %s: %0d sample and estimate bytes differ, the twins do not share their inputs",
             first.describe(),
             second.describe(),
             differ
             ));
endfunction

function automatic real report_sinr_db(mtn_job job, int unsigned group, int unsigned layer);
  return sinr_word_db(report_byte(job, group, ReportSinrByte + 2 * layer) |
                      report_byte(job, group, ReportSinrByte + 2 * layer + 1) << 8);
endfunction

// The agreement table of IRC at R = N0 I against the plain job
task automatic compare_identity(mtn_job irc, mtn_job plain, string name);
  int unsigned llr_misses = 0;
  int unsigned compared = 0;
  real         worst_db = 0.0;

  for (int unsigned t = 0; t < irc.symbol_count; t++)
  for (int unsigned k = 0; k < irc.subcarrier_count; k++)
  for (int unsigned b = 0; b < irc.record_bytes(); b++) begin
    int whitened = signed_byte(mtn_mem_read_byte(irc.record_addr(t, k) + b));
    int reference = signed_byte(mtn_mem_read_byte(plain.record_addr(t, k) + b));
    int difference = whitened > reference ? whitened - reference : reference - whitened;
    int magnitude = reference < 0 ? -reference : reference;
    if (difference * IdentityLlrFraction > IdentityLlrSlack * IdentityLlrFraction + magnitude) begin
      llr_misses++;
      if (llr_misses <= 4)
        tb_info($sformatf(
                "%s: RE (%0d, %0d) byte %0d LLR %0d, plain %0d",
                name,
                t,
                k,
                b,
                whitened,
                reference
                ));
    end
  end

  for (int unsigned g = 0; g < irc.group_count(); g++) begin
    if (report_mask(irc, g) != report_mask(plain, g) ||
        (report_byte(irc, g, ReportFlagsByte) & ReportModeMask) !=
        (report_byte(plain, g, ReportFlagsByte) & ReportModeMask))
      tb_error($sformatf(
               "%s: group %0d mask 0x%04x mode %0d, plain 0x%04x mode %0d",
               name,
               g,
               report_mask(irc, g),
               report_byte(irc, g, ReportFlagsByte) & ReportModeMask,
               report_mask(plain, g),
               report_byte(plain, g, ReportFlagsByte) & ReportModeMask
               ));
    for (int unsigned m = 0; m < irc.layers; m++) begin
      real whitened = report_sinr_db(irc, g, m);
      real reference = report_sinr_db(plain, g, m);
      real error_db = whitened > reference ? whitened - reference : reference - whitened;

      if (reference <= 0.0) continue;
      compared++;
      if (error_db > worst_db) worst_db = error_db;
    end
  end

  if (compared == 0) tb_error($sformatf("%s: no layer with a plain SINR above 0 dB", name));
  void'(measure({name, "_llr_misses"}, real'(llr_misses), 0.0));
  void'(measure({name, "_sinr_error_centi_db"}, 100.0 * worst_db, IdentitySinrLimit));
endtask

// ===========================================================================
// R = N0 I against the plain job
// ===========================================================================

task automatic run_identity_pair(string name, int unsigned mode, int unsigned terms,
                                 int unsigned antenna_code, int unsigned layers,
                                 int unsigned group_size, int unsigned modulation,
                                 int unsigned subcarriers, int unsigned span_length,
                                 int unsigned template_index);
  mtn_job       irc = irc_job(
      {name, "_irc"},
      mode,
      antenna_code,
      layers,
      group_size,
      modulation,
      2,
      subcarriers,
      span_length
  );
  mtn_job       plain;
  mode_counts_t counts;

  irc.interferers    = 0;
  irc.cov_kind       = CovIdentity;
  irc.neumann_terms  = terms;
  irc.snr_centi_db   = 2000;
  irc.template_index = template_index;
  plain              = plain_twin({name, "_plain"}, irc);
  plain.cov_kind     = CovEstimated;
  plain.template_index = template_index + 1;
  prepare(irc);
  prepare(plain);
  expect_same_inputs(irc, plain);

  run_irc_job(irc, counts);
  run_mode_job(plain, counts);
  expect_all_whitened(irc);
  compare_identity(irc, plain, name);
endtask

task automatic test_irc_identity();
  watchdog_limit = 600_000;
  setup_block();
  run_identity_pair("identity_cholesky", INV_CHOLESKY, 2, Ant64, 8, 6, Mod64Qam, 48, 4, 0);
  run_identity_pair("identity_neumann_k2", INV_NEUMANN, 2, Ant32, 4, 4, Mod16Qam, 32, 3, 2);
  run_identity_pair("identity_neumann_k3", INV_NEUMANN, 3, Ant64, 4, 6, Mod256Qam, 36, 2, 4);
  run_identity_pair("identity_matched", INV_MATCHED, 2, Ant16, 2, 6, ModQpsk, 36, 2, 6);
endtask

// ===========================================================================
// Full slots
// ===========================================================================

task automatic run_irc_slot(string name, int unsigned mode, real ready_limit);
  mtn_job       job = irc_job(name, mode, Ant64, 16, 6, Mod256Qam, 14, 3276, 8);
  mode_counts_t counts;

  watchdog_limit   = 1_800_000;
  job.snr_centi_db = 3000;
  u_mem.configure_fixed(200);
  prepare(job);
  setup_block();
  run_irc_job(job, counts, 1'b1);
  if (counts.fallback != 0) tb_error("a group fell back with fallback disabled");
  expect_all_whitened(job);
  u_tracker.check_covariance_reads();
  u_tracker.report_job_cycles(UseCaseJobCycles);
  u_tracker.report_filter_ready(ready_limit);
  u_tracker.report_re_latency(ReLatencyLimit);
  u_tracker.report_cov_to_estimate(IrcCovToEstimateLimit);
endtask

task automatic test_irc_slot();
  run_irc_slot("irc_slot", INV_CHOLESKY, IrcFilterReadyLimit);
endtask

task automatic test_irc_neumann();
  run_irc_slot("irc_neumann", INV_NEUMANN, IrcNeumannFilterReadyLimit);
endtask

// ===========================================================================
// Retries and failed spans
// ===========================================================================

// Odd spans need one retry in the first job and two in the second
task automatic run_retry_job(mtn_job job, int unsigned retries);
  mode_counts_t counts;
  irc_counts_t  spans;
  int unsigned  restarts;
  int unsigned  fallbacks;

  restarts  = scoreboard.cov_retry_base + scoreboard.cov_retries_expected;
  fallbacks = scoreboard.cov_fallback_base + scoreboard.cov_fallbacks_expected;
  run_irc_job(job, counts);
  spans = irc_report_counts(job);
  if ((retries == 1 ? spans.retried_spans : spans.twice_spans) == 0 || spans.failed_spans != 0 ||
      (retries == 1 ? spans.twice_spans : spans.retried_spans) != 0)
    tb_error($sformatf(
             "%s: spans retried once %0d, twice %0d, failed %0d, %0d retries expected",
             job.describe(),
             spans.retried_spans,
             spans.twice_spans,
             spans.failed_spans,
             retries
             ));
  if (!scoreboard.last_flags[FlagCovRetry] || scoreboard.last_flags[FlagCovFailed])
    tb_error($sformatf("%s: record flags 0x%03x", job.describe(), scoreboard.last_flags));
  u_apb.expect_read(RegCovRetryCount, restarts + spans.retried_spans + 2 * spans.twice_spans);
  u_apb.expect_read(RegCovFallbackCount, fallbacks);
endtask

task automatic test_irc_retry();
  mtn_job once = irc_job("irc_retry", INV_CHOLESKY, Ant64, 4, 4, Mod16Qam, 2, 32, 2);
  mtn_job twice = irc_job("irc_retry_twice", INV_NEUMANN, Ant32, 4, 4, Mod64Qam, 2, 24, 2);

  watchdog_limit       = 300_000;
  once.cov_kind        = CovOneRetry;
  twice.cov_kind       = CovTwoRetries;
  twice.template_index = 1;
  prepare(once);
  prepare(twice);
  setup_block();
  run_retry_job(once, 1);
  run_retry_job(twice, 2);
endtask

// The gate-level IRC job: two spans of two groups at 16 antennas, the second
// factored again after its first pivot check fails.
task automatic test_gls_irc();
  mtn_job job = irc_job("gls_irc", INV_CHOLESKY, Ant16, 2, 6, ModQpsk, 1, 24, 2);

  watchdog_limit = 100_000;
  job.cov_kind   = CovOneRetry;
  prepare(job);
  setup_block();
  run_retry_job(job, 1);
  expect_all_whitened(job);
endtask

// Groups of a failed span run as plain MMSE: their records and reports up
// to byte 47 equal those of the plain twin byte for byte, and byte 48 reads
// failed, not whitened, with the retries given.
task automatic compare_failed_spans(mtn_job job, mtn_job twin, int unsigned retries);
  int unsigned differ = 0;
  int unsigned compared = 0;

  for (int unsigned g = 0; g < job.group_count(); g++) begin
    byte unsigned irc = report_irc(job, g);
    int unsigned  first = g * job.group_size;
    int unsigned  last = first + job.group_size;

    if (!irc[ReportIrcFailed]) continue;
    if (irc[ReportIrcWhitened] || irc[ReportIrcRetryLo+:2] != retries)
      tb_error($sformatf("%s: failed group %0d byte 48 0x%02x", job.describe(), g, irc));
    if (last > job.subcarrier_count) last = job.subcarrier_count;
    for (int unsigned b = 0; b < ReportIrcByte; b++)
    if (report_byte(job, g, b) != report_byte(twin, g, b)) differ++;
    for (int unsigned t = 0; t < job.symbol_count; t++)
    for (int unsigned k = first; k < last; k++)
    for (int unsigned b = 0; b < job.record_bytes(); b++) begin
      compared++;
      if (mtn_mem_read_byte(job.record_addr(t, k) + b) !=
          mtn_mem_read_byte(twin.record_addr(t, k) + b))
        differ++;
    end
  end
  tb_info($sformatf("%s: %0d LLRs of failed spans compared with the plain twin", job.describe(),
                    compared));
  if (compared == 0) tb_error($sformatf("%s: no LLR of a failed span compared", job.describe()));
  if (differ != 0)
    tb_error($sformatf(
             "%s: %0d LLR and report bytes of failed spans differ from the plain twin",
             job.describe(),
             differ
             ));
endtask

task automatic test_irc_fail();
  mtn_job       job = irc_job("irc_fail", INV_CHOLESKY, Ant32, 4, 4, Mod64Qam, 2, 32, 2);
  mtn_job       twin;
  mode_counts_t counts;
  irc_counts_t  spans;
  int           flags;

  watchdog_limit      = 300_000;
  job.cov_kind        = CovFails;
  twin                = plain_twin("irc_fail_plain", job);
  twin.template_index = 1;
  prepare(job);
  prepare(twin);
  expect_same_inputs(job, twin);
  setup_block();
  run_irc_job(job, counts);
  run_mode_job(twin, counts);

  spans = irc_report_counts(job);
  if (spans.failed_spans == 0 || spans.failed == 0)
    tb_error($sformatf("%s: no span failed", job.describe()));
  flags = scoreboard.flags_of(job.tag);
  if (!flags[FlagCovFailed] || !flags[FlagCovRetry])
    tb_error($sformatf("%s: record flags 0x%03x", job.describe(), flags));
  u_apb.expect_read(RegCovFallbackCount, spans.failed);
  u_apb.expect_read(RegCovRetryCount, CovMaxRetries * spans.failed_spans + spans.retried_spans +
                                          2 * spans.twice_spans);
  compare_failed_spans(job, twin, CovMaxRetries);
endtask

// ===========================================================================
// Strong interferers
// ===========================================================================

// Whitening of a factored span against its covariance as read, in
// thousandths, and the agreement of the reported SINR with the double IRC
// path (Matane-MIMO Interface, section 11.7), in hundredths of a dB
localparam real WhiteningErrorLimit = 62.5;
localparam real IrcSinrAccuracyLimit = 20.0;
localparam int unsigned MaxFilterWords = 2 * MaxLayers * 64;

// Mean SINR of each layer over the groups, from the block's reports and
// from the double path of the model, and the largest difference in dB. A
// word of 0xFFFF stands for any SINR above its range (about 48.2 dB), so
// such a layer of a group is left out on both sides.
function automatic real report_sinr_error_db(mtn_job job);
  real         reported[MaxLayers] = '{default: 0.0};
  real         ideal   [MaxLayers] = '{default: 0.0};
  int unsigned used    [MaxLayers] = '{default: 0};
  real         inverse [2 * MaxLayers * MaxLayers];
  real         gain    [2 * MaxLayers * MaxLayers];
  real         filter  [MaxFilterWords];
  real         sinr    [MaxLayers];
  real         worst = 0.0;
  int unsigned beyond = 0;
  int unsigned compared = 0;

  for (int unsigned g = 0; g < job.group_count(); g++) begin
    if (mtn_scenario_double_filter(job.handle, g, inverse, gain, filter, sinr) != job.layers)
      continue;
    for (int unsigned m = 0; m < job.layers; m++) begin
      int unsigned word = report_byte(job, g, ReportSinrByte + 2 * m) |
          report_byte(job, g, ReportSinrByte + 2 * m + 1) << 8;
      if (word == 'hFFFF) begin
        beyond++;
        continue;
      end
      reported[m] += 10.0 ** (sinr_word_db(word) / 10.0);
      ideal[m] += sinr[m];
      used[m]++;
    end
  end
  for (int unsigned m = 0; m < job.layers; m++) begin
    real error_db;
    if (used[m] == 0) continue;
    compared++;
    error_db = 10.0 * $log10(reported[m] / ideal[m]);
    if (error_db < 0.0) error_db = -error_db;
    if (error_db > worst) worst = error_db;
  end
  tb_info($sformatf("%s: SINR of %0d layers compared, %0d group layers above the word's range",
                    job.describe(), compared, beyond));
  if (compared == 0) begin
    tb_error($sformatf("%s: no layer SINR to compare with the double path", job.describe()));
    return 1000.0;
  end
  return worst;
endfunction

// No span may fail or fall back with interferers up to 50 dB INR (Covariance
// Factor Arithmetic, section 8). A span may retry, and then counts its
// restarts. Every factored L^-1 must whiten its covariance, which a
// saturated column would not, and the reported SINR must follow the double
// path.
task automatic run_strong_job(mtn_job job);
  mode_counts_t counts;
  logic [31:0]  restarts_before;
  logic [31:0]  fallbacks_before;
  int unsigned  restarts = 0;
  int unsigned  retried = 0;
  int unsigned  failed = 0;
  real          whitening = 0.0;
  int           flags;

  prepare(job);
  u_apb.read(RegCovRetryCount, restarts_before);
  u_apb.read(RegCovFallbackCount, fallbacks_before);
  run_irc_job(job, counts);

  for (int unsigned g = 0; g < job.group_count(); g++) begin
    byte unsigned irc = report_irc(job, g);
    if (!irc[ReportIrcWhitened] || irc[ReportIrcFailed]) failed++;
    if (g % job.span_length != 0) continue;
    restarts += irc[ReportIrcRetryLo+:2];
    retried += irc[ReportIrcRetryLo+:2] != 0;
  end
  flags = scoreboard.flags_of(job.tag);
  if (flags < 0 || flags[FlagCovFailed] || flags[FlagCovRetry] != (retried != 0))
    tb_error($sformatf(
             "%s: record flags 0x%03x with %0d spans retried",
             job.describe(),
             flags,
             retried
             ));
  u_apb.expect_read(RegCovFallbackCount, fallbacks_before);
  u_apb.expect_read(RegCovRetryCount, restarts_before + restarts);

  for (int unsigned span = 0; span < job.span_count(); span++) begin
    real error = mtn_scenario_span_whitening_error(job.handle, span);
    if (error < 0.0) tb_error($sformatf("%s: span %0d has no factor", job.describe(), span));
    else if (error > whitening) whitening = error;
  end
  tb_info($sformatf("%s: %0d of %0d spans retried, whitening error %0.2e", job.describe(),
                    retried, job.span_count(), whitening));
  void'(measure({job.name, "_failed_groups"}, real'(failed), 0.0));
  void'(measure({job.name, "_whitening_error_milli"}, 1000.0 * whitening, WhiteningErrorLimit));
  void'(measure({job.name, "_sinr_accuracy_centi_db"}, 100.0 * report_sinr_error_db(job),
                IrcSinrAccuracyLimit));
endtask

// Two interferers at the INR given, SNR 30 dB, so that the samples do not
// clip, at N 64, 32 and 16 in three inverse modes
task automatic test_irc_strong(int inr_centi_db);
  string  prefix = $sformatf("irc_inr%0d", inr_centi_db / 100);
  mtn_job wide = irc_job({prefix, "_n64"}, INV_CHOLESKY, Ant64, 4, 6, Mod64Qam, 2, 48, 4);
  mtn_job middle = irc_job({prefix, "_n32"}, INV_NEUMANN, Ant32, 4, 4, Mod16Qam, 2, 32, 3);
  mtn_job narrow = irc_job({prefix, "_n16"}, INV_CHOLESKY, Ant16, 4, 4, Mod256Qam, 2, 32, 2);
  mtn_job jobs[$] = '{wide, middle, narrow};

  watchdog_limit         = 600_000;
  middle.neumann_terms   = 3;
  middle.fallback_enable = 1'b1;
  setup_block();
  foreach (jobs[j]) begin
    jobs[j].inr_centi_db   = inr_centi_db;
    jobs[j].snr_centi_db   = 3000;
    jobs[j].template_index = j;
    run_strong_job(jobs[j]);
  end
endtask

// ===========================================================================
// Saturated spans
// ===========================================================================

// Odd spans whose covariance passes every pivot check and still saturates
// (Covariance Factor Arithmetic, section 9): the working L^-1 of a
// tridiagonal covariance in attempt 0, or a word above the largest diagonal
// in attempt 1 after an underflow. The span fails, and its groups equal those
// of the plain twin.
task automatic run_saturated_job(mtn_job job, int unsigned retries, int unsigned template_index);
  mtn_job       twin = plain_twin({job.name, "_plain"}, job);
  mode_counts_t counts;
  irc_counts_t  spans;
  logic [31:0]  restarts_before;
  logic [31:0]  fallbacks_before;
  int unsigned  odd_groups = 0;
  int           flags;

  job.template_index  = template_index;
  twin.template_index = template_index + 1;
  prepare(job);
  prepare(twin);
  expect_same_inputs(job, twin);
  u_apb.read(RegCovRetryCount, restarts_before);
  u_apb.read(RegCovFallbackCount, fallbacks_before);
  run_irc_job(job, counts);
  run_mode_job(twin, counts);

  for (int unsigned g = 0; g < job.group_count(); g++) begin
    byte unsigned irc = report_irc(job, g);
    bit           odd = job.span_of_group(g) % 2 == 1;
    byte unsigned expected = odd ? 8'(1 << ReportIrcFailed | retries << ReportIrcRetryLo) : 8'h1;

    odd_groups += odd;
    if (irc != expected)
      tb_error($sformatf(
               "%s: group %0d of span %0d byte 48 0x%02x, expected 0x%02x",
               job.describe(),
               g,
               job.span_of_group(g),
               irc,
               expected
               ));
  end
  spans = irc_report_counts(job);
  flags = scoreboard.flags_of(job.tag);
  if (flags < 0 || !flags[FlagCovFailed] || flags[FlagCovRetry] != (retries != 0))
    tb_error($sformatf("%s: record flags 0x%03x", job.describe(), flags));
  u_apb.expect_read(RegCovFallbackCount, fallbacks_before + odd_groups);
  u_apb.expect_read(RegCovRetryCount, restarts_before + retries * (job.span_count() / 2));
  compare_failed_spans(job, twin, retries);
  void'(measure({job.name, "_fallback_groups"}, real'(spans.failed), real'(odd_groups)));
endtask

task automatic test_irc_saturate();
  mtn_job working16 = irc_job("saturate_working_n16", INV_CHOLESKY, Ant16, 4, 4, Mod16Qam, 2,
                              32, 2);
  mtn_job working64 = irc_job("saturate_working_n64", INV_NEUMANN, Ant64, 4, 6, Mod64Qam, 2,
                              36, 2);
  mtn_job input32 = irc_job("saturate_input_n32", INV_CHOLESKY, Ant32, 4, 4, ModQpsk, 2, 32, 2);

  watchdog_limit          = 600_000;
  working16.cov_kind      = CovSaturateWorking;
  working64.cov_kind      = CovSaturateWorking;
  working64.neumann_terms = 2;
  input32.cov_kind        = CovSaturateInput;
  input32.cov_load_step   = 16'h4000;
  setup_block();
  run_saturated_job(working16, 0, 0);
  run_saturated_job(working64, 0, 2);
  run_saturated_job(input32, 1, 4);
endtask

// ===========================================================================
// Errors
// ===========================================================================

task automatic test_irc_bus_error();
  mtn_job      first = irc_job("cov_error_span0", INV_CHOLESKY, Ant32, 4, 4, Mod16Qam, 2, 32, 2);
  mtn_job      later = irc_job("cov_error_span1", INV_NEUMANN, Ant64, 4, 6, ModQpsk, 2, 36, 2);
  mtn_job      clean = irc_job("after_cov_errors", INV_CHOLESKY, Ant32, 3, 5, Mod64Qam, 2, 23, 3);
  mode_counts_t counts;
  int unsigned fault_addr;

  watchdog_limit       = 300_000;
  later.template_index = 1;
  clean.template_index = 2;
  prepare(first);
  prepare(later);
  prepare(clean);
  setup_block();

  // One beat of span 0, before any estimate, then one of span 1
  fault_addr = first.covariance_base + AxiBeatBytes * 5;
  u_mem.inject_read_error(fault_addr, fault_addr + AxiBeatBytes - 1);
  run_bus_error_job(first, IrqReadError);
  fault_addr = later.covariance_base + later.span_stride + AxiBeatBytes * (later.span_beats() - 1);
  u_mem.inject_read_error(fault_addr, fault_addr + AxiBeatBytes - 1);
  run_bus_error_job(later, IrqReadError);

  expect_ports_idle("after the covariance read errors");
  sync_cov_counters();
  run_irc_job(clean, counts);
  u_apb.expect_read(RegErrorCount, 32'd2);
endtask

typedef enum {
  IrcBreakDownlink,
  IrcBreakSpanZero,
  IrcBreakSpanLong,
  IrcBreakCovBase,
  IrcBreakSpanStride,
  IrcBreakCount
} irc_fault_e;

task automatic test_irc_desc_errors();
  mtn_job       job;
  mtn_job       ignored;
  mtn_job       good;
  mode_counts_t counts;
  logic [11:0]  base = RegTemplateBase + TemplateBytes * 7;

  watchdog_limit = 300_000;
  setup_block();

  // Reset values, read-only counters and word 8 as written
  u_apb.expect_read(RegCovRetryCount, 32'd0);
  u_apb.expect_read(RegCovFallbackCount, 32'd0);
  u_apb.expect_read(RegIrcLead, {IrcLeadNeumannDefault, IrcLeadCholeskyDefault});
  u_apb.expect_read(RegFactorLead, FactorLeadDefault, 32'hFFFF);
  u_apb.write_refused(RegCovRetryCount, 32'd1);
  u_apb.write_refused(RegCovFallbackCount, 32'd1);
  u_apb.write(RegIrcLead, 32'h0123_0456);
  u_apb.expect_read(RegIrcLead, 32'h0123_0456);
  u_apb.write(RegIrcLead, {IrcLeadNeumannDefault, IrcLeadCholeskyDefault});
  u_apb.write(RegFactorLead, 32'd77);
  u_apb.expect_read(RegFactorLead, 32'd77, 32'hFFFF);
  u_apb.write(RegFactorLead, FactorLeadDefault);
  u_apb.write(base + 4 * TemplateIrcWord, 32'hBEEF_1701);
  u_apb.expect_read(base + 4 * TemplateIrcWord, 32'hBEEF_1701);
  u_apb.read_refused(base + 4 * (TemplateIrcWord + 1));

  // Each IRC check failing alone
  for (int fault = 0; fault < IrcBreakCount; fault++) begin
    irc_fault_e kind = irc_fault_e'(fault);
    job = irc_job(kind.name(), INV_CHOLESKY, Ant16, 2, 4, ModQpsk, 1, 16, 2);
    case (kind)
      IrcBreakDownlink: begin
        job.downlink     = 1'b1;
        job.power_target = AntennaPower * job.antennas();
      end
      IrcBreakSpanZero: job.span_length = 0;
      IrcBreakSpanLong: job.span_length = MaxSpanGroups + 1;
      default:          ;
    endcase
    job.place();
    case (kind)
      IrcBreakCovBase:    job.covariance_base += 32;
      IrcBreakSpanStride: job.span_stride += 32;
      default:            ;
    endcase
    void'(job.build());
    run_refused_job(job, JOB_DESC_ERROR, IrqDescError);
  end

  // Without irc_enable, word 8 and descriptor words 9 and 10 are ignored
  ignored = mode_job("irc_fields_ignored", INV_CHOLESKY, Ant32, 3, 4, Mod16Qam, 2, 20);
  ignored.span_length     = 31;
  ignored.cov_load_step   = 16'hFFFF;
  ignored.template_index  = 1;
  ignored.noise           = mtn_noise_field_for_snr(ignored.snr_centi_db);
  ignored.place();
  ignored.covariance_base = 32'h0000_0024;
  ignored.span_stride     = 32'h0000_0003;
  if (ignored.build() < 0)
    tb_error($sformatf("%s: the model refused the scenario", ignored.describe()));
  run_mode_job(ignored, counts);

  good = irc_job("after_irc_errors", INV_CHOLESKY, Ant16, 2, 4, ModQpsk, 2, 16, 2);
  good.template_index = 2;
  prepare(good);
  run_irc_job(good, counts);
  u_apb.expect_read(RegErrorCount, IrcBreakCount);
  u_apb.expect_read(RegJobCount, IrcBreakCount + 2);
endtask

// ===========================================================================
// Abort during covariance fetches
// ===========================================================================

// Waits until a covariance burst of the running job at or past the span is
// open on rd1, after the given number of write beats
task automatic wait_cov_open(int unsigned span, int unsigned writes);
  int unsigned waited = 0;

  step($sformatf("waiting for a covariance burst of span %0d or later", span));
  while (u_tracker.open_cov_span() < int'(span) || u_tracker.write_beats < writes) begin
    wait_cycles(1);
    if (++waited > 400_000) begin
      tb_error($sformatf("no covariance burst of span %0d or later was seen open", span));
      return;
    end
  end
endtask

// The aborted IRC job and the plain job behind it differ in N and M, so a
// buffer, slot or bank left over would show in the second's LLRs.
task automatic run_irc_abort(string name, int unsigned span, bit after_output, mtn_job next);
  mtn_job      victim = irc_job(name, INV_CHOLESKY, Ant64, 8, 6, Mod64Qam, 4, 240, 4);
  int unsigned owed;
  int unsigned writes;

  prepare(victim);
  expect_aborted(victim);
  load_template(victim);
  load_template(next);
  writes = u_tracker.write_beats;
  push_accepted(victim);
  push_accepted(next);
  wait_cov_open(span, writes + after_output);
  tb_info($sformatf(
          "abort with %0d covariance bursts open up to span %0d, %0d write beats of the job seen",
          u_tracker.cov_bursts_open(),
          u_tracker.open_cov_span(),
          u_tracker.write_beats - writes
          ));
  abort_tag(victim.tag);
  collect(2);
  expect_ports_idle({"after ", name});
  owed = u_tracker.abort_beats_owed;
  void'(measure(
      {
        name, "_to_next_descriptor"
      },
      real'(u_tracker.abort_to_fetch),
      real'(u_mem.latency_max + owed + AbortBoundCycles)
  ));
  scoreboard.check_outputs();
  sync_cov_counters();
endtask

task automatic test_irc_abort();
  mtn_job first_next = new_job("after_span0_abort", Ant32, 5, 4, Mod16Qam, 2, 22);
  mtn_job later_next = new_job("after_mid_abort", Ant16, 3, 5, Mod256Qam, 2, 23);

  watchdog_limit            = 600_000;
  first_next.template_index = 1;
  later_next.template_index = 1;
  u_mem.configure_fixed(200);
  prepare(first_next);
  prepare(later_next);
  setup_block();

  // Span 0's covariance, before any estimate
  run_irc_abort("irc_abort_span0", 0, 1'b0, first_next);

  // Mid-job, a later span's covariance open after the first LLRs
  run_irc_abort("irc_abort_mid", 1, 1'b1, later_next);
  u_apb.expect_read(RegErrorCount, 32'd2);
endtask

// ===========================================================================
// Estimate gating on a retried span
// ===========================================================================

// A restart holds every group of its span that has not started, until the
// new attempt is due within FACTOR_LEAD, which is no sooner than the span's
// fewest cycles by the model's schedule, less FACTOR_LEAD, after its last
// covariance beat. A group that starts ahead of that started on the first
// attempt's count, which reached FACTOR_LEAD no later than that group's
// start. The count covers the copy of N rows of L^-1 after the last step,
// and an underflow ends the attempt in its steps, so the restart comes at
// most FACTOR_LEAD - N cycles after the first such start. No group may
// start from then, plus a few cycles for the walker to see the restart,
// until the new attempt is due. At FACTOR_LEAD <= N no group may start
// ahead at all. A group that started before the restart, and every group
// behind it in the job, may exceed the filter-ready limit by one attempt.
localparam int unsigned RestartReaction = 8;

// Attempt bound F(N) of the Covariance Factor Arithmetic
function automatic int unsigned attempt_bound(int unsigned antennas);
  case (antennas)
    16:      return 448;
    32:      return 864;
    default: return 1_745;
  endcase
endfunction

task automatic run_gated_job(mtn_job job, int unsigned factor_lead);
  mode_counts_t counts;
  irc_counts_t  spans;
  int unsigned  checked = 0;
  int           first_held = -1;
  longint       held_worst = 0;

  u_apb.write(RegFactorLead, factor_lead);
  run_irc_job(job, counts);
  spans = irc_report_counts(job);
  u_tracker.check_covariance_reads();

  for (int unsigned span = 0; span < job.span_count(); span++) begin
    byte unsigned irc = report_irc(job, job.span_first_group(span));
    int           ready;
    longint       restart = -1;
    longint       due;
    int unsigned  in_window = 0;
    int unsigned  first_group = job.span_first_group(span);
    int unsigned  last_group = first_group + job.span_length;

    if (irc[ReportIrcRetryLo+:2] == 0 || irc[ReportIrcFailed]) continue;
    ready = mtn_scenario_span_ready_cycles(job.handle, span);
    if (ready < 0 || !u_tracker.cov_last_cycle.exists(span)) begin
      tb_error($sformatf(
               "%s: span %0d cannot be checked, model %0d cycles", job.describe(), span, ready));
      continue;
    end
    due = longint'(u_tracker.cov_last_cycle[span]) + ready - factor_lead;
    if (last_group > job.group_count()) last_group = job.group_count();
    for (int unsigned g = first_group; g < last_group; g++) begin
      longint request;

      if (!u_tracker.estimate_request.exists(g)) begin
        tb_error($sformatf("%s: group %0d never requested", job.describe(), g));
        continue;
      end
      request = longint'(u_tracker.estimate_request[g]);
      if (request >= due) continue;
      if (restart < 0 && factor_lead > job.antennas())
        restart = request + factor_lead - job.antennas() + RestartReaction;
      if (request < restart) begin
        if (first_held < 0 || int'(g) < first_held) first_held = g;
        tb_info($sformatf(
                "%s: group %0d of span %0d started before the restart, %0d before due, ready %0d",
                job.describe(),
                g,
                span,
                due - request,
                u_tracker.filter_ready_of(g)
                ));
      end else begin
        in_window++;
        tb_info($sformatf(
                "%s: group %0d of span %0d started after the restart, %0d cycles before due",
                job.describe(),
                g,
                span,
                due - request
                ));
      end
    end
    checked++;
    void'(measure($sformatf("%s_span%0d_started_in_restart", job.name, span), real'(in_window),
                  0.0));
  end
  if (checked == 0) tb_error($sformatf("%s: no retried span was checked", job.describe()));

  // The groups from the first one held by a restart to the end of the job
  if (first_held >= 0) begin
    for (int unsigned g = first_held; g < job.group_count(); g++) begin
      u_tracker.ready_excluded[g] = 1'b1;
      if (u_tracker.filter_ready_of(g) < 0)
        tb_error($sformatf("%s: filter ready of group %0d not measured", job.describe(), g));
      else if (u_tracker.filter_ready_of(g) > held_worst) held_worst = u_tracker.filter_ready_of(g);
    end
    void'(measure($sformatf("%s_filter_ready_behind_restart", job.name), real'(held_worst),
                  IrcFilterReadyLimit + real'(attempt_bound(job.antennas()))));
  end
  u_tracker.report_filter_ready(IrcFilterReadyLimit);
endtask

task automatic test_irc_retry_gating();
  mtn_job lead = irc_job("gating_lead", INV_CHOLESKY, Ant64, 8, 6, Mod64Qam, 4, 96, 4);
  mtn_job ready = irc_job("gating_ready", INV_CHOLESKY, Ant64, 8, 6, Mod64Qam, 4, 96, 4);

  watchdog_limit       = 600_000;
  lead.cov_kind        = CovOneRetry;
  ready.cov_kind       = CovOneRetry;
  ready.template_index = 1;
  u_mem.configure_fixed(200);
  prepare(lead);
  prepare(ready);
  setup_block();
  run_gated_job(lead, FactorLeadDefault);
  run_gated_job(ready, 0);
  u_apb.write(RegFactorLead, FactorLeadDefault);
endtask

// ===========================================================================
// Span lengths and sizes
// ===========================================================================

task automatic test_irc_spans();
  mtn_job long_spans = irc_job("irc_spans16", INV_CHOLESKY, Ant32, 4, 4, Mod16Qam, 1, 139, 16);
  mtn_job       single = irc_job("irc_spans1", INV_CHOLESKY, Ant16, 2, 5, Mod64Qam, 2, 32, 1);
  mode_counts_t counts;

  watchdog_limit        = 600_000;
  single.template_index = 1;
  prepare(long_spans);
  prepare(single);
  setup_block();

  // Spans of 16, 16 and 3 groups, the last group of 3 subcarriers
  run_irc_job(long_spans, counts);
  u_tracker.check_covariance_reads();
  expect_all_whitened(long_spans);

  // Seven spans of one group, the last of 2 subcarriers
  run_irc_job(single, counts);
  u_tracker.check_covariance_reads();
  expect_all_whitened(single);
endtask

task automatic test_irc_n16();
  mtn_job       cholesky = irc_job("irc_n16", INV_CHOLESKY, Ant16, 4, 6, Mod16Qam, 2, 60, 3);
  mtn_job       neumann = irc_job("irc_n16_m8", INV_NEUMANN, Ant16, 8, 4, ModQpsk, 2, 32, 2);
  mode_counts_t counts;

  watchdog_limit         = 300_000;
  neumann.template_index = 1;
  prepare(cholesky);
  prepare(neumann);
  setup_block();
  run_irc_job(cholesky, counts);
  u_tracker.check_covariance_reads();
  expect_all_whitened(cholesky);
  run_irc_job(neumann, counts);
  u_tracker.check_covariance_reads();
  expect_all_whitened(neumann);
endtask

task automatic test_irc_m1();
  mtn_job       wide = irc_job("irc_m1", INV_CHOLESKY, Ant64, 1, 12, ModQpsk, 2, 48, 2);
  mtn_job       narrow = irc_job("irc_m1_n32", INV_MATCHED, Ant32, 1, 4, Mod256Qam, 2, 24, 3);
  mode_counts_t counts;

  watchdog_limit        = 300_000;
  narrow.template_index = 1;
  u_mem.configure_fixed(200);
  prepare(wide);
  prepare(narrow);
  setup_block();
  run_irc_job(wide, counts, 1'b1);
  u_tracker.report_re_latency(ReLatencyLimit);
  expect_all_whitened(wide);
  run_irc_job(narrow, counts);
  expect_all_whitened(narrow);
endtask

// ===========================================================================
// Inverse modes with IRC
// ===========================================================================

// At the lowest level a that the bound allows, groups whose whitened phi
// lies above it go to the Cholesky array and the others to the series.
task automatic test_irc_auto();
  mtn_job       job = irc_job("irc_auto", INV_AUTO, Ant64, 2, 2, Mod16Qam, 1, 600, 8);
  mode_counts_t counts;
  int unsigned  lowest = 1;

  watchdog_limit = 1_500_000;
  while (tau_for_level(job, lowest) > TauMax) lowest++;
  job.neumann_level = lowest;
  job.neumann_tau   = tau_for_level(job, lowest);
  prepare(job);
  setup_block();
  run_irc_job(job, counts);
  expect_all_whitened(job);
  if (counts.neumann == 0 || counts.cholesky == 0)
    tb_error($sformatf(
             "auto IRC job not mixed: %0d Neumann and %0d Cholesky groups",
             counts.neumann,
             counts.cholesky
             ));
endtask

typedef struct {
  int unsigned mode;
  int unsigned terms;
  int unsigned antenna_code;
} irc_mode_t;

task automatic test_irc_modes();
  irc_mode_t    cases[$] = '{
      '{INV_MATCHED, 2, Ant16},
      '{INV_NEUMANN, 2, Ant16},
      '{INV_CHOLESKY, 2, Ant16},
      '{INV_AUTO, 2, Ant16},
      '{INV_MATCHED, 2, Ant32},
      '{INV_NEUMANN, 3, Ant32},
      '{INV_CHOLESKY, 2, Ant32},
      '{INV_AUTO, 2, Ant32},
      '{INV_MATCHED, 2, Ant64},
      '{INV_NEUMANN, 2, Ant64},
      '{INV_NEUMANN, 3, Ant64},
      '{INV_CHOLESKY, 2, Ant64},
      '{INV_AUTO, 2, Ant64}
  };
  mode_counts_t counts;

  watchdog_limit = 1_000_000;
  setup_block();
  foreach (cases[c]) begin
    mtn_job job = irc_job(
        $sformatf("irc_modes%0d", c),
        cases[c].mode,
        cases[c].antenna_code,
        rng_range(1, 4),
        4,
        rng_range(ModQpsk, Mod256Qam),
        1,
        rng_range(9, 24),
        rng_range(1, 3)
    );
    job.neumann_terms   = cases[c].terms;
    job.fallback_enable = c % 2;
    job.neumann_level   = 16'h0200;
    job.template_index  = c % Templates;
    prepare(job);
    run_irc_job(job, counts);
    expect_all_whitened(job);
  end
endtask

// ===========================================================================
// IRC, plain uplink and downlink jobs in one queue
// ===========================================================================

typedef enum {
  MixedIrc,
  MixedPlain,
  MixedDownlink
} mixed_kind_e;

localparam int unsigned MixedJobs = 5;

// INR of the interferers, the range of the model's IRC figures
localparam int MixedInrLow = 500;
localparam int MixedInrHigh = 2000;

// One job of each kind, two more drawn with IRC twice as likely, shuffled
function automatic void draw_mixed_order(output mixed_kind_e kinds[MixedJobs]);
  kinds[0] = MixedIrc;
  kinds[1] = MixedPlain;
  kinds[2] = MixedDownlink;
  for (int unsigned j = 3; j < MixedJobs; j++)
  kinds[j] = rng_range(0, 3) < 2 ? MixedIrc : mixed_kind_e'(rng_range(MixedPlain, MixedDownlink));
  for (int unsigned j = MixedJobs - 1; j > 0; j--) begin
    int unsigned other = rng_range(0, j);
    mixed_kind_e kept = kinds[j];
    kinds[j]     = kinds[other];
    kinds[other] = kept;
  end
endfunction

// Uplink interference of 1, 2 or 4 interferers, or none for a plain job
function automatic void draw_interference(mtn_job job);
  job.interferers  = job.irc_enable || rng_range(0, 1) ? 1 << rng_range(0, 2) : 0;
  job.inr_centi_db = rng_range(MixedInrLow, MixedInrHigh);
endfunction

// Counter increments of an OK job by the model, the covariance counters
// aside, which the scoreboard keeps
function automatic counters_t model_counts(mtn_job job);
  counters_t   counts = '{default: 0};
  int          groups;
  int          retries;
  int          failures;
  int          flags;
  int unsigned words[16];

  void'(mtn_scenario_summary(job.handle, groups, retries, failures, flags));
  counts.jobs     = 1;
  counts.retries  = retries;
  counts.failures = failures;
  for (int unsigned g = 0; g < job.group_count(); g++)
  if (mtn_scenario_group_report(job.handle, g, words) == 0)
    counts.fallbacks += words[0] >> (8 * ReportFlagsByte + ReportFallbackBit) & 1;
  else tb_error($sformatf("%s: the model has no report of group %0d", job.describe(), g));
  return counts;
endfunction

function automatic counters_t add_counts(counters_t total, counters_t counts);
  total.jobs += counts.jobs;
  total.errors += counts.errors;
  total.retries += counts.retries;
  total.failures += counts.failures;
  total.fallbacks += counts.fallbacks;
  total.deadline_misses += counts.deadline_misses;
  return total;
endfunction

// Every counter against what the popped jobs owe it. A record written
// during the reads would count in some of them and not in others, so the
// check is left to the next record unless COMPLETION_COUNT reads zero on
// both sides.
task automatic expect_queue_counters(mtn_job job, counters_t owed, output bit settled);
  logic [31:0] records_before;
  logic [31:0] records_after;
  logic [31:0] cov_retries;
  logic [31:0] cov_fallbacks;
  counters_t   seen;

  u_apb.read(RegCompletionCount, records_before);
  read_counters(seen);
  u_apb.read(RegCovRetryCount, cov_retries);
  u_apb.read(RegCovFallbackCount, cov_fallbacks);
  u_apb.read(RegCompletionCount, records_after);
  settled = records_before == 0 && records_after == 0;
  if (!settled) return;

  expect_value(job, "JOB_COUNT", owed.jobs, seen.jobs);
  expect_value(job, "ERROR_COUNT", owed.errors, seen.errors);
  expect_value(job, "RETRY_COUNT", owed.retries, seen.retries);
  expect_value(job, "FAILURE_COUNT", owed.failures, seen.failures);
  expect_value(job, "FALLBACK_COUNT", owed.fallbacks, seen.fallbacks);
  expect_value(job, "DEADLINE_MISS_COUNT", owed.deadline_misses, seen.deadline_misses);
  expect_value(job, "COV_RETRY_COUNT",
               scoreboard.cov_retry_base + scoreboard.cov_retries_expected, cov_retries);
  expect_value(job, "COV_FALLBACK_COUNT",
               scoreboard.cov_fallback_base + scoreboard.cov_fallbacks_expected, cov_fallbacks);
endtask

// Byte 48 and flags 6 and 7 by the covariance kind. The odd spans of the
// retry and failure kinds take the attempts they were built for, and every
// other span is whitened. The scoreboard has compared each byte with the
// model already, so a mismatch here means the kind missed its case.
function automatic void expect_cov_kind(mtn_job job);
  int flags = scoreboard.flags_of(job.tag);
  bit retried = 1'b0;
  bit failed = 1'b0;

  void'(irc_report_counts(job));
  for (int unsigned g = 0; g < job.group_count(); g++) begin
    byte unsigned irc = report_irc(job, g);
    bit           aimed = job.span_of_group(g) % 2 == 1;
    bit           hit;

    case (aimed ? job.cov_kind : CovEstimated)
      CovOneRetry:   hit = irc == (8'h1 | 1 << ReportIrcRetryLo);
      CovTwoRetries: hit = irc == (8'h1 | 2 << ReportIrcRetryLo);
      CovFails:      hit = irc == (1 << ReportIrcFailed | CovMaxRetries << ReportIrcRetryLo);
      default:       hit = irc[ReportIrcWhitened] && !irc[ReportIrcFailed];
    endcase
    if (!hit)
      tb_error($sformatf(
               "%s: covariance kind %0d, group %0d of span %0d byte 48 0x%02x",
               job.describe(),
               job.cov_kind,
               g,
               job.span_of_group(g),
               irc
               ));
    retried |= irc[ReportIrcRetryLo+:2] != 0;
    failed |= irc[ReportIrcFailed];
  end

  if (flags < 0 || flags[FlagCovRetry] != retried || flags[FlagCovFailed] != failed)
    tb_error($sformatf(
             "%s: record flags 0x%03x, byte 48 shows spans retried %0d and failed %0d",
             job.describe(),
             flags,
             retried,
             failed
             ));
endfunction

task automatic test_irc_mixed();
  mixed_kind_e kinds[MixedJobs];
  mtn_job      jobs[$];
  counters_t   owed;
  int unsigned settled_checks = 0;

  watchdog_limit = 1_500_000;
  u_mem.configure_random(seed, 20, rng_range(100, 500), rng_range(40, 95));
  setup_block();
  draw_mixed_order(kinds);

  foreach (kinds[j]) begin
    int unsigned code = rng_range(Ant16, Ant64);
    int unsigned layers = rng_range(1, (16 << code) / 4 < MaxLayers ? (16 << code) / 4 : MaxLayers);
    int unsigned size = rng_range(MinGroupSize, MaxGroupSize);
    int unsigned mode = rng_range(INV_MATCHED, INV_AUTO);
    string       name = $sformatf("irc_mixed%0d", j);
    mtn_job      job;

    // Spans up to MaxSpanGroups need as many groups, so one IRC job in four
    // is long. One symbol keeps its run time near that of the short ones.
    bit          long_job = kinds[j] == MixedIrc && rng_range(0, 3) == 0;
    int unsigned groups = long_job ? rng_range(6, MaxSpanGroups + 1) : rng_range(2, 5);
    int unsigned count = size * (groups - 1) + rng_range(1, size);

    case (kinds[j])
      MixedDownlink: job = downlink_job(name, mode, code, layers, size, rng_range(1, 3), count);
      MixedPlain:
      job = mode_job(name, mode, code, layers, size, ModQpsk, rng_range(1, 3), count);
      default:
      job = irc_job(name, mode, code, layers, size, ModQpsk, long_job ? 1 : rng_range(1, 3), count,
                    rng_range(1, groups < MaxSpanGroups ? groups : MaxSpanGroups));
    endcase
    if (!job.downlink) begin
      foreach (job.modulation[m]) job.modulation[m] = rng_range(ModQpsk, Mod256Qam);
      draw_interference(job);
    end
    if (job.irc_enable) job.cov_kind = rng_range(CovEstimated, CovTwoRetries);
    job.first_subcarrier = rng_range(0, MaxSubcarriers - count);
    job.snr_centi_db     = rng_range(1000, 3500);
    job.reports_enabled  = kinds[j] == MixedIrc || rng_range(0, 4) != 0;
    job.neumann_terms    = rng_range(2, 3);
    job.fallback_enable  = rng_range(0, 1);
    job.template_index   = j;
    prepare(job, rng_range(0, 63), rng_range(0, 2));
    load_template(job);
    jobs.push_back(job);
    if (!job.downlink)
      tb_info($sformatf(
              "%s: %0d interferers at %0d.%02d dB INR, covariance kind %0d",
              job.describe(),
              job.interferers,
              job.inr_centi_db / 100,
              job.inr_centi_db % 100,
              job.cov_kind
              ));
  end

  // Counters from where they stand
  read_counters(owed);
  sync_cov_counters();

  foreach (jobs[j]) push_accepted(jobs[j]);
  foreach (jobs[j]) begin
    bit settled;

    collect(1);
    owed = add_counts(owed, model_counts(scoreboard.last_job));
    expect_queue_counters(scoreboard.last_job, owed, settled);
    settled_checks += settled;
    if (!settled && j == jobs.size() - 1)
      tb_error("the counters never settled after the last record");
  end
  tb_info($sformatf("counters checked after %0d of %0d records", settled_checks, jobs.size()));

  foreach (jobs[j]) if (jobs[j].report_base != 0) void'(check_group_modes(jobs[j]));
  foreach (jobs[j]) if (jobs[j].irc_enable) expect_cov_kind(jobs[j]);
endtask
