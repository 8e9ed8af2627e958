// =============================================================================
// mtn_job.sv
// One job: template, descriptor, layout and scenario
// =============================================================================

class mtn_job;

  // ===========================================================================
  // Template fields
  // ===========================================================================

  bit              downlink               = 1'b0;
  int unsigned     antenna_code           = 0;
  int unsigned     layers                 = 2;
  int unsigned     group_size             = 6;
  int unsigned     modulation        [16] = '{default: 0};
  int unsigned     inverse_mode           = 2;
  int unsigned     neumann_terms          = 2;
  bit              fallback_enable        = 1'b0;
  bit              deadline_flag_only     = 1'b0;
  int unsigned     es                     = 16'h8000;
  int unsigned     noise                  = 0;
  int unsigned     load_step              = 16'h0040;
  int unsigned     mu_min                 = 16'h0080;
  int unsigned     neumann_level          = 16'h0100;
  int unsigned     neumann_tau            = 16'h1000;
  int unsigned     llr_scale              = 16'h0100;
  int unsigned     power_target           = 0;
  bit              irc_enable             = 1'b0;
  int unsigned     span_length            = 0;
  int unsigned     cov_load_step          = 0;

  // ===========================================================================
  // Descriptor fields
  // ===========================================================================

  int unsigned     first_subcarrier       = 0;
  int unsigned     subcarrier_count       = 24;
  int unsigned     symbol_count           = 2;
  int unsigned     sample_base;
  int unsigned     sample_stride;
  int unsigned     estimate_base;
  int unsigned     group_stride;
  int unsigned     output_base;
  int unsigned     output_stride;
  int unsigned     report_base;
  int unsigned     covariance_base        = 0;
  int unsigned     span_stride            = 0;
  int unsigned     descriptor_addr;
  bit              reports_enabled        = 1'b1;

  // ===========================================================================
  // Scenario and push
  // ===========================================================================

  int unsigned     seed                   = 1;
  int              channel_kind           = ChannelRayleigh;
  int              snr_centi_db           = 2500;
  int              interferers            = 0;
  int              inr_centi_db           = 2000;
  int              cov_kind               = CovEstimated;
  bit              noise_given            = 1'b0;
  int              handle                 = -1;
  int              expected_status        = -1;
  int unsigned     allowed_statuses       = 0;
  bit              writes_on_error        = 1'b0;
  int unsigned     tag                    = 0;
  int unsigned     template_index         = 0;
  int unsigned     deadline               = 200_000;
  longint unsigned push_cycle;
  string           name                   = "job";

  // ===========================================================================
  // Geometry
  // ===========================================================================

  function int unsigned antennas();
    return 16 << antenna_code;
  endfunction

  // LLR record of an uplink RE, or antenna samples of a downlink RE
  function int unsigned record_bytes();
    int unsigned total = 0;
    if (downlink) return 4 * antennas();
    for (int m = 0; m < int'(layers) && m < 16; m++) total += 2 + 2 * modulation[m];
    return total;
  endfunction

  // Samples of an uplink RE, or the layer-symbol beat of a downlink RE
  function int unsigned input_bytes();
    return downlink ? AxiBeatBytes : 4 * antennas();
  endfunction

  function int unsigned group_count();
    return (subcarrier_count + group_size - 1) / group_size;
  endfunction

  function int unsigned resource_elements();
    return subcarrier_count * symbol_count;
  endfunction

  function int unsigned output_bytes();
    return resource_elements() * record_bytes() + (report_base != 0 ? 64 * group_count() : 0);
  endfunction

  // Covariance spans of an IRC job, each a run of span_length groups
  function int unsigned span_count();
    if (span_length == 0) return 0;
    return (group_count() + span_length - 1) / span_length;
  endfunction

  // Beats of one span: row n of R takes ceil((n + 1) / 16) beats
  function int unsigned span_beats();
    int unsigned total = 0;
    for (int unsigned n = 0; n < antennas(); n++) total += n / 16 + 1;
    return total;
  endfunction

  function int unsigned span_of_group(int unsigned group);
    return span_length == 0 ? 0 : group / span_length;
  endfunction

  function int unsigned span_first_group(int unsigned span);
    return span * span_length;
  endfunction

  // Span whose covariance holds this byte address, or -1
  function int covariance_span(int unsigned addr);
    longint offset = longint'(addr) - longint'(covariance_base);
    longint span;

    if (!irc_enable || span_stride == 0 || offset < 0) return -1;
    span = offset / span_stride;
    if (span >= span_count() || offset % span_stride >= AxiBeatBytes * span_beats()) return -1;
    return int'(span);
  endfunction

  // Group whose channel estimate holds this byte address, or -1
  function int estimate_group(int unsigned addr);
    longint offset = longint'(addr) - longint'(estimate_base);
    longint group;

    if (group_stride == 0 || offset < 0) return -1;
    group = offset / group_stride;
    if (group >= group_count() || offset % group_stride >= AxiBeatBytes * antennas()) return -1;
    return int'(group);
  endfunction

  function void set_modulation(int unsigned code);
    foreach (modulation[m]) modulation[m] = code;
  endfunction

  function string describe();
    return $sformatf(
        "%s tag %0d: %s mode %0d N %0d M %0d S %0d T %0d K %0d first %0d R %0d%s",
        name,
        tag,
        downlink ? "DL" : "UL",
        inverse_mode,
        antennas(),
        layers,
        group_size,
        symbol_count,
        subcarrier_count,
        first_subcarrier,
        record_bytes(),
        irc_enable ? $sformatf(" IRC span %0d", span_length) : ""
    );
  endfunction

  // ===========================================================================
  // Layout in memory
  // ===========================================================================

  // Lays the job out from the next free region. A nonzero skew moves every
  // base by a multiple of 64 bytes so that chunks cross 4 KB boundaries.
  function void place(int unsigned skew_beats = 0, int unsigned pad_beats = 0);
    int unsigned bytes_n = input_bytes();
    int unsigned groups = group_count();
    int unsigned cursor = next_region;
    int unsigned min_beat = 64;

    descriptor_addr = cursor;
    cursor += 4096;

    estimate_base = cursor + 64 * skew_beats;
    group_stride  = 64 * antennas() + 64 * pad_beats;
    cursor        = align_up(estimate_base + groups * group_stride, 4096);

    sample_base   = cursor + 64 * skew_beats;
    sample_stride = align_up(subcarrier_count * bytes_n, min_beat) + 64 * pad_beats;
    cursor        = align_up(sample_base + symbol_count * sample_stride, 4096);

    output_base   = cursor + 64 * skew_beats;
    output_stride = align_up(subcarrier_count * record_bytes(), min_beat) + 64 * pad_beats;
    cursor        = align_up(output_base + symbol_count * output_stride, 4096);

    report_base   = reports_enabled ? cursor + 64 * skew_beats : 0;
    cursor        = align_up(cursor + 64 * skew_beats + 64 * groups, 4096) + 4096;

    // Covariance spans after the reports, one stride apart
    if (irc_enable) begin
      covariance_base = cursor + 64 * skew_beats;
      span_stride     = 64 * span_beats() + 64 * pad_beats;
      cursor = align_up(covariance_base + span_count() * span_stride, 4096) + 4096;
    end

    next_region   = cursor;
  endfunction

  // ===========================================================================
  // Register and memory words
  // ===========================================================================

  function void template_words(output int unsigned words[TemplateWords]);
    words[0] = {
      13'd0,
      deadline_flag_only,
      fallback_enable,
      neumann_terms[1:0],
      inverse_mode[2:0],
      group_size[3:0],
      layers[4:0],
      antenna_code[1:0],
      downlink
    };
    words[1] = 0;
    for (int m = 0; m < 16; m++) words[1] |= (modulation[m] & 3) << (2 * m);
    words[2] = es & 16'hFFFF;
    words[3] = noise;
    words[4] = (mu_min << 16) | (load_step & 16'hFFFF);
    words[5] = (neumann_tau << 16) | (neumann_level & 16'hFFFF);
    words[6] = llr_scale & 16'hFFFF;
    words[7] = power_target;
    words[8] = ((cov_load_step & 16'hFFFF) << 16) | ((span_length & 5'h1F) << 8) | irc_enable;
  endfunction

  function void descriptor_words(output int unsigned words[16]);
    words    = '{default: 0};
    words[0] = ((subcarrier_count & 12'hFFF) << 16) | (first_subcarrier & 12'hFFF);
    words[1] = symbol_count & 4'hF;
    words[2] = sample_base;
    words[3] = sample_stride;
    words[4] = estimate_base;
    words[5] = group_stride;
    words[6] = output_base;
    words[7] = output_stride;
    words[8] = report_base;
    words[9] = covariance_base;
    words[10] = span_stride;
  endfunction

  // Builds the scenario in the image. A refused scenario still gets its
  // descriptor written, so a descriptor check can be exercised with it.
  function int build();
    int unsigned template_image  [TemplateWords];
    int unsigned descriptor_image[16];

    template_words(template_image);
    descriptor_words(descriptor_image);
    if (irc_enable || interferers != 0 || cov_kind != CovEstimated)
      mtn_scenario_set_irc(interferers, inr_centi_db, cov_kind);
    handle = mtn_scenario_build(seed, template_image, descriptor_image, descriptor_addr,
                                channel_kind, snr_centi_db);
    if (handle < 0) mtn_mem_poke_beat(descriptor_addr, descriptor_image);
    return handle;
  endfunction

  // ===========================================================================
  // Addresses of one record
  // ===========================================================================

  function int unsigned record_addr(int unsigned symbol, int unsigned subcarrier);
    return output_base + symbol * output_stride + subcarrier * record_bytes();
  endfunction

  function int unsigned sample_addr(int unsigned symbol, int unsigned subcarrier);
    return sample_base + symbol * sample_stride + subcarrier * input_bytes();
  endfunction

  // ===========================================================================
  // Output regions
  // ===========================================================================

  // Region of a byte among the requested records and reports: the symbol
  // row of a record byte, ReportRegion for a report byte, or NoRegion
  localparam int NoRegion = -1;
  localparam int ReportRegion = -2;

  function int output_region(int unsigned addr);
    longint offset;
    longint row;

    if (report_base != 0) begin
      offset = longint'(addr) - longint'(report_base);
      if (offset >= 0 && offset < 64 * longint'(group_count())) return ReportRegion;
    end
    offset = longint'(addr) - longint'(output_base);
    if (offset < 0 || output_stride == 0) return NoRegion;
    row = offset / output_stride;
    if (row < symbol_count && offset % output_stride < subcarrier_count * record_bytes())
      return int'(row);
    return NoRegion;
  endfunction

  function bit owns_output(int unsigned addr);
    return output_region(addr) != NoRegion;
  endfunction

  // Regions are contiguous, so both ends in one region cover the span
  function bit owns_span(int unsigned first, int unsigned last);
    int region = output_region(first);
    return region != NoRegion && region == output_region(last);
  endfunction

  // Bytes of the records and reports written at least once
  function int unsigned written_output_bytes();
    int unsigned total = 0;
    int unsigned bytes = subcarrier_count * record_bytes();

    for (int unsigned t = 0; t < symbol_count && t < MaxSymbols; t++)
    for (int unsigned b = 0; b < bytes && b < MaxSubcarriers * 128; b++)
    if (mtn_mem_write_count(output_base + t * output_stride + b) != 0) total++;
    if (report_base != 0 && group_size != 0)
      for (int unsigned b = 0; b < 64 * group_count() && b < 64 * MaxSubcarriers; b++)
      if (mtn_mem_write_count(report_base + b) != 0) total++;
    return total;
  endfunction

  function void allow_status(int unsigned status);
    allowed_statuses |= 1 << status;
  endfunction

  function int unsigned layer_offset(int unsigned layer);
    int unsigned offset = 0;
    for (int m = 0; m < int'(layer); m++) offset += 2 + 2 * modulation[m];
    return offset;
  endfunction

endclass
