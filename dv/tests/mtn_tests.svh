// =============================================================================
// mtn_tests.svh
// Top-level tests, selected by +TEST
// =============================================================================

localparam int unsigned ModQpsk = 0;
localparam int unsigned Mod16Qam = 1;
localparam int unsigned Mod64Qam = 2;
localparam int unsigned Mod256Qam = 3;

localparam int unsigned Ant16 = 0;
localparam int unsigned Ant32 = 1;
localparam int unsigned Ant64 = 2;

// Use-case limits of the requirements
localparam real UseCaseJobCycles = 230_000.0;
localparam real FilterReadyLimit = 1_000.0;
localparam real ReLatencyLimit = 64.0;

// ===========================================================================
// Smoke
// ===========================================================================

task automatic test_smoke();
  mtn_job job = new_job("smoke", Ant16, 2, 6, ModQpsk, 2, 24);

  watchdog_limit = 60_000;
  prepare(job);
  setup_block();
  run_single(job);
  u_tracker.report_job_cycles(real'(job.deadline));
endtask

// ===========================================================================
// Use cases 1 and 2, Cholesky
// ===========================================================================

task automatic test_use_case_1();
  mtn_job job = new_job("use_case_1", Ant64, 16, 6, Mod256Qam, 14, 3276);

  watchdog_limit   = 1_500_000;
  job.deadline     = 1_000_000;
  job.snr_centi_db = 3000;
  u_mem.configure_fixed(200);
  prepare(job);
  setup_block();
  run_single(job, 1'b1);
  u_tracker.report_job_cycles(UseCaseJobCycles);
  u_tracker.report_filter_ready(FilterReadyLimit);
  u_tracker.report_re_latency(ReLatencyLimit);
endtask

// ===========================================================================
// Random regression
// ===========================================================================

// Three jobs of different geometry queued back to back, with random memory
// latency, reordering, interleaving and back-pressure on every channel.
task automatic test_random();
  mtn_job jobs[$];

  watchdog_limit = 600_000;
  u_mem.configure_random(seed, 20, rng_range(100, 500), rng_range(40, 95));
  setup_block();

  for (int unsigned j = 0; j < 3; j++) begin
    int unsigned antennas = rng_range(Ant16, Ant64);
    int unsigned layers = rng_range(1, MaxLayers);
    int unsigned size = rng_range(MinGroupSize, MaxGroupSize);
    int unsigned symbols = rng_range(1, 3);
    int unsigned count = size * rng_range(0, 2) + rng_range(1, size);
    string       name = $sformatf("random%0d", j);
    mtn_job      job = new_job(name, antennas, layers, size, ModQpsk, symbols, count);

    foreach (job.modulation[m]) job.modulation[m] = rng_range(ModQpsk, Mod256Qam);
    job.first_subcarrier = rng_range(0, MaxSubcarriers - count);
    job.snr_centi_db     = rng_range(1000, 3500);
    job.reports_enabled  = rng_range(0, 4) != 0;
    job.template_index   = j;
    job.deadline         = 500_000;
    prepare(job, rng_range(0, 63), rng_range(0, 2));
    load_template(job);
    jobs.push_back(job);
  end

  foreach (jobs[j]) push_accepted(jobs[j]);
  collect(jobs.size());
endtask

// ===========================================================================
// Es = 0.5, noiseless
// ===========================================================================

task automatic test_es_half();
  mtn_job job = new_job("es_half", Ant16, 4, 4, Mod64Qam, 2, 16);
  int     sign_errors;

  watchdog_limit   = 60_000;
  job.es           = 16'h4000;
  job.snr_centi_db = SnrNoiseless;
  prepare(job);
  setup_block();
  run_single(job);

  sign_errors = mtn_scenario_sign_errors(job.handle);
  if (sign_errors != 0) tb_error($sformatf("%0d LLR sign errors at Es = 0.5", sign_errors));
endtask

// ===========================================================================
// M = 1, QPSK, group size 12
// ===========================================================================

task automatic test_m1_qpsk_s12();
  mtn_job job = new_job("m1_qpsk_s12", Ant64, 1, 12, ModQpsk, 2, 48);

  watchdog_limit = 80_000;
  u_mem.configure_fixed(200);
  prepare(job);
  setup_block();
  run_single(job, 1'b1);
  u_tracker.report_re_latency(ReLatencyLimit);
endtask

// ===========================================================================
// Two collinear users, N0 near zero
// ===========================================================================

task automatic test_collinear();
  mtn_job job = new_job("collinear", Ant16, 2, 6, ModQpsk, 2, 24);

  watchdog_limit   = 60_000;
  job.channel_kind = ChannelCollinear;
  job.snr_centi_db = 6000;
  prepare(job);
  setup_block();
  run_single(job);

  if (scoreboard.last_retries == 0 && scoreboard.last_failures == 0)
    tb_error("collinear users gave neither a retry nor a failed group");
endtask

// ===========================================================================
// All-zero channel column
// ===========================================================================

task automatic test_zero_column();
  mtn_job       job = new_job("zero_column", Ant16, 4, 4, Mod16Qam, 2, 16);
  int unsigned  erased_layer = 1;
  int           unmasked = 0;
  int           nonzero = 0;
  byte unsigned mask;

  watchdog_limit   = 60_000;
  job.channel_kind = ChannelZeroCol;
  prepare(job);
  setup_block();
  run_single(job);

  if (!scoreboard.last_flags[FlagLowMu]) tb_error("erased-layer flag not set");
  for (int unsigned g = 0; g < job.group_count(); g++) begin
    mask = mtn_mem_read_byte(job.report_base + 64 * g + ReportMaskByte);
    if (!mask[erased_layer]) unmasked++;
  end
  for (int unsigned t = 0; t < job.symbol_count; t++)
    for (int unsigned k = 0; k < job.subcarrier_count; k++)
      for (int unsigned b = 0; b < 2 + 2 * job.modulation[erased_layer]; b++)
        if (mtn_mem_read_byte(job.record_addr(t, k) + job.layer_offset(erased_layer) + b) != 0)
          nonzero++;
  if (unmasked != 0) tb_error($sformatf("%0d group reports miss the erased layer", unmasked));
  if (nonzero != 0) tb_error($sformatf("%0d LLRs of the erased layer are not zero", nonzero));
endtask

// ===========================================================================
// Saturated 256-QAM
// ===========================================================================

task automatic test_saturate_256qam();
  mtn_job      job = new_job("saturate_256qam", Ant32, 4, 6, Mod256Qam, 2, 24);
  int unsigned saturated = 0;
  int unsigned total;

  watchdog_limit   = 60_000;
  job.channel_kind = ChannelSaturate;
  job.snr_centi_db = SnrNoiseless;
  prepare(job);
  setup_block();
  run_single(job);

  total = job.resource_elements() * job.record_bytes();
  for (int unsigned t = 0; t < job.symbol_count; t++)
    for (int unsigned k = 0; k < job.subcarrier_count; k++)
      for (int unsigned b = 0; b < job.record_bytes(); b++) begin
        byte unsigned llr = mtn_mem_read_byte(job.record_addr(t, k) + b);
        if (llr == 8'd127 || llr == 8'h81) saturated++;
      end
  tb_info($sformatf("%0d of %0d LLRs saturated", saturated, total));
  if (saturated * 4 < total) tb_error("fewer than a quarter of the LLRs saturated");
endtask

// ===========================================================================
// Template rewritten while a job that uses it is queued
// ===========================================================================

task automatic test_template_commit();
  mtn_job             runner = new_job("runner", Ant64, 8, 6, Mod16Qam, 2, 72);
  mtn_job             first = new_job("snapshot_a", Ant16, 2, 4, ModQpsk, 2, 16);
  mtn_job             second = new_job("snapshot_b", Ant32, 4, 6, Mod64Qam, 1, 18);
  mtn_job             third = new_job("snapshot_b_again", Ant32, 4, 6, Mod64Qam, 1, 12);
  mtn_job             staged = new_job("staged_only", Ant16, 1, 2, Mod256Qam, 1, 4);
  int unsigned        words                                                             [TemplateWords];
  logic        [11:0] base = RegTemplateBase;

  watchdog_limit        = 150_000;
  runner.template_index = 1;
  prepare(runner);
  prepare(first);
  prepare(second);
  prepare(third);
  setup_block();

  // A long job keeps the others queued
  load_template(runner);
  load_template(first);
  push_accepted(runner);
  wait_status(StatusBusy, 1'b1);
  push_accepted(first);

  // Rewrite and commit template 0 while the first snapshot is queued
  load_template(second);
  push_accepted(second);

  // Staging writes without a commit must not reach the live copy
  staged.template_words(words);
  foreach (words[w]) u_apb.write(base + 4 * w, words[w]);
  foreach (words[w]) u_apb.expect_read(base + 4 * w, words[w]);
  u_apb.read_refused(base + 4 * (TemplateIrcWord + 1));
  u_apb.read_refused(base + 4 * TemplateCommitWord);
  push_accepted(third);

  collect(4);
endtask

// ===========================================================================
// Full queue and completion reservations
// ===========================================================================

function automatic mtn_job small_job(string name);
  mtn_job job = new_job(name, Ant16, 1, 2, ModQpsk, 1, 2);
  job.deadline = 2_000_000;
  prepare(job);
  return job;
endfunction

task automatic test_queue_full();
  mtn_job        runner = new_job("runner", Ant32, 4, 6, Mod16Qam, 2, 48);
  mtn_job        queued                                                   [$];
  mtn_job        refused;
  logic   [31:0] status;

  watchdog_limit  = 800_000;
  runner.deadline = 2_000_000;
  prepare(runner);
  setup_block();
  load_template(runner);

  // Sixteen queued behind a running job, the seventeenth refused
  push_accepted(runner);
  wait_status(StatusBusy, 1'b1);
  for (int i = 0; i < QueueDepth; i++) queued.push_back(small_job($sformatf("queued%0d", i)));
  foreach (queued[i]) queued[i].template_index = 1;
  load_template(queued[0]);
  foreach (queued[i]) push_accepted(queued[i]);
  u_apb.read(RegStatus, status);
  if (!status[StatusBusy] || status[StatusQueuedLo+:5] != QueueDepth)
    tb_error($sformatf("STATUS 0x%08x after %0d pushes behind a running job", status, QueueDepth));
  u_apb.write(RegIrqStatus, 32'h1 << IrqPushRefused);
  refused                = small_job("refused_full");
  refused.template_index = 1;
  push_refused(refused);
  u_apb.expect_read(RegIrqStatus, 32'h1 << IrqPushRefused, 32'h1 << IrqPushRefused);
  u_apb.expect_read(RegStatus, QueueDepth << StatusQueuedLo, 32'h1F << StatusQueuedLo);
  u_apb.write(RegIrqStatus, 32'h1 << IrqPushRefused);
  u_apb.expect_read(RegIrqStatus, 32'h0, 32'h1 << IrqPushRefused);

  // Seventeen records left unread hold seventeen reservations
  wait_records(QueueDepth + 1);
  u_apb.expect_read(RegStatus, (QueueDepth + 1) << StatusReservLo, 32'h3F << StatusReservLo);
  queued.delete();
  for (int i = 0; i < CompletionDepth - QueueDepth - 1; i++)
    queued.push_back(small_job($sformatf("reserved%0d", i)));
  foreach (queued[i]) queued[i].template_index = 1;
  foreach (queued[i]) push_accepted(queued[i]);
  refused                = small_job("refused_reserved");
  refused.template_index = 1;
  push_refused(refused);
  u_apb.expect_read(RegIrqStatus, 32'h1 << IrqPushRefused, 32'h1 << IrqPushRefused);

  // One pop frees one reservation
  pop_record();
  refused                = small_job("after_pop");
  refused.template_index = 1;
  push_accepted(refused);

  collect(CompletionDepth);
endtask

// ===========================================================================
// Descriptor checks
// ===========================================================================

// Runs one job that must end without moving data
task automatic run_refused_job(mtn_job job, int unsigned status, int unsigned irq_bit);
  logic [31:0] irq_status;
  logic [31:0] expected_irq = (32'h1 << IrqJobDone) | (32'h1 << IrqJobError) | (32'h1 << irq_bit);

  job.expected_status = status;
  load_template(job);
  u_tracker.clear_counts();
  u_apb.write(RegIrqStatus, '1);
  push_accepted(job);
  wait_records(1);
  u_apb.read(RegIrqStatus, irq_status);
  if ((irq_status & expected_irq) != expected_irq)
    tb_error($sformatf(
             "%s: IRQ_STATUS 0x%08x, expected bits 0x%08x", job.describe(), irq_status, expected_irq
             ));
  collect(1);

  if (u_tracker.rd0_bursts != 0 || u_tracker.write_bursts != 0 || u_tracker.rd1_bursts != 1)
    tb_error($sformatf(
             "%s: %0d sample, %0d write and %0d descriptor or estimate bursts",
             job.describe(),
             u_tracker.rd0_bursts,
             u_tracker.write_bursts,
             u_tracker.rd1_bursts
             ));
endtask

typedef enum {
  BreakRange,
  BreakCountZero,
  BreakSymbolsZero,
  BreakSymbolsHigh,
  BreakSampleBase,
  BreakSampleStride,
  BreakEstimateBase,
  BreakGroupStride,
  BreakOutputBase,
  BreakOutputStride,
  BreakReportBase,
  BreakAntennas,
  BreakLayersZero,
  BreakLayersHigh,
  BreakGroupSmall,
  BreakGroupLarge,
  BreakInverseMode,
  BreakCount
} descriptor_fault_e;

task automatic test_desc_errors();
  mtn_job      job;
  mtn_job      good;
  int unsigned refused_jobs = 0;

  watchdog_limit = 200_000;
  setup_block();

  // Each check failing alone
  for (int fault = 0; fault < BreakCount; fault++) begin
    descriptor_fault_e kind = descriptor_fault_e'(fault);
    job = new_job(kind.name(), Ant16, 2, 4, ModQpsk, 1, 8);
    case (kind)
      BreakRange:       job.first_subcarrier = MaxSubcarriers - 4;
      BreakCountZero:   job.subcarrier_count = 0;
      BreakSymbolsZero: job.symbol_count = 0;
      BreakSymbolsHigh: job.symbol_count = MaxSymbols + 1;
      BreakAntennas:    job.antenna_code = 3;
      BreakLayersZero:  job.layers = 0;
      BreakLayersHigh:  job.layers = MaxLayers + 1;
      BreakGroupSmall:  job.group_size = MinGroupSize - 1;
      BreakGroupLarge:  job.group_size = MaxGroupSize + 1;
      BreakInverseMode: job.inverse_mode = rng_range(4, 7);
      default:          ;
    endcase
    job.place();
    case (kind)
      BreakSampleBase:   job.sample_base += 32;
      BreakSampleStride: job.sample_stride += 32;
      BreakEstimateBase: job.estimate_base += 32;
      BreakGroupStride:  job.group_stride += 32;
      BreakOutputBase:   job.output_base += 32;
      BreakOutputStride: job.output_stride += 32;
      BreakReportBase:   job.report_base += 32;
      default:           ;
    endcase
    void'(job.build());
    run_refused_job(job, JOB_DESC_ERROR, IrqDescError);
    refused_jobs++;
  end

  // Read error on the descriptor itself
  job = new_job("descriptor_read_error", Ant16, 2, 4, ModQpsk, 1, 8);
  prepare(job);
  u_mem.inject_read_error(job.descriptor_addr, job.descriptor_addr + AxiBeatBytes - 1);
  run_refused_job(job, JOB_BUS_ERROR, IrqReadError);
  u_mem.inject_read_error(1, 0);
  refused_jobs++;

  // A good job still runs afterwards
  good = new_job("after_errors", Ant16, 2, 4, ModQpsk, 2, 8);
  prepare(good);
  run_single(good);
  u_apb.expect_read(RegErrorCount, refused_jobs);
  u_apb.expect_read(RegJobCount, refused_jobs + 1);
endtask

// ===========================================================================
// Reset in mid-traffic and after quiesce
// ===========================================================================

task automatic expect_reset_values();
  u_apb.expect_read(RegStatus, 32'h0);
  u_apb.expect_read(RegIrqStatus, 32'h0);
  u_apb.expect_read(RegCompletionCount, 32'h0);
  u_apb.expect_read(RegJobCount, 32'h0);
  u_apb.expect_read(RegSampleLead, SampleLeadDefault);
  u_apb.expect_read(RegEstimateLead, {EstimateLeadNeumannDefault, EstimateLeadCholeskyDefault});
endtask

task automatic test_reset_mid_traffic();
  mtn_job      interrupted = new_job("interrupted", Ant64, 8, 6, Mod64Qam, 2, 96);
  mtn_job      fresh = new_job("fresh", Ant16, 3, 5, Mod16Qam, 2, 23);
  mtn_job      quiesced = new_job("quiesced", Ant32, 4, 4, ModQpsk, 2, 24);
  mtn_job      held = new_job("held", Ant16, 2, 6, ModQpsk, 1, 12);
  mtn_job      after = new_job("after_quiesce", Ant32, 2, 3, Mod256Qam, 2, 10);
  int unsigned fetches;

  watchdog_limit = 300_000;
  prepare(interrupted);
  prepare(fresh);
  prepare(quiesced);
  prepare(held);
  prepare(after);
  setup_block();

  // Block and memory reset together while LLRs are being written
  load_template(interrupted);
  push_accepted(interrupted);
  step("waiting for the first LLR beat");
  while (u_tracker.write_beats == 0) wait_cycles(1);
  wait_cycles(rng_range(0, 40));
  pulse_reset(1'b1);
  scoreboard.forget_all();
  expect_reset_values();
  setup_block();
  run_single(fresh);

  // Quiesce with a job running and one queued, then reset the block alone
  quiesced.template_index = 1;
  held.template_index     = 2;
  load_template(quiesced);
  load_template(held);
  push_accepted(quiesced);
  push_accepted(held);
  step("waiting for the first sample beat");
  while (u_tracker.rd0_beats == 0) wait_cycles(1);
  u_apb.write(RegCtrl, 32'h1 << CtrlQuiesce);
  wait_status(StatusQuiesced, 1'b1);
  if (u_mem.open_bursts() != 0)
    tb_error($sformatf("%0d bursts open at the ports when QUIESCED", u_mem.open_bursts()));
  fetches = u_tracker.rd1_bursts;
  u_apb.expect_read(RegIrqStatus, 32'h1 << IrqQuiesced, 32'h1 << IrqQuiesced);
  u_apb.expect_read(RegStatus, 32'h1 << StatusQueuedLo, 32'h1F << StatusQueuedLo);
  collect(1);
  scoreboard.check_outputs();
  wait_cycles(500);
  if (u_tracker.rd1_bursts != fetches) tb_error("a descriptor was fetched while quiesced");
  if (u_mem.open_bursts() != 0)
    tb_error($sformatf("%0d bursts open at the ports before the reset", u_mem.open_bursts()));

  pulse_reset(1'b0);
  scoreboard.forget_all();
  expect_reset_values();
  setup_block();
  run_single(after);
endtask

// ===========================================================================
// APB access in the first cycle after reset
// ===========================================================================

task automatic test_apb_after_reset();
  mtn_job job = new_job("after_reset", Ant16, 2, 6, ModQpsk, 2, 24);

  watchdog_limit = 80_000;
  prepare(job);

  // The run started with a reset, so the first access here is the first
  // cycle after its release.
  u_apb.expect_read(RegId, IdValue);
  u_apb.write(RegIrqEnable, 32'hA5);
  u_apb.expect_read(RegIrqEnable, 32'hA5);

  // Again after a reset in the middle of the run, with a write first
  wait_cycles(5);
  pulse_reset(1'b0, 3);
  u_apb.write(RegSampleLead, 32'd300);
  u_apb.expect_read(RegSampleLead, 32'd300);
  u_apb.expect_read(RegIrqEnable, 32'h0);

  // And a refused access first
  pulse_reset(1'b0, 1);
  u_apb.read_refused(12'h0FC);
  u_apb.expect_read(RegSampleLead, SampleLeadDefault);

  setup_block();
  run_single(job);
endtask

// ===========================================================================
// Error responses in mid-job
// ===========================================================================

// The job runs to its end after the error, so its outputs are not checked.
task automatic run_bus_error_job(mtn_job job, int unsigned irq_bit);
  logic [31:0] irq_status;
  logic [31:0] expected_irq = (32'h1 << IrqJobDone) | (32'h1 << IrqJobError) | (32'h1 << irq_bit);

  job.expected_status = JOB_BUS_ERROR;
  job.writes_on_error = 1'b1;
  load_template(job);
  u_apb.write(RegIrqStatus, '1);
  push_accepted(job);
  wait_records(1);
  u_apb.read(RegIrqStatus, irq_status);
  if ((irq_status & expected_irq) != expected_irq)
    tb_error($sformatf(
             "%s: IRQ_STATUS 0x%08x, expected bits 0x%08x", job.describe(), irq_status, expected_irq
             ));
  collect(1);
  u_mem.inject_read_error(1, 0);
  u_mem.inject_write_error(1, 0);
  scoreboard.clear_write_counts();
endtask

task automatic test_bus_errors();
  mtn_job      sample_fault = new_job("sample_read_error", Ant32, 4, 6, Mod16Qam, 2, 24);
  mtn_job      write_fault = new_job("llr_write_error", Ant16, 2, 4, ModQpsk, 2, 16);
  mtn_job      clean = new_job("after_bus_errors", Ant64, 3, 5, Mod64Qam, 1, 13);
  int unsigned fault_addr;

  watchdog_limit = 100_000;
  prepare(sample_fault);
  prepare(write_fault);
  prepare(clean);
  setup_block();

  // Read error on one sample beat of symbol 1
  fault_addr = sample_fault.sample_addr(1, 7);
  u_mem.inject_read_error(fault_addr, fault_addr + AxiBeatBytes - 1);
  run_bus_error_job(sample_fault, IrqReadError);

  // Write error on one LLR record of symbol 0
  fault_addr = write_fault.record_addr(0, 5);
  u_mem.inject_write_error(fault_addr, fault_addr);
  run_bus_error_job(write_fault, IrqWriteError);

  run_single(clean);
  u_apb.expect_read(RegErrorCount, 32'd2);
endtask

// ===========================================================================
// Random initial state
// ===========================================================================

// The random start itself comes from the simulator's run options.
task automatic test_random_init();
  test_smoke();
endtask

// The block idles after the testbench's reset, with its assertions enabled
// from the release, before its first register access.
task automatic test_idle_random_init();
  step("idle after reset");
  wait_cycles(300);
  test_smoke();
endtask

`include "mtn_tests_control.svh"
`include "mtn_tests_inverse.svh"
`include "mtn_tests_downlink.svh"
`include "mtn_abort_smoke.svh"
`include "mtn_abort_geometry.svh"
`include "mtn_tests_gaps.svh"
`include "mtn_tests_cover.svh"
`include "mtn_tests_weak.svh"
`include "mtn_tests_irc.svh"
`include "mtn_tests_maxlog.svh"
`include "mtn_tests_limits.svh"

// ===========================================================================
// Selection
// ===========================================================================

task automatic run_test(string name);
  case (name)
    "smoke":                  test_smoke();
    "gls_uplink":             test_gls_uplink();
    "gls_irc":                test_gls_irc();
    "use_case_1":             test_use_case_1();
    "random":                 test_random();
    "es_half":                test_es_half();
    "m1_qpsk_s12":            test_m1_qpsk_s12();
    "collinear":              test_collinear();
    "zero_column":            test_zero_column();
    "saturate_256qam":        test_saturate_256qam();
    "template_commit":        test_template_commit();
    "queue_full":             test_queue_full();
    "desc_errors":            test_desc_errors();
    "reset_mid_traffic":      test_reset_mid_traffic();
    "apb_after_reset":        test_apb_after_reset();
    "random_init":            test_random_init();
    "idle_random_init":       test_idle_random_init();
    "bus_errors":             test_bus_errors();
    "abort_outstanding":      test_abort_outstanding();
    "abort_random":           test_abort_random();
    "abort_late":             test_abort_late();
    "flush_full":             test_flush_full();
    "drain_pushes":           test_drain_pushes();
    "deadline_queued":        test_deadline_queued();
    "deadline_running":       test_deadline_running();
    "bus_errors_outstanding": test_bus_errors_outstanding();
    "abort_meets_error":      test_abort_meets_error();
    "reset_abort_flush":      test_reset_abort_flush();
    "auto_rule":              test_auto_rule();
    "auto_mixed":             test_auto_mixed();
    "auto_n16_m16":           test_auto_n16_m16();
    "neumann_fallback_slot":  test_neumann_fallback_slot();
    "neumann_zero_diag":      test_neumann_zero_diag();
    "zero_layer_uplink":      test_zero_layer_uplink();
    "zero_layer_downlink":    test_zero_layer_downlink();
    "downlink_erased_report": test_downlink_erased_report();
    "erased_gain_column":     test_erased_gain_column();
    "neumann_k3":             test_neumann_k3();
    "matched_filter":         test_matched_filter();
    "use_case_2":             test_use_case_2();
    "use_case_2_k3":          test_use_case_2_k3();
    "use_case_2_matched":     test_use_case_2_matched();
    "use_case_4":             test_use_case_4();
    "downlink_slot":          test_downlink_slot();
    "downlink_modes":         test_downlink_modes();
    "downlink_singular":      test_downlink_singular();
    "downlink_saturate":      test_downlink_saturate();
    "mixed_random":           test_mixed_random();
    "abort_smoke":            test_abort_smoke();
    "abort_geometry":         test_abort_geometry();
    "neumann_k3_mu":          test_neumann_k3_mu();
    "deadline_exact":         test_deadline_exact();
    "reset_block_alone":      test_reset_block_alone();
    "throughput":             test_throughput();
    "bus_errors_decerr":      test_bus_errors_decerr();
    "uplink_modes":           test_uplink_modes();
    "write_resp_hold":        test_write_resp_hold();
    "irc_identity":           test_irc_identity();
    "irc_slot":               test_irc_slot();
    "irc_neumann":            test_irc_neumann();
    "irc_retry":              test_irc_retry();
    "irc_fail":               test_irc_fail();
    "irc_bus_error":          test_irc_bus_error();
    "irc_desc_errors":        test_irc_desc_errors();
    "irc_abort":              test_irc_abort();
    "irc_retry_gating":       test_irc_retry_gating();
    "irc_spans":              test_irc_spans();
    "irc_n16":                test_irc_n16();
    "irc_m1":                 test_irc_m1();
    "irc_auto":               test_irc_auto();
    "irc_mixed":              test_irc_mixed();
    "irc_modes":              test_irc_modes();
    "irc_inr30":              test_irc_strong(3000);
    "irc_inr40":              test_irc_strong(4000);
    "irc_inr50":              test_irc_strong(5000);
    "irc_saturate":           test_irc_saturate();
    "maxlog":                 test_maxlog();
    "lead_zero":              test_lead_zero();
    "bursts_in_flight":       test_bursts_in_flight();
    "irc_factor_remaining":   test_irc_factor_remaining();
    default:                  tb_error($sformatf("unknown test %s", name));
  endcase
endtask
