// =============================================================================
// mtn_tests_downlink.svh
// Downlink precoding tests
// =============================================================================

// Use case 4 targets of the requirements
localparam real LeakageLimitDb = 35.0;
localparam real PowerToleranceDb = 0.1;

// Per-antenna I^2 + Q^2 of the usual power target, 3,000 per part
localparam longint unsigned AntennaPower = 2 * 3000 * 3000;

// ===========================================================================
// Downlink jobs
// ===========================================================================

function automatic mtn_job downlink_job(string name, int unsigned mode, int unsigned antenna_code,
                                        int unsigned layers, int unsigned group_size,
                                        int unsigned symbols, int unsigned subcarriers);
  mtn_job job = mode_job(
      name, mode, antenna_code, layers, group_size, ModQpsk, symbols, subcarriers
  );
  job.downlink     = 1'b1;
  job.power_target = AntennaPower * job.antennas();
  return job;
endfunction

function automatic void downlink_geometry(mtn_job job, output int unsigned geometry[12]);
  geometry = '{
      job.antennas(),
      job.layers,
      job.group_size,
      job.subcarrier_count,
      job.symbol_count,
      job.estimate_base,
      job.group_stride,
      job.sample_base,
      job.sample_stride,
      job.output_base,
      job.output_stride,
      job.power_target
  };
endfunction

// Leakage and power of every group of a downlink job, from the antenna
// samples in memory and the layer symbols and channel of the scenario
task automatic measure_downlink(mtn_job job, string name);
  int unsigned geometry [12];
  int          leakage;
  int          power;
  int          residual;
  int          skipped;
  int          groups;

  if (scoreboard.status_of(job.tag) != JOB_OK) begin
    tb_error($sformatf("%s: not measured, the job did not complete OK", job.describe()));
    return;
  end
  downlink_geometry(job, geometry);
  groups = mtn_tb_downlink_quality(geometry, leakage, power, residual, skipped);
  if (groups <= 0) begin
    tb_error($sformatf("%s: no group could be measured", job.describe()));
    return;
  end
  if (skipped != 0)
    tb_error($sformatf("%s: %0d groups with zero samples or too few REs", job.describe(), skipped));
  tb_info(
      $sformatf(
      "%s: %0d groups, worst fit residual %0.2f dB", job.describe(), groups, real'(residual) / 100.0
      ));
  void'(measure_at_least({name, "_leakage_db"}, real'(leakage) / 100.0, LeakageLimitDb));
  void'(measure(
      {
        name, "_power_error_db"
      },
      (power < 0 ? -real'(power) : real'(power)) / 100.0,
      PowerToleranceDb
  ));
endtask

// ===========================================================================
// Use case 4: uplink and downlink in one queue
// ===========================================================================

task automatic test_use_case_4();
  mtn_job      jobs      [$];
  int unsigned index = 0;

  watchdog_limit = 1_000_000;
  setup_block();

  for (int unsigned pair = 0; pair < 2; pair++) begin
    mtn_job uplink = mode_job(
        $sformatf("uc4_uplink%0d", pair), INV_CHOLESKY, Ant64, 8, 6, Mod64Qam, 2, 48
    );
    mtn_job downlink = downlink_job(
        $sformatf("uc4_downlink%0d", pair), INV_CHOLESKY, Ant64, 8, 6, 4, 60
    );
    downlink.noise            = 0;
    downlink.noise_given      = 1'b1;
    uplink.template_index     = 2 * pair;
    downlink.template_index   = 2 * pair + 1;
    downlink.first_subcarrier = 600 * pair;
    prepare(uplink);
    prepare(downlink);
    jobs.push_back(uplink);
    jobs.push_back(downlink);
  end
  foreach (jobs[j]) load_template(jobs[j]);
  foreach (jobs[j]) push_accepted(jobs[j]);
  collect(jobs.size());
  scoreboard.check_outputs();

  foreach (jobs[j])
    if (jobs[j].downlink) measure_downlink(jobs[j], $sformatf("uc4_job%0d", index++));
endtask

// ===========================================================================
// Full downlink slot
// ===========================================================================

task automatic test_downlink_slot();
  mtn_job job = downlink_job("downlink_slot", INV_CHOLESKY, Ant64, 8, 6, 14, 3276);

  watchdog_limit  = 1_500_000;
  job.noise       = 0;
  job.noise_given = 1'b1;
  u_mem.configure_fixed(200);
  prepare(job);
  setup_block();
  run_single(job, 1'b1);
  u_tracker.report_job_cycles(UseCaseJobCycles);
  u_tracker.report_filter_ready(FilterReadyLimit);
  u_tracker.report_re_latency(ReLatencyLimit);
  measure_downlink(job, "downlink_slot");
endtask

// ===========================================================================
// Every inverse mode, N of 16, 32 and 64, M from 1 to 16
// ===========================================================================

task automatic test_downlink_modes();
  int unsigned index = 0;

  watchdog_limit = 1_500_000;
  setup_block();
  for (int unsigned code = Ant16; code <= Ant64; code++)
    for (int unsigned mode = INV_MATCHED; mode <= INV_AUTO; mode++) begin
      int unsigned layers = 1 + index * (MaxLayers - 1) / 11;
      mtn_job job = downlink_job(
          $sformatf(
              "downlink_mode%0d_n%0d_m%0d", mode, 16 << code, layers
          ),
          mode,
          code,
          layers,
          rng_range(
              MinGroupSize, MaxGroupSize
          ),
          rng_range(
              1, 3
          ),
          0
      );
      mode_counts_t counts;

      job.subcarrier_count = job.group_size * rng_range(1, 4) + rng_range(1, job.group_size);
      job.neumann_terms    = rng_range(2, 3);
      job.fallback_enable  = index % 2;
      job.neumann_level    = 16'h0200;
      job.neumann_tau      = TauMax;
      job.template_index   = index % Templates;
      prepare(job, rng_range(0, 8), rng_range(0, 1));
      run_mode_job(job, counts);
      index++;
    end
endtask

// ===========================================================================
// Singular channels
// ===========================================================================

// A zero channel column or two collinear users make A_dl singular without
// regularization. The groups retry or fail, and a failed group writes zero
// samples, which the scoreboard checks.
task automatic test_downlink_singular();
  mtn_job zero = downlink_job("downlink_zero_column", INV_CHOLESKY, Ant16, 4, 4, 2, 16);
  mtn_job collinear = downlink_job("downlink_collinear", INV_CHOLESKY, Ant32, 2, 6, 2, 24);

  watchdog_limit           = 200_000;
  zero.channel_kind        = ChannelZeroCol;
  zero.noise               = 0;
  zero.noise_given         = 1'b1;
  collinear.channel_kind   = ChannelCollinear;
  collinear.noise          = 0;
  collinear.noise_given    = 1'b1;
  collinear.template_index = 1;
  prepare(zero);
  prepare(collinear);
  setup_block();

  run_single(zero);
  if (scoreboard.last_retries == 0 && scoreboard.last_failures == 0)
    tb_error("a zero channel column gave neither a retry nor a failed group");
  run_single(collinear);
  if (scoreboard.last_retries == 0 && scoreboard.last_failures == 0)
    tb_error("collinear users gave neither a retry nor a failed group");
endtask

// ===========================================================================
// Erased layers of the series
// ===========================================================================

// Fitted precoder columns below this share of the group's power count as zero
localparam real ZeroColumnShare = 1.0e-6;

// Leakage and power of the layers that are kept, from the image, against the
// model's figures from its own samples
localparam int FigureToleranceCentiDb = 5;

function automatic bit close_to(int value, int reference);
  return value - reference <= FigureToleranceCentiDb && reference - value <= FigureToleranceCentiDb;
endfunction

// Noiseless zero columns in some groups at alpha = 0, fallback off, in each
// series mode. The layer of a zero column gets a zero precoder column, and a
// group fails only when every column is zero.
task automatic test_zero_layer_downlink();
  mtn_job       jobs    [ 3];
  int unsigned  geometry[12];
  mode_counts_t counts;

  watchdog_limit        = 300_000;
  jobs[0]               = downlink_job("zero_layer_dl_k2", INV_NEUMANN, Ant64, 4, 6, 3, 36);
  jobs[1]               = downlink_job("zero_layer_dl_k3", INV_NEUMANN, Ant32, 4, 6, 3, 36);
  jobs[2]               = downlink_job("zero_layer_dl_matched", INV_MATCHED, Ant64, 2, 4, 3, 36);
  jobs[0].channel_kind  = ChannelZeroTwo;
  jobs[1].channel_kind  = ChannelZeroOne;
  jobs[2].channel_kind  = ChannelZeroTwo;
  jobs[1].neumann_terms = 3;
  foreach (jobs[j]) begin
    jobs[j].noise          = 0;
    jobs[j].noise_given    = 1'b1;
    jobs[j].snr_centi_db   = SnrNoiseless;
    jobs[j].template_index = j;
    prepare(jobs[j]);
  end
  setup_block();

  foreach (jobs[j]) begin
    int unsigned erased = 0;
    int unsigned failed = 0;
    int          leakage;
    int          power;
    int          residual;
    int          skipped;
    int          model_leakage;
    int          model_power;
    int          model_spread;
    int          measured;
    int          model_measured;

    run_mode_job(jobs[j], counts);
    if (counts.fallback != 0) tb_error("a group fell back with fallback disabled");
    downlink_geometry(jobs[j], geometry);

    // Precoder columns of every group
    for (int unsigned g = 0; g < jobs[j].group_count(); g++) begin
      int unsigned zero = zero_columns(jobs[j], g);
      bit all_zero = zero == (1 << jobs[j].layers) - 1;
      bit group_failed = report_byte(jobs[j], g, ReportFlagsByte) >> ReportFailedBit & 1;
      real layer_power[16];
      real total = 0.0;

      failed += group_failed;
      if (group_failed != all_zero)
        tb_error($sformatf(
                 "%s: group %0d with zero columns 0x%04x has failed bit %0d",
                 jobs[j].describe(),
                 g,
                 zero,
                 group_failed
                 ));
      if (all_zero) continue;
      if (mtn_tb_downlink_layer_power(geometry, g, layer_power) != 0) begin
        tb_error($sformatf("%s: group %0d precoder could not be fitted", jobs[j].describe(), g));
        continue;
      end
      for (int unsigned m = 0; m < jobs[j].layers; m++) total += layer_power[m];
      for (int unsigned m = 0; m < jobs[j].layers; m++) begin
        bit looks_zero = layer_power[m] < ZeroColumnShare * total;
        if (zero[m]) erased++;
        if (looks_zero != zero[m])
          tb_error($sformatf(
                   "%s: group %0d layer %0d, zero channel %0d, precoder column power %0.3g of %0.3g",
                   jobs[j].describe(),
                   g,
                   m,
                   zero[m],
                   layer_power[m],
                   total
                   ));
      end
    end
    if (erased == 0) tb_error($sformatf("%s: no layer was erased", jobs[j].describe()));
    if (scoreboard.last_failures != failed)
      tb_error($sformatf(
               "%s: record counts %0d failures, reports %0d",
               jobs[j].describe(),
               scoreboard.last_failures,
               failed
               ));

    // Figures of the layers that are kept
    measured = mtn_tb_downlink_quality(geometry, leakage, power, residual, skipped);
    model_measured =
        mtn_scenario_downlink_quality(jobs[j].handle, 1, model_leakage, model_power, model_spread);
    if (measured <= 0 || model_measured <= 0) begin
      tb_error($sformatf("%s: no group could be measured", jobs[j].describe()));
      continue;
    end
    if (skipped != failed)
      tb_error($sformatf(
               "%s: %0d groups not measured, %0d failed", jobs[j].describe(), skipped, failed));
    tb_info($sformatf(
            "%s: %0d erased layers, %0d failed groups, leakage %0.2f dB (model %0.2f dB), power %0.2f dB (model %0.2f dB)",
            jobs[j].describe(),
            erased,
            failed,
            real'(leakage) / 100.0,
            real'(model_leakage) / 100.0,
            real'(power) / 100.0,
            real'(model_power) / 100.0
            ));
    if (!close_to(leakage, model_leakage) || !close_to(power, model_power))
      tb_error($sformatf("%s: figures of the kept layers differ from the model", jobs[j].describe()
               ));
    void'(measure(
        {
          jobs[j].name, "_power_error_db"
        },
        (power < 0 ? -real'(power) : real'(power)) / 100.0,
        PowerToleranceDb
    ));
  end
endtask

// ===========================================================================
// Erased-layer report of downlink groups
// ===========================================================================

// Flag 2 of the record, named for the uplink's low mu in the package
localparam int unsigned FlagErasedLayer = FlagLowMu;
localparam int unsigned ModelFlagCount = 5;
localparam int unsigned OtherFlagBits = 8'hFF & ~(1 << ReportFailedBit);

typedef struct {
  logic [31:0] jobs;
  logic [31:0] errors;
  logic [31:0] retries;
  logic [31:0] failures;
  logic [31:0] fallbacks;
  logic [31:0] deadline_misses;
} counters_t;

task automatic read_counters(output counters_t counters);
  u_apb.read(RegJobCount, counters.jobs);
  u_apb.read(RegErrorCount, counters.errors);
  u_apb.read(RegRetryCount, counters.retries);
  u_apb.read(RegFailureCount, counters.failures);
  u_apb.read(RegFallbackCount, counters.fallbacks);
  u_apb.read(RegDeadlineMissCount, counters.deadline_misses);
endtask

function automatic void expect_value(mtn_job job, string field, longint expected, longint seen);
  if (seen != expected)
    tb_error($sformatf("%s: %s expected %0d seen %0d", job.describe(), field, expected, seen));
endfunction

function automatic void expect_hex(mtn_job job, int unsigned group, string field,
                                   int unsigned expected, int unsigned seen);
  if (seen != expected)
    tb_error(
        $sformatf(
        "%s: group %0d %s expected 0x%0x seen 0x%0x", job.describe(), group, field, expected, seen
        ));
endfunction

// Every group report against the model's, field by field, and the model's
// mask against the rule for the channel: all M layers of a failed group,
// else exactly the zero channel columns. Returns the report bytes that the
// image check counts as mismatches.
function automatic int unsigned check_erased_reports(
    mtn_job job, output int unsigned erased_groups, output int unsigned failed_groups,
    output int unsigned fallback_groups, output bit any_mask);
  int unsigned all_layers = (1 << job.layers) - 1;
  int unsigned mismatched = 0;

  erased_groups   = 0;
  failed_groups   = 0;
  fallback_groups = 0;
  any_mask        = 1'b0;
  for (int unsigned g = 0; g < job.group_count(); g++) begin
    int unsigned expected[16];
    byte unsigned model_bytes[64];
    int unsigned model_mask;
    bit model_failed;
    int unsigned rule_mask;
    int unsigned seen_mask = report_mask(job, g);
    int unsigned seen_flags = report_byte(job, g, ReportFlagsByte);
    bit seen_failed = seen_flags >> ReportFailedBit & 1;

    if (mtn_scenario_group_report(job.handle, g, expected) != 0) begin
      tb_error($sformatf("%s: group %0d has no model report", job.describe(), g));
      continue;
    end
    foreach (model_bytes[b]) model_bytes[b] = expected[b/4] >> (8 * (b % 4));
    model_mask   = model_bytes[ReportMaskByte] | model_bytes[ReportMaskByte+1] << 8;
    model_failed = model_bytes[ReportFlagsByte] >> ReportFailedBit & 1;
    rule_mask    = model_failed ? all_layers : zero_columns(job, g);

    // Model against the rule
    if (model_mask != rule_mask)
      tb_error($sformatf(
               "%s: group %0d model mask 0x%04x, the rule gives 0x%04x",
               job.describe(),
               g,
               model_mask,
               rule_mask
               ));

    // Image against the model
    expect_hex(job, g, "erased-layer mask", model_mask, seen_mask);
    expect_hex(job, g, "failed bit", model_failed, seen_failed);
    expect_hex(job, g, "flags byte without failed", model_bytes[ReportFlagsByte] & OtherFlagBits,
               seen_flags & OtherFlagBits);
    for (int unsigned b = 0; b < 64; b++) begin
      if (b == ReportFlagsByte || b == ReportMaskByte || b == ReportMaskByte + 1) continue;
      expect_hex(job, g, $sformatf("report byte %0d", b), model_bytes[b], report_byte(job, g, b));
    end
    for (int unsigned b = 0; b < 64; b++) begin
      int unsigned address = job.report_base + 64 * g + b;
      if (mtn_mem_read_byte(address) != model_bytes[b] || mtn_mem_write_count(address) != 1)
        mismatched++;
    end

    erased_groups += model_mask != 0 && !model_failed;
    failed_groups += model_failed;
    fallback_groups += model_bytes[ReportFlagsByte] >> ReportFallbackBit & 1;
    any_mask |= seen_mask != 0;
  end
  return mismatched;
endfunction

// A downlink job with a zero channel column, checked against the model
// and the interface's erasure rule beyond the scoreboard's own checks
task automatic run_erased_job(mtn_job job, bit expect_failed);
  counters_t    start_counts;
  counters_t    end_counts;
  mode_counts_t counts;
  int           model_groups;
  int           model_retries;
  int           model_failures;
  int           model_flags;
  int           flags;
  int unsigned  erased_groups;
  int unsigned  failed_groups;
  int unsigned  fallback_groups;
  int unsigned  report_mismatches;
  int           mismatches;
  bit           any_mask;

  if (job.report_base == 0) tb_error($sformatf("%s: the test needs reports", job.describe()));
  read_counters(start_counts);
  run_single(job);
  counts = check_group_modes(job);
  read_counters(end_counts);

  // Stimulus must reach the rule
  void'(mtn_scenario_summary(job.handle, model_groups, model_retries, model_failures, model_flags));
  if (!model_flags[FlagErasedLayer] || (model_failures != 0) != expect_failed)
    tb_error($sformatf(
             "%s: the model gives flags 0x%02x and %0d failed groups, not the case the job is for",
             job.describe(),
             model_flags,
             model_failures
             ));

  // Group reports
  report_mismatches =
      check_erased_reports(job, erased_groups, failed_groups, fallback_groups, any_mask);
  if (erased_groups == 0 && !expect_failed)
    tb_error($sformatf("%s: no group kept with an erased layer", job.describe()));

  // Completion record
  flags = scoreboard.flags_of(job.tag);
  if (flags < 0) begin
    tb_error($sformatf("%s: no completion record", job.describe()));
  end else begin
    for (int unsigned f = 0; f < ModelFlagCount; f++)
    expect_value(job, $sformatf("record flag %0d", f), model_flags[f], flags[f]);
    expect_value(job, "record flag 5", 0, flags[FlagDeadlineLate]);
    if (flags[FlagErasedLayer] != any_mask)
      tb_error($sformatf(
               "%s: record flag 2 is %0d, but %s",
               job.describe(),
               flags[FlagErasedLayer],
               any_mask ? "a report shows an erased layer" : "no report shows an erased layer"
               ));
  end
  expect_value(job, "record groups", model_groups, scoreboard.last_groups);
  expect_value(job, "record retries", model_retries, scoreboard.last_retries);
  expect_value(job, "record failed groups", model_failures, scoreboard.last_failures);

  // Counters
  expect_value(job, "JOB_COUNT increment", 1, end_counts.jobs - start_counts.jobs);
  expect_value(job, "ERROR_COUNT increment", 0, end_counts.errors - start_counts.errors);
  expect_value(job, "RETRY_COUNT increment", model_retries,
               end_counts.retries - start_counts.retries);
  expect_value(job, "FAILURE_COUNT increment", model_failures,
               end_counts.failures - start_counts.failures);
  expect_value(job, "FALLBACK_COUNT increment", fallback_groups,
               end_counts.fallbacks - start_counts.fallbacks);
  expect_value(job, "FALLBACK_COUNT against the reports", counts.fallback,
               end_counts.fallbacks - start_counts.fallbacks);
  expect_value(job, "DEADLINE_MISS_COUNT increment", 0,
               end_counts.deadline_misses - start_counts.deadline_misses);

  // Antenna samples bit for bit, apart from the report bytes counted above
  mismatches = mtn_scenario_check(job.handle);
  expect_value(job, "antenna sample bytes unlike the model", 0,
               longint'(mismatches) - longint'(report_mismatches));
  tb_info($sformatf(
          "%s: %0d groups, %0d kept with an erased layer, %0d failed, flags 0x%02x (model 0x%02x), %0d report bytes unlike the model",
          job.describe(),
          model_groups,
          erased_groups,
          failed_groups,
          flags,
          model_flags,
          report_mismatches
          ));

  // The next job's check must not see this job's bytes
  scoreboard.clear_write_counts();
endtask

// Layer 1 has a zero channel column in every group of the first two jobs.
// With alpha = 0 the series erases it, and with alpha above zero Cholesky
// keeps the group with a zero precoder column. The third job has no
// diagonal loading, so its groups with a zero column fail.
task automatic test_downlink_erased_report();
  mtn_job series = downlink_job("dl_erased_neumann", INV_NEUMANN, Ant64, 8, 6, 2, 24);
  mtn_job cholesky = downlink_job("dl_erased_cholesky", INV_CHOLESKY, Ant64, 6, 6, 2, 24);
  mtn_job failing = downlink_job("dl_erased_failed", INV_CHOLESKY, Ant16, 5, 4, 2, 20);

  watchdog_limit          = 400_000;
  series.channel_kind     = ChannelZeroCol;
  series.noise            = 0;
  series.noise_given      = 1'b1;
  series.neumann_terms    = 2;
  series.fallback_enable  = 1'b0;
  cholesky.channel_kind   = ChannelZeroCol;
  cholesky.template_index = 1;
  failing.channel_kind    = ChannelZeroOne;
  failing.noise           = 0;
  failing.noise_given     = 1'b1;
  failing.load_step       = 0;
  failing.template_index  = 2;
  prepare(series);
  prepare(cholesky);
  prepare(failing);
  setup_block();

  run_erased_job(series, 1'b0);
  run_erased_job(cholesky, 1'b0);
  run_erased_job(failing, 1'b1);
endtask

// ===========================================================================
// Saturated antenna samples
// ===========================================================================

// The largest power target at N = 16 puts the sample deviation near a
// third of full scale, so the peaks clip.
task automatic test_downlink_saturate();
  mtn_job      job = downlink_job("downlink_saturate", INV_CHOLESKY, Ant16, 4, 6, 4, 36);
  int unsigned clipped = 0;
  int unsigned total;
  mtn_job      silent;
  int unsigned nonzero = 0;

  watchdog_limit   = 200_000;
  job.power_target = 32'hFFFF_FFFF;
  prepare(job);
  setup_block();
  run_single(job);

  total = job.resource_elements() * job.antennas() * 2;
  for (int unsigned t = 0; t < job.symbol_count; t++)
    for (int unsigned k = 0; k < job.subcarrier_count; k++)
      for (int unsigned part = 0; part < 2 * job.antennas(); part++) begin
        int unsigned address = job.record_addr(t, k) + 2 * part;
        int unsigned value = mtn_mem_read_byte(address) | mtn_mem_read_byte(address + 1) << 8;
        if (value == 16'h7FFF || value == 16'h8000 || value == 16'h8001) clipped++;
      end
  tb_info($sformatf("%0d of %0d sample parts at full scale", clipped, total));
  if (clipped == 0) tb_error("no antenna sample reached full scale");

  // A power target of zero writes zero samples
  silent                = downlink_job("downlink_zero_power", INV_CHOLESKY, Ant32, 3, 4, 2, 16);
  silent.power_target   = 0;
  silent.template_index = 1;
  prepare(silent);
  run_single(silent);
  for (int unsigned t = 0; t < silent.symbol_count; t++)
    for (int unsigned b = 0; b < silent.subcarrier_count * silent.record_bytes(); b++)
      if (mtn_mem_read_byte(silent.record_addr(t, 0) + b) != 0) nonzero++;
  if (nonzero != 0)
    tb_error($sformatf("%0d sample bytes not zero with a zero power target", nonzero));
endtask

// ===========================================================================
// Random uplink and downlink mixes
// ===========================================================================

task automatic test_mixed_random();
  mtn_job jobs[$];

  watchdog_limit = 1_500_000;
  u_mem.configure_random(seed, 20, rng_range(100, 500), rng_range(40, 95));
  setup_block();

  for (int unsigned j = 0; j < 4; j++) begin
    bit          down = rng_range(0, 1);
    int unsigned code = rng_range(Ant16, Ant64);
    int unsigned layers = rng_range(1, MaxLayers);
    int unsigned size = rng_range(MinGroupSize, MaxGroupSize);
    int unsigned mode = rng_range(INV_MATCHED, INV_AUTO);
    int unsigned count = size * rng_range(0, 2) + rng_range(1, size);
    string       name = $sformatf("mixed%0d", j);
    mtn_job      job;

    if (down) job = downlink_job(name, mode, code, layers, size, rng_range(1, 3), count);
    else begin
      job = mode_job(name, mode, code, layers, size, ModQpsk, rng_range(1, 3), count);
      foreach (job.modulation[m]) job.modulation[m] = rng_range(ModQpsk, Mod256Qam);
    end
    job.first_subcarrier = rng_range(0, MaxSubcarriers - count);
    job.snr_centi_db     = rng_range(1000, 3500);
    job.reports_enabled  = rng_range(0, 4) != 0;
    job.neumann_terms    = rng_range(2, 3);
    job.fallback_enable  = rng_range(0, 1);
    job.neumann_level    = rng_range(16'h0040, 16'h0400);
    job.neumann_tau      = rng_range(16'h1000, TauMax);
    job.template_index   = j;
    prepare(job, rng_range(0, 63), rng_range(0, 2));
    load_template(job);
    jobs.push_back(job);
  end

  foreach (jobs[j]) push_accepted(jobs[j]);
  collect(jobs.size());
  foreach (jobs[j]) if (jobs[j].report_base != 0) void'(check_group_modes(jobs[j]));
endtask
