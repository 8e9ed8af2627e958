// =============================================================================
// mtn_tests_maxlog.svh
// LLRs against the max-log values of the double path
// =============================================================================

// Agreement of a written LLR with the double path's value, in codes
localparam real MaxlogToleranceCodes = 1.5;
localparam real MaxlogToleranceShare = 0.02;

// A double value at or beyond the byte's range is saturated and not compared
localparam real MaxlogSaturation = 127.0;

// Fewest compared LLRs in each decision region of each bit
localparam int unsigned MaxlogRegionLeast = 8;

localparam int unsigned MaxlogRecordBytes = 128;
localparam int unsigned MaxlogBits = 4;
localparam int unsigned MaxlogSteps = 8;

typedef struct {
  int unsigned compared;
  int unsigned saturated;
  int unsigned beyond;
  real         worst_difference;
  real         worst_value;
  real         worst_excess;
  int unsigned regions[MaxlogBits][2][MaxlogSteps];
} maxlog_counts_t;

// Step j of bit k of an axis at coordinate u, in units of d_m, and the side
// of the bit's nearest boundary (0 where the bit is more likely 0)
function automatic void maxlog_region(real u, int unsigned levels, int unsigned level,
                                      output int unsigned step, output int unsigned side);
  real distance = u;
  real magnitude;
  int unsigned widest = 1 << (levels - level - 1);

  for (int unsigned k = 1; k <= level; k++)
    distance = real'(1 << (levels - k)) - (distance < 0.0 ? -distance : distance);
  magnitude = distance < 0.0 ? -distance : distance;
  step = int'($floor(magnitude / 2.0)) + 1;
  if (step > widest) step = widest;
  side = distance < 0.0;
endfunction

// Every LLR of the job against the double path of its RE
function automatic void maxlog_compare(mtn_job job, inout maxlog_counts_t counts);
  real coordinates[32];
  real ideal[MaxlogRecordBytes];

  for (int unsigned t = 0; t < job.symbol_count; t++)
    for (int unsigned k = 0; k < job.subcarrier_count; k++) begin
      int unsigned  group = k / job.group_size;
      byte unsigned mask = mtn_mem_read_byte(job.report_base + 64 * group + ReportMaskByte);
      int           result = mtn_scenario_double_re(job.handle, t, k, ideal, coordinates);

      if (result != int'(job.record_bytes())) begin
        tb_error($sformatf("%s: no double path for symbol %0d subcarrier %0d (%0d)",
                           job.describe(), t, k, result));
        continue;
      end
      for (int unsigned m = 0; m < job.layers; m++) begin
        int unsigned levels = 1 + job.modulation[m];
        int unsigned offset = job.layer_offset(m);

        if (mask[m]) continue;
        for (int unsigned b = 0; b < 2 * levels; b++) begin
          real         value = ideal[offset+b];
          real         magnitude = value < 0.0 ? -value : value;
          byte         llr = byte'(mtn_mem_read_byte(job.record_addr(t, k) + offset + b));
          real         difference = real'(llr) - value;
          real         excess;
          int unsigned step;
          int unsigned side;

          if (magnitude >= MaxlogSaturation) begin
            counts.saturated++;
            continue;
          end
          if (difference < 0.0) difference = -difference;
          excess = difference - (MaxlogToleranceCodes + MaxlogToleranceShare * magnitude);
          if (counts.compared == 0 || excess > counts.worst_excess) begin
            counts.worst_excess     = excess;
            counts.worst_difference = difference;
            counts.worst_value      = value;
          end
          if (excess > 0.0 && ++counts.beyond <= 8)
            tb_info($sformatf("%s: symbol %0d subcarrier %0d layer %0d byte %0d: %0d, max-log %0.2f",
                              job.describe(), t, k, m, b, llr, value));
          counts.compared++;
          maxlog_region(coordinates[2*m+b%2], levels, b / 2, step, side);
          counts.regions[b/2][side][step-1]++;
        end
      end
    end
endfunction

// Least count over the regions of a modulation, and the counts in one line
function automatic int unsigned maxlog_regions(maxlog_counts_t counts, int unsigned levels,
                                               output string listing);
  int unsigned least = '1;

  listing = "";
  for (int unsigned level = 0; level < levels; level++) begin
    listing = {listing, $sformatf(" b%0d", level)};
    for (int unsigned side = 0; side < 2; side++)
      for (int unsigned step = 1; step <= (1 << (levels - level - 1)); step++) begin
        int unsigned count = counts.regions[level][side][step-1];
        listing = {listing, $sformatf(" %s%0d:%0d", side ? "-" : "+", step, count)};
        if (count < least) least = count;
      end
  end
  return least;
endfunction

// ===========================================================================
// Max-log LLRs of 16-, 64- and 256-QAM
// ===========================================================================

// Uplink, N = 32, M = 2, Cholesky, 28 dB per antenna and layer. At an
// llr_scale of 1/256 the outer points of every modulation stay mostly below
// saturation, so each region of each bit is compared.
task automatic test_maxlog();
  int unsigned modulations[3] = '{Mod16Qam, Mod64Qam, Mod256Qam};
  string       names      [3] = '{"16qam", "64qam", "256qam"};

  watchdog_limit = 400_000;
  setup_block();
  foreach (modulations[index]) begin
    mtn_job         job = new_job({"maxlog_", names[index]}, Ant32, 2, 6, modulations[index], 2, 96);
    maxlog_counts_t counts;
    string          listing;
    int unsigned    least;

    counts                = '{default: 0};
    job.inverse_mode      = INV_CHOLESKY;
    job.channel_kind      = ChannelRayleigh;
    job.snr_centi_db      = 2800;
    job.llr_scale         = 16'h0001;
    job.template_index    = index;
    prepare(job);
    run_single(job);

    maxlog_compare(job, counts);
    least = maxlog_regions(counts, 1 + modulations[index], listing);
    tb_info($sformatf("%s: %0d LLRs compared, %0d beyond the tolerance, %0d saturated",
                      job.describe(), counts.compared, counts.beyond, counts.saturated));
    if (counts.compared == 0) tb_error($sformatf("%s: no LLR compared", job.describe()));
    $display("MEASURE maxlog_%s_worst_difference %0.2f at %0.2f none REPORTED", names[index],
             counts.worst_difference, counts.worst_value);
    $display("MEASURE maxlog_%s_regions%s none REPORTED", names[index], listing);
    void'(measure($sformatf("maxlog_%s_excess", names[index]), counts.worst_excess, 0.0));
    void'(measure_at_least($sformatf("maxlog_%s_least_region", names[index]), real'(least),
                           real'(MaxlogRegionLeast)));
  end
endtask
