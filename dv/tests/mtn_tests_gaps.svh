// =============================================================================
// mtn_tests_gaps.svh
// Gain above one, exact expiry, block reset, throughput
// =============================================================================

// ===========================================================================
// Port stamps
// ===========================================================================

// Sampled on the rising edge, so each stamp names the cycle that the edge
// ends. A record written in cycle C sets IRQ_STATUS at the end of C, and
// irq_o is high from cycle C + 1.
longint unsigned port_cycle = 0;
longint unsigned push_stamp = 0;
longint unsigned irq_rise_stamp = 0;
longint unsigned response_stamp = 0;
logic            irq_seen = 1'b0;

always @(posedge clk) begin
  port_cycle++;
  if (ports.psel && ports.penable && ports.pready && ports.pwrite && !ports.pslverr &&
      ports.paddr == RegPushDescriptor)
    push_stamp = port_cycle;
  if (ports.wr_bvalid && ports.wr_bready) response_stamp = port_cycle;
  if (ports.irq === 1'b1 && irq_seen !== 1'b1) irq_rise_stamp = port_cycle;
  irq_seen = ports.irq;
end

// Cycle in which the first record after the last push was written
task automatic wait_record_cycle(output longint unsigned record_cycle);
  int unsigned waited = 0;

  step("waiting for the completion interrupt");
  while (irq_rise_stamp <= push_stamp) begin
    wait_cycles(1);
    if (++waited > 1_000_000) begin
      tb_error("no completion interrupt after the push");
      break;
    end
  end
  record_cycle = irq_rise_stamp - 1;
endtask

// Pops the head record and hands the scoreboard its write cycle, not the
// poll cycle, so the deadline check of a record at the boundary is exact.
task automatic pop_record_at(mtn_job job, longint unsigned push_cycle,
                             longint unsigned record_cycle);
  logic [31:0] word0, word1, word2;

  u_apb.read(RegCompletionWord0, word0);
  u_apb.read(RegCompletionWord1, word1);
  u_apb.read(RegCompletionWord2, word2);
  u_apb.write(RegCompletionPop, 32'h0);
  scoreboard.completed(word0, word1, word2, job.push_cycle + (record_cycle - push_cycle));
endtask

// ===========================================================================
// Gain above one, Neumann k = 3
// ===========================================================================

// mu_min just above 1.0 erases every layer whose gain is below it, so a
// layer left unerased in the report shows mu above 1 at the ports. The
// Cholesky and k = 2 runs of the same channel stay below mu_min and lose
// every layer.
localparam int unsigned MuMinAboveOne = 16'h8400;

typedef struct {
  int unsigned kept_layers;
  int unsigned erased_layers;
  int unsigned kept_nonzero;
  int unsigned erased_nonzero;
} mu_counts_t;

function automatic mu_counts_t count_erasures(mtn_job job);
  mu_counts_t counts = '{default: 0};

  for (int unsigned g = 0; g < job.group_count(); g++) begin
    int unsigned mask_high = report_byte(job, g, ReportMaskByte + 1);
    int unsigned mask = report_byte(job, g, ReportMaskByte) | mask_high << 8;
    int unsigned first = g * job.group_size;
    int unsigned last = first + job.group_size;

    if (last > job.subcarrier_count) last = job.subcarrier_count;
    for (int unsigned m = 0; m < job.layers; m++) begin
      int unsigned nonzero = 0;

      for (int unsigned t = 0; t < job.symbol_count; t++)
      for (int unsigned k = first; k < last; k++)
      for (int unsigned b = 0; b < 2 + 2 * job.modulation[m]; b++)
      if (mtn_mem_read_byte(job.record_addr(t, k) + job.layer_offset(m) + b) != 0) nonzero++;

      if (mask[m]) begin
        counts.erased_layers++;
        counts.erased_nonzero += nonzero;
      end else begin
        counts.kept_layers++;
        counts.kept_nonzero += nonzero != 0;
      end
    end
  end
  return counts;
endfunction

function automatic mtn_job mu_job(string name, int unsigned mode, int unsigned terms,
                                  int unsigned template_index);
  mtn_job job = mode_job(name, mode, Ant16, 8, 4, Mod16Qam, 2, 32);
  job.neumann_terms  = terms;
  job.snr_centi_db   = 4000;
  job.mu_min         = MuMinAboveOne;
  job.template_index = template_index;
  job.seed           = seed * 1000 + 1;
  prepare(job);
  return job;
endfunction

task automatic test_neumann_k3_mu();
  mtn_job       series = mu_job("neumann_k3_mu", INV_NEUMANN, 3, 0);
  mtn_job       exact = mu_job("cholesky_mu", INV_CHOLESKY, 2, 1);
  mtn_job       short_series = mu_job("neumann_k2_mu", INV_NEUMANN, 2, 2);
  mtn_job       twins                                                     [2];
  mode_counts_t modes;
  mu_counts_t   counts;
  int           flags;

  watchdog_limit = 300_000;
  setup_block();

  // Three terms keep the layers whose gain exceeds mu_min
  run_mode_job(series, modes);
  counts = count_erasures(series);
  tb_info($sformatf(
          "k = 3: %0d layers above mu_min, %0d erased", counts.kept_layers, counts.erased_layers));
  if (counts.kept_layers == 0) tb_error("k = 3 shows no layer with mu above 1");
  if (counts.kept_nonzero != counts.kept_layers)
    tb_error($sformatf(
             "%0d of %0d kept layers have only zero LLRs",
             counts.kept_layers - counts.kept_nonzero,
             counts.kept_layers
             ));
  if (counts.erased_nonzero != 0)
    tb_error($sformatf("%0d nonzero LLRs in erased layers", counts.erased_nonzero));
  flags = scoreboard.flags_of(series.tag);
  if (flags[FlagLowMu] != (counts.erased_layers != 0))
    tb_error($sformatf("record flags 0x%03x with %0d erased layers", flags, counts.erased_layers));

  // The same channel through the exact inverse and through two terms
  twins = '{exact, short_series};
  foreach (twins[i]) begin
    mtn_job job = twins[i];

    run_mode_job(job, modes);
    counts = count_erasures(job);
    if (counts.kept_layers != 0 || counts.erased_nonzero != 0)
      tb_error($sformatf(
               "%s: %0d layers above mu_min %0.4f, %0d nonzero erased LLRs",
               job.describe(),
               counts.kept_layers,
               real'(MuMinAboveOne) / 32768.0,
               counts.erased_nonzero
               ));
    flags = scoreboard.flags_of(job.tag);
    if (!flags[FlagLowMu]) tb_error($sformatf("%s: erased-layer flag clear", job.describe()));
  end
endtask

// ===========================================================================
// Exact expiry cycle
// ===========================================================================

// A running job is timed alone, then pushed again with deadlines around its
// own duration. Its record must be OK exactly when the record would be
// written no later than cycle P + d, and DEADLINE_MISS otherwise.
task automatic run_expiry_running();
  mtn_job                 timing = new_job("expiry_timing", Ant16, 4, 4, Mod16Qam, 2, 16);
  longint unsigned        record_cycle;
  longint unsigned        duration;
  longint unsigned        response_offset;
  int unsigned            misses = 0;
  int unsigned            passes = 0;
  logic            [31:0] miss_count;

  timing.deadline = 0;
  prepare(timing);
  load_template(timing);
  u_apb.write(RegIrqStatus, '1);
  push_accepted(timing);
  wait_record_cycle(record_cycle);
  duration        = record_cycle - push_stamp;
  response_offset = record_cycle - response_stamp;
  pop_record_at(timing, push_stamp, record_cycle);
  scoreboard.check_outputs();
  tb_info(
      $sformatf(
      "record written %0d cycles after the push, %0d after the last B", duration, response_offset));

  for (int offset = -2; offset <= 1; offset++) begin
    mtn_job job = new_job($sformatf("expiry%0d", offset + 2), Ant16, 4, 4, Mod16Qam, 2, 16);
    longint unsigned push_cycle;
    longint unsigned natural_cycle;
    bit expect_ok;
    logic [31:0] irq_status;
    int status;

    job.seed     = timing.seed;
    job.deadline = int'(duration) + offset;
    prepare(job);
    u_apb.read(RegDeadlineMissCount, miss_count);
    u_apb.write(RegIrqStatus, '1);
    push_accepted(job);
    push_cycle = push_stamp;
    wait_record_cycle(record_cycle);

    // Every write response precedes the expiry, so the job runs as the
    // timed one up to its last response
    natural_cycle = response_stamp + response_offset;
    if (response_stamp - push_cycle != duration - response_offset)
      tb_error($sformatf(
               "deadline %0d: last B %0d cycles after the push, timed run %0d",
               job.deadline,
               response_stamp - push_cycle,
               duration - response_offset
               ));
    expect_ok = natural_cycle <= push_cycle + job.deadline;
    if (expect_ok) job.expected_status = JOB_OK;
    else begin
      job.expected_status = JOB_DEADLINE_MISS;
      job.writes_on_error = 1'b1;
    end

    u_apb.read(RegIrqStatus, irq_status);
    pop_record_at(job, push_cycle, record_cycle);
    status = scoreboard.status_of(job.tag);
    if (expect_ok && record_cycle != natural_cycle)
      tb_error($sformatf(
               "deadline %0d: OK record in cycle P + %0d, expected P + %0d",
               job.deadline,
               record_cycle - push_cycle,
               natural_cycle - push_cycle
               ));
    if (!expect_ok && record_cycle <= push_cycle + job.deadline)
      tb_error(
          $sformatf(
          "deadline %0d: expired record in cycle P + %0d", job.deadline, record_cycle - push_cycle
          ));
    if (irq_status[IrqDeadlineMiss] != !expect_ok)
      tb_error($sformatf("deadline %0d: IRQ_STATUS 0x%08x", job.deadline, irq_status));
    u_apb.expect_read(RegDeadlineMissCount, miss_count + !expect_ok);
    tb_info($sformatf(
            "deadline P + %0d: record at P + %0d, status %0d",
            job.deadline,
            record_cycle - push_cycle,
            status
            ));
    if (status == JOB_OK) passes++;
    else misses++;
    scoreboard.check_outputs();
    scoreboard.clear_write_counts();
  end

  // The sweep holds two deadlines on each side of the record cycle
  if (passes != 2 || misses != 2)
    tb_error($sformatf("%0d OK and %0d expired records, expected 2 and 2", passes, misses));
endtask

// A queued job behind a long one expires in cycle P + d + 1 and is retired
// by P + d + 20. Deadlines one cycle apart must move the record by one
// cycle each.
localparam int unsigned QueuedRetireCycles = 20;

task automatic run_expiry_queued();
  longint        delays [$];
  logic   [31:0] status;

  for (int unsigned round = 0; round < 3; round++) begin
    mtn_job runner = long_job($sformatf("expiry_runner%0d", round), 0);
    mtn_job waiting = follower_job($sformatf("expiry_queued%0d", round), 1);
    longint unsigned push_cycle;
    longint unsigned record_cycle;
    longint unsigned expiry;

    runner.deadline         = 0;
    waiting.deadline        = 1_500 + round;
    waiting.expected_status = JOB_DEADLINE_MISS;
    load_template(runner);
    load_template(waiting);
    u_apb.write(RegIrqStatus, '1);
    push_accepted(runner);
    push_accepted(waiting);
    push_cycle = push_stamp;
    expiry     = push_cycle + waiting.deadline + 1;
    wait_record_cycle(record_cycle);

    u_apb.read(RegStatus, status);
    if (!status[StatusBusy])
      tb_error($sformatf("%s: the long job was not running at the expiry", waiting.describe()));
    if (record_cycle < expiry || record_cycle >= expiry + QueuedRetireCycles)
      tb_error($sformatf(
               "%s: record in cycle P + %0d, expiry in P + %0d",
               waiting.describe(),
               record_cycle - push_cycle,
               expiry - push_cycle
               ));
    expect_irq(IrqDeadlineMiss, 1'b1, "queued job expired");
    pop_record_at(waiting, push_cycle, record_cycle);
    if (scoreboard.last_job != waiting)
      tb_error($sformatf("first record is not that of %s", waiting.describe()));
    delays.push_back(longint'(record_cycle) - longint'(expiry));
    collect(1);
    scoreboard.check_outputs();
    scoreboard.clear_write_counts();
  end

  foreach (delays[i])
    if (delays[i] != delays[0])
      tb_error($sformatf(
               "expiry to record %0d cycles in round %0d, %0d in round 0", delays[i], i, delays[0]
               ));
  void'(measure("queued_expiry_to_record", real'(delays[0]), real'(QueuedRetireCycles - 1)));
endtask

task automatic test_deadline_exact();
  watchdog_limit = 400_000;
  u_mem.configure_fixed(200);
  setup_block();
  run_expiry_running();
  run_expiry_queued();
endtask

// ===========================================================================
// Reset of the block alone
// ===========================================================================

// The memory and the bus keep their state, which the reset rules allow only
// with no burst open. The first cycle after the release carries an APB
// access, and the memory readies are high in it, so any AXI valid would be
// taken at once.
task automatic reset_block_alone(string when);
  int unsigned bursts = u_tracker.rd0_bursts + u_tracker.rd1_bursts + u_tracker.write_bursts;

  if (u_mem.open_bursts() != 0)
    tb_error($sformatf("%s: %0d bursts open at the reset", when, u_mem.open_bursts()));
  pulse_reset(1'b0);
  scoreboard.forget_all();

  fork
    u_apb.expect_read(RegId, IdValue);
    begin
      @(negedge clk);
      #0.5;
      if (ports.rd0_arvalid !== 1'b0 || ports.rd1_arvalid !== 1'b0 ||
          ports.wr_awvalid !== 1'b0 || ports.wr_wvalid !== 1'b0)
        tb_error($sformatf("%s: AXI valid in the first cycle after reset", when));
      if (ports.rd0_arready !== 1'b1 || ports.rd1_arready !== 1'b1 ||
          ports.wr_awready !== 1'b1 || ports.wr_wready !== 1'b1)
        tb_error($sformatf("%s: memory readies not high after the reset", when));
      if (ports.rd0_rvalid !== 1'b0 || ports.rd1_rvalid !== 1'b0 || ports.wr_bvalid !== 1'b0)
        tb_error($sformatf("%s: memory response pending after the reset", when));
    end
  join

  expect_reset_values();
  if (u_tracker.rd0_bursts + u_tracker.rd1_bursts + u_tracker.write_bursts != bursts)
    tb_error($sformatf("%s: AXI handshake with no job after the reset", when));
  setup_block();
endtask

task automatic wait_quiesced_fast();
  logic [31:0] status;
  int unsigned polls = 0;

  step("polling for QUIESCED");
  do begin
    u_apb.read(RegStatus, status);
    if (++polls > 200_000) begin
      tb_error("QUIESCED never set");
      break;
    end
  end while (!status[StatusQuiesced]);
endtask

task automatic test_reset_block_alone();
  mtn_job runner;
  mtn_job waiting;
  mtn_job fresh;

  watchdog_limit = 600_000;
  u_mem.configure_fixed(200);
  setup_block();

  // Mid-traffic, reset as soon as QUIESCED shows
  runner  = long_job("quiesce_runner", 0);
  waiting = follower_job("lost_in_reset", 1);
  load_template(runner);
  load_template(waiting);
  push_accepted(runner);
  push_accepted(waiting);
  step("waiting for the first LLR beat");
  while (u_tracker.write_beats == 0) wait_cycles(1);
  wait_cycles(rng_range(0, 200));
  u_apb.write(RegCtrl, 32'h1 << CtrlQuiesce);
  wait_quiesced_fast();
  wait_cycles(rng_range(0, 3));
  reset_block_alone("after QUIESCED in mid-traffic");
  fresh = follower_job("after_traffic_reset", 2);
  run_single(fresh);

  // An abort with every port busy, reset as soon as it has ended
  runner  = long_job("abort_then_reset", 0);
  waiting = follower_job("lost_after_abort", 1);
  expect_aborted(runner);
  load_template(runner);
  load_template(waiting);
  push_accepted(runner);
  push_accepted(waiting);
  wait_all_ports_busy();
  u_apb.write(RegCtrl, 32'h1 << CtrlQuiesce);
  abort_tag(runner.tag);
  wait_quiesced_fast();
  wait_cycles(rng_range(0, 3));
  reset_block_alone("at the end of an abort");
  fresh = new_job("after_abort_reset", Ant64, 6, 5, Mod64Qam, 2, 27);
  prepare(fresh);
  run_single(fresh);

  // A flush while quiesced retires the queue with no bus traffic, and the
  // reset lands among the retirements
  runner  = long_job("flush_runner", 0);
  waiting = follower_job("retired_in_reset", 1);
  fresh   = follower_job("retired_in_reset2", 1);
  load_template(runner);
  load_template(waiting);
  push_accepted(runner);
  push_accepted(waiting);
  push_accepted(fresh);
  step("waiting for the first sample beat");
  while (u_tracker.rd0_beats == 0) wait_cycles(1);
  u_apb.write(RegCtrl, 32'h1 << CtrlQuiesce);
  wait_quiesced_fast();
  collect(1);
  scoreboard.check_outputs();
  scoreboard.clear_write_counts();
  u_apb.write(RegCtrl, (32'h1 << CtrlFlush) | (32'h1 << CtrlQuiesce));
  wait_cycles(rng_range(0, 12));
  reset_block_alone("during a flush");
  fresh = new_job("after_flush_reset", Ant32, 3, 7, Mod256Qam, 2, 19);
  prepare(fresh);
  run_single(fresh);

  // An ignored abort while quiesced, reset right after its abort cycle
  u_apb.write(RegCtrl, 32'h1 << CtrlQuiesce);
  wait_quiesced_fast();
  u_apb.write(RegAbort, 16'h7777);
  reset_block_alone("just after an ignored ABORT");
  fresh = new_job("after_ignored_abort_reset", Ant16, 2, 6, ModQpsk, 1, 12);
  prepare(fresh);
  run_single(fresh);
endtask

// ===========================================================================
// Throughput over the group size
// ===========================================================================

// One full slot at N = 64 with 256-QAM, selected by +INVERSE, +GROUP and
// +LAYERS, or a part of it with +SUBCARRIERS. The group interval is taken
// at rd0 from the last sample beat of each group's first RE, over the
// middle three quarters of the slot.
localparam int unsigned SlotSymbols = 14;
localparam int unsigned SlotSubcarriers = 3276;
localparam int unsigned RequirementGroupSize = 6;

// Sustained group interval from the unit intervals. The application takes
// T S max(N/16, ceil(R/64)) cycles per group. The matrix stream starts a
// group every 16M cycles at the estimate walker, and every group of every
// mode passes the former's product stage, free again about 150 cycles after
// it starts. The Cholesky array (230) and triangular stage (206) are given
// at M = 16 only, so they bound a Cholesky group at M = 8 from above.
//
// A bank is held from its claim to the end of its group's drain, and the
// sample fetch starts only at the commit. Three banks therefore allow one
// group per third of claim-to-commit + L + application + drain. At M <= 8
// the claim-to-commit time is the M = 16 figure less one product-stage pass
// of 64 H rows, an estimate rather than a measurement.
localparam int unsigned ProductStageCycles = 150;
localparam int unsigned CholeskyIntervalM16 = 230;
localparam int unsigned ClaimToCommitWide = 143 + 18;
localparam int unsigned ClaimToCommitNarrow = 143 - 64 + 18;
localparam int unsigned MemoryLatency = 200;
localparam int unsigned ApplicationDrain = 14 + 13 + 1;
localparam int unsigned FilterBanks = 3;

// Covariance of one span at N = 64: F(64) of the Covariance Factor
// Arithmetic and a fetch of 160 beats behind the memory latency, one after
// the other, because the next fetch waits for the R buffer
localparam int unsigned IrcSpanCycles = 1745 + MemoryLatency + 160;
localparam int unsigned IrcSlotSpan = 8;

function automatic void derived_interval(int unsigned mode, int unsigned layers,
                                         int unsigned group_size, int unsigned record_bytes,
                                         output int unsigned lower, output int unsigned upper);
  int unsigned beats = (record_bytes + 63) / 64;
  int unsigned re_cycles = beats > 64 / 16 ? beats : 64 / 16;
  int unsigned apply_cycles = SlotSymbols * group_size * re_cycles;
  int unsigned walker = 16 * layers;
  int unsigned claim_to_commit = layers > 8 ? ClaimToCommitWide : ClaimToCommitNarrow;
  int unsigned bank_cycles = claim_to_commit + MemoryLatency + apply_cycles + ApplicationDrain;
  int unsigned turnover = (bank_cycles + FilterBanks - 1) / FilterBanks;

  lower = apply_cycles > walker ? apply_cycles : walker;
  lower = turnover > lower ? turnover : lower;
  upper = lower > ProductStageCycles ? lower : ProductStageCycles;
  if ((mode == INV_CHOLESKY || mode == INV_AUTO) && CholeskyIntervalM16 > upper)
    upper = CholeskyIntervalM16;
endfunction

task automatic test_throughput();
  string        inverse = "cholesky";
  int unsigned  group_size = RequirementGroupSize;
  int unsigned  layers = 16;
  int unsigned  subcarriers = SlotSubcarriers;
  int unsigned  mode;
  int unsigned  terms = 2;
  int unsigned  span_length = 0;
  mtn_job       job;
  mode_counts_t counts;
  int unsigned  lower;
  int unsigned  upper;
  int unsigned  first_group;
  int unsigned  last_group;
  longint       widest = 0;
  real          mean;

  void'($value$plusargs("INVERSE=%s", inverse));
  void'($value$plusargs("GROUP=%d", group_size));
  void'($value$plusargs("LAYERS=%d", layers));
  void'($value$plusargs("SUBCARRIERS=%d", subcarriers));
  void'($value$plusargs("SPAN=%d", span_length));
  case (inverse)
    "cholesky": mode = INV_CHOLESKY;
    "neumann2": mode = INV_NEUMANN;
    "neumann3": begin
      mode  = INV_NEUMANN;
      terms = 3;
    end
    "matched":  mode = INV_MATCHED;
    "auto":     mode = INV_AUTO;
    default: begin
      tb_error($sformatf("unknown inverse %s", inverse));
      return;
    end
  endcase

  job = mode_job(
      $sformatf(
          "throughput_%s_s%0d_m%0d", inverse, group_size, layers
      ),
      mode,
      Ant64,
      layers,
      group_size,
      Mod256Qam,
      SlotSymbols,
      subcarriers
  );
  job.neumann_terms = terms;
  job.snr_centi_db = 3000;

  // An IRC slot with two interferers and spans of SPAN groups
  if (span_length != 0) begin
    job.name          = $sformatf("%s_span%0d", job.name, span_length);
    job.irc_enable    = 1'b1;
    job.span_length   = span_length;
    job.cov_load_step = IrcCovLoadStep;
    job.interferers   = IrcInterferers;
    job.inr_centi_db  = IrcInrCentiDb;
  end

  // Auto mode with the widest tau and level, so that groups with phi
  // below 1 take the series
  if (mode == INV_AUTO) begin
    job.neumann_tau   = TauMax;
    job.neumann_level = PhiMax;
  end

  watchdog_limit = 1_500_000;
  u_mem.configure_fixed(200);
  prepare(job);
  setup_block();
  run_mode_job(job, counts, 1'b1);

  // The slot bound holds for IRC from spans of IrcSlotSpan groups, whose
  // application time covers the fetch and factorization of a covariance
  if (group_size == RequirementGroupSize && subcarriers == SlotSubcarriers &&
      (span_length == 0 || span_length >= IrcSlotSpan))
    u_tracker.report_job_cycles(UseCaseJobCycles);
  else $display("MEASURE job_cycles %0d none REPORTED", u_tracker.job_end - u_tracker.job_start);

  // Group interval in the middle of the slot
  first_group = job.group_count() / 8;
  last_group  = job.group_count() - job.group_count() / 8;
  for (int unsigned g = first_group; g <= last_group; g++) begin
    if (!u_tracker.sample_cycle.exists(g * group_size)) begin
      tb_error($sformatf("no sample beat seen for group %0d", g));
      return;
    end
    if (g > first_group) begin
      longint gap = longint'(u_tracker.sample_cycle[g*group_size]) -
          longint'(u_tracker.sample_cycle[(g-1)*group_size]);
      if (gap > widest) widest = gap;
    end
  end
  mean = real'(u_tracker.sample_cycle[last_group*group_size] -
               u_tracker.sample_cycle[first_group*group_size]) / real'(last_group - first_group);
  derived_interval(mode, layers, group_size, 8 * layers, lower, upper);
  if (span_length != 0) begin
    int unsigned per_span = (IrcSpanCycles + span_length - 1) / span_length;
    if (per_span > upper) upper = per_span;
  end
  tb_info($sformatf(
          "group interval mean %0.1f, widest %0d, derived %0d to %0d", mean, widest, lower, upper));
  if (mean < 0.99 * real'(lower))
    tb_error($sformatf("group interval %0.1f below the derived %0d", mean, lower));
  void'(measure("group_interval_mean", mean, 1.02 * real'(upper)));
endtask
