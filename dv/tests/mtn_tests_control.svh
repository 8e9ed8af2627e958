// =============================================================================
// mtn_tests_control.svh
// Abort, flush, drain, deadline, bus error and reset tests
// =============================================================================

// ===========================================================================
// Shared pieces
// ===========================================================================

function automatic mtn_job long_job(string name, int unsigned template_index);
  mtn_job job = new_job(name, Ant64, 8, 6, Mod64Qam, 4, 240);
  job.template_index = template_index;
  job.deadline       = 2_000_000;
  prepare(job);
  return job;
endfunction

function automatic mtn_job follower_job(string name, int unsigned template_index);
  mtn_job job = new_job(name, Ant32, 5, 4, Mod16Qam, 2, 22);
  job.modulation[1]  = ModQpsk;
  job.modulation[3]  = Mod256Qam;
  job.template_index = template_index;
  job.deadline       = 2_000_000;
  prepare(job);
  return job;
endfunction

// Marks a job that an abort ends, so its partial outputs are accepted
function automatic void expect_aborted(mtn_job job);
  job.expected_status = JOB_ABORTED;
  job.writes_on_error = 1'b1;
endfunction

// Uplink job of random geometry over a few whole groups and one short one
function automatic mtn_job random_job(string name, int unsigned min_groups, int unsigned max_groups,
                                      int unsigned max_symbols);
  mtn_job job = new_job(
      name,
      rng_range(
          Ant16, Ant64
      ),
      rng_range(
          1, MaxLayers
      ),
      rng_range(
          MinGroupSize, MaxGroupSize
      ),
      ModQpsk,
      rng_range(
          1, max_symbols
      ),
      0
  );
  foreach (job.modulation[m]) job.modulation[m] = rng_range(ModQpsk, Mod256Qam);
  job.subcarrier_count = job.group_size * rng_range(min_groups, max_groups) +
      rng_range(1, job.group_size);
  return job;
endfunction

// Write beats of a job whose rows start on a beat
function automatic int unsigned output_beats(mtn_job job);
  int unsigned row_beats = (job.subcarrier_count * job.record_bytes() + AxiBeatBytes - 1) /
      AxiBeatBytes;
  return job.symbol_count * row_beats + (job.report_base != 0 ? job.group_count() : 0);
endfunction

// Last byte of the last record, and of the last report if there are any
function automatic bit outputs_all_written(mtn_job job);
  int unsigned last_record = job.record_addr(
      job.symbol_count - 1, job.subcarrier_count - 1
  ) + job.record_bytes() - 1;
  if (mtn_mem_write_count(last_record) == 0) return 1'b0;
  if (job.report_base != 0 && mtn_mem_write_count(
          job.report_base + 64 * job.group_count() - 1
      ) == 0)
    return 1'b0;
  return 1'b1;
endfunction

// ===========================================================================
// Abort with bursts open on every port
// ===========================================================================

// The aborted job and the queued one differ in N and M, so a filter bank or
// pipeline left over from the first would show in the second's LLRs. With
// the fixed memory the time from the abort to the next descriptor read, and
// to the record of a job aborted alone, is held to the bound L + B + 16.
localparam int unsigned AbortBoundCycles = 16;

task automatic test_abort_outstanding();
  mtn_job                 victim;
  mtn_job                 next;
  mtn_job                 alone;
  bit                     fixed = seed <= 1;
  longint unsigned        abort_cycle;
  int unsigned            owed;
  logic            [31:0] count;

  watchdog_limit = 400_000;
  if (!fixed) u_mem.configure_random(seed, 20, rng_range(100, 400), rng_range(50, 95));
  setup_block();
  victim = long_job("abort_victim", 0);
  next   = follower_job("after_abort", 1);
  load_template(victim);
  load_template(next);
  expect_aborted(victim);

  // With no job running an abort is ignored
  u_apb.write(RegIrqStatus, '1);
  abort_tag(victim.tag);
  expect_irq(IrqAbortIgnored, 1'b1, "abort with no job running");

  push_accepted(victim);
  push_accepted(next);
  wait_all_ports_busy();
  tb_info($sformatf(
          "abort with %0d sample, %0d estimate and %0d write bursts open",
          u_tracker.rd0_outstanding(),
          u_tracker.rd1_outstanding(),
          u_tracker.write_outstanding
          ));

  // Bits 31:16 are ignored, and a second abort of a job already ending is
  // neither ignored nor counted
  u_apb.write(RegIrqStatus, '1);
  abort_tag(32'hA5C3_0000 | victim.tag);
  u_apb.write(RegAbort, victim.tag);

  collect(2);
  expect_irq(IrqAbortIgnored, 1'b0, "abort of the running job");
  expect_ports_idle("after the job behind the abort");
  owed = u_tracker.abort_beats_owed;
  if (fixed)
    void'(measure(
        "abort_to_next_descriptor",
        real'(u_tracker.abort_to_fetch),
        real'(u_mem.latency_max + owed + AbortBoundCycles)
    ));
  u_apb.expect_read(RegErrorCount, 32'd1);
  u_apb.expect_read(RegJobCount, 32'd2);
  u_apb.read_refused(RegAbort);

  // A job aborted with none queued has its record within the same bound
  alone = long_job("abort_alone", 0);
  expect_aborted(alone);
  load_template(alone);
  push_accepted(alone);
  wait_all_ports_busy();
  abort_tag(alone.tag);
  abort_cycle = u_tracker.abort_cycle;
  do u_apb.read(RegCompletionCount, count); while (count == 0);
  owed = u_tracker.abort_beats_owed;
  if (fixed)
    void'(measure(
        "abort_to_record",
        real'(cycle_count - abort_cycle),
        real'(u_mem.latency_max + owed + AbortBoundCycles)
    ));
  expect_ports_idle("at the record of the aborted job");
  collect(1);
endtask

// ===========================================================================
// Aborts at random points of a job
// ===========================================================================

typedef enum {
  AbortAtDescriptor,
  AbortAtEstimates,
  AbortMidStream,
  AbortAtResponses,
  AbortPoints
} abort_point_e;

// Waits for the chosen point of the victim's run. The last point is reached
// when every output byte has reached memory, so the abort meets the last
// write responses and may also meet the completion.
task automatic wait_abort_point(mtn_job victim, abort_point_e point, int unsigned fetches,
                                int unsigned estimate_beats, int unsigned write_beats);
  int unsigned waited = 0;
  int unsigned estimate_goal = estimate_beats + 1 + rng_range(1, 2 * victim.antennas());
  int unsigned write_goal = write_beats + rng_range(1, (output_beats(victim) + 1) / 2);

  step($sformatf("waiting for abort point %s", point.name()));
  forever begin
    case (point)
      AbortAtDescriptor: if (u_tracker.descriptor_fetches > fetches) break;
      AbortAtEstimates:  if (u_tracker.rd1_beats >= estimate_goal) break;
      AbortMidStream:    if (u_tracker.write_beats >= write_goal) break;
      default:           if (outputs_all_written(victim)) break;
    endcase
    wait_cycles(1);
    if (++waited > 400_000) begin
      tb_error($sformatf("abort point %s never reached", point.name()));
      break;
    end
  end
endtask

task automatic test_abort_random();
  int unsigned rounds = 6;

  watchdog_limit = 2_000_000;
  u_mem.configure_random(seed, 20, rng_range(100, 400), rng_range(50, 95));
  setup_block();

  for (int unsigned round = 0; round < rounds; round++) begin
    abort_point_e point;
    mtn_job victim = random_job($sformatf("abort_victim%0d", round), 3, 8, 3);
    mtn_job next = random_job($sformatf("after_abort%0d", round), 0, 3, 2);
    int unsigned fetches;
    int unsigned estimate_beats;
    int unsigned write_beats;
    int victim_status;
    logic [31:0] irq_status;

    point = abort_point_e'(round < AbortPoints ? round : rng_range(0, AbortPoints - 1));
    victim.template_index = 0;
    next.template_index = 1;
    victim.deadline = 2_000_000;
    next.deadline = 2_000_000;
    prepare(victim, rng_range(0, 63), rng_range(0, 1));
    prepare(next, rng_range(0, 63), rng_range(0, 1));
    load_template(victim);
    load_template(next);

    victim.writes_on_error = point != AbortAtDescriptor;
    if (point == AbortAtResponses) begin
      victim.allow_status(JOB_ABORTED);
      victim.allow_status(JOB_OK);
    end else begin
      victim.expected_status = JOB_ABORTED;
    end

    u_apb.write(RegIrqStatus, '1);
    fetches        = u_tracker.descriptor_fetches;
    estimate_beats = u_tracker.rd1_beats;
    write_beats    = u_tracker.write_beats;
    push_accepted(victim);
    push_accepted(next);
    wait_abort_point(victim, point, fetches, estimate_beats, write_beats);
    abort_tag(victim.tag);

    collect(2);
    scoreboard.check_outputs();
    victim_status = scoreboard.status_of(victim.tag);
    u_apb.read(RegIrqStatus, irq_status);
    if (irq_status[IrqAbortIgnored] != (victim_status == JOB_OK))
      tb_error($sformatf(
               "%s: status %0d with ABORT_IGNORED %0d",
               victim.describe(),
               victim_status,
               irq_status[IrqAbortIgnored]
               ));
    expect_ports_idle($sformatf("round %0d", round));
    scoreboard.clear_write_counts();
  end
endtask

// ===========================================================================
// An abort that meets the completion of its job
// ===========================================================================

// The same job runs once to time its completion, then again with an abort
// fired at cycles around that completion. Either the abort wins and the job
// ends ABORTED, or the completion wins and the abort is ignored, and the
// job queued behind is never touched.
task automatic test_abort_late();
  mtn_job          timing = new_job("abort_timing", Ant16, 4, 4, Mod16Qam, 2, 16);
  longint unsigned duration;
  int unsigned     aborted = 0;
  int unsigned     ignored = 0;
  mtn_job          queued_job;
  mtn_job          other;

  watchdog_limit = 600_000;
  u_mem.configure_fixed(200);
  setup_block();

  // Completion time of the job alone
  prepare(timing);
  run_single(timing);
  duration = u_tracker.job_end - timing.push_cycle;
  tb_info($sformatf("job completes %0d cycles after its push", duration));

  for (int offset = -8; offset <= 8; offset++) begin
    mtn_job victim = new_job($sformatf("late_abort%0d", offset + 8), Ant16, 4, 4, Mod16Qam, 2, 16);
    mtn_job next = follower_job($sformatf("behind_late_abort%0d", offset + 8), 1);
    longint unsigned fire;
    logic [31:0] irq_status;
    int status;

    prepare(victim);
    victim.allow_status(JOB_ABORTED);
    victim.allow_status(JOB_OK);
    victim.writes_on_error = 1'b1;
    load_template(victim);
    load_template(next);
    u_apb.write(RegIrqStatus, '1);
    push_accepted(victim);
    push_accepted(next);

    // The write reaches the block two cycles after the call
    fire = victim.push_cycle + duration + longint'(offset) - 2;
    if (cycle_count >= fire) tb_error($sformatf("abort at offset %0d fired late", offset));
    wait_cycle(fire);
    abort_tag(victim.tag);

    collect(2);
    scoreboard.check_outputs();
    status = scoreboard.status_of(victim.tag);
    u_apb.read(RegIrqStatus, irq_status);
    if (status == JOB_OK) ignored++;
    else aborted++;
    if (irq_status[IrqAbortIgnored] != (status == JOB_OK))
      tb_error($sformatf(
               "abort at offset %0d: status %0d with ABORT_IGNORED %0d",
               offset,
               status,
               irq_status[IrqAbortIgnored]
               ));
    scoreboard.clear_write_counts();
  end
  tb_info($sformatf("%0d aborts took effect, %0d met the completion", aborted, ignored));
  if (aborted == 0 || ignored == 0) tb_error("the abort sweep did not straddle the completion");

  // An abort naming a queued job ends nothing
  queued_job = long_job("runner", 0);
  other      = follower_job("queued_not_aborted", 1);
  load_template(queued_job);
  load_template(other);
  u_apb.write(RegIrqStatus, '1);
  push_accepted(queued_job);
  push_accepted(other);
  wait_status(StatusBusy, 1'b1);
  abort_tag(other.tag);
  expect_irq(IrqAbortIgnored, 1'b1, "abort of a queued job");
  collect(2);
endtask

// ===========================================================================
// Flush with the queue and the completion FIFO full
// ===========================================================================

// Queued jobs are retired one per cycle within this many cycles of the flush
localparam int unsigned FlushRetireCycles = 20;

task automatic test_flush_full();
  mtn_job                 runner = long_job("flush_runner", 0);
  mtn_job                 jobs                                      [$];
  mtn_job                 refused;
  mtn_job                 fresh;
  logic            [31:0] status;
  logic            [31:0] count;
  longint unsigned        flush_cycle;
  int unsigned            unread = CompletionDepth - QueueDepth - 1;

  watchdog_limit = 1_000_000;
  setup_block();

  // Records left unread hold their reservations
  for (int i = 0; i < unread; i++) jobs.push_back(small_job($sformatf("unread%0d", i)));
  foreach (jobs[i]) jobs[i].template_index = 1;
  load_template(jobs[0]);
  foreach (jobs[i]) push_accepted(jobs[i]);
  wait_records(unread);

  // A running job and a full queue take the rest
  load_template(runner);
  runner.writes_on_error = 1'b1;
  runner.expected_status = JOB_FLUSHED;
  push_accepted(runner);
  wait_status(StatusBusy, 1'b1);
  jobs.delete();
  for (int i = 0; i < QueueDepth; i++) jobs.push_back(small_job($sformatf("flushed%0d", i)));
  foreach (jobs[i]) begin
    jobs[i].template_index  = 1;
    jobs[i].expected_status = JOB_FLUSHED;
    push_accepted(jobs[i]);
  end
  refused                = small_job("refused_full");
  refused.template_index = 1;
  push_refused(refused);
  u_apb.read(RegStatus, status);
  if (status[StatusQueuedLo+:5] != QueueDepth || status[StatusReservLo+:6] != CompletionDepth)
    tb_error($sformatf("STATUS 0x%08x with the queue and the completion FIFO full", status));

  // Flush with every port busy
  wait_all_ports_busy();
  flush_queue();
  flush_cycle = u_tracker.abort_cycle;
  wait_cycle(flush_cycle + FlushRetireCycles - 2);
  u_apb.read(RegCompletionCount, count);
  if (count < unread + QueueDepth)
    tb_error($sformatf(
             "%0d records %0d cycles after the flush, expected %0d",
             count,
             FlushRetireCycles,
             unread + QueueDepth
             ));
  wait_records(CompletionDepth);
  u_apb.read(RegStatus, status);
  if (status[StatusBusy] || status[StatusQueuedLo+:5] != 0)
    tb_error($sformatf("STATUS 0x%08x after the flush", status));
  collect(CompletionDepth);
  expect_ports_idle("after the flush");
  u_apb.expect_read(RegErrorCount, QueueDepth + 1);

  // A job pushed right after a flush is not flushed and runs once the
  // flushed job has ended
  runner                 = long_job("flush_runner2", 0);
  runner.writes_on_error = 1'b1;
  runner.expected_status = JOB_FLUSHED;
  fresh                  = follower_job("pushed_after_flush", 2);
  load_template(runner);
  load_template(fresh);
  push_accepted(runner);
  wait_all_ports_busy();
  flush_queue();
  push_accepted(fresh);
  collect(2);
  scoreboard.check_outputs();
endtask

// ===========================================================================
// Drain while pushes are attempted
// ===========================================================================

task automatic test_drain_pushes();
  mtn_job        runner = long_job("drain_runner", 0);
  mtn_job        jobs                                 [$];
  mtn_job        late;
  logic   [31:0] status;

  watchdog_limit = 600_000;
  setup_block();
  load_template(runner);
  push_accepted(runner);
  for (int i = 0; i < 3; i++) jobs.push_back(follower_job($sformatf("drained%0d", i), 1));
  load_template(jobs[0]);
  foreach (jobs[i]) push_accepted(jobs[i]);

  u_apb.write(RegIrqStatus, '1);
  u_apb.write(RegCtrl, 32'h1 << CtrlDrain);
  for (int i = 0; i < 3; i++) begin
    late                = follower_job($sformatf("pushed_while_draining%0d", i), 1);
    late.template_index = 1;
    push_refused(late);
    wait_cycles(rng_range(1, 200));
  end
  expect_irq(IrqPushRefused, 1'b1, "push while draining");
  wait_status(StatusDrained, 1'b1);
  expect_irq(IrqDrained, 1'b1, "drain");
  u_apb.read(RegStatus, status);
  if (status[StatusBusy] || status[StatusQueuedLo+:5] != 0)
    tb_error($sformatf("STATUS 0x%08x when DRAINED", status));
  collect(4);

  u_apb.write(RegCtrl, 32'h0);
  late = follower_job("after_drain", 2);
  run_single(late);

  // A flush keeps the DRAIN bit of its own write
  runner                 = long_job("flushed_while_draining", 0);
  runner.expected_status = JOB_FLUSHED;
  runner.writes_on_error = 1'b1;
  load_template(runner);
  push_accepted(runner);
  wait_all_ports_busy();
  u_apb.write(RegCtrl, (32'h1 << CtrlFlush) | (32'h1 << CtrlDrain));
  u_tracker.watch_abort(u_tracker.cycle + RegisterWriteDelay);
  u_apb.expect_read(RegCtrl, 32'h1 << CtrlDrain);
  late                = follower_job("pushed_after_flush_drain", 1);
  late.template_index = 1;
  push_refused(late);
  wait_status(StatusDrained, 1'b1);
  collect(1);
  u_apb.write(RegCtrl, 32'h0);
endtask

// ===========================================================================
// An error response in the abort sequence
// ===========================================================================

// The abort is written as the AR of a faulty sample burst is taken, so the
// error response arrives in the abort sequence. It sets READ_ERROR but the
// job keeps the status of the abort.
task automatic test_abort_meets_error();
  mtn_job      victim = long_job("abort_before_error", 0);
  mtn_job      next = follower_job("after_abort_error", 1);
  int unsigned fault_addr = victim.sample_addr(2, 0);
  int unsigned waited = 0;

  watchdog_limit = 400_000;
  u_mem.configure_fixed(200);
  setup_block();
  expect_aborted(victim);
  load_template(victim);
  load_template(next);
  u_mem.inject_read_error(fault_addr, fault_addr + AxiBeatBytes - 1);
  u_apb.write(RegIrqStatus, '1);
  push_accepted(victim);
  push_accepted(next);

  step("waiting for the faulty sample burst");
  while (!(u_tracker.rd0_last_addr <= fault_addr &&
           fault_addr < u_tracker.rd0_last_addr + u_tracker.rd0_last_span)) begin
    wait_cycles(1);
    if (++waited > 200_000) begin
      tb_error("the faulty sample burst was never requested");
      break;
    end
  end
  abort_tag(victim.tag);

  collect(2);
  u_mem.inject_read_error(1, 0);
  expect_irq(IrqReadError, 1'b1, "error response in the abort sequence");
  scoreboard.check_outputs();
  expect_ports_idle("after the abort");
endtask

// ===========================================================================
// Deadlines
// ===========================================================================

// A retired job's record is written by 20 cycles after its expiry. The poll
// is started so that its access phase falls just after that cycle.
localparam int unsigned QueuedExpiryCycles = 19;

// Two queued jobs expire while a long job runs, the later-pushed one first
// and both behind a job without deadline. Queued jobs are retired in either
// mode, since deadline_flag_only lets only a running job run on.
task automatic run_deadline_queued(bit flag_only);
  string         mode = flag_only ? "_flag" : "";
  mtn_job        runner = long_job({"runner", mode}, 0);
  mtn_job        patient = follower_job({"patient", mode}, 1);
  mtn_job        hasty = follower_job({"hasty", mode}, 2);
  mtn_job        last = follower_job({"last", mode}, 3);
  logic   [31:0] count;
  logic   [31:0] misses;

  runner.deadline          = 0;
  patient.deadline         = 0;
  hasty.deadline           = 2_000;
  last.deadline            = 1_200;
  hasty.expected_status    = JOB_DEADLINE_MISS;
  last.expected_status     = JOB_DEADLINE_MISS;
  hasty.deadline_flag_only = flag_only;
  last.deadline_flag_only  = flag_only;
  load_template(runner);
  load_template(patient);
  load_template(hasty);
  load_template(last);
  u_apb.write(RegIrqStatus, '1);
  u_apb.read(RegDeadlineMissCount, misses);

  push_accepted(runner);
  push_accepted(patient);
  push_accepted(hasty);
  push_accepted(last);

  // Each record is written within 20 cycles of the expiry
  wait_cycle(last.push_cycle + last.deadline + QueuedExpiryCycles);
  u_apb.read(RegCompletionCount, count);
  if (count < 1) tb_error("queued job not retired within 20 cycles of its expiry");
  wait_cycle(hasty.push_cycle + hasty.deadline + QueuedExpiryCycles);
  u_apb.read(RegCompletionCount, count);
  if (count < 2) tb_error("second queued job not retired within 20 cycles of its expiry");
  u_apb.expect_read(RegStatus, 32'h1 << StatusBusy, 32'h1 << StatusBusy);

  pop_record();
  if (scoreboard.last_job != last)
    tb_error($sformatf("first record is not that of %s, the earliest expiry", last.describe()));
  pop_record();
  expect_irq(IrqDeadlineMiss, 1'b1, "queued jobs expired");
  collect(2);
  u_apb.expect_read(RegDeadlineMissCount, misses + 2);
  scoreboard.check_outputs();
  scoreboard.clear_write_counts();
endtask

// The running job expires. It ends with DEADLINE_MISS through the abort
// sequence, or in the flag-only mode runs on and writes every output.
task automatic run_deadline_running(bit flag_only);
  string         mode = flag_only ? "_flag" : "";
  mtn_job        runner = long_job({"expiring", mode}, 0);
  mtn_job        next = follower_job({"behind", mode}, 1);
  logic   [31:0] misses;

  runner.deadline_flag_only = flag_only;
  runner.deadline           = 2_000 + rng_range(0, 1_000);
  runner.expected_status    = JOB_DEADLINE_MISS;
  runner.writes_on_error    = !flag_only;
  next.deadline             = 0;
  load_template(runner);
  load_template(next);
  u_apb.write(RegIrqStatus, '1);
  u_apb.read(RegDeadlineMissCount, misses);
  push_accepted(runner);
  push_accepted(next);
  if (!flag_only) begin
    wait_cycle(runner.push_cycle + runner.deadline + 1);
    u_tracker.watch_abort();
  end

  collect(2);
  if (scoreboard.flags_of(
          runner.tag
      ) >= 0 && ((scoreboard.flags_of(
          runner.tag
      ) >> FlagDeadlineLate) & 1) != flag_only)
    tb_error($sformatf("%s: deadline flag %0d", runner.describe(), !flag_only));
  expect_irq(IrqDeadlineMiss, 1'b1, "running job expired");
  u_apb.expect_read(RegDeadlineMissCount, misses + 1);
  scoreboard.check_outputs();
  expect_ports_idle("after the deadline");
  scoreboard.clear_write_counts();
endtask

task automatic test_deadline_queued();
  watchdog_limit = 600_000;
  if (seed > 1) u_mem.configure_random(seed, 20, rng_range(100, 400), rng_range(50, 95));
  setup_block();
  run_deadline_queued(1'b0);
  run_deadline_queued(1'b1);
endtask

task automatic test_deadline_running();
  watchdog_limit = 600_000;
  if (seed > 1) u_mem.configure_random(seed, 20, rng_range(100, 400), rng_range(50, 95));
  setup_block();
  run_deadline_running(1'b0);
  run_deadline_running(1'b1);
endtask

// ===========================================================================
// Bus errors with other bursts open
// ===========================================================================

typedef enum {
  FaultSample,
  FaultEstimate,
  FaultWrite,
  FaultKinds
} fault_kind_e;

task automatic run_fault(fault_kind_e kind);
  mtn_job             victim = long_job($sformatf("fault_%s", kind.name()), 0);
  mtn_job             next = follower_job($sformatf("after_%s", kind.name()), 1);
  int unsigned        fault_addr;
  int unsigned        irq_bit;
  int unsigned        open_others;
  logic        [31:0] irq_status;
  int unsigned        waited = 0;

  case (kind)
    FaultSample: begin
      fault_addr = victim.sample_addr(rng_range(1, victim.symbol_count - 1),
                                      rng_range(0, victim.subcarrier_count - 1));
      irq_bit = IrqReadError;
      u_mem.inject_read_error(fault_addr, fault_addr + AxiBeatBytes - 1);
    end
    FaultEstimate: begin
      fault_addr = victim.estimate_base +
          victim.group_stride * rng_range(4, victim.group_count() - 4);
      irq_bit = IrqReadError;
      u_mem.inject_read_error(fault_addr, fault_addr + AxiBeatBytes - 1);
    end
    default: begin
      fault_addr = victim.record_addr(rng_range(1, victim.symbol_count - 1),
                                      rng_range(0, victim.subcarrier_count - 1));
      irq_bit = IrqWriteError;
      u_mem.inject_write_error(fault_addr, fault_addr);
    end
  endcase
  victim.expected_status = JOB_BUS_ERROR;
  victim.writes_on_error = 1'b1;
  load_template(victim);
  load_template(next);
  u_apb.write(RegIrqStatus, '1);
  push_accepted(victim);
  push_accepted(next);

  // The error must meet other bursts in flight
  step($sformatf("waiting for the %s error", kind.name()));
  do begin
    u_apb.read(RegIrqStatus, irq_status);
    waited++;
  end while (!irq_status[irq_bit] && waited < 100_000);
  open_others = u_tracker.rd0_outstanding() + u_tracker.rd1_outstanding()
              + u_tracker.write_outstanding;
  tb_info($sformatf("%s error seen with %0d bursts open", kind.name(), open_others));
  if (open_others == 0) tb_error($sformatf("%s error met no other open burst", kind.name()));

  collect(2);
  u_mem.inject_read_error(1, 0);
  u_mem.inject_write_error(1, 0);
  scoreboard.check_outputs();
  expect_ports_idle($sformatf("after the %s error", kind.name()));
  scoreboard.clear_write_counts();
endtask

task automatic test_bus_errors_outstanding();
  watchdog_limit = 800_000;
  u_mem.configure_random(seed, 20, rng_range(100, 400), rng_range(50, 95));
  setup_block();
  for (int kind = 0; kind < FaultKinds; kind++) run_fault(fault_kind_e'(kind));
  u_apb.expect_read(RegErrorCount, FaultKinds);
endtask

// ===========================================================================
// Reset during an abort and during a flush
// ===========================================================================

// The memory holds its readies high through reset, so a valid raised in
// the first cycle after the release would be taken at once.
task automatic reset_and_first_cycle(string when);
  int unsigned bursts = u_tracker.rd0_bursts + u_tracker.rd1_bursts + u_tracker.write_bursts;

  u_mem.hold_ready(1'b1);
  pulse_reset(1'b1);
  scoreboard.forget_all();
  u_apb.expect_read(RegId, IdValue);
  if (u_tracker.rd0_bursts + u_tracker.rd1_bursts + u_tracker.write_bursts != bursts)
    tb_error($sformatf("AXI handshake with no job after the reset %s", when));
  u_mem.hold_ready(1'b0);
  expect_reset_values();
  setup_block();
endtask

task automatic test_reset_abort_flush();
  mtn_job victim = long_job("reset_in_abort", 0);
  mtn_job queued_job = follower_job("lost_in_reset", 1);
  mtn_job fresh;

  watchdog_limit = 600_000;
  setup_block();

  // Reset in the middle of an abort
  load_template(victim);
  load_template(queued_job);
  push_accepted(victim);
  push_accepted(queued_job);
  wait_all_ports_busy();
  abort_tag(victim.tag);
  wait_cycles(rng_range(0, 6));
  reset_and_first_cycle("in an abort");
  fresh = follower_job("after_abort_reset", 0);
  load_template(fresh);
  u_apb.write(RegIrqStatus, '1);
  push_accepted(fresh);
  collect(1);
  scoreboard.check_outputs();

  // Reset in the middle of a flush
  victim     = long_job("reset_in_flush", 0);
  queued_job = follower_job("flushed_in_reset", 1);
  load_template(victim);
  load_template(queued_job);
  push_accepted(victim);
  push_accepted(queued_job);
  wait_all_ports_busy();
  flush_queue();
  reset_and_first_cycle("in a flush");
  fresh = follower_job("after_flush_reset", 2);
  run_single(fresh);
endtask
