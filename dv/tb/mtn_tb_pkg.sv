// =============================================================================
// mtn_tb_pkg.sv
// Testbench types, register map and model imports
// =============================================================================

package mtn_tb_pkg;

  import mtn_pkg::*;

  // ===========================================================================
  // Reference model and memory image
  // ===========================================================================

  import "DPI-C" function void mtn_mem_reset();
  import "DPI-C" function void mtn_mem_read_beat(
    input  int unsigned addr,
    output int unsigned data[16]
  );
  import "DPI-C" function void mtn_mem_write_beat(
    input int unsigned addr,
    input int unsigned data[16],
    input int unsigned strb[ 2]
  );
  import "DPI-C" function void mtn_mem_poke_beat(
    input int unsigned addr,
    input int unsigned data[16]
  );
  import "DPI-C" function void mtn_mem_clear_write_counts();
  import "DPI-C" function byte unsigned mtn_mem_read_byte(input int unsigned addr);
  import "DPI-C" function int mtn_mem_write_count(input int unsigned addr);

  import "DPI-C" function int mtn_scenario_build(
    input int unsigned seed,
    input int unsigned template_words  [ 9],
    input int unsigned descriptor_words[16],
    input int unsigned descriptor_addr,
    input int          channel_kind,
    input int          snr_centi_db
  );
  // Interferers and covariance of the next build only
  import "DPI-C" function void mtn_scenario_set_irc(
    input int interferers,
    input int inr_centi_db,
    input int cov_kind
  );
  import "DPI-C" function int mtn_scenario_span_ready_cycles(
    input int handle,
    input int span
  );
  // Pivot step at which each factor attempt of a span ended, testbench C
  import "DPI-C" function int mtn_tb_span_steps(
    input  int handle,
    input  int span,
    output int steps [3]
  );
  // Largest entry of L^-1 (R + load I) L^-H - I of a span, by the model
  import "DPI-C" function real mtn_scenario_span_whitening_error(
    input int handle,
    input int span
  );
  // Double path of a group: X, K, W and the SINR of each layer
  import "DPI-C" function int mtn_scenario_double_filter(
    input  int  handle,
    input  int  group,
    output real inverse[512],
    output real gain   [512],
    output real filter [2048],
    output real sinr   [16]
  );
  // Double path of an uplink RE: its LLRs in codes before saturation and
  // the coordinates of each layer in units of d_m
  import "DPI-C" function int mtn_scenario_double_re(
    input  int  handle,
    input  int  symbol,
    input  int  subcarrier,
    output real llrs       [128],
    output real coordinates[32]
  );
  import "DPI-C" function int mtn_scenario_check(input int handle);
  import "DPI-C" function int mtn_scenario_check_partial(input int handle);
  import "DPI-C" function int mtn_scenario_sign_errors(input int handle);
  import "DPI-C" function int unsigned mtn_noise_field_for_snr(input int snr_centi_db);
  import "DPI-C" function void mtn_scenario_release(input int handle);
  import "DPI-C" function int mtn_scenario_expected_status(input int handle);
  import "DPI-C" function int mtn_scenario_summary(
    input  int handle,
    output int groups,
    output int retries,
    output int failures,
    output int flags
  );

  import "DPI-C" function int mtn_scenario_group_report(
    input  int          handle,
    input  int          group,
    output int unsigned words [16]
  );

  // Downlink figures from the written antenna samples, testbench C
  import "DPI-C" function int mtn_tb_downlink_quality(
    input  int unsigned geometry         [12],
    output int          leakage_centi_db,
    output int          power_centi_db,
    output int          residual_centi_db,
    output int          skipped
  );

  // Fitted precoder column power per layer of one group, testbench C
  import "DPI-C" function int mtn_tb_downlink_layer_power(
    input  int unsigned geometry[12],
    input  int          group,
    output real         power   [16]
  );

  // Downlink figures of the bit-true model (source 1) or of the image (2)
  import "DPI-C" function int mtn_scenario_downlink_quality(
    input  int handle,
    input  int source,
    output int leakage_centi_db,
    output int power_centi_db,
    output int spread_centi_db
  );

  // Channel kinds of the model
  localparam int ChannelRayleigh = 0;
  localparam int ChannelCollinear = 1;
  localparam int ChannelZeroCol = 2;
  localparam int ChannelSaturate = 3;
  localparam int ChannelZeroOne = 5;
  localparam int ChannelZeroTwo = 6;
  localparam int ChannelWeakOne = 7;

  // Covariance kinds of an IRC scenario
  localparam int CovEstimated = 0;
  localparam int CovIdentity = 1;
  localparam int CovTrue = 2;
  localparam int CovOneRetry = 3;
  localparam int CovFails = 4;
  localparam int CovTwoRetries = 5;
  localparam int CovSaturateWorking = 6;
  localparam int CovSaturateInput = 7;

  // Interference and loading of IRC test jobs
  localparam int unsigned IrcInterferers = 2;
  localparam int IrcInrCentiDb = 2000;
  localparam int unsigned IrcCovLoadStep = 16'h0040;

  // The model adds no noise at or above this SNR
  localparam int SnrNoiseless = 20000;

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegVersion = 12'h004;
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00C;
  localparam logic [11:0] RegIrqEnable = 12'h010;
  localparam logic [11:0] RegIrqStatus = 12'h014;
  localparam logic [11:0] RegSampleLead = 12'h018;
  localparam logic [11:0] RegEstimateLead = 12'h01C;
  localparam logic [11:0] RegPushConfig = 12'h020;
  localparam logic [11:0] RegPushDeadline = 12'h024;
  localparam logic [11:0] RegPushDescriptor = 12'h028;
  localparam logic [11:0] RegAbort = 12'h02C;
  localparam logic [11:0] RegCompletionCount = 12'h030;
  localparam logic [11:0] RegCompletionWord0 = 12'h034;
  localparam logic [11:0] RegCompletionWord1 = 12'h038;
  localparam logic [11:0] RegCompletionWord2 = 12'h03C;
  localparam logic [11:0] RegCompletionPop = 12'h040;
  localparam logic [11:0] RegJobCount = 12'h044;
  localparam logic [11:0] RegErrorCount = 12'h048;
  localparam logic [11:0] RegRetryCount = 12'h04C;
  localparam logic [11:0] RegFailureCount = 12'h050;
  localparam logic [11:0] RegFallbackCount = 12'h054;
  localparam logic [11:0] RegDeadlineMissCount = 12'h058;
  localparam logic [11:0] RegCovRetryCount = 12'h05C;
  localparam logic [11:0] RegCovFallbackCount = 12'h060;
  localparam logic [11:0] RegIrcLead = 12'h064;
  localparam logic [11:0] RegFactorLead = 12'h068;
  localparam logic [11:0] RegTemplateBase = 12'h100;
  localparam int unsigned TemplateBytes = 64;
  localparam int unsigned TemplateCommitWord = 15;
  localparam int unsigned TemplateWords = 9;
  localparam int unsigned TemplateIrcWord = 8;

  localparam logic [31:0] IdValue = 32'h4D54_4E31;
  localparam logic [31:0] VersionValue = 32'h0001_0001;

  // CTRL bits
  localparam int unsigned CtrlDrain = 0;
  localparam int unsigned CtrlQuiesce = 1;
  localparam int unsigned CtrlFlush = 2;

  // STATUS fields
  localparam int unsigned StatusBusy = 0;
  localparam int unsigned StatusDrained = 1;
  localparam int unsigned StatusQuiesced = 2;
  localparam int unsigned StatusQueuedLo = 8;
  localparam int unsigned StatusReservLo = 16;

  // IRQ_STATUS bits
  localparam int unsigned IrqJobDone = 0;
  localparam int unsigned IrqJobError = 1;
  localparam int unsigned IrqPushRefused = 2;
  localparam int unsigned IrqDescError = 3;
  localparam int unsigned IrqReadError = 4;
  localparam int unsigned IrqWriteError = 5;
  localparam int unsigned IrqDrained = 6;
  localparam int unsigned IrqQuiesced = 7;
  localparam int unsigned IrqAbortIgnored = 8;
  localparam int unsigned IrqDeadlineMiss = 9;

  // Group report bytes
  localparam int unsigned ReportFlagsByte = 2;
  localparam int unsigned ReportMaskByte = 4;
  localparam int unsigned ReportRetryLo = 4;
  localparam int unsigned ReportFailedBit = 6;
  localparam int unsigned ReportIrcByte = 48;
  localparam int unsigned ReportIrcWhitened = 0;
  localparam int unsigned ReportIrcRetryLo = 1;
  localparam int unsigned ReportIrcFailed = 3;

  // A failed span was restarted twice before it failed
  localparam int unsigned CovMaxRetries = 2;

  // ===========================================================================
  // Run state shared by the testbench modules
  // ===========================================================================

  longint unsigned cycle_count = 0;
  int unsigned error_count = 0;

  function automatic void tb_error(string message);
    error_count++;
    $display("ERROR: [%0d] %s", cycle_count, message);
  endfunction

  function automatic void tb_info(string message);
    $display("INFO:  [%0d] %s", cycle_count, message);
  endfunction

  // Measurements whose miss is a known issue, named in +KNOWN_MISS=name,..
  string known_misses[$];
  bit    known_misses_read = 1'b0;

  function automatic bit known_miss(string name);
    string list;
    int    start = 0;

    if (!known_misses_read) begin
      known_misses_read = 1'b1;
      if ($value$plusargs("KNOWN_MISS=%s", list)) begin
        for (int i = 0; i <= list.len(); i++) begin
          if (i < list.len() && list[i] != ",") continue;
          if (i > start) known_misses.push_back(list.substr(start, i - 1));
          start = i + 1;
        end
      end
    end
    foreach (known_misses[i]) if (known_misses[i] == name) return 1'b1;
    return 1'b0;
  endfunction

  // A miss of a listed measurement is tagged and does not count as an error
  function automatic void measure_missed(string name, real value, real limit);
    if (known_miss(name)) $display("KNOWN-MISS %s %0.2f %0.2f", name, value, limit);
    else error_count++;
  endfunction

  function automatic bit measure(string name, real value, real limit);
    bit pass = value <= limit;
    $display("MEASURE %s %0.1f %0.1f %s", name, value, limit, pass ? "PASS" : "FAIL");
    if (!pass) measure_missed(name, value, limit);
    return pass;
  endfunction

  function automatic bit measure_at_least(string name, real value, real limit);
    bit pass = value >= limit;
    $display("MEASURE %s %0.2f %0.2f %s", name, value, limit, pass ? "PASS" : "FAIL");
    if (!pass) measure_missed(name, value, limit);
    return pass;
  endfunction

  // ===========================================================================
  // Test stimulus random numbers
  // ===========================================================================

  // A small generator of our own keeps a seed's cases identical in every
  // simulator, which $urandom does not promise.
  int unsigned rng_state = 32'h1234_5678;

  function automatic void rng_seed(int unsigned seed);
    rng_state = seed * 32'h9E37_79B9 + 32'h6D2B_79F5;
    if (rng_state == 0) rng_state = 1;
  endfunction

  function automatic int unsigned rng_next();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned rng_range(int unsigned low, int unsigned high);
    return low + (rng_next() % (high - low + 1));
  endfunction

  // ===========================================================================
  // Memory regions of jobs
  // ===========================================================================

  localparam int unsigned RegionStart = 32'h0010_0000;
  int unsigned next_region = RegionStart;

  function automatic int unsigned align_up(int unsigned value, int unsigned alignment);
    return (value + alignment - 1) / alignment * alignment;
  endfunction

  `include "mtn_job.sv"

  // Jobs by descriptor address, so the tracker can tell which job a
  // descriptor fetch starts
  mtn_job jobs_by_descriptor[int unsigned];

  `include "mtn_scoreboard.sv"

endpackage
