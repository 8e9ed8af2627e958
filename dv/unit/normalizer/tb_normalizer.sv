// =============================================================================
// tb_normalizer.sv
// Precoder normalizer unit testbench
// =============================================================================

module tb_normalizer;

  import mtn_pkg::*;

  // ===========================================================================
  // Reference model
  // ===========================================================================

  import "DPI-C" function void nc_group(
    input  int f_high,
    input  int f_low,
    input  int target,
    input  int failed,
    input  int layer_exp,
    output int beta_mant,
    output int beta_shift,
    output int failed_out,
    output int beta_word,
    output int power_word
  );
  import "DPI-C" function int nc_erased_mask(
    input int failed,
    input int layers,
    input int zero_norms
  );
  import "DPI-C" function int nc_sample(
    input longint acc,
    input int     beta_mant,
    input int     beta_shift
  );
  import "DPI-C" function real nc_beta_error(
    input  int seed,
    input  int count,
    output int range_faults
  );

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned RandomJobs = 40;
  localparam int unsigned MaxGroups = 512;
  localparam int unsigned JobTimeout = 60000;
  localparam int unsigned AccuracyCount = 200000;
  localparam real BetaErrorLimit = 1.0 / 8192.0;

  typedef enum logic [2:0] {
    JOB_GAP,
    JOB_RUN,
    JOB_CLEAR,
    JOB_CHECK_IDLE,
    JOB_END
  } job_phase_e;

  typedef struct packed {
    wr_beat_t    beat;
    logic [31:0] taken_cycle;
  } expect_beat_t;

  typedef struct {
    int          bank;
    int          beta_mant;
    int          beta_shift;
    int          failed;
    int          erased_mask;
    int          layer_exp;
    group_tag_t  tag;
    group_flags_t flags;
    logic [511:0] report;
  } group_expect_t;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic         clk;
  logic         rst_n;
  job_ctx_t     job_ctx;
  logic         job_start;
  logic         job_clear;
  logic         info_valid;
  filter_info_t info;
  logic         info_ready;
  logic         commit_valid;
  commit_t      commit;
  logic         re_valid;
  re_out_t      re;
  logic [1:0]   re_block;
  logic         re_last_block;
  logic         re_ready;
  group_const_t bank_const [FilterBanks];
  logic         bank_release_valid;
  logic [BankWidth-1:0] bank_release;
  logic         wr_smp_valid;
  wr_beat_t     wr_smp;
  logic         wr_smp_ready;
  logic         wr_rep_valid;
  wr_beat_t     wr_rep;
  logic         wr_rep_ready;
  logic         output_done;
  logic         group_event_valid;
  group_flags_t group_event_flags;

  mtn_normalizer u_dut (
    .clk_i                (clk),
    .rst_ni               (rst_n),
    .job_ctx_i            (job_ctx),
    .job_start_i          (job_start),
    .job_clear_i          (job_clear),
    .info_valid_i         (info_valid),
    .info_i               (info),
    .info_ready_o         (info_ready),
    .commit_valid_o       (commit_valid),
    .commit_o             (commit),
    .re_valid_i           (re_valid),
    .re_i                 (re),
    .re_block_i           (re_block),
    .re_last_block_i      (re_last_block),
    .re_ready_o           (re_ready),
    .bank_const_i         (bank_const),
    .bank_release_valid_o (bank_release_valid),
    .bank_release_o       (bank_release),
    .wr_smp_valid_o       (wr_smp_valid),
    .wr_smp_o             (wr_smp),
    .wr_smp_ready_i       (wr_smp_ready),
    .wr_rep_valid_o       (wr_rep_valid),
    .wr_rep_o             (wr_rep),
    .wr_rep_ready_i       (wr_rep_ready),
    .output_done_o        (output_done),
    .group_event_valid_o  (group_event_valid),
    .group_event_flags_o  (group_event_flags)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ===========================================================================
  // Test state
  // ===========================================================================

  int unsigned   job_index;
  int unsigned   ant_n;
  int unsigned   lay_m;
  int unsigned   size_s;
  int unsigned   sym_t;
  int unsigned   sub_k;
  int unsigned   groups;
  int unsigned   last_size;
  int unsigned   blocks;
  int unsigned   target;
  int unsigned   output_base;
  int unsigned   output_stride;
  int unsigned   report_base;
  bit            full_rate;
  int unsigned   info_pct;
  int unsigned   re_pct;
  int unsigned   smp_ready_pct;
  int unsigned   rep_ready_pct;
  int unsigned   abort_at;

  job_phase_e    phase;
  int unsigned   phase_cycles;
  int unsigned   job_cycles;
  int unsigned   cycle;
  int unsigned   errors;
  int unsigned   checked_beats;
  int unsigned   checked_reports;
  int unsigned   checked_groups;
  int unsigned   saturated;
  int unsigned   zero_groups;
  int unsigned   erased_groups;
  int unsigned   aborted_jobs;
  int unsigned   max_latency;
  int unsigned   stall_checks;
  int unsigned   commit_latency_max;

  group_expect_t group_expect [MaxGroups];
  bit            bank_busy [FilterBanks];
  int unsigned   info_group;
  int unsigned   info_taken_cycle [MaxGroups];
  int unsigned   commits;
  bit            committed [MaxGroups];
  int unsigned   releases_due [$];
  int unsigned   drive_group;
  int unsigned   drive_symbol;
  int unsigned   drive_sub;
  int unsigned   drive_block;
  bit            drive_done;
  expect_beat_t  beats_due [$];
  logic [511:0]  reports_due [$];
  int unsigned   report_addr_due [$];
  bit            report_last_due [$];
  int unsigned   done_count;
  int unsigned   last_take_cycle;
  bit            seen_take;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic int random_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  task automatic fail(string message);
    errors++;
    $error("cycle %0d job %0d: %s", cycle, job_index, message);
  endtask

  function automatic int unsigned group_size_of(int unsigned group);
    return (group == groups - 1) ? last_size : size_s;
  endfunction

  // A 40-bit sum of the application of at most 37 bits. Most land where the
  // group's scale puts the sample between 2^-4 and saturation.
  function automatic logic signed [ZWidth-1:0] random_acc(int shift);
    longint value;
    int     bits;
    bits = chance(20) ? random_range(0, 37) : shift + 10 + random_range(-4, 17);
    bits = (bits < 0) ? 0 : (bits > 37) ? 37 : bits;
    value = {$urandom, $urandom};
    value = (bits == 0) ? 0 : (value & ((64'sd1 <<< bits) - 1));
    if (chance(50)) begin
      value = -value;
    end
    return ZWidth'(value);
  endfunction

  // A layer norm of the product stage, at most 64 * 2 * 2^30
  function automatic logic [WnormWidth-1:0] random_norm();
    logic [63:0] value;
    int          pick;
    pick  = random_range(0, 9);
    value = {$urandom, $urandom};
    if (pick == 0) begin
      return '0;
    end else if (pick < 4) begin
      return WnormWidth'(value >> random_range(26, 63));
    end
    return WnormWidth'(value >> 26);
  endfunction

  // ===========================================================================
  // Job choice
  // ===========================================================================

  task automatic choose_job(int unsigned index);
    int unsigned pick;
    full_rate = (index == 0);
    if (full_rate) begin
      ant_n         = 64;
      lay_m         = 8;
      size_s        = 6;
      sym_t         = 14;
      sub_k         = 24;
      info_pct      = 100;
      re_pct        = 100;
      smp_ready_pct = 100;
      rep_ready_pct = 100;
      abort_at      = 0;
    end else begin
      pick          = $urandom % 3;
      ant_n         = 16 << pick;
      lay_m         = random_range(1, 16);
      size_s        = random_range(2, 12);
      sym_t         = chance(20) ? 14 : random_range(1, 4);
      sub_k         = random_range(1, 60);
      info_pct      = random_range(20, 100);
      re_pct        = chance(30) ? 100 : random_range(30, 95);
      smp_ready_pct = chance(30) ? 100 : random_range(20, 95);
      rep_ready_pct = random_range(10, 100);
      abort_at      = chance(15) ? 1 : 0;
    end
    groups        = (sub_k + size_s - 1) / size_s;
    last_size     = sub_k - (groups - 1) * size_s;
    blocks        = ant_n / 16;
    target        = chance(5) ? 0 : (chance(50) ? $urandom : (1 << random_range(16, 31)));
    output_base   = ($urandom % 4096) * 64;
    output_stride = (sub_k * ant_n * 4 + 64 * random_range(0, 4) + 63) / 64 * 64;
    report_base   = chance(20) ? 0 : (1 << 24) + ($urandom % 1024) * 64;
    if (abort_at != 0) begin
      abort_at = random_range(20, sub_k * sym_t * blocks + 200);
    end
  endtask

  task automatic load_context();
    job_ctx                       = '0;
    job_ctx.job_id                = JobIdWidth'(job_index);
    job_ctx.tmpl.direction        = DIR_DOWNLINK;
    job_ctx.tmpl.antennas         = (ant_n == 64) ? ANT_64 : (ant_n == 32) ? ANT_32 : ANT_16;
    job_ctx.tmpl.layers           = LayerCountWidth'(lay_m);
    job_ctx.tmpl.group_size       = GroupSizeWidth'(size_s);
    job_ctx.tmpl.es               = 16'h8000;
    job_ctx.tmpl.power_target     = target;
    job_ctx.desc.symbol_count     = SymbolWidth'(sym_t);
    job_ctx.desc.subcarrier_count = SubcarrierWidth'(sub_k);
    job_ctx.desc.output_base      = output_base;
    job_ctx.desc.output_stride    = output_stride;
    job_ctx.desc.report_base      = report_base;
    job_ctx.antenna_count         = 7'(ant_n);
    job_ctx.group_count           = SeqWidth'(groups);
    job_ctx.last_group_size       = GroupSizeWidth'(last_size);
  endtask

  task automatic reset_job_state();
    for (int bank = 0; bank < FilterBanks; bank++) begin
      bank_busy[bank] = 1'b0;
    end
    for (int group = 0; group < MaxGroups; group++) begin
      committed[group] = 1'b0;
    end
    info_group   = 0;
    commits      = 0;
    drive_group  = 0;
    drive_symbol = 0;
    drive_sub    = 0;
    drive_block  = 0;
    drive_done   = 1'b0;
    done_count   = 0;
    seen_take    = 1'b0;
    releases_due.delete();
    beats_due.delete();
    reports_due.delete();
    report_addr_due.delete();
    report_last_due.delete();
  endtask

  // ===========================================================================
  // Filter information
  // ===========================================================================

  task automatic make_info(int unsigned group, output filter_info_t value);
    logic [63:0]   power;
    int            mant;
    int            shift;
    int            failed_out;
    int            beta_word;
    int            power_word;
    int            layer_exp;
    int            zero_norms;
    int            erased_mask;
    logic [511:0]  report;

    value                 = '0;
    value.tag.seq         = SeqWidth'(group);
    value.tag.last_group  = (group == groups - 1);
    value.tag.job_id      = JobIdWidth'(job_index);
    value.tag.exponent    = ExponentWidth'($urandom);
    value.tag.divergent   = chance(10);
    value.tag.fallback    = chance(10);
    value.tag.phi         = PhiWidth'($urandom);
    value.flags.retries   = 2'($urandom);
    value.flags.failed    = chance(8);
    value.flags.divergent = value.tag.divergent;
    value.flags.fallback  = value.tag.fallback;
    value.flags.mode      = chance(50) ? INV_CHOLESKY : INV_NEUMANN;
    value.bank            = BankWidth'(group % FilterBanks);
    layer_exp             = random_range(-64, 63);
    power                 = '0;
    for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
      value.w_exp[layer]  = ShiftWidth'(layer < lay_m ? layer_exp : $urandom);
      value.w_norm[layer] = random_norm();
      if (chance(5) || (layer < lay_m && chance(4))) begin
        value.w_norm[layer] = '0;
      end
      if (layer < lay_m) begin
        power += 64'(value.w_norm[layer]);
      end
    end

    // A whole group of zero norms now and then
    if (chance(4) && !value.flags.failed) begin
      for (int unsigned layer = 0; layer < lay_m; layer++) begin
        value.w_norm[layer] = '0;
      end
      power = '0;
    end

    nc_group(int'(power[63:32]), int'(power[31:0]), int'(target), int'(value.flags.failed),
             layer_exp, mant, shift, failed_out, beta_word, power_word);
    if (mant == 0) begin
      zero_groups++;
    end

    // Erased layers, the norms above M included so they are seen to be ignored
    zero_norms = 0;
    for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
      zero_norms |= int'(value.w_norm[layer] == '0) << layer;
    end
    erased_mask = nc_erased_mask(failed_out, int'(lay_m), zero_norms);
    if (erased_mask != 0 && !failed_out) begin
      erased_groups++;
    end

    report          = '0;
    report[15:0]    = 16'(group);
    report[18:16]   = value.flags.mode;
    report[19]      = value.flags.fallback;
    report[21:20]   = value.flags.retries;
    report[22]      = 1'(failed_out);
    report[23]      = value.flags.divergent;
    report[31:24]   = value.tag.exponent;
    report[47:32]   = 16'(erased_mask);
    report[63:48]   = value.tag.phi;
    report[95:64]   = beta_word;
    report[127:96]  = power_word;

    group_expect[group].bank        = group % FilterBanks;
    group_expect[group].beta_mant   = mant;
    group_expect[group].beta_shift  = shift;
    group_expect[group].failed      = failed_out;
    group_expect[group].erased_mask = erased_mask;
    group_expect[group].layer_exp   = layer_exp;
    group_expect[group].tag         = value.tag;
    group_expect[group].flags       = value.flags;
    group_expect[group].report      = report;
  endtask

  // ===========================================================================
  // Checks at each clock
  // ===========================================================================

  task automatic take_events();
    group_expect_t expect_group;
    expect_beat_t  head;
    wr_beat_t      beat;
    int unsigned   addr;
    int            sample;
    int unsigned   latency;
    int unsigned   group;
    string         text;

    // Filter information taken
    if (info_valid && info_ready) begin
      group = 32'(info.tag.seq);
      info_taken_cycle[group] = cycle;
      bank_busy[info.bank]    = 1'b1;
      if (report_base != 0) begin
        reports_due.push_back(group_expect[group].report);
        report_addr_due.push_back(report_base + 64 * group);
        report_last_due.push_back(group == groups - 1);
      end
      info_group++;
    end

    // Commit
    if (commit_valid) begin
      expect_group = group_expect[commits];
      if (32'(commit.consts.seq) != commits || int'(commit.bank) != expect_group.bank ||
          commit.consts.last_group != (commits == groups - 1)) begin
        fail($sformatf("commit seq %0d bank %0d, expected group %0d bank %0d", commit.consts.seq,
                       commit.bank, commits, expect_group.bank));
      end
      if (int'(commit.consts.beta_mant) != expect_group.beta_mant ||
          int'(commit.consts.beta_shift) != expect_group.beta_shift) begin
        fail($sformatf("group %0d beta %0d shift %0d, expected %0d shift %0d", commits,
                       commit.consts.beta_mant, commit.consts.beta_shift, expect_group.beta_mant,
                       expect_group.beta_shift));
      end
      for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
        if (commit.consts.w_exp[layer] !== ShiftWidth'(layer < lay_m ? expect_group.layer_exp : 0))
        begin
          fail($sformatf("group %0d layer %0d exponent %0d", commits, layer,
                         commit.consts.w_exp[layer]));
        end
      end
      if (!group_event_valid || group_event_flags.failed != 1'(expect_group.failed) ||
          group_event_flags.retries != expect_group.flags.retries ||
          group_event_flags.mode != expect_group.flags.mode ||
          group_event_flags.erased != (expect_group.erased_mask != 0)) begin
        fail($sformatf("group %0d event %0d failed %0d erased %0d retries %0d mode %0d, expected failed %0d erased %0d retries %0d mode %0d",
                       commits, group_event_valid, group_event_flags.failed,
                       group_event_flags.erased, group_event_flags.retries,
                       group_event_flags.mode, expect_group.failed,
                       expect_group.erased_mask != 0, expect_group.flags.retries,
                       expect_group.flags.mode));
      end
      if (cycle - info_taken_cycle[commits] > commit_latency_max) begin
        commit_latency_max = cycle - info_taken_cycle[commits];
      end
      bank_const[commit.bank] <= commit.consts;
      committed[commits] = 1'b1;
      commits++;
      checked_groups++;
    end else if (group_event_valid) begin
      fail("group event without a commit");
    end

    // Block taken
    if (re_valid && re_ready) begin
      expect_group = group_expect[drive_group];
      addr = output_base + drive_symbol * output_stride +
             (drive_group * size_s + drive_sub) * ant_n * 4 + drive_block * 64;
      beat.addr = addr;
      beat.strb = '1;
      beat.data = '0;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        sample = nc_sample(64'(re.z[lane].i), expect_group.beta_mant, expect_group.beta_shift);
        beat.data[lane*32+:16] = 16'(sample);
        if (sample == 32767 || sample == -32767) begin
          saturated++;
        end
        sample = nc_sample(64'(re.z[lane].q), expect_group.beta_mant, expect_group.beta_shift);
        beat.data[lane*32+16+:16] = 16'(sample);
      end
      beat.flush = re_last_block && re.tag.last_of_chunk;
      beat.last  = re_last_block && re.tag.last_of_job;
      beats_due.push_back('{beat: beat, taken_cycle: cycle});
      if (full_rate && seen_take && cycle - last_take_cycle != 1) begin
        fail($sformatf("block taken %0d cycles after the previous one", cycle - last_take_cycle));
      end
      if (full_rate) begin
        stall_checks++;
      end
      seen_take       = 1'b1;
      last_take_cycle = cycle;
      if (re_last_block && re.tag.last_of_group) begin
        releases_due.push_back(expect_group.bank);
      end

      // Next block
      if (drive_block != blocks - 1) begin
        drive_block++;
      end else begin
        drive_block = 0;
        if (drive_sub != group_size_of(drive_group) - 1) begin
          drive_sub++;
        end else begin
          drive_sub = 0;
          if (drive_symbol != sym_t - 1) begin
            drive_symbol++;
          end else begin
            drive_symbol = 0;
            drive_group++;
            drive_done = (drive_group == groups);
          end
        end
      end
    end

    // Bank release, in group order
    if (bank_release_valid) begin
      if (releases_due.size() == 0) begin
        fail("release with no group finished");
      end else if (releases_due[0] != 32'(bank_release)) begin
        fail($sformatf("release of bank %0d, expected %0d", bank_release, releases_due[0]));
        void'(releases_due.pop_front());
      end else begin
        void'(releases_due.pop_front());
      end
      bank_busy[bank_release] = 1'b0;
    end

    // Sample beat written
    if (wr_smp_valid && wr_smp_ready) begin
      if (beats_due.size() == 0) begin
        fail("sample beat with nothing expected");
      end else begin
        head = beats_due.pop_front();
        if (wr_smp !== head.beat) begin
          text = $sformatf("beat at %08h flush %0b last %0b", wr_smp.addr, wr_smp.flush, wr_smp.last);
          fail($sformatf("%s, expected at %08h flush %0b last %0b", text, head.beat.addr,
                         head.beat.flush, head.beat.last));
          for (int unsigned lane = 0; lane < Lanes; lane++) begin
            if (wr_smp.data[lane*32+:32] !== head.beat.data[lane*32+:32]) begin
              $display("  lane %0d: %08h, expected %08h", lane, wr_smp.data[lane*32+:32],
                       head.beat.data[lane*32+:32]);
            end
          end
        end
        latency = cycle - head.taken_cycle;
        if (full_rate && latency > max_latency) begin
          max_latency = latency;
        end
        checked_beats++;
      end
    end

    // Report written
    if (wr_rep_valid && wr_rep_ready) begin
      if (reports_due.size() == 0) begin
        fail("report with nothing expected");
      end else begin
        if (wr_rep.data !== reports_due[0] || wr_rep.addr !== report_addr_due[0] ||
            wr_rep.strb !== '1 || !wr_rep.flush || wr_rep.last !== report_last_due[0]) begin
          fail($sformatf("report at %08h words %08h %08h %08h %08h, expected at %08h %08h %08h %08h %08h",
                         wr_rep.addr, wr_rep.data[31:0], wr_rep.data[63:32], wr_rep.data[95:64],
                         wr_rep.data[127:96], report_addr_due[0], reports_due[0][31:0],
                         reports_due[0][63:32], reports_due[0][95:64], reports_due[0][127:96]));
        end
        void'(reports_due.pop_front());
        void'(report_addr_due.pop_front());
        void'(report_last_due.pop_front());
        checked_reports++;
      end
    end

    if (output_done) begin
      done_count++;
      if (beats_due.size() != 0 || reports_due.size() != 0 || !drive_done) begin
        fail("output done with outputs outstanding");
      end
    end
  endtask

  // ===========================================================================
  // Drivers
  // ===========================================================================

  task automatic drive_info();
    filter_info_t value;
    bit           hold;
    hold = info_valid && !info_ready;
    if (!hold) begin
      info_valid <= 1'b0;
      if (info_group < groups && !bank_busy[info_group%FilterBanks] && chance(info_pct)) begin
        make_info(info_group, value);
        info_valid <= 1'b1;
        info       <= value;
      end
    end
  endtask

  task automatic drive_blocks();
    re_out_t value;
    bit      hold;
    hold = re_valid && !re_ready;
    if (!hold) begin
      re_valid <= 1'b0;
      if (!drive_done && committed[drive_group] && chance(re_pct)) begin
        value                   = '0;
        value.tag.symbol        = SymbolWidth'(drive_symbol);
        value.tag.subcarrier    = SubcarrierWidth'(drive_group * size_s + drive_sub);
        value.tag.seq           = SeqWidth'(drive_group);
        value.tag.bank          = BankWidth'(drive_group % FilterBanks);
        value.tag.last_of_chunk = (drive_sub == group_size_of(drive_group) - 1);
        value.tag.last_of_group = value.tag.last_of_chunk && (drive_symbol == sym_t - 1);
        value.tag.last_of_job   = value.tag.last_of_group && (drive_group == groups - 1);
        for (int unsigned lane = 0; lane < MaxLayers; lane++) begin
          value.z[lane].i = random_acc(group_expect[drive_group].beta_shift);
          value.z[lane].q = random_acc(group_expect[drive_group].beta_shift);
        end
        re_valid      <= 1'b1;
        re            <= value;
        re_block      <= 2'(drive_block);
        re_last_block <= (drive_block == blocks - 1);
      end
    end
  endtask

  task automatic clear_drives();
    info_valid <= 1'b0;
    re_valid   <= 1'b0;
    job_start  <= 1'b0;
    job_clear  <= 1'b0;
  endtask

  // ===========================================================================
  // Main loop
  // ===========================================================================

  initial begin
    real error;
    int  range_faults;
    rst_n              = 1'b0;
    job_ctx            = '0;
    job_start          = 1'b0;
    job_clear          = 1'b0;
    info_valid         = 1'b0;
    info               = '0;
    re_valid           = 1'b0;
    re                 = '0;
    re_block           = '0;
    re_last_block      = 1'b0;
    wr_smp_ready       = 1'b0;
    wr_rep_ready       = 1'b0;
    bank_const         = '{default: '0};
    phase              = JOB_GAP;
    phase_cycles       = 0;
    job_index          = 0;
    cycle              = 0;
    errors             = 0;
    checked_beats      = 0;
    checked_reports    = 0;
    checked_groups     = 0;
    saturated          = 0;
    zero_groups        = 0;
    erased_groups      = 0;
    aborted_jobs       = 0;
    max_latency        = 0;
    stall_checks       = 0;
    commit_latency_max = 0;
    reset_job_state();

    // Scale accuracy of the arithmetic itself, against double precision
    error = nc_beta_error(1, AccuracyCount, range_faults);
    $display("tb_normalizer: largest relative error of beta %e (2^%0.2f) over %0d cases", error,
             $ln(error) / $ln(2.0), AccuracyCount + 48);
    if (error > BetaErrorLimit || range_faults != 0) begin
      errors++;
      $error("beta error %e above the limit, or %0d root mantissas out of range", error,
             range_faults);
    end

    repeat (4) @(posedge clk);
    rst_n = 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      phase_cycles++;
      take_events();

      job_start    <= 1'b0;
      job_clear    <= 1'b0;
      wr_smp_ready <= (phase == JOB_RUN) ? chance(smp_ready_pct) : 1'b0;
      wr_rep_ready <= (phase == JOB_RUN) ? chance(rep_ready_pct) : 1'b0;

      case (phase)
        JOB_GAP: begin
          if (phase_cycles > 3) begin
            if (job_index == 1 + RandomJobs) begin
              phase = JOB_END;
            end else begin
              choose_job(job_index);
              load_context();
              job_start <= 1'b1;
              job_cycles   = 0;
              phase        = JOB_RUN;
              phase_cycles = 0;
            end
          end
        end
        JOB_RUN: begin
          job_cycles++;
          if (abort_at != 0 && job_cycles == abort_at) begin
            clear_drives();
            job_clear <= 1'b1;
            aborted_jobs++;
            phase        = JOB_CLEAR;
            phase_cycles = 0;
          end else if (done_count != 0 && phase_cycles > 2) begin
            if (done_count != 1 || commits != groups || releases_due.size() != 0 ||
                beats_due.size() != 0 || reports_due.size() != 0) begin
              fail($sformatf("job ended with %0d done pulses, %0d of %0d commits", done_count,
                             commits, groups));
            end
            clear_drives();
            job_clear <= 1'b1;
            phase        = JOB_CLEAR;
            phase_cycles = 0;
          end else if (job_cycles > JobTimeout) begin
            fail($sformatf("job timed out at group %0d of %0d", drive_group, groups));
            clear_drives();
            job_clear <= 1'b1;
            phase        = JOB_CLEAR;
            phase_cycles = 0;
          end else begin
            drive_info();
            drive_blocks();
          end
        end
        JOB_CLEAR: begin
          reset_job_state();
          phase        = JOB_CHECK_IDLE;
          phase_cycles = 0;
        end
        JOB_CHECK_IDLE: begin
          if (phase_cycles > 2) begin
            if (wr_smp_valid || wr_rep_valid || commit_valid || bank_release_valid ||
                !re_ready) begin
              fail("unit not idle after clear");
            end
            job_index++;
            phase        = JOB_GAP;
            phase_cycles = 0;
          end
        end
        default: begin
          $display("tb_normalizer: %0d jobs, %0d aborted, %0d groups, %0d zero groups, %0d with an erased layer and not failed",
                   job_index, aborted_jobs, checked_groups, zero_groups, erased_groups);
          $display("tb_normalizer: %0d beats, %0d saturated samples, %0d reports", checked_beats,
                   saturated, checked_reports);
          $display("tb_normalizer: block to write port %0d cycles, filter information to commit at most %0d cycles",
                   max_latency, commit_latency_max);
          if (errors != 0 || checked_beats == 0 || checked_reports == 0 || stall_checks == 0 ||
              saturated == 0 || zero_groups == 0 || erased_groups == 0) begin
            $fatal(1, "tb_normalizer: FAIL with %0d errors", errors);
          end
          $display("tb_normalizer: PASS");
          $finish;
        end
      endcase
    end
  end

  // Hard stop in case the loop itself hangs
  initial begin
    #(2 * 3000000);
    $fatal(1, "tb_normalizer: FAIL, simulation time limit");
  end

endmodule
