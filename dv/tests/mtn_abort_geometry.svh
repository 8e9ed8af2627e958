// =============================================================================
// mtn_abort_geometry.svh
// Aborts in the job geometry step
// =============================================================================

localparam int unsigned GeometryCycles = 16;
localparam int unsigned GeometrySweepLast = 40;
localparam int unsigned GeometryLatency = 200;

// Sweep results by abort offset
longint unsigned geometry_record_time[GeometrySweepLast+1];
int unsigned geometry_data_bursts[GeometrySweepLast+1];
int unsigned geometry_write_delay = 0;
int unsigned geometry_beat_delay = 0;

function automatic mtn_job geometry_victim(string name);
  mtn_job job = new_job(name, Ant64, 8, 6, Mod64Qam, 2, 24);
  job.template_index  = 0;
  job.deadline        = 2_000_000;
  job.expected_status = JOB_ABORTED;
  prepare(job);
  return job;
endfunction

// Waits until the tracker has counted the given cycle
task automatic wait_tracker_cycle(longint unsigned target);
  while (u_tracker.cycle < target) begin
    @(posedge clk);
    #0.1;
  end
endtask

// ===========================================================================
// Abort timed from the descriptor beat
// ===========================================================================

// Pushes the victim, and the next job if there is one, and fires the abort
// so that its abort cycle lies offset cycles after the descriptor beat on
// rd1. The fixed memory returns the beat a constant time after its AR, so
// the beat is predicted from the AR handshake and checked once it comes.
task automatic abort_after_descriptor(mtn_job victim, mtn_job next, int unsigned offset,
                                      output longint unsigned beat);
  longint unsigned target;

  push_accepted(victim);
  if (next != null) push_accepted(next);
  while (u_tracker.running_job != victim) begin
    @(posedge clk);
    #0.1;
  end
  beat   = u_tracker.descriptor_ar_cycle + geometry_beat_delay;
  target = beat + offset;
  if (u_tracker.cycle + geometry_write_delay > target)
    tb_error($sformatf("%s: abort at beat + %0d cannot be aimed any more", victim.describe(), offset
             ));
  wait_tracker_cycle(target - geometry_write_delay);
  abort_tag(victim.tag);
  if (u_tracker.abort_write_cycle != target)
    tb_error(
        $sformatf(
        "%s: abort cycle %0d, aimed at %0d", victim.describe(), u_tracker.abort_write_cycle, target
        ));
  wait_tracker_cycle(beat);
  if (u_tracker.descriptor_beat_cycle != beat)
    tb_error($sformatf(
             "%s: descriptor beat in cycle %0d, predicted %0d",
             victim.describe(),
             u_tracker.descriptor_beat_cycle,
             beat
             ));
endtask

// ===========================================================================
// Test
// ===========================================================================

// A reference job times the descriptor beat and the first request of a job.
// A sweep of aborts from the descriptor beat then locates the geometry step
// at the ports. An abort in the step is acted on at its end, so the record
// is written in the same cycle for every abort cycle of the step, later
// than for an abort in the descriptor phase and earlier than for an abort
// after the start. The run of equal record times may also take in the
// CHECK cycle before the step or the START cycle after it, which the ports
// cannot tell apart, so every candidate for the first and the last cycle of
// the step gets its own round, as does the middle cycle. Each round has a
// job of other N and M queued behind the victim.
task automatic test_abort_geometry();
  mtn_job          reference;
  longint unsigned call;
  longint          first_request;
  longint unsigned beat;
  int unsigned     run_first;
  int unsigned     run_length;
  int unsigned     spare;
  bit              located;
  string           sweep;
  int unsigned     round_offsets [$];
  string           round_names   [$];
  int unsigned     next_antennas [4] = '{Ant16, Ant32, Ant16, Ant32};
  int unsigned     next_layers   [4] = '{3, 5, 12, 16};

  watchdog_limit = 300_000;
  u_mem.configure_fixed(GeometryLatency);
  setup_block();

  // Delay of an ABORT write, from an ignored one
  step("delay of an ABORT write");
  u_apb.write(RegIrqStatus, '1);
  @(posedge clk);
  #0.1;
  call = u_tracker.cycle;
  abort_tag(16'hFFFF);
  geometry_write_delay = int'(u_tracker.abort_write_cycle - call);
  expect_irq(IrqAbortIgnored, 1'b1, "abort with no job running");
  u_apb.write(RegIrqStatus, '1);

  // Reference run of the victim's template
  reference                 = geometry_victim("geometry_reference");
  reference.expected_status = -1;
  run_single(reference);
  geometry_beat_delay = int'(u_tracker.descriptor_beat_cycle - u_tracker.descriptor_ar_cycle);
  // Signed, so that a request ahead of the descriptor beat fails the step check
  first_request = longint'(u_tracker.first_request_cycle) -
      longint'(u_tracker.descriptor_beat_cycle);
  tb_info($sformatf(
          "ABORT acts %0d cycles after the call, descriptor beat %0d cycles after its AR",
          geometry_write_delay,
          geometry_beat_delay
          ));
  tb_info($sformatf("first request of the job %0d cycles after the descriptor beat", first_request
          ));

  // Sweep over the descriptor phase, the step and the start
  for (int unsigned offset = 0; offset <= GeometrySweepLast; offset++) begin
    mtn_job victim = geometry_victim($sformatf("geometry_sweep%0d", offset));

    step($sformatf("abort at descriptor beat + %0d", offset));
    u_tracker.clear_counts();
    abort_after_descriptor(victim, null, offset, beat);
    collect(1);
    if (u_tracker.irq_rise_cycle <= beat + offset)
      tb_error($sformatf("%s: no record after the abort", victim.describe()));
    geometry_record_time[offset] = u_tracker.irq_rise_cycle - beat;
    geometry_data_bursts[offset] = u_tracker.rd0_bursts + u_tracker.rd1_bursts - 1;
    expect_ports_idle($sformatf("sweep offset %0d", offset));
  end

  sweep = "";
  for (int unsigned offset = 0; offset <= GeometrySweepLast; offset++)
    sweep = {sweep, $sformatf(" %0d", geometry_record_time[offset])};
  tb_info($sformatf(
          "record cycle after the descriptor beat, abort at beat + 0 to %0d:%s",
          GeometrySweepLast,
          sweep
          ));

  // The step lies in the second run of equal record times, which holds its
  // 16 cycles and at most the CHECK and the START cycle besides
  run_first = 0;
  while (run_first <= GeometrySweepLast &&
         geometry_record_time[run_first] == geometry_record_time[0])
    run_first++;
  run_length = 0;
  while (run_first + run_length <= GeometrySweepLast &&
         geometry_record_time[run_first+run_length] == geometry_record_time[run_first])
    run_length++;
  located = run_first > 0 && run_length >= GeometryCycles && run_length <= GeometryCycles + 2 &&
      run_first + run_length <= GeometrySweepLast &&
      geometry_record_time[run_first] > geometry_record_time[0] &&
      geometry_record_time[run_first+run_length] > geometry_record_time[run_first];
  if (!located) begin
    tb_error($sformatf(
             "no run of %0d to %0d abort cycles with one record time: %0d from beat + %0d",
             GeometryCycles,
             GeometryCycles + 2,
             run_length,
             run_first
             ));
    return;
  end
  spare = run_length - GeometryCycles;
  tb_info($sformatf(
          "abort cycles beat + %0d to %0d end the job at the end of the step",
          run_first,
          run_first + run_length - 1
          ));
  if (first_request < longint'(run_first + run_length))
    tb_error($sformatf("first request at beat + %0d, before the end of the step", first_request));

  // A job ended before its start moves no data
  for (int unsigned offset = 0; offset < run_first + run_length; offset++)
    if (geometry_data_bursts[offset] != 0)
      tb_error($sformatf(
               "abort at beat + %0d: %0d bursts besides the descriptor",
               offset,
               geometry_data_bursts[offset]
               ));

  // Candidates for the first and the last cycle, and the middle one
  for (int unsigned first = 0; first <= spare; first++) begin
    round_offsets.push_back(run_first + first);
    round_names.push_back("first");
  end
  round_offsets.push_back(run_first + run_length / 2);
  round_names.push_back("middle");
  for (int unsigned last = 0; last <= spare; last++) begin
    round_offsets.push_back(run_first + GeometryCycles - 1 + last);
    round_names.push_back("last");
  end

  // Aborts in the step, each followed by a checked job
  foreach (round_offsets[round]) begin
    int unsigned offset = round_offsets[round];
    string where = $sformatf("%s_beat%0d", round_names[round], offset);
    mtn_job victim = geometry_victim($sformatf("geometry_%s", where));
    mtn_job next = new_job(
        $sformatf(
            "after_geometry_%s", where
        ),
        next_antennas[round%4],
        next_layers[round%4],
        4,
        Mod16Qam,
        2,
        18
    );
    int unsigned owed;

    next.template_index = 1 + round % 3;
    next.deadline       = 2_000_000;
    prepare(next);
    load_template(next);
    u_apb.write(RegIrqStatus, '1);

    step($sformatf("abort in the %s cycle of the step, beat + %0d", round_names[round], offset));
    abort_after_descriptor(victim, next, offset, beat);
    collect(2);
    scoreboard.check_outputs();
    expect_irq(IrqAbortIgnored, 1'b0, $sformatf("abort at beat + %0d", offset));
    expect_ports_idle($sformatf("after the abort at beat + %0d", offset));

    owed = u_tracker.abort_beats_owed;
    if (u_tracker.abort_to_fetch < 0)
      tb_error($sformatf("next descriptor not fetched after the abort at beat + %0d", offset));
    else
      void'(measure(
          $sformatf(
              "abort_geometry_%s_to_next_descriptor", where
          ),
          real'(u_tracker.abort_to_fetch),
          real'(GeometryLatency + owed + AbortBoundCycles)
      ));
  end
endtask
