// =============================================================================
// tb_soft_mapper.sv
// Soft mapper testbench
// =============================================================================

module tb_soft_mapper;

  import mtn_pkg::*;
  import mtn_soft_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int JobTimeout = 400000;
  localparam int MaxGroups = 48;
  localparam int ConstOneValue = 131072;

  // Prior kinds of the generator
  localparam int KindRandom = 0;
  localparam int KindGauss = 1;
  localparam int KindZero = 2;
  localparam int KindSaturated = 3;
  localparam int KindOuter = 4;
  localparam int KindMixed = 5;
  localparam int KindPerGroup = -1;

  // Modulation words, two bits a layer
  localparam int ModQpsk = 32'h0000_0000;
  localparam int Mod16 = 32'h5555_5555;
  localparam int Mod64 = 32'hAAAA_AAAA;
  localparam int Mod256 = 32'hFFFF_FFFF;

  import "DPI-C" function void soft_seed(input int seed);
  import "DPI-C" function int soft_rand(input int bound);
  import "DPI-C" function int soft_job(
    input int  layers,
    input int  modulation,
    input int  group_size,
    input int  last_size,
    input int  symbols,
    input int  groups,
    input int  scale,
    input int  kind,
    input real sigma
  );
  import "DPI-C" function int soft_group_kind(input int g);
  import "DPI-C" function int soft_code(
    input int g,
    input int re,
    input int byte_index
  );
  import "DPI-C" function int soft_xbar(
    input int g,
    input int re,
    input int layer,
    input int part
  );
  import "DPI-C" function int soft_rho(
    input int g,
    input int layer
  );
  import "DPI-C" function int soft_average(
    input int g,
    input int layer
  );
  import "DPI-C" function int soft_scale(
    input int g,
    input int layer
  );
  import "DPI-C" function int soft_inv(
    input int g,
    input int layer
  );
  import "DPI-C" function int soft_ratio(
    input int g,
    input int layer
  );
  import "DPI-C" function int soft_faults();
  import "DPI-C" function int soft_sanity();
  import "DPI-C" function real soft_worst(input int which);

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                                 clk = 1'b0;
  logic                                 rst_n;
  job_ctx_t                             job_ctx;
  logic                                 job_start;
  logic                                 job_clear;
  logic                                 prior_valid;
  prior_beat_t                          prior;
  logic                                 prior_ready;
  logic                                 reserve;
  logic                                 reserve_ready;
  logic          [      SeqWidth-1:0]   reserve_seq;
  logic          [SoftCountWidth-1:0]   fifo_free;
  logic          [StoreCountWidth-1:0]  store_count;
  logic                                 free;
  logic          [      SeqWidth-1:0]   free_seq;
  logic                                 scale_read_en;
  logic          [      SeqWidth-1:0]   scale_read_seq;
  logic                                 scale_valid;
  scale_consts_t                        scale;
  logic                                 inv_read_en;
  logic          [      SeqWidth-1:0]   inv_read_seq;
  logic                                 inv_valid;
  inv_consts_t                          inv;
  logic                                 ratio_read_en;
  logic          [      SeqWidth-1:0]   ratio_read_seq;
  logic                                 ratio_valid;
  ratio_consts_t                        ratio;
  logic                                 soft_valid;
  soft_symbol_t                         soft_head;
  logic          [      SeqWidth-1:0]   soft_seq;
  logic                                 soft_last;
  logic                                 soft_ready;
  logic                                 const_done;
  logic          [      SeqWidth-1:0]   const_done_seq;

  always #1 clk = !clk;

  mtn_soft_mapper u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .job_ctx_i       (job_ctx),
      .job_start_i     (job_start),
      .job_clear_i     (job_clear),
      .prior_valid_i   (prior_valid),
      .prior_i         (prior),
      .prior_ready_o   (prior_ready),
      .reserve_i       (reserve),
      .reserve_ready_o (reserve_ready),
      .reserve_seq_o   (reserve_seq),
      .fifo_free_o     (fifo_free),
      .store_count_o   (store_count),
      .free_i          (free),
      .free_seq_i      (free_seq),
      .scale_read_en_i (scale_read_en),
      .scale_read_seq_i(scale_read_seq),
      .scale_valid_o   (scale_valid),
      .scale_o         (scale),
      .inv_read_en_i   (inv_read_en),
      .inv_read_seq_i  (inv_read_seq),
      .inv_valid_o     (inv_valid),
      .inv_o           (inv),
      .ratio_read_en_i (ratio_read_en),
      .ratio_read_seq_i(ratio_read_seq),
      .ratio_valid_o   (ratio_valid),
      .ratio_o         (ratio),
      .soft_valid_o    (soft_valid),
      .soft_o          (soft_head),
      .soft_seq_o      (soft_seq),
      .soft_last_o     (soft_last),
      .soft_ready_i    (soft_ready),
      .const_done_o    (const_done),
      .const_done_seq_o(const_done_seq)
  );

  // ===========================================================================
  // Job state
  // ===========================================================================

  int     errors;
  longint cycle;

  int     layers;
  int     modulation;
  int     group_size;
  int     last_size;
  int     symbols;
  int     groups;
  int     scale_value;
  int     record_bytes;

  // Pace of the models, in percent or cycles
  int     gap_percent;
  int     ready_percent;
  int     lead_groups;
  int     free_delay;
  int     read_delay;

  bit     job_active;
  int     reserved_groups;
  int     sent_groups;
  int     popped_res;
  int     popped_groups;
  int     done_groups;
  int     freed_groups;
  longint last_beat_cycle   [MaxGroups];
  longint done_cycle        [MaxGroups];
  longint last_pop_cycle    [MaxGroups];
  longint first_beat_cycle  [MaxGroups];

  // Totals over the run
  int     res_checked;
  int     groups_checked;
  int     early_reads;
  int     ones_seen;
  int     floors_seen;
  int     outer_over;
  int     store_full_seen;
  int     fifo_full_seen;
  int     stall_cycles;
  longint worst_const_latency;
  longint worst_pop_latency;
  longint fill_cycles;
  int     sanity_over;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  function automatic int res_of(int g);
    return ((g == groups - 1) ? last_size : group_size) * symbols;
  endfunction

  function automatic int size_of(int g);
    return (g == groups - 1) ? last_size : group_size;
  endfunction

  // ===========================================================================
  // Prior beats, as the prior walker sends them
  // ===========================================================================

  // Group g is sent once it is reserved, in chunks of symbols
  task automatic drive_priors();
    prior_beat_t next;
    int          offset;
    int          total;
    int          beats;
    int          position;
    int          size;
    for (int g = 0; g < groups; g++) begin
      prior_valid <= 1'b0;
      while (reserved_groups <= g) begin
        @(posedge clk);
      end
      size = size_of(g);
      for (int t = 0; t < symbols; t++) begin
        offset = (g * group_size * record_bytes) % BeatBytes;
        total  = offset + size * record_bytes;
        beats  = (total + BeatBytes - 1) / BeatBytes;
        for (int b = 0; b < beats; b++) begin
          if (soft_rand(100) < gap_percent) begin
            prior_valid <= 1'b0;
            do begin
              @(posedge clk);
            end while (soft_rand(
                100
            ) < gap_percent);
          end
          next        = '0;
          next.seq    = SeqWidth'(g);
          next.first  = (b == 0);
          next.last   = (b == beats - 1);
          next.offset = (b == 0) ? ByteIndexWidth'(offset) : '0;
          for (int i = 0; i < BeatBytes; i++) begin
            position = BeatBytes * b + i - offset;
            if (position >= 0 && position < size * record_bytes) begin
              next.data[8*i+:8] = 8'(soft_code(
                  g, t * size + position / record_bytes, position % record_bytes));
            end else begin
              next.data[8*i+:8] = 8'(soft_rand(256));
            end
          end
          prior_valid <= 1'b1;
          prior       <= next;
          do begin
            @(posedge clk);
            if (!prior_ready) begin
              stall_cycles++;
            end
          end while (!prior_ready);
          if (t == 0 && b == 0) begin
            first_beat_cycle[g] = cycle;
          end
        end
      end
      last_beat_cycle[g] = cycle;
      sent_groups++;
    end
    prior_valid <= 1'b0;
  endtask

  // Reservations in order, at most lead_groups ahead of the frees. Each is
  // decided at the falling edge on the outputs of that cycle.
  task automatic drive_reservations();
    while (reserved_groups < groups) begin
      @(negedge clk);
      if (reserve_ready && (reserved_groups - freed_groups < lead_groups) &&
          soft_rand(100) < 80) begin
        if (int'(reserve_seq) != reserved_groups) begin
          $display("ERROR: cycle %0d: reserve_seq %0d, expected %0d", cycle, reserve_seq,
                   reserved_groups);
          errors++;
        end
        reserve = 1'b1;
        @(posedge clk);
        reserve <= 1'b0;
        reserved_groups++;
      end else if (!reserve_ready && reserved_groups - freed_groups < lead_groups) begin
        if (store_count == StoreCountWidth'(StoreEntries)) begin
          store_full_seen++;
        end else if (int'(fifo_free) < res_of(reserved_groups)) begin
          fifo_full_seen++;
        end
      end
    end
  endtask

  // ===========================================================================
  // FIFO reads, as the filter application makes them
  // ===========================================================================

  int consume_re;

  function automatic void check_entry();
    int g;
    int want_i;
    int want_q;
    g = popped_groups;
    if (int'(soft_seq) != g || soft_last != (consume_re == res_of(g) - 1)) begin
      $display("ERROR: cycle %0d: FIFO head tag group %0d last %0b, expected group %0d RE %0d",
               cycle, soft_seq, soft_last, g, consume_re);
      errors++;
    end
    for (int m = 0; m < MaxLayers; m++) begin
      want_i = soft_xbar(g, consume_re, m, 0);
      want_q = soft_xbar(g, consume_re, m, 1);
      if (int'(soft_head[m].i) != want_i || int'(soft_head[m].q) != want_q) begin
        if (errors < 40) begin
          $display("ERROR: group %0d RE %0d layer %0d xbar (%0d, %0d), expected (%0d, %0d)", g,
                   consume_re, m, int'(soft_head[m].i), int'(soft_head[m].q), want_i, want_q);
        end
        errors++;
      end
    end
    res_checked++;
    consume_re++;
    popped_res++;
    if (consume_re == res_of(g)) begin
      last_pop_cycle[g] = cycle;
      consume_re        = 0;
      popped_groups++;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && job_active && soft_valid && soft_ready) begin
      if (popped_groups >= groups) begin
        $display("ERROR: cycle %0d: FIFO entry past the end of the job", cycle);
        errors++;
      end else begin
        check_entry();
      end
    end
    soft_ready <= job_active && (soft_rand(100) < ready_percent);
  end

  // ===========================================================================
  // Group constants, as the scaler, the former and the SINR unit read them
  // ===========================================================================

  function automatic void check_done();
    int g;
    g = int'(const_done_seq);
    if (g != done_groups) begin
      $display("ERROR: cycle %0d: constants of group %0d done, expected group %0d", cycle, g,
               done_groups);
      errors++;
    end
    if (g < MaxGroups) begin
      done_cycle[g] = cycle;
    end
    done_groups++;
  endfunction

  always @(posedge clk) begin
    if (rst_n && job_active && const_done) begin
      check_done();
    end
  end

  function automatic void check_scale(int g);
    for (int m = 0; m < MaxLayers; m++) begin
      if (int'(scale[m]) != soft_scale(g, m)) begin
        $display("ERROR: group %0d layer %0d s %0d, expected %0d (rho %0d)", g, m, scale[m],
                 soft_scale(g, m), soft_rho(g, m));
        errors++;
      end
    end
  endfunction

  function automatic void check_inv_ratio(int g);
    for (int m = 0; m < MaxLayers; m++) begin
      if (int'({inv[m].mant, inv[m].exp}) != soft_inv(g, m)) begin
        $display("ERROR: group %0d layer %0d 1/s %0h, expected %0h (rho %0d)", g, m, {
                 inv[m].mant, inv[m].exp}, soft_inv(g, m), soft_rho(g, m));
        errors++;
      end
      if (int'({ratio[m].mant, ratio[m].exp}) != soft_ratio(g, m)) begin
        $display("ERROR: group %0d layer %0d Es/Ebar %0h, expected %0h (rho %0d)", g, m, {
                 ratio[m].mant, ratio[m].exp}, soft_ratio(g, m), soft_rho(g, m));
        errors++;
      end
      if (m < layers) begin
        if (soft_rho(g, m) == 65536) begin
          ones_seen++;
          if (scale[m] != ScaleWidth'(ConstOneValue) || inv[m] != InvOne || ratio[m] != RatioOne)
          begin
            $display("ERROR: group %0d layer %0d at the ceiling without exact ones", g, m);
            errors++;
          end
        end
        if (soft_rho(g, m) == 64) begin
          floors_seen++;
        end
      end
    end
  endfunction

  // Every group in order: an early read of the scale port while it is not
  // done, the scale read when done, the inv and ratio reads later, the free
  task automatic serve_constants();
    for (int g = 0; g < groups; g++) begin
      while (reserved_groups <= g) begin
        @(posedge clk);
      end
      if (done_groups <= g && soft_rand(2) == 0) begin
        scale_read_en  <= 1'b1;
        scale_read_seq <= SeqWidth'(g);
        @(posedge clk);
        scale_read_en <= 1'b0;
        @(posedge clk);
        // Valid only if the group completed in the cycle of the read
        if (scale_valid && done_groups <= g) begin
          $display("ERROR: group %0d: scale read valid before its constants were written", g);
          errors++;
        end
        early_reads++;
      end
      while (done_groups <= g) begin
        @(posedge clk);
      end
      scale_read_en  <= 1'b1;
      scale_read_seq <= SeqWidth'(g);
      @(posedge clk);
      scale_read_en <= 1'b0;
      @(posedge clk);
      if (!scale_valid) begin
        $display("ERROR: group %0d: scale read not valid after its constants were written", g);
        errors++;
      end
      check_scale(g);
      repeat (soft_rand(read_delay + 1)) @(posedge clk);
      inv_read_en    <= 1'b1;
      inv_read_seq   <= SeqWidth'(g);
      ratio_read_en  <= 1'b1;
      ratio_read_seq <= SeqWidth'(g);
      @(posedge clk);
      inv_read_en   <= 1'b0;
      ratio_read_en <= 1'b0;
      @(posedge clk);
      if (!inv_valid || !ratio_valid) begin
        $display("ERROR: group %0d: inv or ratio read not valid", g);
        errors++;
      end
      check_inv_ratio(g);
      if (soft_group_kind(g) == KindOuter && modulation == Mod256) begin
        for (int m = 0; m < layers; m++) begin
          if (soft_average(g, m) > 2 * 65536) begin
            outer_over++;
          end
        end
      end
      repeat (soft_rand(free_delay + 1)) @(posedge clk);
      free     <= 1'b1;
      free_seq <= SeqWidth'(g);
      @(posedge clk);
      free <= 1'b0;
      freed_groups++;
      groups_checked++;
    end
  endtask

  // ===========================================================================
  // Jobs
  // ===========================================================================

  task automatic set_pace(int gaps, int ready, int lead, int free_max, int read_max);
    gap_percent   = gaps;
    ready_percent = ready;
    lead_groups   = lead;
    free_delay    = free_max;
    read_delay    = read_max;
  endtask

  task automatic setup_job(int m, int mod_word, int size, int last, int t, int g, int p, int kind,
                           real sigma);
    layers       = m;
    modulation   = mod_word;
    group_size   = size;
    last_size    = last;
    symbols      = t;
    groups       = g;
    scale_value  = p;
    record_bytes = soft_job(m, mod_word, size, last, t, g, p, kind, sigma);
    if (record_bytes <= 0) begin
      $fatal(1, "job setup refused");
    end
    job_ctx                       = '0;
    job_ctx.job_id                = 8'(soft_rand(256));
    job_ctx.tmpl.direction        = DIR_UPLINK;
    job_ctx.tmpl.antennas         = ANT_64;
    job_ctx.tmpl.layers           = LayerCountWidth'(m);
    job_ctx.tmpl.group_size       = GroupSizeWidth'(size);
    job_ctx.tmpl.pic_enable       = 1'b1;
    job_ctx.tmpl.prior_scale      = 16'(p);
    job_ctx.tmpl.es               = 16'h8000;
    job_ctx.desc.symbol_count     = SymbolWidth'(t);
    job_ctx.group_count           = SeqWidth'(g);
    job_ctx.last_group_size       = GroupSizeWidth'(last);
    job_ctx.record_bytes          = 8'(record_bytes);
    job_ctx.antenna_count         = 7'd64;
    for (int l = 0; l < MaxLayers; l++) begin
      job_ctx.tmpl.modulation[l] = modulation_e'((mod_word >> (2 * l)) & 3);
    end
    reserved_groups = 0;
    sent_groups     = 0;
    popped_res      = 0;
    popped_groups   = 0;
    done_groups     = 0;
    freed_groups    = 0;
    consume_re      = 0;
    for (int i = 0; i < MaxGroups; i++) begin
      last_beat_cycle[i]  = -1;
      done_cycle[i]       = -1;
      last_pop_cycle[i]   = -1;
      first_beat_cycle[i] = -1;
    end
  endtask

  task automatic pulse_start();
    longint start;
    job_start <= 1'b1;
    @(posedge clk);
    job_start  <= 1'b0;
    job_active = 1'b1;
    start      = cycle;
    // The job table is filled before the first beat is taken
    while (!u_dut.u_table.ready_o) begin
      if (prior_ready) begin
        $display("ERROR: cycle %0d: prior_ready before the job table is filled", cycle);
        errors++;
      end
      @(posedge clk);
    end
    if (cycle - start > fill_cycles) begin
      fill_cycles = cycle - start;
    end
  endtask

  // Clear at the end of a job, after which no state of the job may be left.
  // The requests drop gap_cycles before job_clear is asserted, and the clear
  // sweep passes zero to clear in the cycle it chose. A beat offered and not
  // taken is held until the clear, as the DMA does.
  task automatic clear_job(string name, int gap_cycles);
    job_active = 1'b0;
    reserve       <= 1'b0;
    free          <= 1'b0;
    scale_read_en <= 1'b0;
    inv_read_en   <= 1'b0;
    ratio_read_en <= 1'b0;
    repeat (gap_cycles) @(posedge clk);
    job_clear <= 1'b1;
    @(posedge clk);
    job_clear   <= 1'b0;
    prior_valid <= 1'b0;
    @(posedge clk);
    check_idle(name);
  endtask

  task automatic check_idle(string name);
    if (soft_valid || prior_ready || reserve_ready || const_done || scale_valid || inv_valid ||
        ratio_valid || int'(fifo_free) != SoftDepth || store_count != '0 || reserve_seq != '0) begin
      $display(
          "ERROR: %s: state left (soft %0b ready %0b reserve %0b free %0d stored %0d seq %0d)",
          name, soft_valid, prior_ready, reserve_ready, fifo_free, store_count, reserve_seq);
      errors++;
    end
  endtask

  task automatic finish_checks(string name);
    int faults;
    int over;
    faults = soft_faults();
    over   = soft_sanity();
    if (faults != 0) begin
      $display("ERROR: job %s: %0d ranges of the arithmetic exceeded in the reference", name,
               faults);
      errors++;
    end
    if (over != 0) begin
      $display("ERROR: job %s: %0d results of the reference past their double-precision bounds",
               name, over);
      errors++;
    end
    sanity_over += over;
  endtask

  task automatic run_job(string name);
    longint start;
    bit     done;
    start = cycle;
    pulse_start();
    done = 1'b0;
    fork
      drive_reservations();
      drive_priors();
      begin
        serve_constants();
        while (popped_groups < groups) begin
          @(posedge clk);
        end
        done = 1'b1;
      end
      begin
        while (!done && cycle - start < JobTimeout) begin
          @(posedge clk);
        end
        if (!done) begin
          $display("ERROR: job %s: timed out, %0d groups reserved, %0d sent, %0d done, %0d popped",
                   name, reserved_groups, sent_groups, done_groups, popped_groups);
          $fatal(1, "timeout");
        end
      end
    join
    for (int g = 0; g < groups; g++) begin
      if (done_cycle[g] - last_beat_cycle[g] > worst_const_latency) begin
        worst_const_latency = done_cycle[g] - last_beat_cycle[g];
      end
    end
    finish_checks(name);
    $display("job %s: M %2d R %3d S %2d/%2d T %2d groups %2d scale %5d done in %0d cycles", name,
             layers, record_bytes, group_size, last_size, symbols, groups, scale_value,
             cycle - start);
    clear_job(name, 1);
  endtask

  // Ends a job at a chosen point by a clear or by a reset
  task automatic cut_job(string name, int groups_done, bit by_reset);
    bit reached;
    pulse_start();
    fork
      drive_reservations();
      drive_priors();
      serve_constants();
    join_none
    reached = 1'b0;
    for (int t = 0; t < JobTimeout && !reached; t++) begin
      @(posedge clk);
      reached = (done_groups >= groups_done) && (sent_groups > groups_done) && soft_valid;
    end
    repeat (soft_rand(20)) @(posedge clk);
    disable fork;
    if (!reached) begin
      $display("ERROR: job %s: point of the cut not reached", name);
      errors++;
    end
    $display("job %s: cut with %0d groups reserved, %0d done, %0d REs read", name,
             reserved_groups, done_groups, popped_res);
    if (by_reset) begin
      job_active = 1'b0;
      // Asynchronous reset between edges, in the middle of traffic
      @(negedge clk);
      rst_n         = 1'b0;
      prior_valid   = 1'b0;
      reserve       = 1'b0;
      free          = 1'b0;
      scale_read_en = 1'b0;
      inv_read_en   = 1'b0;
      ratio_read_en = 1'b0;
      repeat (3) @(negedge clk);
      // Every output idle in the first cycle after reset, in which the next
      // job starts
      rst_n = 1'b1;
      check_idle({name, " first cycle"});
    end else begin
      clear_job(name, 1);
    end
    finish_checks(name);
  endtask

  // Clear in the given cycle after the job start, with the traffic of the
  // job running
  task automatic clear_at(string name, int delay);
    job_start <= 1'b1;
    @(posedge clk);
    job_start  <= 1'b0;
    job_active = 1'b1;
    fork
      drive_reservations();
      drive_priors();
      serve_constants();
    join_none
    repeat (delay - 1) @(posedge clk);
    disable fork;
    clear_job(name, 0);
  endtask

  // A clear in every cycle of one job: the table fill, the first beats,
  // the constants of each group and the last FIFO reads. Each clear ends
  // the job before it, so every fill starts after a clear.
  task automatic clear_sweep();
    longint start;
    longint length;
    longint worst;
    int     m;
    int     word;
    // Short groups of many layers wait for the constant path, and the sweep
    // is left out of the measured latency
    worst = worst_const_latency;
    m    = 1 + soft_rand(16);
    word = random_modulation(m);
    set_pace(0, 100, 4, 0, 0);
    setup_job(m, word, 2, 1, 1, 4, 512, KindMixed, 4.0);
    start = cycle;
    run_job("sweep-length");
    length = cycle - start;
    for (int delay = 1; delay <= length; delay++) begin
      setup_job(m, word, 2, 1, 1, 4, 512, KindMixed, 4.0);
      clear_at($sformatf("clear-at-%0d", delay), delay);
    end
    $display("job %s: cleared in each of cycles 1 to %0d after the start", "sweep", length);
    setup_job(m, word, 2, 1, 1, 4, 512, KindMixed, 4.0);
    run_job("after-sweep");
    worst_const_latency = worst;
  endtask

  // ===========================================================================
  // Measurements at full rate
  // ===========================================================================

  task automatic measure_rate();
    longint span;
    int     stalls;
    set_pace(0, 100, 10, 0, 0);
    setup_job(16, Mod256, 6, 6, 14, 8, 512, KindGauss, 4.0);
    stalls       = stall_cycles;
    run_job("rate");
    stalls = stall_cycles - stalls;
    span   = last_beat_cycle[7] - first_beat_cycle[1];
    $display(
        "MEASURE soft_mapper M=16 256-QAM S=6 T=14: %0d beats of groups 1 to 7 in %0d cycles, %0d stall cycles after the fill",
        7 * 168, span + 1, stalls);
    if (span + 1 > 7 * 168 + 8) begin
      $display("ERROR: rate: %0d cycles for %0d beats", span + 1, 7 * 168);
      errors++;
    end
    $display("MEASURE soft_mapper M=16 256-QAM last prior beat to constants written %0d cycles",
             done_cycle[7] - last_beat_cycle[7]);
    $display("MEASURE soft_mapper M=16 256-QAM last prior beat to its last RE read %0d cycles",
             last_pop_cycle[7] - last_beat_cycle[7]);
  endtask

  // ===========================================================================
  // Sequences
  // ===========================================================================

  function automatic int random_modulation(int m);
    int word;
    word = 0;
    for (int l = 0; l < m; l++) begin
      word = word | (soft_rand(4) << (2 * l));
    end
    return word;
  endfunction

  initial begin
    int seed;
    int m;
    int size;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    soft_seed(seed);
    errors              = 0;
    cycle               = 0;
    res_checked         = 0;
    groups_checked      = 0;
    early_reads         = 0;
    ones_seen           = 0;
    floors_seen         = 0;
    outer_over          = 0;
    store_full_seen     = 0;
    fifo_full_seen      = 0;
    stall_cycles        = 0;
    worst_const_latency = 0;
    worst_pop_latency   = 0;
    fill_cycles         = 0;
    sanity_over         = 0;
    job_active          = 1'b0;
    job_ctx             = '0;
    job_start           = 1'b0;
    job_clear           = 1'b0;
    prior_valid         = 1'b0;
    prior               = '0;
    reserve             = 1'b0;
    free                = 1'b0;
    free_seq            = '0;
    scale_read_en       = 1'b0;
    scale_read_seq      = '0;
    inv_read_en         = 1'b0;
    inv_read_seq        = '0;
    ratio_read_en       = 1'b0;
    ratio_read_seq      = '0;
    soft_ready          = 1'b0;
    rst_n               = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // A job start in the first cycle after reset
    check_idle("reset");
    set_pace(10, 90, 4, 20, 20);
    setup_job(4, Mod16, 4, 3, 2, 5, 512, KindRandom, 0.0);
    run_job("first-cycle");

    measure_rate();

    // Every modulation alone at two prior scales, all layers
    for (int mod_index = 0; mod_index < 4; mod_index++) begin
      for (int p = 0; p < 2; p++) begin
        set_pace(20, 70, 1 + soft_rand(10), 40, 60);
        setup_job(16, 32'h5555_5555 * mod_index, 2 + soft_rand(11), 1 + soft_rand(3),
                  1 + soft_rand(14), 4 + soft_rand(4), (p == 0) ? 512 : 2048, KindPerGroup, 4.0);
        run_job("modulation");
      end
    end

    // Mixed modulations and layer counts, every prior kind
    for (int j = 0; j < 8; j++) begin
      m    = 1 + soft_rand(16);
      size = 2 + soft_rand(11);
      set_pace(soft_rand(40), 30 + soft_rand(70), 1 + soft_rand(10), soft_rand(200),
               soft_rand(200));
      setup_job(m, random_modulation(m), size, 1 + soft_rand(size), 1 + soft_rand(14),
                3 + soft_rand(10), (j % 2 == 0) ? 512 : 2048, KindMixed, 2.0 + soft_rand(7));
      run_job("mixed");
    end

    // Zero priors: every constant exactly one and every soft symbol zero
    set_pace(10, 80, 6, 10, 10);
    setup_job(16, random_modulation(16), 12, 5, 14, 4, 1024, KindZero, 0.0);
    run_job("zero");

    // Saturated priors at a small scale: variances at the floor
    set_pace(10, 80, 6, 10, 10);
    setup_job(8, Mod64, 6, 6, 7, 4, 256, KindSaturated, 0.0);
    run_job("floor");

    // 256-QAM priors that favour the outer points: average above one, clamped
    setup_job(16, Mod256, 6, 2, 14, 4, 512, KindOuter, 0.0);
    run_job("outer");

    // Extreme scales: the finest, one code per 256 nat and zero
    setup_job(8, random_modulation(8), 4, 4, 3, 4, 65535, KindRandom, 0.0);
    run_job("finest");
    setup_job(8, random_modulation(8), 4, 4, 3, 4, 1, KindRandom, 0.0);
    run_job("coarsest");
    setup_job(8, random_modulation(8), 4, 4, 3, 4, 0, KindRandom, 0.0);
    run_job("zero-scale");

    // Short groups of one RE, and one-layer QPSK records of two bytes
    setup_job(1, ModQpsk, 2, 1, 1, 12, 512, KindPerGroup, 3.0);
    run_job("short");
    setup_job(16, random_modulation(16), 2, 1, 1, 12, 512, KindPerGroup, 3.0);
    run_job("short-wide");

    // A slow reader fills the FIFO, and late frees fill the store
    set_pace(0, 3, 10, 0, 0);
    setup_job(16, Mod256, 12, 12, 14, 8, 512, KindGauss, 4.0);
    run_job("fifo-full");
    set_pace(0, 100, StoreEntries + 2, 600, 0);
    setup_job(2, ModQpsk, 2, 2, 2, 24, 512, KindGauss, 4.0);
    run_job("store-full");

    // Clear and reset in the middle of traffic, each followed by a clean job
    for (int cut = 0; cut < 4; cut++) begin
      set_pace(10, 50, 6, 50, 50);
      m = 1 + soft_rand(16);
      setup_job(m, random_modulation(m), 6, 3, 4, 10, 512, KindMixed, 4.0);
      cut_job((cut % 2 == 0) ? "clear" : "reset", 1 + soft_rand(3), cut % 2 == 1);
      setup_job(m, random_modulation(m), 5, 2, 3, 6, 2048, KindMixed, 4.0);
      run_job("after-cut");
    end

    // Random jobs
    for (int j = 0; j < 6; j++) begin
      m    = 1 + soft_rand(16);
      size = 2 + soft_rand(11);
      set_pace(soft_rand(50), 10 + soft_rand(90), 1 + soft_rand(10), soft_rand(400),
               soft_rand(400));
      setup_job(m, random_modulation(m), size, 1 + soft_rand(size), 1 + soft_rand(14),
                2 + soft_rand(14), 1 + soft_rand(8192), KindPerGroup, 1.0 + soft_rand(8));
      run_job("random");
    end

    // Last, so that the jobs above see the same random numbers as before
    clear_sweep();

    $display("checked %0d REs, %0d groups, %0d early reads, %0d layers at one, %0d at the floor",
             res_checked, groups_checked, early_reads, ones_seen, floors_seen);
    $display("store full seen %0d, FIFO full seen %0d, outer-point layers above 2 Es %0d",
             store_full_seen, fifo_full_seen, outer_over);
    $display("worst reference error: table %g, mean %g, unit variance %g, average %g, constants %g",
             soft_worst(4), soft_worst(0), soft_worst(1), soft_worst(2), soft_worst(3));
    $display("MEASURE soft_mapper job table filled %0d cycles after job start", fill_cycles);
    $display("MEASURE soft_mapper worst last prior beat to constants written %0d cycles",
             worst_const_latency);
    if (ones_seen == 0 || floors_seen == 0 || outer_over == 0 || store_full_seen == 0 ||
        fifo_full_seen == 0 || early_reads == 0) begin
      $display("ERROR: ones, floor, outer points, store full, FIFO full or early read not exercised");
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
