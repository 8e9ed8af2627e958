// =============================================================================
// tb_demapper.sv
// Demapper unit testbench
// =============================================================================

module tb_demapper;

  import mtn_pkg::*;

  localparam int Layers = 16;
  localparam int MaxGroups = 16;
  localparam int Timeout = 400000;
  localparam int CommitLimit = 20;

  // RE in to the write of its last byte, with the write port always ready
  localparam int LatencyLimit = 22;

  // ===========================================================================
  // Reference model
  // ===========================================================================

  import "DPI-C" function void dm_seed(input int seed);
  import "DPI-C" function int dm_rand(input int bound);
  import "DPI-C" function void dm_group(
    input  int     k_re       [256],
    input  int     k_im       [256],
    input  int     m,
    input  int     es,
    input  int     noise,
    input  int     llr_scale,
    input  int     mu_min,
    input  int     modulation [ 16],
    input  int     w_exp      [ 16],
    input  longint w_norm     [ 16],
    input  int     failed,
    input  int     irc,
    input  int     noise_mant [ 16],
    input  int     noise_exp  [ 16],
    output int     scale_mant [ 16],
    output int     scale_shift[ 16],
    output int     llr_mant   [ 16],
    output int     llr_shift  [ 16],
    output int     erase      [ 16],
    output int     sinr_code  [ 16]
  );
  import "DPI-C" function int dm_record(
    input  longint z_re       [ 16],
    input  longint z_im       [ 16],
    input  int     m,
    input  int     modulation [ 16],
    input  int     scale_mant [ 16],
    input  int     scale_shift[ 16],
    input  int     llr_mant   [ 16],
    input  int     llr_shift  [ 16],
    input  int     erase      [ 16],
    output int     bytes      [128]
  );
  import "DPI-C" function void dm_make_k(
    input  int m,
    input  int kind,
    input  int mu_min,
    output int k_re  [256],
    output int k_im  [256]
  );
  import "DPI-C" function void dm_make_z(
    input  int     m,
    input  int     modulation[ 16],
    input  int     k_re      [256],
    input  int     w_exp     [ 16],
    input  real    sigma,
    output int     bits      [128],
    output longint z_re      [ 16],
    output longint z_im      [ 16]
  );
  import "DPI-C" function int dm_make_target_z(
    input  int     m,
    input  int     modulation [ 16],
    input  int     scale_mant [ 16],
    input  int     scale_shift[ 16],
    output int     bits       [128],
    output longint z_re       [ 16],
    output longint z_im       [ 16]
  );
  import "DPI-C" function int dm_wide_gain(input int modulation);
  import "DPI-C" function int dm_check_weights();
  import "DPI-C" function void dm_clear_regions();
  import "DPI-C" function int dm_region_misses(input int bits_per_axis);

  // ===========================================================================
  // Test descriptions
  // ===========================================================================

  typedef struct {
    string       name;
    int          layers;
    int          modulation[16];
    int          group_size;
    int          symbols;
    int          subcarriers;
    int          es;
    int          noise;
    int          llr_scale;
    int          mu_min;
    logic [31:0] output_base;
    logic [31:0] output_stride;
    logic [31:0] report_base;
    int          re_gap;
    int          llr_ready_pct;
    int          rep_ready_pct;
    int          k_kind;
    int          failed_group;
    real         sigma;
    bit          sign_check;
    bit          latency_check;
    bit          no_stall_check;
    bit          tiny_noise;
    bit          early_rows;
    bit          irc;
    bit          target_u;
  } job_cfg_t;

  typedef struct {
    int                k_re[256];
    int                k_im[256];
    int                w_exp[16];
    longint            w_norm[16];
    bit                failed;
    irc_status_t       irc;
    int                noise_mant[16];
    int                noise_exp[16];
    group_flags_t      flags;
    logic signed [7:0] exponent;
    int                scale_mant[16];
    int                scale_shift[16];
    int                llr_mant[16];
    int                llr_shift[16];
    int                erase[16];
    int                sinr_code[16];
    int                bank;
    int                size;
    int                first;
  } group_t;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                         clk;
  logic                         rst_n;
  job_ctx_t                     job_ctx;
  logic                         job_start;
  logic                         job_clear;
  logic                         gain_valid;
  gain_row_t                    gain;
  logic                         gain_ready;
  logic                         info_valid;
  filter_info_t                 info;
  logic                         info_ready;
  logic                         commit_valid;
  commit_t                      commit;
  logic                         re_valid;
  re_out_t                      re;
  logic                         re_ready;
  group_const_t                 bank_const         [FilterBanks];
  logic                         bank_release_valid;
  logic         [BankWidth-1:0] bank_release;
  logic                         wr_llr_valid;
  wr_beat_t                     wr_llr;
  logic                         wr_llr_ready;
  logic                         wr_rep_valid;
  wr_beat_t                     wr_rep;
  logic                         wr_rep_ready;
  logic                         output_done;
  logic                         group_event_valid;
  group_flags_t                 group_event_flags;

  mtn_demapper u_dut (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .job_ctx_i           (job_ctx),
    .job_start_i         (job_start),
    .job_clear_i         (job_clear),
    .gain_valid_i        (gain_valid),
    .gain_i              (gain),
    .gain_ready_o        (gain_ready),
    .info_valid_i        (info_valid),
    .info_i              (info),
    .info_ready_o        (info_ready),
    .commit_valid_o      (commit_valid),
    .commit_o            (commit),
    .re_valid_i          (re_valid),
    .re_i                (re),
    .re_ready_o          (re_ready),
    .bank_const_i        (bank_const),
    .bank_release_valid_o(bank_release_valid),
    .bank_release_o      (bank_release),
    .wr_llr_valid_o      (wr_llr_valid),
    .wr_llr_o            (wr_llr),
    .wr_llr_ready_i      (wr_llr_ready),
    .wr_rep_valid_o      (wr_rep_valid),
    .wr_rep_o            (wr_rep),
    .wr_rep_ready_i      (wr_rep_ready),
    .output_done_o       (output_done),
    .group_event_valid_o (group_event_valid),
    .group_event_flags_o (group_event_flags)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ===========================================================================
  // Shared state
  // ===========================================================================

  job_cfg_t         cfg;
  group_t           groups             [  MaxGroups];
  int               group_count;
  int               record_bytes;
  int               errors;
  longint           cycle;

  byte              expected_mem       [int unsigned];
  int               written            [int unsigned];
  int               expected_bit       [int unsigned];
  longint           record_sent_at     [int unsigned];
  bit               chunk_last_byte    [int unsigned];
  logic     [511:0] expected_report    [int];
  int               reports_seen;
  int               llr_beats;
  int               last_beats;
  int               done_pulses;
  int               max_latency;
  int               max_commit;
  int               stall_cycles;
  int               saturated_bytes;
  int               erased_layers_seen;
  int               partial_beats;

  int               bank_state         [FilterBanks];
  int               bank_group         [FilterBanks];
  int               committed;
  int               released;
  int               re_sent            [  MaxGroups];
  longint           info_at            [  MaxGroups];
  bit               job_running;
  bit               poison_request;

  always @(posedge clk) cycle <= cycle + 1;

  localparam int RegionScales[5] = '{1, 8, 64, 512, 4096};

  task automatic fail(string message);
    errors++;
    $error("%s", message);
  endtask

  // ===========================================================================
  // Job context
  // ===========================================================================

  function automatic job_ctx_t make_ctx(job_cfg_t c);
    job_ctx_t ctx;
    ctx                 = '0;
    ctx.tmpl.direction  = DIR_UPLINK;
    ctx.tmpl.antennas   = ANT_64;
    ctx.tmpl.layers     = LayerCountWidth'(c.layers);
    ctx.tmpl.group_size = GroupSizeWidth'(c.group_size);
    for (int i = 0; i < Layers; i++) begin
      ctx.tmpl.modulation[i] = modulation_e'(c.modulation[i]);
    end
    ctx.tmpl.inverse_mode = INV_CHOLESKY;
    ctx.tmpl.es = 16'(c.es);
    ctx.tmpl.noise = 32'(c.noise);
    ctx.tmpl.llr_scale = 16'(c.llr_scale);
    ctx.tmpl.mu_min = 16'(c.mu_min);
    ctx.desc.subcarrier_count = SubcarrierWidth'(c.subcarriers);
    ctx.desc.symbol_count = SymbolWidth'(c.symbols);
    ctx.desc.output_base = c.output_base;
    ctx.desc.output_stride = c.output_stride;
    ctx.desc.report_base = c.report_base;
    ctx.antenna_count = 7'd64;
    ctx.group_count = SeqWidth'((c.subcarriers + c.group_size - 1) / c.group_size);
    ctx.last_group_size = GroupSizeWidth'(c.subcarriers - (int'(ctx.group_count) - 1) * c.group_size);
    ctx.record_bytes = 8'(record_bytes);
    return ctx;
  endfunction

  // ===========================================================================
  // Former model: gain rows and filter information
  // ===========================================================================

  // A valid that stays high is never written low and high again in one
  // step. Drivers read ready at the falling edge, where it already holds the
  // value of the next rising edge.
  // One idle cycle precedes the rows and the information of every group, so
  // a valid is never written low and high in one step
  task automatic send_rows(int g);
    int gap;
    @(posedge clk);
    for (int r = 0; r < cfg.layers; r++) begin
      gap = (dm_rand(3) == 0) ? dm_rand(4) : 0;
      if (gap > 0) begin
        gain_valid <= 1'b0;
        repeat (gap) @(posedge clk);
      end
      gain_valid          <= 1'b1;
      gain                <= '0;
      gain.tag.seq        <= SeqWidth'(g);
      gain.tag.last_group <= (g == group_count - 1);
      gain.row            <= LayerIndexWidth'(r);
      gain.last           <= (r == cfg.layers - 1);
      for (int j = 0; j < Layers; j++) begin
        gain.k[j].i <= MantWidth'(groups[g].k_re[r*Layers+j]);
        gain.k[j].q <= MantWidth'(groups[g].k_im[r*Layers+j]);
      end
      @(negedge clk);
      while (!gain_ready) @(negedge clk);
      @(posedge clk);
    end
    gain_valid <= 1'b0;
  endtask

  task automatic send_info(int g);
    int bank;
    @(posedge clk);
    bank = -1;
    while (bank < 0) begin
      for (int b = 0; b < FilterBanks; b++) begin
        if (bank < 0 && bank_state[b] == 0) begin
          bank = b;
        end
      end
      if (bank < 0) begin
        @(posedge clk);
      end
    end
    bank_state[bank] = 1;
    bank_group[bank] = g;
    groups[g].bank   = bank;

    repeat (dm_rand(6)) @(posedge clk);
    info_valid          <= 1'b1;
    info                <= '0;
    info.tag.seq        <= SeqWidth'(g);
    info.tag.last_group <= (g == group_count - 1);
    info.tag.exponent   <= groups[g].exponent;
    info.tag.irc        <= groups[g].irc;
    info.flags          <= groups[g].flags;
    // The demapper derives the erased and covariance flags itself, so they
    // are sent inverted
    info.flags.erased      <= !groups[g].flags.erased;
    info.flags.cov_retried <= !groups[g].flags.cov_retried;
    info.flags.cov_failed  <= !groups[g].flags.cov_failed;
    info.bank           <= BankWidth'(bank);
    for (int i = 0; i < Layers; i++) begin
      info.w_exp[i]      <= ShiftWidth'(groups[g].w_exp[i]);
      info.w_norm[i]     <= WnormWidth'(groups[g].w_norm[i]);
      info.noise_mant[i] <= MantWidth'(groups[g].noise_mant[i]);
      info.noise_exp[i]  <= NoiseExpWidth'(groups[g].noise_exp[i]);
    end
    @(negedge clk);
    while (!info_ready) @(negedge clk);
    @(posedge clk);
    info_at[g] = cycle;
    info_valid <= 1'b0;
  endtask

  // Early rows send the gain rows of group g + 1 ahead of the filter
  // information of group g, as the two stages of the former can
  task automatic former_process();
    if (cfg.early_rows) begin
      send_rows(0);
      for (int g = 0; g < group_count; g++) begin
        if (g + 1 < group_count) begin
          send_rows(g + 1);
        end
        send_info(g);
      end
    end else begin
      for (int g = 0; g < group_count; g++) begin
        send_rows(g);
        send_info(g);
      end
    end
  endtask

  // ===========================================================================
  // Application model: RE stream
  // ===========================================================================

  task automatic send_re(int g, int t, int k, bit last_chunk, bit last_group, bit last_job);
    longint      z_re  [ 16];
    longint      z_im  [ 16];
    int          bits  [128];
    int          bytes [128];
    int          count;
    int          gap;
    int unsigned addr;

    if (cfg.target_u) begin
      int misses;
      misses = dm_make_target_z(cfg.layers, cfg.modulation, groups[g].scale_mant,
                                groups[g].scale_shift, bits, z_re, z_im);
      if (misses != 0) begin
        fail($sformatf("%0d coordinates of RE %0d, %0d not reached by any z", misses, t, k));
      end
    end else begin
      dm_make_z(cfg.layers, cfg.modulation, groups[g].k_re, groups[g].w_exp, cfg.sigma, bits,
                z_re, z_im);
    end
    count = dm_record(
      z_re,
      z_im,
      cfg.layers,
      cfg.modulation,
      groups[g].scale_mant,
      groups[g].scale_shift,
      groups[g].llr_mant,
      groups[g].llr_shift,
      groups[g].erase,
      bytes
    );
    if (count != record_bytes) begin
      fail($sformatf("model record length %0d, expected %0d", count, record_bytes));
    end

    addr = cfg.output_base + t * cfg.output_stride + k * record_bytes;
    begin
      int b;
      b = 0;
      for (int i = 0; i < cfg.layers; i++) begin
        for (int j = 0; j < 2 * (cfg.modulation[i] + 1); j++) begin
          expected_mem[addr+b] = 8'(bytes[b]);
          expected_bit[addr+b] = (groups[g].erase[i] != 0) ? -1 : bits[i*8+j];
          b++;
        end
      end
    end
    if (last_chunk) begin
      chunk_last_byte[addr+record_bytes-1] = 1'b1;
    end

    gap = cfg.re_gap;
    if (cfg.re_gap == 0 && dm_rand(16) == 0 && !cfg.no_stall_check) begin
      gap = dm_rand(5);
    end
    if (gap > 0) begin
      re_valid <= 1'b0;
      repeat (gap) @(posedge clk);
    end
    re_valid             <= 1'b1;
    re                   <= '0;
    re.tag.symbol        <= SymbolWidth'(t);
    re.tag.subcarrier    <= SubcarrierWidth'(k);
    re.tag.seq           <= SeqWidth'(g);
    re.tag.bank          <= BankWidth'(groups[g].bank);
    re.tag.last_of_chunk <= last_chunk;
    re.tag.last_of_group <= last_group;
    re.tag.last_of_job   <= last_job;
    for (int i = 0; i < Layers; i++) begin
      re.z[i].i <= ZWidth'(z_re[i]);
      re.z[i].q <= ZWidth'(z_im[i]);
    end
    @(negedge clk);
    while (!re_ready) begin
      stall_cycles++;
      @(negedge clk);
    end
    @(posedge clk);
    record_sent_at[addr+record_bytes-1] = cycle;
    re_sent[g]++;
  endtask

  task automatic apply_process();
    for (int g = 0; g < group_count; g++) begin
      if (committed <= g) begin
        re_valid <= 1'b0;
        while (committed <= g) @(posedge clk);
      end
      for (int t = 0; t < cfg.symbols; t++) begin
        for (int s = 0; s < groups[g].size; s++) begin
          bit last_chunk;
          bit last_group;
          last_chunk = (s == groups[g].size - 1);
          last_group = last_chunk && (t == cfg.symbols - 1);
          send_re(g, t, groups[g].first + s, last_chunk, last_group,
                  last_group && (g == group_count - 1));
        end
      end
    end
    re_valid <= 1'b0;
  endtask

  // ===========================================================================
  // Commit, release and event monitors
  // ===========================================================================

  function automatic group_const_t poison();
    group_const_t junk;
    junk = '0;
    for (int i = 0; i < Layers; i++) begin
      junk.layer[i].scale_mant  = MantWidth'($urandom);
      junk.layer[i].scale_shift = ShiftWidth'($urandom_range(0, 30));
      junk.layer[i].llr_mant    = 16'($urandom);
      junk.layer[i].llr_shift   = ShiftWidth'($urandom_range(0, 30));
      junk.layer[i].erase       = 1'($urandom);
    end
    return junk;
  endfunction

  // Every write of bank_const happens here, so it has one driver
  always @(posedge clk) begin
    if (poison_request) begin
      for (int b = 0; b < FilterBanks; b++) begin
        bank_const[b] <= poison();
      end
      poison_request = 1'b0;
    end
    if (rst_n && commit_valid) begin
      int b;
      int g;
      b = int'(commit.bank);
      g = int'(commit.consts.seq);
      if (!job_running || g >= group_count) begin
        fail($sformatf("commit of unknown group %0d", g));
      end else begin
        if (bank_state[b] != 1 || bank_group[b] != g) begin
          fail($sformatf("commit of group %0d into bank %0d not claimed for it", g, b));
        end
        if (g != committed) begin
          fail($sformatf("commit of group %0d out of order, expected %0d", g, committed));
        end
        if (int'(cycle - info_at[g]) > max_commit) begin
          max_commit = int'(cycle - info_at[g]);
        end
        if (cycle - info_at[g] > longint'(CommitLimit)) begin
          fail($sformatf("commit of group %0d took %0d cycles", g, cycle - info_at[g]));
        end
        if (commit.consts.last_group != (g == group_count - 1)) begin
          fail("commit last_group wrong");
        end
        if (commit.consts.beta_mant != '0 || commit.consts.beta_shift != '0) begin
          fail("commit beta not zero");
        end
        for (int i = 0; i < Layers; i++) begin
          layer_const_t l;
          l = commit.consts.layer[i];
          if (int'(commit.consts.w_exp[i]) != (groups[g].w_exp[i] & 32'h7f)) begin
            fail($sformatf("group %0d layer %0d w_exp %0d", g, i, commit.consts.w_exp[i]));
          end
          if (l.scale_mant != MantWidth'(groups[g].scale_mant[i]) ||
              l.scale_shift != ShiftWidth'(groups[g].scale_shift[i]) ||
              l.llr_mant != 16'(groups[g].llr_mant[i]) ||
              l.llr_shift != ShiftWidth'(groups[g].llr_shift[i]) ||
              l.erase != 1'(groups[g].erase[i])) begin
            fail($sformatf(
                 {
                   "group %0d layer %0d consts %0d/%0d %0d/%0d erase %0d, ",
                   "expected %0d/%0d %0d/%0d erase %0d"
                 },
                 g,
                 i,
                 l.scale_mant,
                 l.scale_shift,
                 l.llr_mant,
                 l.llr_shift,
                 l.erase,
                 groups[g].scale_mant[i],
                 groups[g].scale_shift[i],
                 groups[g].llr_mant[i],
                 groups[g].llr_shift[i],
                 groups[g].erase[i]
                 ));
          end
          if (i < cfg.layers && groups[g].erase[i] != 0) begin
            erased_layers_seen++;
          end
        end
        if (!group_event_valid || group_event_flags != groups[g].flags) begin
          fail($sformatf("group %0d event missing or flags wrong", g));
        end
        bank_const[b] <= commit.consts;
        bank_state[b] = 2;
        committed++;
      end
    end
    if (rst_n && group_event_valid && !commit_valid) begin
      fail("group event without commit");
    end
    if (rst_n && bank_release_valid) begin
      int b;
      int g;
      b = int'(bank_release);
      g = bank_group[b];
      if (bank_state[b] != 2) begin
        fail($sformatf("release of bank %0d that is not committed", b));
      end else begin
        if (g != released) begin
          fail($sformatf("release of group %0d out of order, expected %0d", g, released));
        end
        if (re_sent[g] != groups[g].size * cfg.symbols) begin
          fail(
            $sformatf(
            "release of group %0d after %0d of %0d REs", g, re_sent[g], groups[g].size * cfg.symbols
            ));
        end
        bank_const[b] <= poison();
        bank_state[b] = 0;
        released++;
      end
    end
  end

  // ===========================================================================
  // Write monitors
  // ===========================================================================

  always @(posedge clk) begin
    wr_llr_ready <= (dm_rand(100) < cfg.llr_ready_pct);
    wr_rep_ready <= (dm_rand(100) < cfg.rep_ready_pct);
  end

  always @(posedge clk) begin
    if (rst_n && wr_llr_valid && wr_llr_ready) begin
      bit full;
      bit has_chunk_end;
      full          = &wr_llr.strb;
      has_chunk_end = 1'b0;
      llr_beats++;
      if (wr_llr.addr[5:0] != '0) begin
        fail($sformatf("LLR beat address %08h not aligned", wr_llr.addr));
      end
      if (!full) begin
        partial_beats++;
        if (!wr_llr.flush) begin
          fail($sformatf("partial LLR beat at %08h without flush", wr_llr.addr));
        end
      end
      if (last_beats != 0) begin
        fail("LLR beat after the beat marked last");
      end
      if (wr_llr.last) begin
        last_beats++;
      end
      for (int b = 0; b < 64; b++) begin
        int unsigned a;
        a = wr_llr.addr + b;
        if (wr_llr.strb[b]) begin
          byte value;
          value = wr_llr.data[b*8+:8];
          if (!expected_mem.exists(a)) begin
            fail($sformatf("stray LLR byte at %08h", a));
          end else begin
            if (written.exists(a)) begin
              fail($sformatf("LLR byte at %08h written twice", a));
            end
            written[a] = 1;
            if (value != expected_mem[a]) begin
              fail($sformatf("LLR byte at %08h is %0d, expected %0d", a, value, expected_mem[a]));
            end
            if (value == 8'sd127 || value == -8'sd127) begin
              saturated_bytes++;
            end
            if (cfg.sign_check && expected_bit[a] >= 0) begin
              if ((expected_bit[a] == 0) != (value > 0)) begin
                fail($sformatf("LLR sign at %08h is %0d for bit %0d", a, value, expected_bit[a]));
              end
            end
            if (record_sent_at.exists(a)) begin
              int latency;
              latency = int'(cycle - record_sent_at[a]);
              if (latency > max_latency) begin
                max_latency = latency;
              end
              if (cfg.latency_check && latency > LatencyLimit) begin
                fail($sformatf("record ending at %08h took %0d cycles", a, latency));
              end
            end
            if (chunk_last_byte.exists(a)) begin
              has_chunk_end = 1'b1;
            end
          end
        end else if (wr_llr.data[b*8+:8] != '0) begin
          fail($sformatf("nonzero data under a clear strobe at %08h", a));
        end
      end
      if (has_chunk_end && !wr_llr.flush) begin
        fail($sformatf("chunk-end beat at %08h without flush", wr_llr.addr));
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && wr_rep_valid && wr_rep_ready) begin
      int g;
      g = int'((wr_rep.addr - cfg.report_base) >> 6);
      reports_seen++;
      if (cfg.report_base == '0) begin
        fail("report written while reports are off");
      end else if (!expected_report.exists(g) || wr_rep.addr != cfg.report_base + 32'(64 * g)) begin
        fail($sformatf("report at unexpected address %08h", wr_rep.addr));
      end else begin
        if (!(&wr_rep.strb)) begin
          fail("report strobes not all set");
        end
        if (wr_rep.data != expected_report[g]) begin
          fail($sformatf(
               "report of group %0d is %0128h, expected %0128h", g, wr_rep.data, expected_report[g]
               ));
        end
        expected_report.delete(g);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && output_done) begin
      done_pulses++;
      if (written.size() != expected_mem.size() || expected_report.size() != 0) begin
        fail($sformatf(
             "output done with %0d of %0d bytes and %0d reports missing",
             written.size(),
             expected_mem.size(),
             expected_report.size()
             ));
      end
    end
  end

  // ===========================================================================
  // Job runner
  // ===========================================================================

  function automatic logic [511:0] make_report(int g);
    logic [511:0] data;
    data        = '0;
    data[15:0]  = 16'(g);
    data[18:16] = groups[g].flags.mode;
    data[19]    = groups[g].flags.fallback;
    data[21:20] = groups[g].flags.retries;
    data[22]    = groups[g].flags.failed;
    data[23]    = groups[g].flags.divergent;
    data[31:24] = groups[g].exponent;
    for (int i = 0; i < Layers; i++) begin
      data[32+i]         = (i < cfg.layers) && (groups[g].erase[i] != 0);
      data[128+16*i+:16] = 16'(groups[g].sinr_code[i]);
    end
    data[384]     = groups[g].irc.irc;
    data[386:385] = groups[g].irc.cov_retries;
    data[387]     = groups[g].irc.cov_failed;
    return data;
  endfunction

  task automatic prepare_groups();
    int first;
    first       = 0;
    group_count = (cfg.subcarriers + cfg.group_size - 1) / cfg.group_size;
    for (int g = 0; g < group_count; g++) begin
      int kind;
      kind = cfg.k_kind;
      groups[g].size  = (first + cfg.group_size <= cfg.subcarriers) ? cfg.group_size
                                                                     : cfg.subcarriers - first;
      groups[g].first = first;
      first += groups[g].size;
      dm_make_k(cfg.layers, (kind == 2 && g != 0) ? 0 : ((kind == 5) ? 4 : kind), cfg.mu_min,
                groups[g].k_re, groups[g].k_im);
      // Diagonal gains of the widest grid scale, so that u reaches its limit
      if (kind == 5) begin
        for (int i = 0; i < cfg.layers; i++) begin
          groups[g].k_re[i*Layers+i] = dm_wide_gain(cfg.modulation[i]);
        end
      end
      groups[g].failed = (g == cfg.failed_group);
      if (groups[g].failed) begin
        for (int j = 0; j < 256; j++) begin
          groups[g].k_re[j] = 0;
          groups[g].k_im[j] = 0;
        end
      end
      groups[g].flags           = '0;
      groups[g].flags.mode      = inverse_mode_e'(dm_rand(4));
      groups[g].flags.retries   = 2'(dm_rand(3));
      groups[g].flags.failed    = groups[g].failed;
      groups[g].flags.fallback  = 1'(dm_rand(2));
      groups[g].flags.divergent = 1'(dm_rand(2));
      groups[g].exponent        = 8'(dm_rand(256));
      for (int i = 0; i < Layers; i++) begin
        groups[g].w_exp[i] = -24 - dm_rand(12);
        groups[g].w_norm[i] = groups[g].failed ?
          0 : (cfg.tiny_noise ? longint'(dm_rand(4096)) : (longint'(1) << (20 + dm_rand(14))) +
               longint'(dm_rand(1 << 20)));
      end
      if (cfg.k_kind == 2 && g == 0 && cfg.layers > 2) begin
        groups[g].w_norm[2] = 0;
      end

      // In an IRC job most groups are whitened and bring a noise term near
      // the plain one. The others belong to a failed span.
      groups[g].irc = '0;
      if (cfg.irc) begin
        groups[g].irc.irc         = (dm_rand(4) != 0);
        groups[g].irc.cov_retries = 2'(dm_rand(3));
        groups[g].irc.cov_failed  = !groups[g].irc.irc;
      end
      groups[g].flags.cov_retried = (groups[g].irc.cov_retries != '0);
      groups[g].flags.cov_failed  = groups[g].irc.cov_failed;
      for (int i = 0; i < Layers; i++) begin
        groups[g].noise_mant[i] = 0;
        groups[g].noise_exp[i]  = 0;
        if (groups[g].irc.irc && !groups[g].failed && dm_rand(8) != 0) begin
          real value;
          int  exponent;
          value = (real'(cfg.noise) / 256.0) * real'(groups[g].w_norm[i] + 1) *
              (2.0 ** (2 * groups[g].w_exp[i] + dm_rand(9) - 4));
          exponent = $floor($ln(value) / $ln(2.0)) - 17;
          groups[g].noise_exp[i] = exponent;
          groups[g].noise_mant[i] = int'($floor(value / (2.0 ** exponent)));
          if (groups[g].noise_mant[i] < (1 << 17) || groups[g].noise_mant[i] >= (1 << 18)) begin
            groups[g].noise_mant[i] = (1 << 17) + dm_rand(1 << 17);
          end
        end
      end

      dm_group(groups[g].k_re, groups[g].k_im, cfg.layers, cfg.es, cfg.noise, cfg.llr_scale,
               cfg.mu_min, cfg.modulation, groups[g].w_exp, groups[g].w_norm,
               int'(groups[g].failed), int'(groups[g].irc.irc), groups[g].noise_mant,
               groups[g].noise_exp, groups[g].scale_mant, groups[g].scale_shift,
               groups[g].llr_mant, groups[g].llr_shift, groups[g].erase, groups[g].sinr_code);
      for (int i = 0; i < cfg.layers; i++) begin
        if (groups[g].erase[i] != 0) begin
          groups[g].flags.erased = 1'b1;
        end
      end
      if (cfg.report_base != '0) begin
        expected_report[g] = make_report(g);
      end
      re_sent[g] = 0;
    end
  endtask

  task automatic start_job(job_cfg_t c);
    cfg          = c;
    record_bytes = 0;
    for (int i = 0; i < c.layers; i++) begin
      record_bytes += 2 * (c.modulation[i] + 1);
    end
    expected_mem.delete();
    written.delete();
    expected_bit.delete();
    record_sent_at.delete();
    chunk_last_byte.delete();
    expected_report.delete();
    reports_seen       = 0;
    llr_beats          = 0;
    last_beats         = 0;
    done_pulses        = 0;
    max_latency        = 0;
    max_commit         = 0;
    stall_cycles       = 0;
    saturated_bytes    = 0;
    erased_layers_seen = 0;
    partial_beats      = 0;
    committed          = 0;
    released           = 0;
    for (int b = 0; b < FilterBanks; b++) begin
      bank_state[b] = 0;
    end
    poison_request = 1'b1;
    prepare_groups();

    job_ctx   <= make_ctx(c);
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
    job_running = 1'b1;
    repeat (3) @(posedge clk);
  endtask

  task automatic run_job(job_cfg_t c);
    int start_errors;
    int start_cycle;
    start_errors = errors;
    start_cycle  = int'(cycle);
    start_job(c);

    fork
      former_process();
      apply_process();
    join

    begin
      int waited;
      waited = 0;
      while (done_pulses == 0 && waited < 5000) begin
        @(posedge clk);
        waited++;
      end
      if (done_pulses == 0) begin
        fail("output done never pulsed");
      end
    end
    repeat (30) @(posedge clk);

    // End of job checks
    if (done_pulses != 1) begin
      fail($sformatf("output done pulsed %0d times", done_pulses));
    end
    if (written.size() != expected_mem.size()) begin
      fail($sformatf("%0d of %0d LLR bytes written", written.size(), expected_mem.size()));
    end
    if (expected_report.size() != 0) begin
      fail($sformatf("%0d reports missing", expected_report.size()));
    end
    if (last_beats != 1) begin
      fail($sformatf("%0d beats marked last", last_beats));
    end
    if (released != group_count) begin
      fail($sformatf("%0d of %0d banks released", released, group_count));
    end
    if (c.no_stall_check && stall_cycles != 0) begin
      fail($sformatf("RE input stalled %0d cycles", stall_cycles));
    end

    job_running = 1'b0;
    job_clear <= 1'b1;
    @(posedge clk);
    job_clear <= 1'b0;
    repeat (4) @(posedge clk);

    $display(
      "%s M=%0d R=%0d groups=%0d bytes=%0d beats=%0d partial=%0d reports=%0d sat=%0d erased=%0d stalls=%0d latency=%0d commit=%0d cycles=%0d %s",
      c.name, c.layers, record_bytes, group_count, expected_mem.size(), llr_beats, partial_beats,
      reports_seen, saturated_bytes, erased_layers_seen, stall_cycles, max_latency, max_commit,
      int'(cycle) - start_cycle, (errors == start_errors) ? "PASS" : "FAIL");
  endtask

  // Reset in the middle of a job with beats and a report waiting, every
  // input valid high, then a new job from the first cycle after reset
  task automatic reset_mid_traffic();
    job_cfg_t c;
    int       start_errors;
    start_errors    = errors;
    c               = base_cfg("reset_mid", 4, -1);
    c.llr_ready_pct = 0;
    c.rep_ready_pct = 0;
    start_job(c);
    send_rows(0);
    send_info(0);
    while (committed == 0) @(posedge clk);
    for (int k = 0; k < 4; k++) begin
      send_re(0, 0, k, 1'b0, 1'b0, 1'b0);
    end
    re_valid <= 1'b0;
    repeat (20) @(posedge clk);
    if (!wr_llr_valid || !wr_rep_valid) begin
      fail("no beat or report waiting before the reset");
    end

    rst_n      <= 1'b0;
    re_valid   <= 1'b1;
    gain_valid <= 1'b1;
    info_valid <= 1'b1;
    repeat (3) begin
      @(negedge clk);
      if (re_ready || gain_ready || info_ready) begin
        fail("an input is ready during reset");
      end
      if (wr_llr_valid || wr_rep_valid || commit_valid || bank_release_valid ||
          output_done || group_event_valid) begin
        fail("an output is valid during reset");
      end
    end
    // The senders are reset too, so their valids drop before the release
    @(posedge clk);
    re_valid   <= 1'b0;
    gain_valid <= 1'b0;
    info_valid <= 1'b0;
    job_running = 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    if (wr_llr_valid || wr_rep_valid || commit_valid) begin
      fail("an output is valid after reset");
    end
    $display("%s %s", c.name, (errors == start_errors) ? "PASS" : "FAIL");

    c        = base_cfg("after_reset", 9, -1);
    c.re_gap = 1;
    run_job(c);
  endtask

  function automatic job_cfg_t base_cfg(string name, int layers, int modulation);
    job_cfg_t c;
    c.name   = name;
    c.layers = layers;
    for (int i = 0; i < Layers; i++) begin
      c.modulation[i] = (modulation < 0) ? dm_rand(4) : modulation;
    end
    c.group_size     = 6;
    c.symbols        = 2;
    c.subcarriers    = 12;
    c.es             = 16384 + dm_rand(16384);
    c.noise          = 1 + dm_rand(1 << 20);
    c.llr_scale      = 256;
    c.mu_min         = 3277;
    c.output_base    = 32'h1000_0000 + 32'(dm_rand(256) * 64);
    c.output_stride  = 32'h0000_2000;
    c.report_base    = 32'h2000_0000;
    c.re_gap         = 0;
    c.llr_ready_pct  = 100;
    c.rep_ready_pct  = 100;
    c.k_kind         = 0;
    c.failed_group   = -1;
    c.sigma          = 0.05;
    c.sign_check     = 1'b0;
    c.latency_check  = 1'b0;
    c.no_stall_check = 1'b0;
    c.tiny_noise     = 1'b0;
    c.early_rows     = 1'b0;
    c.irc            = 1'b0;
    c.target_u       = 1'b0;
    return c;
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  initial begin
    job_cfg_t c;
    int       seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    dm_seed(seed);

    errors      = 0;
    cycle       = 0;
    rst_n       = 1'b0;
    job_ctx     = '0;
    job_start   = 1'b0;
    job_clear   = 1'b0;
    gain_valid  = 1'b0;
    gain        = '0;
    info_valid  = 1'b0;
    info        = '0;
    re_valid    = 1'b0;
    re          = '0;
    job_running = 1'b0;
    cfg         = base_cfg("reset", 1, 0);
    for (int b = 0; b < FilterBanks; b++) begin
      bank_state[b] = 0;
    end
    poison_request = 1'b1;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // Mixed modulations, random gaps
    c             = base_cfg("mixed", 7, -1);
    c.early_rows  = 1'b1;
    c.subcarriers = 14;
    c.re_gap      = 1;
    run_job(c);

    // Saturated 256-QAM, 128-byte records, back-pressure on both ports
    c               = base_cfg("qam256_sat", 16, 3);
    c.group_size    = 4;
    c.subcarriers   = 8;
    c.llr_scale     = 32'h4000;
    c.k_kind        = 3;
    c.llr_ready_pct = 70;
    c.rep_ready_pct = 50;
    run_job(c);

    // Low-mu, negative, zero and failed layers
    c              = base_cfg("erase", 5, -1);
    c.group_size   = 3;
    c.subcarriers  = 9;
    c.k_kind       = 1;
    c.failed_group = 1;
    run_job(c);

    c        = base_cfg("zero_terms", 6, -1);
    c.k_kind = 2;
    c.noise  = 0;
    run_job(c);

    // No interference and no noise, so the SINR is infinite
    c       = base_cfg("infinite", 1, 2);
    c.noise = 0;
    run_job(c);

    // One QPSK layer, two-byte records, one RE every four cycles, no reports
    c               = base_cfg("qpsk_m1", 1, 0);
    c.group_size    = 12;
    c.symbols       = 3;
    c.subcarriers   = 24;
    c.re_gap        = 3;
    c.report_base   = '0;
    c.latency_check = 1'b1;
    run_job(c);

    // Noiseless symbols of every modulation
    c = base_cfg("noiseless", 8, 0);
    for (int i = 0; i < Layers; i++) begin
      c.modulation[i] = i % 4;
    end
    c.sigma      = 0.0;
    c.noise      = 1;
    c.tiny_noise = 1'b1;
    c.sign_check = 1'b1;
    c.k_kind     = 4;
    run_job(c);

    c             = base_cfg("noiseless256", 16, 3);
    c.sigma       = 0.0;
    c.noise       = 1;
    c.tiny_noise  = 1'b1;
    c.sign_check  = 1'b1;
    c.k_kind      = 4;
    c.llr_scale   = 1;
    c.group_size  = 4;
    c.subcarriers = 8;
    run_job(c);

    // Max-log weights against the constellation at every u below 2^17
    begin
      int mismatches;
      mismatches = dm_check_weights();
      if (mismatches != 0) begin
        fail($sformatf("%0d max-log weights differ from the constellation", mismatches));
      end
      $display("weights mismatches=%0d %s", mismatches, (mismatches == 0) ? "PASS" : "FAIL");
    end

    // Coordinates on every region of every bit, on exact point-count steps
    // and near the limit of u, over a spread of LLR factors
    dm_clear_regions();
    foreach (RegionScales[n]) begin
      c = base_cfg($sformatf("regions%0d", RegionScales[n]), 16, 0);
      for (int i = 0; i < Layers; i++) begin
        c.modulation[i] = i % 4;
      end
      c.k_kind      = 5;
      c.target_u    = 1'b1;
      c.llr_scale   = RegionScales[n];
      c.group_size  = 4;
      c.subcarriers = 32;
      run_job(c);
    end
    for (int q = 1; q <= 4; q++) begin
      int misses;
      misses = dm_region_misses(q);
      if (misses != 0) begin
        fail($sformatf("%0d regions of %0d bits per axis not reached", misses, q));
      end
      $display("regions q=%0d misses=%0d %s", q, misses, (misses == 0) ? "PASS" : "FAIL");
    end

    // Saturating factor (no interference, no noise), zero and tiny factors
    for (int modulation = 1; modulation < 4; modulation++) begin
      c             = base_cfg($sformatf("regions_sat%0d", modulation), 1, modulation);
      c.noise       = 0;
      c.k_kind      = 5;
      c.target_u    = 1'b1;
      c.subcarriers = 24;
      run_job(c);
    end

    c           = base_cfg("regions_zero", 8, -1);
    c.llr_scale = 0;
    c.k_kind    = 5;
    c.target_u  = 1'b1;
    run_job(c);

    c           = base_cfg("regions_tiny", 8, -1);
    c.noise     = 1 << 20;
    c.llr_scale = 1;
    c.k_kind    = 5;
    c.target_u  = 1'b1;
    run_job(c);

    // Heavy back-pressure at one RE per cycle
    c               = base_cfg("backpressure", 12, -1);
    c.early_rows    = 1'b1;
    c.group_size    = 5;
    c.symbols       = 3;
    c.subcarriers   = 15;
    c.llr_ready_pct = 30;
    c.rep_ready_pct = 20;
    run_job(c);

    // 64-byte records at full rate must not stall
    c                = base_cfg("full_rate64", 16, 1);
    c.group_size     = 12;
    c.symbols        = 3;
    c.subcarriers    = 36;
    c.latency_check  = 1'b1;
    c.no_stall_check = 1'b1;
    run_job(c);

    c                = base_cfg("full_rate32", 16, 0);
    c.group_size     = 5;
    c.symbols        = 3;
    c.subcarriers    = 20;
    c.latency_check  = 1'b1;
    c.no_stall_check = 1'b1;
    run_job(c);

    // Random sizes, back to back
    for (int n = 0; n < 6; n++) begin
      c               = base_cfg($sformatf("random%0d", n), 1 + dm_rand(16), -1);
      c.group_size    = 2 + dm_rand(11);
      c.symbols       = 1 + dm_rand(4);
      c.subcarriers   = 1 + dm_rand(30);
      c.re_gap        = dm_rand(2);
      c.llr_ready_pct = 40 + dm_rand(61);
      c.rep_ready_pct = 40 + dm_rand(61);
      c.llr_scale     = 64 + dm_rand(4096);
      c.early_rows    = 1'(dm_rand(2));
      run_job(c);
    end

    // IRC jobs: whitened groups with their own noise term among groups of
    // failed spans, with zero, low-mu and failed layers
    c               = base_cfg("irc", 9, -1);
    c.irc           = 1'b1;
    c.group_size    = 3;
    c.subcarriers   = 15;
    c.re_gap        = 1;
    c.early_rows    = 1'b1;
    run_job(c);

    c              = base_cfg("irc_erase", 6, -1);
    c.irc          = 1'b1;
    c.group_size   = 2;
    c.subcarriers  = 10;
    c.k_kind       = 1;
    c.failed_group = 2;
    run_job(c);

    for (int n = 0; n < 3; n++) begin
      c               = base_cfg($sformatf("irc_random%0d", n), 1 + dm_rand(16), -1);
      c.irc           = 1'b1;
      c.group_size    = 2 + dm_rand(11);
      c.symbols       = 1 + dm_rand(3);
      c.subcarriers   = 6 + dm_rand(30);
      c.llr_ready_pct = 40 + dm_rand(61);
      c.rep_ready_pct = 40 + dm_rand(61);
      run_job(c);
    end

    reset_mid_traffic();

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  initial begin
    int limit;
    if (!$value$plusargs("timeout=%d", limit)) begin
      limit = Timeout;
    end
    repeat (limit) @(posedge clk);
    $display("timeout in %s: committed %0d released %0d gain_ready %0b info_ready %0b re_ready %0b",
             cfg.name, committed, released, gain_ready, info_ready, re_ready);
    $display("sets %p read %0d busy %0b space %0b count %0d", u_dut.u_sinr.set_state_q,
             u_dut.u_sinr.read_set_q, u_dut.u_sinr.busy_q, u_dut.u_sinr.report_space,
             u_dut.u_sinr.count_q);
    $error("timeout");
    $display("TEST FAILED with timeout");
    $finish;
  end

endmodule
