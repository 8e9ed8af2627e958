// =============================================================================
// mtn_abort_smoke.svh
// Aborts in mid-group, each followed by a checked job
// =============================================================================

localparam logic [11:0] RegAbortSmoke = 12'h02C;
localparam int unsigned AbortLatency = 200;
localparam int unsigned AbortOwedMax = 272;

// The first three rounds run on the fixed-latency memory and check the time
// bound, the last three on random latency, reordering and back-pressure.
task automatic test_abort_smoke();
  watchdog_limit = 800_000;
  u_mem.configure_fixed(AbortLatency);
  setup_block();

  for (int unsigned round = 0; round < 6; round++) begin
    mtn_job          aborted = new_job($sformatf("aborted%0d", round), Ant64, 16, 6, Mod256Qam, 2, 96);
    mtn_job          next = new_job($sformatf("after_abort%0d", round), Ant32, 4, 6, Mod16Qam, 2, 24);
    longint unsigned abort_cycle;
    longint unsigned fetch_cycle;
    bit              fetched;

    prepare(aborted);
    prepare(next);
    aborted.expected_status = JOB_ABORTED;
    aborted.writes_on_error = 1'b1;
    aborted.template_index  = 0;
    next.template_index     = 1;
    load_template(aborted);
    load_template(next);
    push_accepted(aborted);
    push_accepted(next);

    if (round == 3) u_mem.configure_random(seed, 20, 300, 70);

    // Abort well inside the job, at a different group each round
    wait_cycles(1_500 + 1_500 * (round % 3) + rng_range(0, 400));
    fetched = 1'b0;
    fork
      begin
        while (!(ports.rd1_arvalid && ports.rd1_arready &&
                 (ports.rd1_ar.addr == next.descriptor_addr)))
          @(posedge clk);
        fetch_cycle = cycle_count;
        fetched     = 1'b1;
      end
    join_none
    step($sformatf("abort of %s", aborted.describe()));
    abort_cycle = cycle_count;
    u_apb.write(RegAbortSmoke, aborted.tag);

    // The ended job's writes are all answered before its record, so they
    // leave the write counts before the next job writes
    collect(1);
    scoreboard.clear_write_counts();
    collect(1);
    scoreboard.check_outputs();
    if (!fetched) tb_error("next descriptor never fetched after the abort");
    else if ((round < 3) && (fetch_cycle - abort_cycle > AbortLatency + AbortOwedMax + 16))
      tb_error($sformatf("next descriptor fetched %0d cycles after the abort",
                         fetch_cycle - abort_cycle));
    else
      tb_info($sformatf("next descriptor fetched %0d cycles after the abort",
                        fetch_cycle - abort_cycle));
  end
endtask
