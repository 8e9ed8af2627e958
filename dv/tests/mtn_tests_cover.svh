// =============================================================================
// mtn_tests_cover.svh
// Short tests for cover points no other test reaches
// =============================================================================

localparam logic [1:0] AxiRespDecerr = 2'b11;

// ===========================================================================
// DECERR on every port
// ===========================================================================

task automatic test_bus_errors_decerr();
  mtn_job      descriptor_fault = new_job("descriptor_decerr", Ant16, 2, 4, ModQpsk, 1, 8);
  mtn_job      sample_fault = new_job("sample_decerr", Ant32, 4, 6, Mod16Qam, 2, 24);
  mtn_job      estimate_fault = new_job("estimate_decerr", Ant16, 3, 4, Mod64Qam, 2, 16);
  mtn_job      write_fault = new_job("llr_write_decerr", Ant16, 2, 4, ModQpsk, 2, 16);
  mtn_job      clean = new_job("after_decerr", Ant32, 3, 5, Mod256Qam, 1, 13);
  int unsigned fault_addr;

  watchdog_limit = 100_000;
  prepare(descriptor_fault);
  prepare(sample_fault);
  prepare(estimate_fault);
  prepare(write_fault);
  prepare(clean);
  setup_block();

  // Descriptor
  fault_addr = descriptor_fault.descriptor_addr;
  u_mem.inject_read_error(fault_addr, fault_addr + AxiBeatBytes - 1, AxiRespDecerr);
  run_refused_job(descriptor_fault, JOB_BUS_ERROR, IrqReadError);
  u_mem.inject_read_error(1, 0);

  // One sample beat of symbol 1
  fault_addr = sample_fault.sample_addr(1, 7);
  u_mem.inject_read_error(fault_addr, fault_addr + AxiBeatBytes - 1, AxiRespDecerr);
  run_bus_error_job(sample_fault, IrqReadError);

  // First estimate row of group 2
  fault_addr = estimate_fault.estimate_base + 2 * estimate_fault.group_stride;
  u_mem.inject_read_error(fault_addr, fault_addr + AxiBeatBytes - 1, AxiRespDecerr);
  run_bus_error_job(estimate_fault, IrqReadError);

  // One LLR record of symbol 0
  fault_addr = write_fault.record_addr(0, 5);
  u_mem.inject_write_error(fault_addr, fault_addr, AxiRespDecerr);
  run_bus_error_job(write_fault, IrqWriteError);

  run_single(clean);
  u_apb.expect_read(RegErrorCount, 32'd4);
  u_apb.expect_read(RegJobCount, 32'd5);
endtask

// ===========================================================================
// Every inverse mode on the uplink, N of 16, 32 and 64
// ===========================================================================

task automatic test_uplink_modes();
  int unsigned index = 0;

  watchdog_limit = 400_000;
  setup_block();
  for (int unsigned code = Ant16; code <= Ant64; code++)
    for (int unsigned mode = INV_MATCHED; mode <= INV_AUTO; mode++) begin
      mtn_job job = mode_job($sformatf("uplink_mode%0d_n%0d", mode, 16 << code), mode, code,
                             rng_range(1, 4), rng_range(MinGroupSize, MaxGroupSize),
                             rng_range(ModQpsk, Mod256Qam), 1, 0);
      mode_counts_t counts;

      job.subcarrier_count = job.group_size * rng_range(1, 2) + rng_range(1, job.group_size);
      job.neumann_terms    = rng_range(2, 3);
      job.fallback_enable  = index % 2;
      job.neumann_level    = 16'h0200;
      job.neumann_tau      = TauMax;
      job.template_index   = index % Templates;
      prepare(job);
      run_mode_job(job, counts);
      index++;
    end
endtask

// ===========================================================================
// Write responses held past the latency bound
// ===========================================================================

// Bursts that may await B (DMA, section 5), and the length of each hold
// once the write path has stopped, twenty times the memory's latency
localparam int unsigned WriteWindow = 64;
localparam int unsigned HoldCycles = 4_000;

// A job whose responses are held must still be running, with no record and
// no error
task automatic expect_held(mtn_job job);
  logic [31:0] count;
  logic [31:0] status;
  logic [31:0] irq_status;

  u_apb.read(RegCompletionCount, count);
  u_apb.read(RegStatus, status);
  u_apb.read(RegIrqStatus, irq_status);
  if (count != 0 || !status[StatusBusy])
    tb_error($sformatf(
             "%s: %0d records and STATUS 0x%08x with its B responses held",
             job.describe(),
             count,
             status
             ));
  if (irq_status[IrqJobDone] || irq_status[IrqJobError] || irq_status[IrqWriteError])
    tb_error($sformatf(
             "%s: IRQ_STATUS 0x%08x with its B responses held", job.describe(), irq_status));
endtask

task automatic test_write_resp_hold();
  mtn_job          runner = long_job("held_runner", 0);
  mtn_job          tail = follower_job("held_tail", 1);
  mtn_job          behind = small_job("behind_held_tail");
  int unsigned     bursts;
  int unsigned     fetches;
  int unsigned     waited = 0;
  longint unsigned record_cycle;

  watchdog_limit = 200_000;
  u_mem.configure_fixed(200);
  behind.template_index = 2;
  setup_block();
  load_template(runner);
  load_template(tail);
  load_template(behind);
  u_tracker.clear_counts();

  // The memory would take twice the window, so only the block can stop AW
  u_mem.limit_outstanding(2 * WriteWindow);

  // Window filled by the long job
  u_mem.hold_responses(1'b1);
  push_accepted(runner);
  step("waiting for the write window to fill");
  while (u_tracker.write_outstanding < WriteWindow && waited < 100_000) begin
    wait_cycles(1);
    waited++;
  end
  bursts = u_tracker.write_bursts;
  wait_cycles(HoldCycles);
  if (u_tracker.write_answers != 0)
    tb_error($sformatf("%0d B responses during the hold", u_tracker.write_answers));
  if (u_tracker.write_peak != WriteWindow)
    tb_error($sformatf(
             "at most %0d bursts awaited B during the hold, the window is %0d",
             u_tracker.write_peak,
             WriteWindow
             ));
  if (u_tracker.write_bursts != bursts)
    tb_error($sformatf(
             "%0d AW handshakes while the window was full", u_tracker.write_bursts - bursts));
  if (outputs_all_written(runner))
    tb_error("the long job wrote all its outputs with its B responses held");
  tb_info($sformatf(
          "%0d bursts awaited B after %0d cycles, %0d of %0d output bytes written under the hold",
          u_tracker.write_peak,
          waited,
          runner.written_output_bytes(),
          runner.output_bytes()
          ));
  expect_held(runner);
  u_mem.hold_responses(1'b0);
  collect(1);
  scoreboard.check_outputs();

  // Every output written and every response late, with a job queued behind
  u_mem.hold_responses(1'b1);
  push_accepted(tail);
  push_accepted(behind);
  step("waiting for every output of the held job");
  waited = 0;
  while (!outputs_all_written(tail) && waited < 100_000) begin
    wait_cycles(16);
    waited += 16;
  end
  fetches = u_tracker.descriptor_fetches;
  wait_cycles(HoldCycles);
  if (tail.written_output_bytes() != tail.output_bytes())
    tb_error($sformatf(
             "%s: %0d of %0d output bytes written before the responses",
             tail.describe(),
             tail.written_output_bytes(),
             tail.output_bytes()
             ));
  expect_held(tail);
  if (u_tracker.descriptor_fetches != fetches)
    tb_error("the queued descriptor was read while B responses of the running job were held");
  u_mem.hold_responses(1'b0);
  wait_record_cycle(record_cycle);
  if (record_cycle < response_stamp)
    tb_error($sformatf(
             "%s: record in cycle %0d, before its last B response in cycle %0d",
             tail.describe(),
             record_cycle,
             response_stamp
             ));
  tb_info($sformatf("record in cycle %0d, last B response in cycle %0d", record_cycle,
                    response_stamp));
  collect(2);

  // One response for every burst, and no error
  if (u_tracker.write_answers != u_tracker.write_bursts)
    tb_error($sformatf(
             "%0d B responses for %0d write bursts",
             u_tracker.write_answers,
             u_tracker.write_bursts
             ));
  expect_ports_idle("after the held responses");
  u_apb.expect_read(RegErrorCount, 32'd0);
  u_apb.expect_read(RegJobCount, 32'd3);
endtask
