// =============================================================================
// mtn_tests_limits.svh
// Lead extremes, read bursts in flight, late covariance pivots
// =============================================================================

// ===========================================================================
// Leads of zero
// ===========================================================================

typedef enum {
  LeadSample,
  LeadEstimateCholesky,
  LeadEstimateNeumann,
  LeadIrcCholesky,
  LeadIrcNeumann,
  LeadCount
} lead_field_e;

// Terms of the record bound, from the Matane-MIMO Interface, sections 7.3,
// 7.4 and 11.7, with the memory at its fixed latency
localparam int unsigned BoundLatency = 200;
localparam int unsigned BoundFilterReady = 1_000;
localparam int unsigned BoundIrcFilterReady = 1_200;
localparam int unsigned BoundFactorReady = 2_300;
localparam int unsigned BoundReLatency = 64;
localparam int unsigned BoundBurstBeats = 16;

// Cycles per wait for the registers of the walkers, the read engine and the
// application, which the interface does not give
localparam int unsigned BoundRegisterSlack = 16;

// Group spacing of an IRC job at N = 16, 32 and 64 (Matane-MIMO Interface,
// section 11.4)
function automatic int unsigned irc_group_spacing(int unsigned antennas);
  case (antennas)
    16:      return 48;
    32:      return 112;
    default: return 336;
  endcase
endfunction

// A lead of zero acts as one beat, so a walker may wait for the application
// to take every beat before its next burst or group. The bound counts every
// step of the job one after the other, as if nothing overlapped: the
// descriptor read, the fetch and factor of each span, the spacing, estimate
// fetch (0.64 beat per cycle) and filter of each group, every sample burst
// with its own memory latency and 16 beats, and the last RE's latency and
// write response. A chunk shorter than 4 KB is cut once more at most.
function automatic int unsigned lead_record_bound(mtn_job job);
  int unsigned chunk_beats = job.group_size * job.antennas() / 16;
  int unsigned chunk_bursts = (chunk_beats + BoundBurstBeats - 1) / BoundBurstBeats + 1;
  int unsigned spacing = 16 * job.layers;
  int unsigned fetch = (100 * job.antennas() + 63) / 64;
  int unsigned ready = job.irc_enable ? BoundIrcFilterReady : BoundFilterReady;
  int unsigned bound = BoundLatency + BoundRegisterSlack;

  if (job.irc_enable) begin
    if (irc_group_spacing(job.antennas()) > spacing) spacing = irc_group_spacing(job.antennas());
    bound += job.span_count() *
        (BoundLatency + job.span_beats() + BoundFactorReady + BoundRegisterSlack);
  end
  bound += job.group_count() * (spacing + BoundLatency + fetch + ready + BoundRegisterSlack);
  bound += job.group_count() * job.symbol_count * chunk_bursts *
      (BoundLatency + BoundBurstBeats + BoundRegisterSlack);
  bound += BoundReLatency + BoundLatency + BoundRegisterSlack;
  return bound;
endfunction

function automatic string lead_name(lead_field_e field);
  case (field)
    LeadSample:           return "sample";
    LeadEstimateCholesky: return "estimate_cholesky";
    LeadEstimateNeumann:  return "estimate_neumann";
    LeadIrcCholesky:      return "irc_cholesky";
    default:              return "irc_neumann";
  endcase
endfunction

function automatic mtn_job lead_job(lead_field_e field);
  bit          neumann = field inside {LeadEstimateNeumann, LeadIrcNeumann};
  bit          irc = field inside {LeadIrcCholesky, LeadIrcNeumann};
  int unsigned mode = neumann ? INV_NEUMANN : INV_CHOLESKY;
  string       name = {"lead_zero_", lead_name(field)};
  mtn_job      job;

  if (irc) job = irc_job(name, mode, Ant64, 4, 6, Mod16Qam, 2, 24, 2);
  else job = mode_job(name, mode, Ant64, 4, 6, Mod16Qam, 2, 24);
  job.neumann_terms   = 2;
  job.fallback_enable = 1'b0;
  return job;
endfunction

// Register and value with the field at the given lead and the other half at
// reset
task automatic lead_register(lead_field_e field, logic [15:0] lead, output logic [11:0] register,
                             output logic [31:0] value);
  case (field)
    LeadSample: begin
      register = RegSampleLead;
      value    = {16'h0, lead};
    end
    LeadEstimateCholesky: begin
      register = RegEstimateLead;
      value    = {EstimateLeadNeumannDefault, lead};
    end
    LeadEstimateNeumann: begin
      register = RegEstimateLead;
      value    = {lead, EstimateLeadCholeskyDefault};
    end
    LeadIrcCholesky: begin
      register = RegIrcLead;
      value    = {IrcLeadNeumannDefault, lead};
    end
    default: begin
      register = RegIrcLead;
      value    = {lead, IrcLeadCholeskyDefault};
    end
  endcase
endtask

// A zero lead must act exactly as this one
localparam logic [15:0] LeadReference = 16'd1;

typedef struct {
  bit              ended;
  longint unsigned push_to_record;
  longint unsigned job_cycles;
  int unsigned     rd0_bursts;
  int unsigned     rd1_bursts;
} lead_run_t;

// One run of the job from reset with the field at the given lead. A job
// that is not done within its bound is reported with its read bursts, and
// the block is reset, so that the other runs still take place. The model
// has no lead input, so the LLRs do not depend on the leads.
task automatic run_lead(mtn_job job, lead_field_e field, logic [15:0] lead, output lead_run_t run);
  logic     [11:0] register;
  logic     [31:0] value;
  int unsigned     bound = lead_record_bound(job);
  longint unsigned pushed;
  mode_counts_t    counts;

  run = '{default: 0};
  pulse_reset(1'b1);
  scoreboard.forget_all();
  u_mem.configure_fixed(200);
  setup_block();
  sync_cov_counters();
  lead_register(field, lead, register, value);
  u_apb.write(register, value);
  u_apb.expect_read(register, value);

  load_template(job);
  u_tracker.arm(job, 1'b0);
  u_tracker.clear_counts();
  push_accepted(job);
  pushed = u_tracker.cycle;

  step($sformatf(
       "%s, lead %0d: waiting up to %0d cycles for the record", job.describe(), lead, bound));
  while (!u_tracker.job_ended && u_tracker.cycle < pushed + bound) wait_cycles(1);
  if (!u_tracker.job_ended) begin
    tb_error($sformatf(
             "%s, lead %0d: no record within %0d cycles of the push, %0d sample and %0d descriptor, covariance or estimate bursts issued",
             job.describe(),
             lead,
             bound,
             u_tracker.rd0_bursts,
             u_tracker.rd1_bursts
             ));
    pulse_reset(1'b1);
    scoreboard.forget_all();
    return;
  end

  collect(1);
  scoreboard.check_outputs();
  counts = check_group_modes(job);
  if (job.irc_enable) expect_cov_counters(job.describe());
  u_apb.expect_read(register, value);

  run.ended          = 1'b1;
  run.push_to_record = u_tracker.job_end - pushed;
  run.job_cycles     = u_tracker.job_end - u_tracker.job_start;
  run.rd0_bursts     = u_tracker.rd0_bursts;
  run.rd1_bursts     = u_tracker.rd1_bursts;
  tb_info($sformatf(
          "%s, lead %0d: record %0d cycles after the push, %0d after the descriptor request, %0d sample and %0d rd1 bursts",
          job.describe(),
          lead,
          run.push_to_record,
          run.job_cycles,
          run.rd0_bursts,
          run.rd1_bursts
          ));
endtask

// The same job and memory image with the field at the reference lead and
// then at zero. Both runs must be bit exact and take exactly the same
// cycles and read bursts.
task automatic run_lead_zero(lead_field_e field);
  mtn_job    job = lead_job(field);
  lead_run_t reference;
  lead_run_t zero;

  prepare(job);
  run_lead(job, field, LeadReference, reference);
  run_lead(job, field, 16'd0, zero);
  if (!reference.ended || !zero.ended) return;

  if (zero.push_to_record != reference.push_to_record || zero.job_cycles != reference.job_cycles)
    tb_error($sformatf(
             "%s: record %0d cycles after the push and %0d after the descriptor request at lead 0, %0d and %0d at lead %0d",
             job.describe(),
             zero.push_to_record,
             zero.job_cycles,
             reference.push_to_record,
             reference.job_cycles,
             LeadReference
             ));
  if (zero.rd0_bursts != reference.rd0_bursts || zero.rd1_bursts != reference.rd1_bursts)
    tb_error($sformatf(
             "%s: %0d sample and %0d rd1 bursts at lead 0, %0d and %0d at lead %0d",
             job.describe(),
             zero.rd0_bursts,
             zero.rd1_bursts,
             reference.rd0_bursts,
             reference.rd1_bursts,
             LeadReference
             ));
  void'(measure({job.name, "_job_cycles"}, real'(zero.job_cycles), real'(lead_record_bound(job))));
endtask

// Ten runs, each of which may wait out its bound
task automatic test_lead_zero();
  watchdog_limit = 300_000;
  for (int field = 0; field < LeadCount; field++) run_lead_zero(lead_field_e'(field));
endtask

// ===========================================================================
// Read bursts in flight
// ===========================================================================

// Bursts in flight per read master against the 200-cycle latency of the
// memory, a target of the requirements
localparam int unsigned BurstsInFlightTarget = 16;

task automatic run_flight_job(mtn_job job, inout int unsigned rd0_most,
                              inout int unsigned rd1_most);
  mode_counts_t counts;

  prepare(job);
  u_tracker.clear_in_flight_peaks();
  if (job.irc_enable) run_irc_job(job, counts);
  else run_mode_job(job, counts);
  $display("MEASURE %s_rd0_in_flight_max %0d none REPORTED", job.name,
           u_tracker.rd0_in_flight_peak);
  $display("MEASURE %s_rd1_in_flight_max %0d none REPORTED", job.name,
           u_tracker.rd1_in_flight_peak);
  if (u_tracker.rd0_in_flight_peak > rd0_most) rd0_most = u_tracker.rd0_in_flight_peak;
  if (u_tracker.rd1_in_flight_peak > rd1_most) rd1_most = u_tracker.rd1_in_flight_peak;
endtask

// Estimate-bound jobs of one layer and two subcarriers per group, an IRC job
// of one-group spans and a sample-bound job, every lead at its largest value
// so that only the block limits the bursts it issues
task automatic test_bursts_in_flight();
  mtn_job      jobs[$];
  int unsigned rd0_most = 0;
  int unsigned rd1_most = 0;

  watchdog_limit = 400_000;
  u_mem.configure_fixed(200);
  setup_block();
  u_apb.write(RegSampleLead, 32'hFFFF);
  u_apb.write(RegEstimateLead, 32'hFFFF_FFFF);
  u_apb.write(RegIrcLead, 32'hFFFF_FFFF);
  u_apb.expect_read(RegSampleLead, 32'hFFFF);
  u_apb.expect_read(RegEstimateLead, 32'hFFFF_FFFF);
  u_apb.expect_read(RegIrcLead, 32'hFFFF_FFFF);

  for (int unsigned code = Ant16; code <= Ant64; code++)
    jobs.push_back(mode_job($sformatf("flight_n%0d", 16 << code), INV_CHOLESKY, code, 1, 2,
                            ModQpsk, 1, 24));
  jobs.push_back(irc_job("flight_irc", INV_CHOLESKY, Ant64, 1, 2, ModQpsk, 1, 12, 1));
  jobs.push_back(mode_job("flight_samples", INV_CHOLESKY, Ant64, 2, 12, Mod16Qam, 8, 48));
  foreach (jobs[j]) run_flight_job(jobs[j], rd0_most, rd1_most);

  void'(measure_at_least("rd0_in_flight_max", real'(rd0_most), real'(BurstsInFlightTarget)));
  void'(measure_at_least("rd1_in_flight_max", real'(rd1_most), real'(BurstsInFlightTarget)));
endtask

// ===========================================================================
// Late pivot underflow of a covariance
// ===========================================================================

// Span covariance of 20,000 on every diagonal word, (32767, -32768) at one
// row of column 3 and zero elsewhere in the lower triangle, e_R = 12. After
// normalization the word lies just inside 18 bits, so no input saturates.
// Attempt 0 underflows at the pivot of that row, and the loading of
// cov_load_step 0x3467 lets attempt 1 pass.
localparam int unsigned PivotDiagonal = 20_000;
localparam int unsigned PivotWord = 32'h8000_7FFF;
localparam int unsigned PivotColumn = 3;
localparam int unsigned PivotExponent = 12;
localparam int unsigned PivotLoadStep = 16'h3467;

// Rows of the lower triangle in ceil((n + 1) / 16) beats each, e_R in word
// 15 of row 0 (Matane-MIMO Interface, section 11.3)
function automatic void write_pivot_covariance(mtn_job job, int unsigned span, int unsigned row);
  int unsigned addr = job.covariance_base + span * job.span_stride;

  for (int unsigned n = 0; n < job.antennas(); n++)
  for (int unsigned beat = 0; beat <= n / 16; beat++) begin
    int unsigned data[16] = '{default: 0};
    for (int unsigned w = 0; w < 16; w++) begin
      int unsigned k = 16 * beat + w;
      if (k == n) data[w] = PivotDiagonal;
      else if (n == row && k == PivotColumn) data[w] = PivotWord;
    end
    if (n == 0) data[15] = PivotExponent;
    mtn_mem_poke_beat(addr, data);
    addr += AxiBeatBytes;
  end
endfunction

task automatic run_late_pivot(int unsigned antenna_code, int unsigned row,
                              int unsigned template_index);
  mtn_job       job = irc_job(
      $sformatf("late_pivot_n%0d_step%0d", 16 << antenna_code, row),
      INV_CHOLESKY,
      antenna_code,
      2,
      4,
      Mod16Qam,
      1,
      8,
      4
  );
  mode_counts_t counts;
  int           steps[3];
  int           retries;
  byte unsigned irc;

  job.cov_load_step  = PivotLoadStep;
  job.template_index = template_index;
  prepare(job);
  write_pivot_covariance(job, 0, row);

  // The premise by the model: one retry after an underflow at the row
  retries = mtn_tb_span_steps(job.handle, 0, steps);
  if (retries != 1 || steps[0] != int'(row) || steps[1] != int'(job.antennas()))
    tb_error($sformatf(
             "%s: the model ends its attempts at steps %0d, %0d and %0d with %0d retries, expected %0d then %0d",
             job.describe(),
             steps[0],
             steps[1],
             steps[2],
             retries,
             row,
             job.antennas()
             ));

  run_irc_job(job, counts);
  irc = report_irc(job, 0);
  if (irc != (1 << ReportIrcWhitened | 1 << ReportIrcRetryLo))
    tb_error($sformatf("%s: byte 48 0x%02x, one retry and whitened expected", job.describe(), irc
             ));
endtask

// The factor unit's remaining count and its bound are checked by the
// assertions of the block, which stop the run
task automatic test_irc_factor_remaining();
  watchdog_limit = 100_000;
  setup_block();
  run_late_pivot(Ant32, 14, 0);
  run_late_pivot(Ant64, 14, 1);
  run_late_pivot(Ant64, 30, 2);
  run_late_pivot(Ant64, 46, 3);
endtask
