// =============================================================================
// mtn_tests_inverse.svh
// Neumann, matched filter and auto mode tests
// =============================================================================

// Group report fields of the inverse modes
localparam int unsigned ReportModeMask = 3'b111;
localparam int unsigned ReportFallbackBit = 3;
localparam int unsigned ReportDivergentBit = 7;
localparam int unsigned ReportPhiByte = 6;
localparam int unsigned PhiOne = 256;
localparam int unsigned PhiSaturated = 16'hFFFF;
localparam int unsigned PhiMax = 16'hFFFF;
localparam int unsigned TauMax = 16'hFFFF;

// Last estimate beat to commit, Neumann with two terms and no fallback
localparam real NeumannFilterReadyLimit = 250.0;

// ===========================================================================
// Reports and the routing rule
// ===========================================================================

function automatic int unsigned report_byte(mtn_job job, int unsigned group, int unsigned index);
  return mtn_mem_read_byte(job.report_base + 64 * group + index);
endfunction

function automatic int unsigned report_phi(mtn_job job, int unsigned group);
  return report_byte(job, group, ReportPhiByte) | report_byte(job, group, ReportPhiByte + 1) << 8;
endfunction

// C(N, M) in unsigned Q8.24, rounded up as the bound table is
function automatic longint unsigned neumann_bound(int unsigned antennas, int unsigned layers);
  longint unsigned numerator = (longint'(1) << 25) * layers * layers * (antennas + 1);
  longint unsigned denominator = (antennas - 4) * (antennas - 4);
  return (numerator + denominator - 1) / denominator;
endfunction

function automatic bit bound_ok(mtn_job job);
  return neumann_bound(job.antennas(), job.layers) <=
      longint'(job.neumann_tau) * longint'(job.neumann_level);
endfunction

// Smallest tau that meets the bound at level a, or above TauMax if none does
function automatic longint unsigned tau_for_level(mtn_job job, int unsigned level);
  longint unsigned bound = neumann_bound(job.antennas(), job.layers);
  return (bound + level - 1) / level;
endfunction

typedef struct {
  int unsigned cholesky;
  int unsigned neumann;
  int unsigned matched;
  int unsigned fallback;
  int unsigned divergent;
} mode_counts_t;

// Checks the mode used, fallback and divergence of every group against
// the routing rule, from the phi that the group reports
function automatic mode_counts_t check_group_modes(mtn_job job);
  mode_counts_t counts = '{default: 0};
  bit           bound = bound_ok(job);
  int           flags = scoreboard.flags_of(job.tag);

  if (job.report_base == 0) begin
    tb_error($sformatf("%s: group modes need reports", job.describe()));
    return counts;
  end
  for (int unsigned g = 0; g < job.group_count(); g++) begin
    int unsigned phi = report_phi(job, g);
    int unsigned info = report_byte(job, g, ReportFlagsByte);
    int unsigned used = info & ReportModeMask;
    bit          fallback = info[ReportFallbackBit];
    bit          divergent = info[ReportDivergentBit];
    bit          expect_divergent = phi >= PhiOne;
    int unsigned expect_mode;
    bit          expect_fallback = 1'b0;
    bit          auto_series = bound && phi <= job.neumann_level && !expect_divergent;

    case (job.inverse_mode)
      INV_CHOLESKY: expect_mode = INV_CHOLESKY;
      INV_NEUMANN, INV_MATCHED: begin
        expect_fallback = job.fallback_enable && expect_divergent;
        expect_mode     = expect_fallback ? INV_CHOLESKY : job.inverse_mode;
      end
      default:      expect_mode = auto_series ? INV_NEUMANN : INV_CHOLESKY;
    endcase

    if (used != expect_mode || fallback != expect_fallback || divergent != expect_divergent)
      tb_error($sformatf(
               "%s: group %0d phi 0x%04x reports mode %0d fallback %0d divergent %0d, rule gives %0d %0d %0d",
               job.describe(),
               g,
               phi,
               used,
               fallback,
               divergent,
               expect_mode,
               expect_fallback,
               expect_divergent
               ));
    case (used)
      INV_CHOLESKY: counts.cholesky++;
      INV_NEUMANN:  counts.neumann++;
      INV_MATCHED:  counts.matched++;
      default:      ;
    endcase
    counts.fallback += fallback;
    counts.divergent += divergent;
  end

  if (flags >= 0) begin
    if (flags[FlagDivergence] != (counts.divergent != 0) || flags[FlagFallback] != (counts.fallback != 0))
      tb_error($sformatf(
               "%s: record flags 0x%03x with %0d divergent and %0d fallback groups",
               job.describe(),
               flags,
               counts.divergent,
               counts.fallback
               ));
  end
  tb_info($sformatf(
          "%s: %0d Cholesky, %0d Neumann, %0d matched filter groups, %0d fallback, %0d divergent",
          job.describe(),
          counts.cholesky,
          counts.neumann,
          counts.matched,
          counts.fallback,
          counts.divergent
          ));
  return counts;
endfunction

// Runs one job alone and checks its group modes and the fallback counter
task automatic run_mode_job(mtn_job job, output mode_counts_t counts, input bit measure_res = 1'b0);
  logic [31:0] fallbacks;

  u_apb.read(RegFallbackCount, fallbacks);
  run_single(job, measure_res);
  counts = check_group_modes(job);
  u_apb.expect_read(RegFallbackCount, fallbacks + counts.fallback);
endtask

function automatic mtn_job mode_job(string name, int unsigned mode, int unsigned antenna_code,
                                    int unsigned layers, int unsigned group_size,
                                    int unsigned modulation, int unsigned symbols,
                                    int unsigned subcarriers);
  mtn_job job = new_job(name, antenna_code, layers, group_size, modulation, symbols, subcarriers);
  job.inverse_mode    = mode;
  job.deadline        = 0;
  job.expected_status = JOB_OK;
  return job;
endfunction

// ===========================================================================
// Auto mode around its boundary
// ===========================================================================

// Reads the phi of every group from a Cholesky run of the scenario, then
// picks the level a at the smallest reported phi that the bound allows. The reruns
// reuse the scenario's seed, so their groups have the same phi.
task automatic calibrate_level(mtn_job job, output int unsigned level, output int unsigned lowest,
                               output int unsigned phis[$]);
  mtn_job probe = mode_job(
      {
        job.name, "_probe"
      },
      INV_CHOLESKY,
      job.antenna_code,
      job.layers,
      job.group_size,
      ModQpsk,
      job.symbol_count,
      job.subcarrier_count
  );
  mode_counts_t counts;

  probe.seed         = job.seed;
  probe.modulation   = job.modulation;
  probe.snr_centi_db = job.snr_centi_db;
  prepare(probe);
  run_mode_job(probe, counts);
  phis.delete();
  for (int unsigned g = 0; g < probe.group_count(); g++) phis.push_back(report_phi(probe, g));

  // Smallest level at which some tau meets the bound
  lowest = 1;
  while (tau_for_level(job, lowest) > TauMax) lowest++;
  level = PhiMax;
  foreach (phis[g]) if (phis[g] >= lowest && phis[g] < level) level = phis[g];
  if (level == PhiMax)
    tb_error($sformatf(
             "%s: no group has a phi of at least 0x%04x, the level the bound allows",
             job.describe(),
             lowest
             ));
  tb_info($sformatf("%s: level 0x%04x, bound level 0x%04x", job.describe(), level, lowest));
endtask

function automatic mtn_job auto_job(string name, mtn_job model_job, int unsigned level,
                                    longint unsigned tau);
  mtn_job job = mode_job(
      name,
      INV_AUTO,
      model_job.antenna_code,
      model_job.layers,
      model_job.group_size,
      ModQpsk,
      model_job.symbol_count,
      model_job.subcarrier_count
  );
  job.seed          = model_job.seed;
  job.modulation    = model_job.modulation;
  job.snr_centi_db  = model_job.snr_centi_db;
  job.neumann_level = level;
  job.neumann_tau   = tau > TauMax ? TauMax : tau;
  prepare(job);
  return job;
endfunction

// Level a at a reported phi and one below it, and tau at the bound and one
// below it. Every group's mode is checked against the rule, and the phi of
// every group must equal that of the probe run.
task automatic test_auto_rule();
  mtn_job       base = new_job("auto_rule", Ant64, 2, 2, Mod16Qam, 1, 600);
  mtn_job       job;
  int unsigned  level;
  int unsigned  lowest;
  int unsigned  phis                                                       [$];
  mode_counts_t counts;
  int unsigned  mixed = 0;

  watchdog_limit = 2_000_000;
  setup_block();
  calibrate_level(base, level, lowest, phis);

  // On the level and on the bound
  job = auto_job("auto_at_level", base, level, tau_for_level(base, level));
  if (!bound_ok(job)) tb_error("tau at the bound does not meet it");
  run_mode_job(job, counts);
  if (counts.neumann != 0 && counts.cholesky != 0) mixed++;
  foreach (phis[g])
    if (report_phi(job, g) != phis[g])
      tb_error($sformatf("group %0d phi 0x%04x, probe 0x%04x", g, report_phi(job, g), phis[g]));

  // One step below the level: the group at the level goes to Cholesky
  if (tau_for_level(base, level - 1) <= TauMax) begin
    job = auto_job("auto_below_level", base, level - 1, tau_for_level(base, level - 1));
    run_mode_job(job, counts);
    if (counts.neumann != 0 && counts.cholesky != 0) mixed++;
  end

  // One step below the bound: every group goes to Cholesky
  job = auto_job("auto_below_bound", base, level, tau_for_level(base, level) - 1);
  if (bound_ok(job)) tb_error("tau below the bound still meets it");
  run_mode_job(job, counts);
  if (counts.cholesky != job.group_count())
    tb_error($sformatf(
             "%0d of %0d groups Cholesky with the bound not met", counts.cholesky, job.group_count()
             ));
  if (mixed == 0) tb_error("no auto job mixed Neumann and Cholesky groups");
endtask

// Mixed groups in one job under reordering and back-pressure
task automatic test_auto_mixed();
  mtn_job       base = new_job("auto_mixed", Ant64, 2, 2, ModQpsk, 1, 600);
  mtn_job       job;
  int unsigned  level;
  int unsigned  lowest;
  int unsigned  phis                                                       [$];
  mode_counts_t counts;

  watchdog_limit = 3_000_000;
  u_mem.configure_random(seed, 20, rng_range(100, 400), rng_range(50, 95));
  foreach (base.modulation[m]) base.modulation[m] = rng_range(ModQpsk, Mod256Qam);
  base.snr_centi_db = rng_range(1500, 3500);
  setup_block();
  calibrate_level(base, level, lowest, phis);

  // At the lowest level the bound allows, groups above it go to Cholesky
  job = auto_job("auto_mixed", base, lowest, tau_for_level(base, lowest));
  run_mode_job(job, counts);
  if (counts.neumann == 0 || counts.cholesky == 0)
    tb_error(
        $sformatf(
        "auto job not mixed: %0d Neumann and %0d Cholesky groups", counts.neumann, counts.cholesky
        ));
endtask

// N = M = 16: the bound is far above the default tau and a
task automatic test_auto_n16_m16();
  mtn_job       job = mode_job("auto_n16_m16", INV_AUTO, Ant16, 16, 6, Mod64Qam, 2, 36);
  mode_counts_t counts;

  watchdog_limit = 200_000;
  prepare(job);
  setup_block();
  if (bound_ok(job)) tb_error("the default tau and a meet the bound at N = M = 16");
  run_mode_job(job, counts);
  if (counts.cholesky != job.group_count())
    tb_error($sformatf(
             "%0d of %0d groups Cholesky at N = M = 16", counts.cholesky, job.group_count()));
endtask

// ===========================================================================
// Erased layers of the series
// ===========================================================================

// Layers whose channel estimates are all zero in one group, read from the
// image rather than taken from the model
function automatic int unsigned zero_columns(mtn_job job, int unsigned group);
  int unsigned mask = 0;

  for (int unsigned m = 0; m < job.layers; m++) begin
    bit zero = 1'b1;
    for (int unsigned n = 0; n < job.antennas() && zero; n++)
    for (int unsigned b = 0; b < 4; b++)
    if (mtn_mem_read_byte(job.estimate_base + group * job.group_stride + 64 * n + 4 * m + b) != 0)
      zero = 1'b0;
    mask[m] = zero;
  end
  return mask;
endfunction

function automatic int unsigned report_mask(mtn_job job, int unsigned group);
  return report_byte(job, group, ReportMaskByte) | report_byte(job, group, ReportMaskByte + 1) << 8;
endfunction

function automatic int unsigned nonzero_llrs(mtn_job job, int unsigned group, int unsigned layer);
  int unsigned first = group * job.group_size;
  int unsigned last = first + job.group_size;
  int unsigned count = 0;

  if (last > job.subcarrier_count) last = job.subcarrier_count;
  for (int unsigned t = 0; t < job.symbol_count; t++)
  for (int unsigned k = first; k < last; k++)
  for (int unsigned b = 0; b < 2 + 2 * job.modulation[layer]; b++)
  if (mtn_mem_read_byte(job.record_addr(t, k) + job.layer_offset(layer) + b) != 0) count++;
  return count;
endfunction

// Every group of an uplink job with zero channel columns: the layer of a
// zero column is erased and masked, each other layer keeps nonzero LLRs,
// and only a group without any nonzero column fails
task automatic check_erased_layers(mtn_job job, output int unsigned singles,
                                   output int unsigned pairs, output int unsigned failed);
  singles = 0;
  pairs   = 0;
  failed  = 0;
  for (int unsigned g = 0; g < job.group_count(); g++) begin
    int unsigned zero = zero_columns(job, g);
    bit all_zero = zero == (1 << job.layers) - 1;
    int unsigned mask = report_mask(job, g);
    bit group_failed = report_byte(job, g, ReportFlagsByte) >> ReportFailedBit & 1;

    if ($countones(zero) == 1) singles++;
    if ($countones(zero) >= 2) pairs++;
    failed += group_failed;
    if (group_failed != all_zero)
      tb_error($sformatf(
               "%s: group %0d with zero columns 0x%04x has failed bit %0d",
               job.describe(),
               g,
               zero,
               group_failed
               ));
    if ((mask & zero) != zero)
      tb_error(
          $sformatf(
          "%s: group %0d masks layers 0x%04x, zero columns 0x%04x", job.describe(), g, mask, zero));
    for (int unsigned m = 0; m < job.layers; m++) begin
      int unsigned count = nonzero_llrs(job, g, m);
      if (zero[m] && count != 0)
        tb_error($sformatf(
                 "%s: group %0d erased layer %0d has %0d nonzero LLRs", job.describe(), g, m, count
                 ));
      if (!zero[m] && count == 0)
        tb_error(
            $sformatf(
            "%s: group %0d layer %0d, channel not zero, has only zero LLRs", job.describe(), g, m));
    end
  end
  tb_info($sformatf(
          "%s: %0d groups with one zero column, %0d with more, %0d failed",
          job.describe(),
          singles,
          pairs,
          failed
          ));
endtask

// Noiseless zero columns in some groups, fallback off, in each series mode.
// The scoreboard compares every byte with the model as usual.
task automatic test_zero_layer_uplink();
  mtn_job       jobs    [3];
  mode_counts_t counts;
  int unsigned  singles;
  int unsigned  pairs;
  int unsigned  failed;

  watchdog_limit        = 300_000;
  jobs[0]               = mode_job("zero_layer_k2", INV_NEUMANN, Ant64, 4, 4, Mod16Qam, 2, 24);
  jobs[1]               = mode_job("zero_layer_k3", INV_NEUMANN, Ant32, 3, 6, ModQpsk, 2, 36);
  jobs[2]               = mode_job("zero_layer_matched", INV_MATCHED, Ant64, 2, 4, Mod64Qam, 1, 36);
  jobs[0].channel_kind  = ChannelZeroOne;
  jobs[1].channel_kind  = ChannelZeroTwo;
  jobs[2].channel_kind  = ChannelZeroTwo;
  jobs[1].neumann_terms = 3;
  foreach (jobs[j]) begin
    jobs[j].snr_centi_db   = SnrNoiseless;
    jobs[j].template_index = j;
    prepare(jobs[j]);
  end
  setup_block();

  foreach (jobs[j]) begin
    run_mode_job(jobs[j], counts);
    if (counts.fallback != 0) tb_error("a group fell back with fallback disabled");
    check_erased_layers(jobs[j], singles, pairs, failed);
    if (singles == 0) tb_error($sformatf("%s: no group with one zero column", jobs[j].describe()));
    if (j != 0 && pairs == 0)
      tb_error($sformatf("%s: no group with two zero columns", jobs[j].describe()));
    if (!scoreboard.last_flags[FlagLowMu])
      tb_error($sformatf("%s: erased-layer flag not set", jobs[j].describe()));
    if (scoreboard.last_failures != failed)
      tb_error($sformatf(
               "%s: record counts %0d failures, reports %0d",
               jobs[j].describe(),
               scoreboard.last_failures,
               failed
               ));
  end
endtask

// ===========================================================================
// Forced modes
// ===========================================================================

// Full slot, forced Neumann with fallback, timed from the descriptor read
task automatic test_neumann_fallback_slot();
  mtn_job job = mode_job("neumann_fallback_slot", INV_NEUMANN, Ant64, 16, 6, Mod256Qam, 14, 3276);
  mode_counts_t counts;

  watchdog_limit      = 1_500_000;
  job.fallback_enable = 1'b1;
  job.snr_centi_db    = 3000;
  u_mem.configure_fixed(200);
  prepare(job);
  setup_block();
  run_mode_job(job, counts);
  u_tracker.report_job_cycles(UseCaseJobCycles);
  u_tracker.report_filter_ready(FilterReadyLimit);
  if (counts.fallback == 0) tb_error("no group fell back at N = 64, M = 16");
endtask

// A zero channel column, noiseless, gives a zero diagonal entry. The series
// erases that layer alone, and phi and fallback follow the other rows.
task automatic test_neumann_zero_diag();
  mtn_job erasing = mode_job("neumann_zero_diag", INV_NEUMANN, Ant16, 4, 4, Mod16Qam, 2, 16);
  mtn_job rescued = mode_job(
      "neumann_zero_diag_fallback", INV_NEUMANN, Ant32, 3, 6, ModQpsk, 1, 18
  );
  mode_counts_t counts;
  int unsigned singles;
  int unsigned pairs;
  int unsigned failed;

  watchdog_limit          = 200_000;
  erasing.channel_kind    = ChannelZeroCol;
  erasing.snr_centi_db    = SnrNoiseless;
  rescued.channel_kind    = ChannelZeroCol;
  rescued.snr_centi_db    = SnrNoiseless;
  rescued.fallback_enable = 1'b1;
  rescued.template_index  = 1;
  prepare(erasing);
  prepare(rescued);
  setup_block();

  run_mode_job(erasing, counts);
  check_erased_layers(erasing, singles, pairs, failed);
  if (scoreboard.last_failures != 0 || singles != erasing.group_count())
    tb_error($sformatf(
             "%0d of %0d groups failed and %0d erased one layer with a zero diagonal",
             scoreboard.last_failures,
             erasing.group_count(),
             singles
             ));
  for (int unsigned g = 0; g < erasing.group_count(); g++)
    if (report_phi(erasing, g) == PhiSaturated)
      tb_error($sformatf("group %0d with one zero diagonal saturates phi", g));

  // Fallback from the phi of the kept rows
  run_mode_job(rescued, counts);
  check_erased_layers(rescued, singles, pairs, failed);
  if (scoreboard.last_failures != 0 || counts.neumann == 0)
    tb_error($sformatf(
             "%0d failed and %0d of %0d groups on the series with fallback",
             scoreboard.last_failures,
             counts.neumann,
             rescued.group_count()
             ));
endtask

// Three terms on a crowded channel, where the series overshoots and mu
// goes above 1
task automatic test_neumann_k3();
  mtn_job       job = mode_job("neumann_k3", INV_NEUMANN, Ant16, 8, 4, Mod16Qam, 2, 32);
  mode_counts_t counts;

  watchdog_limit    = 200_000;
  job.neumann_terms = 3;
  job.snr_centi_db  = 4000;
  prepare(job);
  setup_block();
  run_mode_job(job, counts);
  if (counts.neumann != job.group_count()) tb_error("a group left the series without fallback");

  // The term counts 0 and 1 select two terms
  for (int unsigned terms = 0; terms < 2; terms++) begin
    mtn_job low = mode_job(
        $sformatf("neumann_terms%0d", terms), INV_NEUMANN, Ant32, 4, 6, Mod64Qam, 1, 18
    );
    low.neumann_terms  = terms;
    low.template_index = 1 + terms;
    prepare(low);
    run_mode_job(low, counts);
  end
endtask

task automatic test_matched_filter();
  mtn_job       job = mode_job("matched_filter", INV_MATCHED, Ant64, 4, 6, Mod64Qam, 2, 30);
  mtn_job       other = mode_job("matched_filter_n32", INV_MATCHED, Ant32, 7, 3, ModQpsk, 1, 14);
  mode_counts_t counts;

  watchdog_limit         = 200_000;
  other.template_index   = 1;
  other.first_subcarrier = 1000;
  prepare(job);
  prepare(other);
  setup_block();
  run_mode_job(job, counts);
  if (counts.matched != job.group_count()) tb_error("a group left the matched filter");
  run_mode_job(other, counts);
  if (counts.matched != other.group_count()) tb_error("a group left the matched filter");
endtask

// ===========================================================================
// Both inverse units in one short run
// ===========================================================================

// A Cholesky job and a Neumann job queued back to back, so that every unit of
// the uplink path carries data. It is the gate-level test of the block.
task automatic test_gls_uplink();
  mtn_job       cholesky = mode_job("gls_uplink_cholesky", INV_CHOLESKY, Ant16, 2, 6, ModQpsk, 2, 24);
  mtn_job       neumann = mode_job("gls_uplink_neumann", INV_NEUMANN, Ant16, 2, 6, ModQpsk, 1, 12);
  mode_counts_t counts;

  watchdog_limit         = 60_000;
  neumann.template_index = 1;
  prepare(cholesky);
  prepare(neumann);
  setup_block();
  load_template(cholesky);
  load_template(neumann);
  push_accepted(cholesky);
  push_accepted(neumann);
  collect(2);

  counts = check_group_modes(cholesky);
  if (counts.cholesky != cholesky.group_count()) tb_error("a group left the Cholesky array");
  counts = check_group_modes(neumann);
  if (counts.neumann != neumann.group_count()) tb_error("a group left the Neumann series");
endtask

// ===========================================================================
// Use case 2, Neumann on the use case 1 slot
// ===========================================================================

task automatic run_use_case_2(int unsigned mode, int unsigned terms, real ready_limit);
  mtn_job       job = mode_job("use_case_2", mode, Ant64, 16, 6, Mod256Qam, 14, 3276);
  mode_counts_t counts;

  watchdog_limit    = 1_500_000;
  job.neumann_terms = terms;
  job.snr_centi_db  = 3000;
  u_mem.configure_fixed(200);
  prepare(job);
  setup_block();
  run_mode_job(job, counts, 1'b1);
  if (counts.fallback != 0) tb_error("a group fell back with fallback disabled");
  u_tracker.report_job_cycles(UseCaseJobCycles);
  u_tracker.report_filter_ready(ready_limit);
  u_tracker.report_re_latency(ReLatencyLimit);
endtask

task automatic test_use_case_2();
  run_use_case_2(INV_NEUMANN, 2, NeumannFilterReadyLimit);
endtask

task automatic test_use_case_2_k3();
  run_use_case_2(INV_NEUMANN, 3, FilterReadyLimit);
endtask

task automatic test_use_case_2_matched();
  run_use_case_2(INV_MATCHED, 2, FilterReadyLimit);
endtask
