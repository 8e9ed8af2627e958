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
