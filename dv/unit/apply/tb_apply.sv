// =============================================================================
// tb_apply.sv
// Filter application unit testbench
// =============================================================================

module tb_apply
  import mtn_pkg::*;
#(
    parameter int MaxN = MaxAntennas,
    parameter int MaxM = MaxLayers
);

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned RandomJobs = 60;
  localparam int unsigned MaxGroups = 64;
  localparam int unsigned JobTimeout = 40000;
  localparam int unsigned ThroughputJobs = 6;
  localparam int unsigned ThroughputN[ThroughputJobs] = '{16, 32, 64, 16, 32, 64};
  localparam int unsigned ThroughputM[ThroughputJobs] = '{16, 8, 16, 16, 8, 8};
  localparam int unsigned ThroughputS[ThroughputJobs] = '{12, 4, 6, 6, 4, 6};
  localparam int unsigned ThroughputT[ThroughputJobs] = '{14, 7, 7, 7, 7, 14};
  localparam int unsigned ThroughputK[ThroughputJobs] = '{60, 18, 30, 30, 18, 30};
  localparam bit ThroughputDownlink[ThroughputJobs] = '{0, 0, 0, 1, 1, 1};

  // Unit size, N of 16 up to MaxN
  localparam int unsigned AntennaChoices = $clog2(MaxN / Lanes) + 1;

  // A downlink slice gives the sums of MaxM antennas, so a reduced unit sends
  // N/MaxM blocks of MaxM antennas per RE
  localparam int unsigned BlockAntennas = MaxM;

  typedef enum logic [1:0] {
    TB_FREE,
    TB_CLAIMED,
    TB_COMMITTED
  } tb_bank_e;

  typedef enum logic [2:0] {
    JOB_GAP,
    JOB_START,
    JOB_RUN,
    JOB_CLEAR,
    JOB_CHECK_IDLE,
    JOB_RESET,
    JOB_END
  } job_phase_e;

  typedef enum logic [2:0] {
    FORM_IDLE,
    FORM_CLAIM,
    FORM_WRITE,
    FORM_DELAY,
    FORM_COMMIT
  } form_phase_e;

  typedef struct packed {
    re_out_t     re;
    logic [1:0]  block;
    logic        last_block;
    logic [31:0] last_beat_cycle;
  } expect_t;

  typedef struct packed {
    logic [BankWidth-1:0] bank;
    logic [31:0]          due;
  } release_t;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                    clk;
  logic                    rst_n;
  job_ctx_t                job_ctx;
  logic                    job_start;
  logic                    job_clear;
  logic                    smp_valid;
  logic [AxiDataWidth-1:0] smp_data;
  logic                    smp_ready;
  logic                    free_bank_valid;
  logic [BankWidth-1:0]    free_bank;
  logic                    bank_claim;
  logic                    coef_write_valid;
  coef_write_t             coef_write;
  logic                    commit_valid;
  commit_t                 commit;
  group_const_t            bank_const [FilterBanks];
  logic                    bank_release_valid;
  logic [BankWidth-1:0]    bank_release;
  logic                    re_valid;
  re_out_t                 re;
  logic [1:0]              re_block;
  logic                    re_last_block;
  logic                    re_ready;
  pace_t                   pace;

  mtn_apply #(
    .MaxN(MaxN),
    .MaxM(MaxM)
  ) u_dut (
    .clk_i                (clk),
    .rst_ni               (rst_n),
    .job_ctx_i            (job_ctx),
    .job_start_i          (job_start),
    .job_clear_i          (job_clear),
    .smp_valid_i          (smp_valid),
    .smp_data_i           (smp_data),
    .smp_ready_o          (smp_ready),
    .free_bank_valid_o    (free_bank_valid),
    .free_bank_o          (free_bank),
    .bank_claim_i         (bank_claim),
    .coef_write_valid_i   (coef_write_valid),
    .coef_write_i         (coef_write),
    .commit_valid_i       (commit_valid),
    .commit_i             (commit),
    .bank_const_o         (bank_const),
    .bank_release_valid_i (bank_release_valid),
    .bank_release_i       (bank_release),
    .re_valid_o           (re_valid),
    .re_o                 (re),
    .re_block_o           (re_block),
    .re_last_block_o      (re_last_block),
    .re_ready_i           (re_ready),
    .pace_o               (pace)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ===========================================================================
  // Test state
  // ===========================================================================

  // Job settings
  int unsigned  job_index;
  int unsigned  job_count;
  int unsigned  ant_n;
  int unsigned  lay_m;
  int unsigned  size_s;
  int unsigned  sym_t;
  int unsigned  sub_k;
  int unsigned  groups;
  int unsigned  last_size;
  int unsigned  beats_per_re;
  int unsigned  blocks_per_re;
  int unsigned  total_res;
  int unsigned  total_outputs;
  bit           downlink;
  bit           throughput_job;
  bit           full_write;
  int unsigned  valid_pct;
  int unsigned  ready_pct;
  int unsigned  write_pct;
  int unsigned  commit_delay_max;
  int unsigned  release_delay_max;
  int unsigned  abort_at;
  int unsigned  reset_at;

  job_phase_e   phase;
  int unsigned  phase_cycles;
  int unsigned  job_cycles;
  int unsigned  cycle;
  int unsigned  errors;
  int unsigned  checked_res;
  int unsigned  aborted_jobs;
  int unsigned  reset_jobs;
  int unsigned  throughput_checks;
  int unsigned  downlink_blocks;
  int unsigned  max_latency [2][3];

  // Bank model
  tb_bank_e     bank_model [FilterBanks];
  int           shadow_i [FilterBanks][BankCoefs];
  int           shadow_q [FilterBanks][BankCoefs];
  int unsigned  group_bank [MaxGroups];
  group_const_t group_consts [MaxGroups];
  int unsigned  commits;
  int unsigned  positions;
  int unsigned  finished;

  // Former
  form_phase_e  form_phase;
  int unsigned  form_group;
  int unsigned  form_bank;
  int unsigned  form_addr [$];
  int unsigned  form_delay;

  // Sample driver
  int unsigned  drive_group;
  int unsigned  drive_symbol;
  int unsigned  drive_sub;
  int unsigned  drive_beat;
  bit           drive_done;
  int           drive_y_i [MaxAntennas];
  int           drive_y_q [MaxAntennas];

  // Output side
  expect_t      expected [$];
  release_t     releases [$];
  int unsigned  received;
  int unsigned  last_out_cycle;
  bit           seen_output;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic int random_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Uniform 16-bit values with the extremes now and then
  function automatic int random_word();
    int unsigned pick;
    pick = $urandom % 16;
    if (pick == 0) begin
      return -32768;
    end else if (pick == 1) begin
      return 32767;
    end
    return random_range(-32768, 32767);
  endfunction

  function automatic int unsigned group_size_of(int unsigned group);
    return (group == groups - 1) ? last_size : size_s;
  endfunction

  function automatic group_const_t random_consts(int unsigned group);
    logic [$bits(group_const_t)+31:0] bits;
    group_const_t                     consts;
    for (int unsigned word = 0; word < ($bits(group_const_t) + 31) / 32; word++) begin
      bits[word*32+:32] = $urandom;
    end
    consts            = bits[$bits(group_const_t)-1:0];
    consts.seq        = SeqWidth'(group);
    consts.last_group = (group == groups - 1);
    return consts;
  endfunction

  task automatic fail(string message);
    errors++;
    $error("cycle %0d job %0d: %s", cycle, job_index, message);
  endtask

  // Lowest free bank of the model, or -1
  function automatic int lowest_free();
    for (int bank = 0; bank < FilterBanks; bank++) begin
      if (bank_model[bank] == TB_FREE) begin
        return bank;
      end
    end
    return -1;
  endfunction

  // Sizes of the jobs, cut to the unit's own
  function automatic int unsigned clamp_antennas(int unsigned n);
    return (n < MaxN) ? n : MaxN;
  endfunction

  function automatic int unsigned clamp_layers(int unsigned m);
    return (m < MaxM) ? m : MaxM;
  endfunction

  // ===========================================================================
  // Job choice
  // ===========================================================================

  task automatic choose_job(int unsigned index);
    int unsigned pick;
    if (index < ThroughputJobs) begin
      throughput_job    = 1'b1;
      downlink          = ThroughputDownlink[index];
      ant_n             = clamp_antennas(ThroughputN[index]);
      lay_m             = clamp_layers(ThroughputM[index]);
      size_s            = ThroughputS[index];
      sym_t             = ThroughputT[index];
      sub_k             = ThroughputK[index];
      full_write        = 1'b0;
      valid_pct         = 100;
      ready_pct         = 100;
      write_pct         = 100;
      commit_delay_max  = 4;
      release_delay_max = 16;
      abort_at          = 0;
      reset_at          = 0;
    end else begin
      throughput_job    = 1'b0;
      downlink          = chance(40);
      pick              = $urandom % AntennaChoices;
      ant_n             = 16 << pick;
      lay_m             = random_range(1, MaxM);
      size_s            = random_range(2, 12);
      sym_t             = chance(20) ? 14 : random_range(1, 4);
      sub_k             = random_range(1, 40);
      full_write        = chance(30);
      valid_pct         = chance(30) ? 100 : random_range(30, 95);
      ready_pct         = chance(30) ? 100 : random_range(20, 95);
      write_pct         = random_range(50, 100);
      commit_delay_max  = random_range(0, 60);
      release_delay_max = random_range(0, 40);
      abort_at          = chance(25) ? 1 : 0;
      reset_at          = (abort_at == 0 && chance(10)) ? 1 : 0;
    end
    groups       = (sub_k + size_s - 1) / size_s;
    last_size    = sub_k - (groups - 1) * size_s;
    beats_per_re  = downlink ? 1 : ant_n / 16;
    blocks_per_re = downlink ? ant_n / BlockAntennas : 1;
    total_res     = sub_k * sym_t;
    total_outputs = total_res * blocks_per_re;
    if (abort_at != 0) begin
      abort_at = random_range(20, int'(total_res * ant_n / 16) + 300);
    end
    if (reset_at != 0) begin
      reset_at = random_range(20, int'(total_res * ant_n / 16) + 300);
    end
  endtask

  task automatic load_context();
    job_ctx                       = '0;
    job_ctx.job_id                = JobIdWidth'(job_index);
    job_ctx.tmpl.direction        = downlink ? DIR_DOWNLINK : DIR_UPLINK;
    job_ctx.tmpl.antennas         = (ant_n == 64) ? ANT_64 : (ant_n == 32) ? ANT_32 : ANT_16;
    job_ctx.tmpl.layers           = LayerCountWidth'(lay_m);
    job_ctx.tmpl.group_size       = GroupSizeWidth'(size_s);
    job_ctx.desc.symbol_count     = SymbolWidth'(sym_t);
    job_ctx.desc.subcarrier_count = SubcarrierWidth'(sub_k);
    job_ctx.antenna_count         = 7'(ant_n);
    job_ctx.group_count           = SeqWidth'(groups);
    job_ctx.last_group_size       = GroupSizeWidth'(last_size);
  endtask

  task automatic reset_job_state();
    for (int bank = 0; bank < FilterBanks; bank++) begin
      bank_model[bank] = TB_FREE;
    end
    commits        = 0;
    positions      = 0;
    finished       = 0;
    form_phase     = FORM_IDLE;
    form_group     = 0;
    form_addr.delete();
    drive_group    = 0;
    drive_symbol   = 0;
    drive_sub      = 0;
    drive_beat     = 0;
    drive_done     = 1'b0;
    expected.delete();
    releases.delete();
    received       = 0;
    seen_output    = 1'b0;
    last_out_cycle = 0;
  endtask

  // ===========================================================================
  // Reference
  // ===========================================================================

  function automatic re_out_t reference_re();
    re_out_t     out;
    int unsigned bank;
    longint      sum_i;
    longint      sum_q;
    int unsigned coef;
    bank = group_bank[drive_group];
    out  = '0;
    for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
      sum_i = 0;
      sum_q = 0;
      if (layer < lay_m) begin
        for (int unsigned antenna = 0; antenna < ant_n; antenna++) begin
          coef = layer * 64 + antenna;
          sum_i += longint'(shadow_i[bank][coef]) * longint'(drive_y_i[antenna]) -
                   longint'(shadow_q[bank][coef]) * longint'(drive_y_q[antenna]);
          sum_q += longint'(shadow_i[bank][coef]) * longint'(drive_y_q[antenna]) +
                   longint'(shadow_q[bank][coef]) * longint'(drive_y_i[antenna]);
        end
      end
      out.z[layer].i = ZWidth'(sum_i);
      out.z[layer].q = ZWidth'(sum_q);
    end
    out.tag.symbol        = SymbolWidth'(drive_symbol);
    out.tag.subcarrier    = SubcarrierWidth'(drive_group * size_s + drive_sub);
    out.tag.seq           = SeqWidth'(drive_group);
    out.tag.bank          = BankWidth'(bank);
    out.tag.last_of_chunk = (drive_sub == group_size_of(drive_group) - 1);
    out.tag.last_of_group = out.tag.last_of_chunk && (drive_symbol == sym_t - 1);
    out.tag.last_of_job   = out.tag.last_of_group && (drive_group == groups - 1);
    return out;
  endfunction

  // Antenna block of a downlink RE: BlockAntennas antennas, each a sum over
  // the layers below M. Lanes at or above M carry random words that must not
  // count.
  function automatic re_out_t reference_block(int unsigned block);
    re_out_t     out;
    int unsigned bank;
    longint      sum_i;
    longint      sum_q;
    int unsigned coef;
    out = reference_re();
    bank = group_bank[drive_group];
    for (int unsigned row = 0; row < MaxLayers; row++) begin
      sum_i = 0;
      sum_q = 0;
      for (int unsigned layer = 0; layer < lay_m && row < BlockAntennas; layer++) begin
        coef = layer * 64 + block * BlockAntennas + row;
        sum_i += longint'(shadow_i[bank][coef]) * longint'(drive_y_i[layer]) -
                 longint'(shadow_q[bank][coef]) * longint'(drive_y_q[layer]);
        sum_q += longint'(shadow_i[bank][coef]) * longint'(drive_y_q[layer]) +
                 longint'(shadow_q[bank][coef]) * longint'(drive_y_i[layer]);
      end
      out.z[row].i = ZWidth'(sum_i);
      out.z[row].q = ZWidth'(sum_q);
    end
    return out;
  endfunction

  // ===========================================================================
  // Cycle checks and events
  // ===========================================================================

  task automatic check_outputs();
    int free;
    free = lowest_free();
    if (free_bank_valid !== (free >= 0)) begin
      fail($sformatf("free_bank_valid %0b, model free bank %0d", free_bank_valid, free));
    end else if (free >= 0 && int'(free_bank) != free) begin
      fail($sformatf("free bank %0d, expected %0d", free_bank, free));
    end
    if (32'(pace.beat_position) != positions) begin
      fail($sformatf("beat_position %0d, expected %0d", pace.beat_position, positions));
    end
    if (32'(pace.committed_groups) != commits) begin
      fail($sformatf("committed_groups %0d, expected %0d", pace.committed_groups, commits));
    end
    if (32'(pace.finished_groups) != finished) begin
      fail($sformatf("finished_groups %0d, expected %0d", pace.finished_groups, finished));
    end
  endtask

  task automatic take_events();
    expect_t     head;
    release_t    entry;
    int unsigned latency;
    int unsigned mode;
    longint      got_i;
    longint      got_q;
    longint      want_i;
    longint      want_q;
    int unsigned gap;
    string       text;

    // Claim, commit and release of the cycle that ends now
    if (bank_claim) begin
      form_bank = 32'(free_bank);
      if (!free_bank_valid || bank_model[free_bank] != TB_FREE) begin
        fail("claim of a bank that is not free");
      end
      bank_model[free_bank] = TB_CLAIMED;
    end
    if (commit_valid) begin
      bank_model[commit.bank] = TB_COMMITTED;
      group_bank[commits]     = 32'(commit.bank);
      group_consts[commits]   = commit.consts;
      commits++;
    end
    if (bank_release_valid) begin
      bank_model[bank_release] = TB_FREE;
    end

    // Sample beat taken, a downlink beat counting as N/16 positions
    if (smp_valid && smp_ready) begin
      positions += downlink ? ant_n / 16 : 1;
      if (drive_beat == beats_per_re - 1) begin
        if (downlink) begin
          for (int unsigned block = 0; block < blocks_per_re; block++) begin
            expected.push_back('{re: reference_block(block), block: 2'(block),
                                 last_block: (block == blocks_per_re - 1),
                                 last_beat_cycle: cycle});
          end
        end else begin
          expected.push_back('{re: reference_re(), block: 2'd0, last_block: 1'b1,
                               last_beat_cycle: cycle});
        end
        drive_beat = 0;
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
      end else begin
        drive_beat++;
      end
    end

    // RE taken
    if (re_valid && re_ready) begin
      if (expected.size() == 0) begin
        fail("RE with nothing expected");
      end else begin
        head = expected.pop_front();
        if (re.tag !== head.re.tag) begin
          fail($sformatf("tag %p, expected %p", re.tag, head.re.tag));
        end
        if (re_block !== head.block || re_last_block !== head.last_block) begin
          fail($sformatf("block %0d last %0b, expected %0d last %0b", re_block, re_last_block,
                         head.block, head.last_block));
        end
        if (downlink) begin
          downlink_blocks++;
        end
        for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
          if (re.z[layer] !== head.re.z[layer]) begin
            got_i  = 64'(re.z[layer].i);
            got_q  = 64'(re.z[layer].q);
            want_i = 64'(head.re.z[layer].i);
            want_q = 64'(head.re.z[layer].q);
            text = $sformatf("output %0d row %0d z (%0d, %0d)", received, layer, got_i, got_q);
            fail($sformatf("%s, expected (%0d, %0d)", text, want_i, want_q));
          end
        end
        if (bank_const[re.tag.bank] !== group_consts[$clog2(MaxGroups)'(re.tag.seq)]) begin
          fail($sformatf("bank %0d constants are not those of group %0d", re.tag.bank, re.tag.seq));
        end
        latency = cycle - head.last_beat_cycle;
        mode    = (ant_n == 64) ? 2 : (ant_n == 32) ? 1 : 0;
        if (throughput_job && head.last_block && latency > max_latency[downlink][mode]) begin
          max_latency[downlink][mode] = latency;
        end
        gap = cycle - last_out_cycle;
        if (throughput_job && seen_output && gap != beats_per_re) begin
          text = $sformatf("output %0d left %0d cycles after the previous one", received, gap);
          fail($sformatf("%s, expected %0d", text, beats_per_re));
        end
        if (throughput_job && seen_output) begin
          throughput_checks++;
        end
        seen_output    = 1'b1;
        last_out_cycle = cycle;
        received++;
        checked_res++;
        if (re.tag.last_of_group && re_last_block) begin
          finished++;
          entry.bank = re.tag.bank;
          entry.due  = cycle + 32'(random_range(0, int'(release_delay_max)));
          releases.push_back(entry);
        end
      end
    end
  endtask

  // ===========================================================================
  // Drivers
  // ===========================================================================

  task automatic drive_former();
    coef_write_t write;
    case (form_phase)
      FORM_IDLE: begin
        if (form_group < groups && free_bank_valid && chance(throughput_job ? 100 : 50)) begin
          bank_claim <= 1'b1;
          form_phase = FORM_CLAIM;
        end
      end
      FORM_CLAIM: begin
        form_addr.delete();
        for (int unsigned addr = 0; addr < BankCoefs / CoefPerWrite; addr++) begin
          if (full_write || ((addr / 8) < lay_m && (addr % 8) < ant_n / 8)) begin
            form_addr.push_back(addr);
          end
        end
        form_phase = FORM_WRITE;
      end
      FORM_WRITE: begin
        if (form_addr.size() == 0) begin
          form_delay = $urandom % (commit_delay_max + 1);
          form_phase = FORM_DELAY;
        end else if (chance(write_pct)) begin
          write.bank = BankWidth'(form_bank);
          write.addr = CoefAddrWidth'(form_addr.pop_front());
          for (int unsigned lane = 0; lane < CoefPerWrite; lane++) begin
            write.data[lane].i = SampleWidth'(random_word());
            write.data[lane].q = SampleWidth'(random_word());
            shadow_i[form_bank][write.addr*8+lane] = int'(write.data[lane].i);
            shadow_q[form_bank][write.addr*8+lane] = int'(write.data[lane].q);
          end
          coef_write_valid <= 1'b1;
          coef_write       <= write;
        end
      end
      FORM_DELAY: begin
        if (form_delay == 0) begin
          commit_valid       <= 1'b1;
          commit.bank        <= BankWidth'(form_bank);
          commit.consts      <= random_consts(form_group);
          form_phase = FORM_COMMIT;
        end else begin
          form_delay--;
        end
      end
      default: begin
        form_group++;
        form_phase = FORM_IDLE;
      end
    endcase
  endtask

  task automatic drive_samples();
    logic [AxiDataWidth-1:0] data;
    bit                      hold;
    int unsigned             gate;
    hold = smp_valid && !smp_ready;
    if (!hold) begin
      smp_valid <= 1'b0;
      // Throughput jobs start once three filters wait, as in steady state
      gate = throughput_job && groups > 3 && commits < 3 ? 0 : 32'(pace.committed_groups);
      if (!drive_done && drive_group < gate && chance(valid_pct)) begin
        if (drive_beat == 0) begin
          for (int unsigned antenna = 0; antenna < MaxAntennas; antenna++) begin
            drive_y_i[antenna] = random_word();
            drive_y_q[antenna] = random_word();
          end
        end
        for (int unsigned lane = 0; lane < Lanes; lane++) begin
          data[lane*32+:16]    = 16'(drive_y_i[drive_beat*16+lane]);
          data[lane*32+16+:16] = 16'(drive_y_q[drive_beat*16+lane]);
        end
        smp_valid <= 1'b1;
        smp_data  <= data;
      end
    end
  endtask

  task automatic drive_releases();
    release_t entry;
    if (releases.size() != 0 && releases[0].due <= cycle) begin
      entry = releases.pop_front();
      bank_release_valid <= 1'b1;
      bank_release       <= entry.bank;
    end
  endtask

  task automatic clear_drives();
    smp_valid          <= 1'b0;
    bank_claim         <= 1'b0;
    coef_write_valid   <= 1'b0;
    commit_valid       <= 1'b0;
    bank_release_valid <= 1'b0;
    job_start          <= 1'b0;
    job_clear          <= 1'b0;
  endtask

  // ===========================================================================
  // Main loop
  // ===========================================================================

  initial begin
    $display("parameter MaxN=%0d", MaxN);
    $display("parameter MaxM=%0d", MaxM);
    if (MaxN < Lanes || MaxN > MaxAntennas || MaxM > MaxLayers || MaxN / MaxM > 4) begin
      $fatal(1, "tb_apply: FAIL, no test for MaxN %0d and MaxM %0d", MaxN, MaxM);
    end
    rst_n              = 1'b0;
    job_ctx            = '0;
    job_start          = 1'b0;
    job_clear          = 1'b0;
    smp_valid          = 1'b0;
    smp_data           = '0;
    bank_claim         = 1'b0;
    coef_write_valid   = 1'b0;
    coef_write         = '0;
    commit_valid       = 1'b0;
    commit             = '0;
    bank_release_valid = 1'b0;
    bank_release       = '0;
    re_ready           = 1'b0;
    phase              = JOB_GAP;
    phase_cycles       = 0;
    job_index          = 0;
    job_count          = ThroughputJobs + RandomJobs;
    cycle              = 0;
    errors             = 0;
    checked_res        = 0;
    aborted_jobs       = 0;
    reset_jobs         = 0;
    throughput_checks  = 0;
    downlink_blocks    = 0;
    max_latency        = '{'{0, 0, 0}, '{0, 0, 0}};
    reset_job_state();
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
  end

  always @(posedge clk) begin
    if (phase == JOB_RESET) begin
      // Reset in mid-traffic, held for three cycles
      phase_cycles++;
      reset_job_state();
      if (phase_cycles == 3) begin
        rst_n <= 1'b1;
        phase        = JOB_CHECK_IDLE;
        phase_cycles = 0;
      end
    end else if (rst_n) begin
      cycle++;
      phase_cycles++;
      check_outputs();
      take_events();

      // Single-cycle pulses drop unless driven again below
      bank_claim         <= 1'b0;
      coef_write_valid   <= 1'b0;
      commit_valid       <= 1'b0;
      bank_release_valid <= 1'b0;
      job_start          <= 1'b0;
      job_clear          <= 1'b0;
      re_ready           <= (phase == JOB_RUN) ? chance(ready_pct) : 1'b0;

      case (phase)
        JOB_GAP: begin
          if (phase_cycles > 3) begin
            if (job_index == job_count) begin
              phase = JOB_END;
            end else begin
              choose_job(job_index);
              load_context();
              job_start <= 1'b1;
              phase        = JOB_START;
              phase_cycles = 0;
            end
          end
        end
        JOB_START: begin
          job_cycles   = 0;
          phase        = JOB_RUN;
          phase_cycles = 0;
        end
        JOB_RUN: begin
          job_cycles++;
          if (reset_at != 0 && job_cycles == reset_at) begin
            clear_drives();
            rst_n <= 1'b0;
            reset_jobs++;
            phase        = JOB_RESET;
            phase_cycles = 0;
          end else if (abort_at != 0 && job_cycles == abort_at) begin
            clear_drives();
            job_clear <= 1'b1;
            aborted_jobs++;
            phase        = JOB_CLEAR;
            phase_cycles = 0;
          end else if (received == total_outputs && releases.size() == 0 && !bank_release_valid &&
                       lowest_free() == 0 && bank_model[1] == TB_FREE &&
                       bank_model[2] == TB_FREE) begin
            if (expected.size() != 0 || commits != groups) begin
              fail("job ended with work left over");
            end
            clear_drives();
            job_clear <= 1'b1;
            phase        = JOB_CLEAR;
            phase_cycles = 0;
          end else if (job_cycles > JobTimeout) begin
            fail($sformatf("job timed out with %0d of %0d outputs", received, total_outputs));
            clear_drives();
            job_clear <= 1'b1;
            phase        = JOB_CLEAR;
            phase_cycles = 0;
          end else begin
            drive_former();
            drive_samples();
            drive_releases();
          end
        end
        JOB_CLEAR: begin
          reset_job_state();
          phase        = JOB_CHECK_IDLE;
          phase_cycles = 0;
        end
        JOB_CHECK_IDLE: begin
          if (!free_bank_valid || free_bank != 0 || re_valid || pace != '0 || smp_ready) begin
            fail("unit not idle after clear");
          end
          job_index++;
          phase        = JOB_GAP;
          phase_cycles = 0;
        end
        default: begin
          $display("tb_apply: %0d jobs, %0d aborted, %0d reset, %0d outputs, %0d spacing checks",
                   job_count, aborted_jobs, reset_jobs, checked_res, throughput_checks);
          $display("tb_apply: %0d downlink blocks checked", downlink_blocks);
          $display("tb_apply: uplink latency at full rate %0d, %0d, %0d cycles at N = 16, 32, 64",
                   max_latency[0][0], max_latency[0][1], max_latency[0][2]);
          $display("tb_apply: downlink latency to the last block %0d, %0d, %0d cycles",
                   max_latency[1][0], max_latency[1][1], max_latency[1][2]);
          if (errors != 0 || checked_res == 0 || throughput_checks == 0 || downlink_blocks == 0)
          begin
            $fatal(1, "tb_apply: FAIL with %0d errors", errors);
          end
          $display("tb_apply: PASS");
          $finish;
        end
      endcase
    end
  end

  // Hard stop in case the loop itself hangs
  initial begin
    #(2 * 2000000);
    $fatal(1, "tb_apply: FAIL, simulation time limit");
  end

endmodule
