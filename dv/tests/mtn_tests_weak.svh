// =============================================================================
// mtn_tests_weak.svh
// Erased layers with a weak channel column
// =============================================================================

// Report SINR words, layer i at byte 16 + 2i
localparam int unsigned ReportSinrByte = 16;

// Largest diagonal mantissa of A that the series erases
localparam longint SeriesFloor = 16;

// The leak of a weak column bounds the SINR of the layer it copies. The
// margin covers the rounding of G, Y, K and the SINR word.
localparam real LeakMarginDb = 0.5;

// Least |G_pw|^2 / (G_pp G_ww) of a weak column and its partner, below
// which the leak bound does not apply
localparam real CollinearShare = 0.98;

// Least gap between the leak bound and the SINR of a zeroed gain column
localparam real RuleSeparationDb = 3.0;

localparam int WeakSnrCentiDb = 4000;

// llr_scale of the series jobs, 1/64 in Q8.8. At 1.0 the LLRs of a 42 dB
// layer saturate under either rule, and only the report would differ.
localparam int unsigned WeakLlrScale = 16'h0004;

typedef struct {
  int unsigned weak_groups;
  int unsigned bound_checks;
  int unsigned separating;
  bit          any_mask;
} weak_counts_t;

// ===========================================================================
// Channel in memory
// ===========================================================================

// Exact G = H^H H of one group from the estimates in the image
function automatic void image_gram(mtn_job job, int unsigned group, output longint gram_re[16][16],
                                   output longint gram_im[16][16]);
  longint part_i[16];
  longint part_q[16];

  gram_re = '{default: 0};
  gram_im = '{default: 0};
  for (int unsigned n = 0; n < job.antennas(); n++) begin
    for (int unsigned m = 0; m < job.layers; m++) begin
      int unsigned address = job.estimate_base + group * job.group_stride + 64 * n + 4 * m;
      logic [31:0] word = {
        mtn_mem_read_byte(address + 3),
        mtn_mem_read_byte(address + 2),
        mtn_mem_read_byte(address + 1),
        mtn_mem_read_byte(address)
      };
      part_i[m] = longint'($signed(word[15:0]));
      part_q[m] = longint'($signed(word[31:16]));
    end
    for (int unsigned i = 0; i < job.layers; i++)
    for (int unsigned j = 0; j < job.layers; j++) begin
      gram_re[i][j] += part_i[i] * part_i[j] + part_q[i] * part_q[j];
      gram_im[i][j] += part_i[i] * part_q[j] - part_q[i] * part_i[j];
    end
  end
endfunction

function automatic int highest_bit(longint value);
  for (int b = 62; b >= 0; b--) if (value[b]) return b;
  return -1;
endfunction

function automatic longint round_shift(longint value, int shift);
  if (shift > 0) return (value + (longint'(1) <<< (shift - 1))) >>> shift;
  return value <<< -shift;
endfunction

// Layers whose diagonal of the normalized A lies at or below the series
// floor, with A formed and normalized as in the Gram array
function automatic int unsigned floor_layers(mtn_job job, longint gram_re[16][16]);
  longint      es = job.downlink ? 'h8000 : longint'(job.es);
  longint      diagonal[16];
  longint      largest = 0;
  int          shift;
  int unsigned mask = 0;

  for (int unsigned m = 0; m < job.layers; m++) begin
    diagonal[m] = es * gram_re[m][m] + longint'(job.noise) * 128;
    if (diagonal[m] > largest) largest = diagonal[m];
  end
  if (largest == 0) return (1 << job.layers) - 1;
  shift = highest_bit(largest) - 16;
  for (int unsigned m = 0; m < job.layers; m++)
  if (round_shift(diagonal[m], shift) <= SeriesFloor) mask[m] = 1'b1;
  return mask;
endfunction

// A zero word reads as -100 dB and an infinite SINR as the largest word
function automatic real sinr_word_db(int unsigned word);
  int unsigned exponent = word >> 11;
  real         value;

  if (exponent == 0) return -100.0;
  value = (1.0 + real'(word & 'h7FF) / 2048.0) * (2.0 ** (real'(exponent) - 16.0));
  return 10.0 * $log10(value);
endfunction

function automatic int unsigned sinr_word(byte unsigned bytes[64], int unsigned layer);
  return bytes[ReportSinrByte+2*layer] | bytes[ReportSinrByte+2*layer+1] << 8;
endfunction

// ===========================================================================
// Group checks
// ===========================================================================

// The erased-layer mask of the block and of the model against the floor,
// and for uplink the LLRs of every layer and the SINR of the layer that a
// weak column copies. K_pw / K_pp equals G_pw / G_pp for a collinear weak
// column, so the SINR of partner p cannot exceed G_pp^2 / |G_pw|^2 while
// column w of K is kept.
function automatic void check_weak_group(mtn_job job, int unsigned group,
                                         inout weak_counts_t counts);
  longint       gram_re       [16][16];
  longint       gram_im       [16][16];
  int unsigned  expected      [16];
  byte unsigned model_bytes   [64];
  byte unsigned seen_bytes    [64];
  int unsigned  all_layers = (1 << job.layers) - 1;
  int unsigned  at_floor;
  int unsigned  weak_layers;
  int unsigned  kept;
  int unsigned  model_mask;
  int unsigned  seen_mask;
  bit           seen_failed;
  real          top_db = sinr_word_db('hFFFF);

  if (mtn_scenario_group_report(job.handle, group, expected) != 0) begin
    tb_error($sformatf("%s: group %0d has no model report", job.describe(), group));
    return;
  end
  foreach (model_bytes[b]) model_bytes[b] = expected[b/4] >> (8 * (b % 4));
  foreach (seen_bytes[b]) seen_bytes[b] = report_byte(job, group, b);
  model_mask  = model_bytes[ReportMaskByte] | model_bytes[ReportMaskByte+1] << 8;
  seen_mask   = seen_bytes[ReportMaskByte] | seen_bytes[ReportMaskByte+1] << 8;
  seen_failed = seen_bytes[ReportFlagsByte] >> ReportFailedBit & 1;

  image_gram(job, group, gram_re, gram_im);
  at_floor    = floor_layers(job, gram_re);
  weak_layers = at_floor & ~zero_columns(job, group);
  kept        = all_layers & ~at_floor;

  // Masks against the floor
  expect_hex(job, group, "model's erased-layer mask", at_floor, model_mask);
  expect_hex(job, group, "erased-layer mask", at_floor, seen_mask);
  expect_hex(job, group, "failed bit", at_floor == all_layers, seen_failed);
  counts.any_mask |= seen_mask != 0;
  if (weak_layers == 0) return;
  counts.weak_groups++;
  if (job.downlink) return;

  // LLRs
  for (int unsigned m = 0; m < job.layers; m++) begin
    int unsigned nonzero = nonzero_llrs(job, group, m);
    if (at_floor[m] && nonzero != 0)
      tb_error($sformatf(
               "%s: group %0d erased layer %0d has %0d nonzero LLRs",
               job.describe(),
               group,
               m,
               nonzero
               ));
    if (!at_floor[m] && nonzero == 0)
      tb_error($sformatf(
               "%s: group %0d kept layer %0d has only zero LLRs", job.describe(), group, m));
  end

  // Leak into the partner
  for (int unsigned w = 0; w < job.layers; w++) begin
    int  partner = -1;
    real best = 0.0;
    real weak_energy = real'(gram_re[w][w]);
    real cross_energy;
    real partner_energy;
    real bound_db;
    real seen_db;
    real model_db;
    real zeroed_db;

    if (!weak_layers[w]) continue;
    for (int unsigned i = 0; i < job.layers; i++) begin
      real share;
      if (!kept[i]) continue;
      share = (real'(gram_re[i][w]) ** 2 + real'(gram_im[i][w]) ** 2) /
          (real'(gram_re[i][i]) * weak_energy);
      if (share > best) begin
        best    = share;
        partner = i;
      end
    end
    if (partner < 0) continue;
    if (best < CollinearShare) begin
      tb_error($sformatf(
               "%s: group %0d weak layer %0d is not collinear with a kept layer (share %0.4f)",
               job.describe(),
               group,
               w,
               best
               ));
      continue;
    end

    partner_energy = real'(gram_re[partner][partner]);
    cross_energy   = real'(gram_re[partner][w]) ** 2 + real'(gram_im[partner][w]) ** 2;
    bound_db       = 10.0 * $log10(partner_energy ** 2 / cross_energy);
    seen_db        = sinr_word_db(sinr_word(seen_bytes, partner));
    model_db       = sinr_word_db(sinr_word(model_bytes, partner));
    counts.bound_checks++;
    if (seen_db > bound_db + LeakMarginDb || model_db > bound_db + LeakMarginDb)
      tb_error($sformatf(
               "%s: group %0d layer %0d SINR %0.2f dB, model %0.2f dB, above the leak bound %0.2f dB of erased layer %0d",
               job.describe(),
               group,
               partner,
               seen_db,
               model_db,
               bound_db,
               w
               ));

    tb_info($sformatf(
            "%s: group %0d erased layer %0d, layer %0d SINR %0.2f dB, leak bound %0.2f dB",
            job.describe(),
            group,
            w,
            partner,
            seen_db,
            bound_db
            ));
    if (kept != 1 << partner) continue;

    // With the partner kept alone, a zeroed column leaves only the noise,
    // Es G_pp / N0
    zeroed_db = top_db;
    if (job.noise != 0)
      zeroed_db = 10.0 * $log10(real'(job.es) * partner_energy / (128.0 * real'(job.noise)));
    if (zeroed_db > top_db) zeroed_db = top_db;
    if (zeroed_db >= bound_db + RuleSeparationDb) counts.separating++;
    tb_info($sformatf(
            "%s: group %0d layer %0d SINR %0.2f dB with column %0d of K zeroed",
            job.describe(),
            group,
            partner,
            zeroed_db,
            w
            ));
  end
endfunction

// ===========================================================================
// Jobs
// ===========================================================================

// One job with weak columns in its odd groups: reports, record and
// counters. The scoreboard compares every output byte with the model.
task automatic run_weak_job(mtn_job job, bit expect_separating, inout weak_counts_t totals);
  counters_t    start_counts;
  counters_t    end_counts;
  mode_counts_t modes;
  weak_counts_t counts = '{default: 0};
  int           model_groups;
  int           model_retries;
  int           model_failures;
  int           model_flags;
  int           flags;

  read_counters(start_counts);
  run_single(job);
  modes = check_group_modes(job);
  read_counters(end_counts);
  if (modes.fallback != 0) tb_error("a group fell back with fallback disabled");

  for (int unsigned g = 0; g < job.group_count(); g++) check_weak_group(job, g, counts);

  // Stimulus
  if (counts.weak_groups != job.group_count() / 2)
    tb_error($sformatf(
             "%s: %0d groups erased a layer whose column is not zero, the scenario has %0d",
             job.describe(),
             counts.weak_groups,
             job.group_count() / 2
             ));
  if (expect_separating && counts.separating != counts.weak_groups)
    tb_error($sformatf(
             "%s: the two gain column rules are apart in %0d of %0d groups",
             job.describe(),
             counts.separating,
             counts.weak_groups
             ));

  // Completion record
  void'(mtn_scenario_summary(job.handle, model_groups, model_retries, model_failures, model_flags));
  flags = scoreboard.flags_of(job.tag);
  if (flags < 0) begin
    tb_error($sformatf("%s: no completion record", job.describe()));
  end else begin
    expect_value(job, "record flag 2", 1, flags[FlagErasedLayer]);
    expect_value(job, "record flag 2 against the reports", counts.any_mask, flags[FlagErasedLayer]);
    expect_value(job, "model's flag 2", 1, model_flags[FlagErasedLayer]);
  end
  expect_value(job, "record failed groups", 0, scoreboard.last_failures);

  // Counters
  expect_value(job, "JOB_COUNT increment", 1, end_counts.jobs - start_counts.jobs);
  expect_value(job, "ERROR_COUNT increment", 0, end_counts.errors - start_counts.errors);
  expect_value(job, "RETRY_COUNT increment", model_retries,
               end_counts.retries - start_counts.retries);
  expect_value(job, "FAILURE_COUNT increment", 0, end_counts.failures - start_counts.failures);
  expect_value(job, "FALLBACK_COUNT increment", 0, end_counts.fallbacks - start_counts.fallbacks);
  expect_value(job, "DEADLINE_MISS_COUNT increment", 0,
               end_counts.deadline_misses - start_counts.deadline_misses);

  tb_info($sformatf(
          "%s: %0d groups with a weak layer erased, %0d SINR bounds, %0d groups apart under the two rules, flags 0x%03x",
          job.describe(),
          counts.weak_groups,
          counts.bound_checks,
          counts.separating,
          flags
          ));
  totals.weak_groups += counts.weak_groups;
  totals.bound_checks += counts.bound_checks;
  totals.separating += counts.separating;
endtask

// A weak copy of layer 0 in the odd groups falls under the series floor, so
// its layer is erased while its column of G is not zero. Its column of K
// then carries the leak into layer 0, which a zeroed column would hide.
// The downlink job checks the erasure alone, because column w of K reaches
// no downlink output.
task automatic test_erased_gain_column();
  mtn_job       jobs   [4];
  weak_counts_t totals = '{default: 0};

  watchdog_limit = 400_000;
  jobs[0] = mode_job("weak_gain_k2", INV_NEUMANN, Ant16, 2, 4, Mod16Qam, 2, 24);
  jobs[1] = mode_job("weak_gain_k3", INV_NEUMANN, Ant64, 4, 6, Mod64Qam, 2, 36);
  jobs[2] = mode_job("weak_gain_matched", INV_MATCHED, Ant32, 2, 4, ModQpsk, 1, 24);
  jobs[3] = downlink_job("weak_gain_dl", INV_NEUMANN, Ant32, 4, 6, 2, 24);
  jobs[0].llr_scale     = WeakLlrScale;
  jobs[1].llr_scale     = WeakLlrScale;
  jobs[1].neumann_terms = 3;
  jobs[3].noise         = 0;
  jobs[3].noise_given   = 1'b1;
  foreach (jobs[j]) begin
    jobs[j].channel_kind   = ChannelWeakOne;
    jobs[j].snr_centi_db   = WeakSnrCentiDb;
    jobs[j].template_index = j;
    prepare(jobs[j]);
  end
  setup_block();

  run_weak_job(jobs[0], 1'b1, totals);
  run_weak_job(jobs[1], 1'b0, totals);
  run_weak_job(jobs[2], 1'b1, totals);
  run_weak_job(jobs[3], 1'b0, totals);
  tb_info($sformatf(
          "%0d groups with a weak layer erased, %0d SINR bounds checked, %0d groups apart under the two rules",
          totals.weak_groups,
          totals.bound_checks,
          totals.separating
          ));
endtask
