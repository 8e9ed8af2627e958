// =============================================================================
// mtn_test_lib.svh
// Job helpers shared by the top-level tests
// =============================================================================

// Included in tb_top, so the tasks reach the BFMs by instance name.

int unsigned next_tag = 1;

// ===========================================================================
// Time and reset
// ===========================================================================

function automatic void step(string name);
  test_step = name;
  tb_info(name);
endfunction

task automatic wait_cycles(int unsigned cycles);
  repeat (cycles) @(posedge clk);
endtask

// Asserts reset just after a rising edge and releases it just after a later
// one, so the release is synchronous. The memory keeps its state unless it
// is named.
task automatic pulse_reset(bit with_memory, int unsigned cycles = ResetCycles);
  @(posedge clk);
  #0.2;
  rst_n = 1'b0;
  if (with_memory) mem_rst_n = 1'b0;
  repeat (cycles) @(posedge clk);
  #0.2;
  rst_n     = 1'b1;
  mem_rst_n = 1'b1;
endtask

// ===========================================================================
// Block set-up
// ===========================================================================

task automatic setup_block();
  u_apb.expect_read(RegId, IdValue);
  u_apb.expect_read(RegVersion, VersionValue);
  u_apb.write(RegIrqStatus, '1);
  u_apb.write(RegIrqEnable, 32'h1 << IrqJobDone);
endtask

// ===========================================================================
// Jobs
// ===========================================================================

function automatic mtn_job new_job(string name, int unsigned antenna_code, int unsigned layers,
                                   int unsigned group_size, int unsigned modulation,
                                   int unsigned symbols, int unsigned subcarriers);
  mtn_job job = new();
  job.name             = name;
  job.tag              = next_tag++;
  job.seed             = seed * 1000 + job.tag;
  job.antenna_code     = antenna_code;
  job.layers           = layers;
  job.group_size       = group_size;
  job.symbol_count     = symbols;
  job.subcarrier_count = subcarriers;
  job.set_modulation(modulation);
  return job;
endfunction

// Sets the noise to the scenario's SNR unless the test gave it, lays the
// job out and builds it
function automatic void prepare(mtn_job job, int unsigned skew_beats = 0,
                                int unsigned pad_beats = 0);
  if (!job.noise_given) job.noise = mtn_noise_field_for_snr(job.snr_centi_db);
  job.place(skew_beats, pad_beats);
  if (job.build() < 0) tb_error($sformatf("%s: the model refused the scenario", job.describe()));
endfunction

task automatic load_template(mtn_job job);
  int unsigned        words                                                       [TemplateWords];
  logic        [11:0] base = RegTemplateBase + TemplateBytes * job.template_index;

  job.template_words(words);
  foreach (words[w]) u_apb.write(base + 4 * w, words[w]);
  u_apb.write(base + 4 * TemplateCommitWord, 32'h0);
endtask

// Three writes, the last one performs the push
// The job is known to the tracker before the write, because its descriptor
// may be fetched in the cycle after the push.
task automatic push(mtn_job job, output bit refused);
  bit known = jobs_by_descriptor.exists(job.descriptor_addr);

  u_apb.write(RegPushConfig, (job.tag << 16) | job.template_index);
  u_apb.write(RegPushDeadline, job.deadline);
  if (!known) jobs_by_descriptor[job.descriptor_addr] = job;
  u_apb.write_status(RegPushDescriptor, job.descriptor_addr, refused);
  job.push_cycle = cycle_count;
  if (!refused) scoreboard.pushed(job);
  else if (!known) jobs_by_descriptor.delete(job.descriptor_addr);
endtask

task automatic push_accepted(mtn_job job);
  bit refused;
  push(job, refused);
  if (refused) tb_error($sformatf("%s: push refused", job.describe()));
endtask

task automatic push_refused(mtn_job job);
  bit refused;
  push(job, refused);
  if (!refused) tb_error($sformatf("%s: push accepted, expected PSLVERR", job.describe()));
endtask

// ===========================================================================
// Completion records
// ===========================================================================

task automatic pop_record();
  logic [31:0] word0, word1, word2;
  longint unsigned cycle = cycle_count;

  u_apb.read(RegCompletionWord0, word0);
  u_apb.read(RegCompletionWord1, word1);
  u_apb.read(RegCompletionWord2, word2);
  u_apb.write(RegCompletionPop, 32'h0);
  scoreboard.completed(word0, word1, word2, cycle);
endtask

// Polls the completion count and checks every record popped
task automatic collect(int unsigned records);
  logic [31:0] count;

  step($sformatf("waiting for %0d completion records", records));
  while (records != 0) begin
    u_apb.read(RegCompletionCount, count);
    if (count == 0) begin
      wait_cycles(16);
      continue;
    end
    pop_record();
    records--;
  end
  u_apb.write(RegIrqStatus, (32'h1 << IrqJobDone) | (32'h1 << IrqJobError));
endtask

task automatic wait_status(int unsigned bit_index, logic value);
  logic [31:0] status;

  step($sformatf("waiting for STATUS bit %0d at %0d", bit_index, value));
  do begin
    u_apb.read(RegStatus, status);
    if (status[bit_index] !== value) wait_cycles(8);
  end while (status[bit_index] !== value);
endtask

task automatic wait_records(int unsigned records);
  logic [31:0] count;

  step($sformatf("waiting for %0d unread records", records));
  do begin
    u_apb.read(RegCompletionCount, count);
    if (count < records) wait_cycles(16);
  end while (count < records);
endtask

// One job alone: template, push, completion and the model check
task automatic run_single(mtn_job job, bit measure_res = 1'b0);
  load_template(job);
  u_tracker.arm(job, measure_res);
  push_accepted(job);
  collect(1);
  scoreboard.check_outputs();
endtask

// ===========================================================================
// Abort, flush and port activity
// ===========================================================================

// The abort cycle of a register write is the cycle after its access phase
localparam int unsigned RegisterWriteDelay = 1;

// The port watch starts only if the named job is the one the tracker saw
// fetched, because an abort that misses its job must not end the next one.
task automatic abort_tag(int unsigned tag);
  u_apb.write(RegAbort, tag);
  if (u_tracker.running_job != null && u_tracker.running_job.tag == (tag & 16'hFFFF))
    u_tracker.watch_abort(u_tracker.cycle + RegisterWriteDelay);
endtask

task automatic flush_queue();
  logic [31:0] ctrl;

  u_apb.write(RegCtrl, 32'h1 << CtrlFlush);
  u_tracker.watch_abort(u_tracker.cycle + RegisterWriteDelay);
  u_apb.read(RegCtrl, ctrl);
  if (ctrl[CtrlFlush]) tb_error("CTRL.FLUSH did not clear itself");
endtask

// Waits until a burst is open on every port at once
task automatic wait_all_ports_busy(int unsigned limit = 200_000);
  int unsigned waited = 0;

  step("waiting for bursts open on all three ports");
  while (!(u_tracker.rd0_outstanding() != 0 && u_tracker.rd1_outstanding() != 0 &&
           u_tracker.write_outstanding != 0)) begin
    wait_cycles(1);
    if (++waited > limit) begin
      tb_error("the three ports never had bursts open at once");
      return;
    end
  end
endtask

// Nothing may be open at the ports once an ended job has its record
task automatic expect_ports_idle(string when);
  if (u_mem.open_bursts() != 0 || u_tracker.write_outstanding != 0 ||
      u_tracker.rd0_outstanding() != 0 || u_tracker.rd1_outstanding() != 0)
    tb_error($sformatf(
             "%s: %0d bursts open in the memory, %0d, %0d and %0d at the tracker",
             when,
             u_mem.open_bursts(),
             u_tracker.rd0_outstanding(),
             u_tracker.rd1_outstanding(),
             u_tracker.write_outstanding
             ));
endtask

task automatic expect_irq(int unsigned bit_index, logic value, string when);
  logic [31:0] irq_status;

  u_apb.read(RegIrqStatus, irq_status);
  if (irq_status[bit_index] !== value)
    tb_error($sformatf(
             "%s: IRQ_STATUS 0x%08x, bit %0d expected %0d", when, irq_status, bit_index, value));
endtask

task automatic wait_cycle(longint unsigned target);
  while (cycle_count < target) @(posedge clk);
endtask

// ===========================================================================
// End of test
// ===========================================================================

task automatic finish_test();
  u_mem.report();
  scoreboard.check_outputs();
  if (scoreboard.checked_jobs == 0) tb_error("no job output was checked");
  if (scoreboard.outstanding() != 0)
    tb_error($sformatf("%0d pushed jobs never completed", scoreboard.outstanding()));
  verdict_given = 1'b1;
  if (error_count == 0) begin
    $display("PASS: test %s seed %0d, %0d jobs checked, %0d cycles", test_name, seed,
             scoreboard.checked_jobs, cycle_count);
    $finish;
  end else begin
    $display("FAIL: test %s seed %0d, %0d errors", test_name, seed, error_count);
    $fatal(1, "test failed");
  end
endtask
