// =============================================================================
// tb_whiten.sv
// Whitening array unit testbench
// =============================================================================

module tb_whiten
  import mtn_pkg::*;
  import mtn_whiten_pkg::*;
#(
    parameter int MaxN = MaxAntennas
);

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int MaxGroups = 96;
  localparam int MaxSpans = 48;
  localparam int JobTimeout = 400000;
  localparam int ResetReadWindow = 6;

  // Span kinds of the generator
  localparam int SpanWell = 0;
  localparam int SpanBad = 1;
  localparam int SpanFull = 2;
  localparam int SpanUnit = 3;
  localparam int SpanFailed = 4;

  // Group kinds of the generator
  localparam int GroupRandom = 0;
  localparam int GroupFull = 1;
  localparam int GroupWeak = 2;
  localparam int GroupZero = 3;

  // Unit size, N of 16 up to MaxN
  localparam int SizeChoices = $clog2(MaxN / Lanes) + 1;

  import "DPI-C" function void wh_seed(input int seed);
  import "DPI-C" function int wh_rand(input int bound);
  import "DPI-C" function void wh_clear();
  import "DPI-C" function int wh_add_span(
    input int n,
    input int kind,
    input int retries
  );
  import "DPI-C" function int wh_add_group(
    input int span,
    input int n,
    input int m,
    input int kind
  );
  import "DPI-C" function int wh_span_exponent(input int sp);
  import "DPI-C" function int wh_span_retries(input int sp);
  import "DPI-C" function int wh_span_failed(input int sp);
  import "DPI-C" function int wh_linv(
    input int sp,
    input int row,
    input int col,
    input int imag
  );
  import "DPI-C" function int wh_h(
    input int g,
    input int row,
    input int layer,
    input int imag
  );
  import "DPI-C" function int wh_ht(
    input int g,
    input int row,
    input int layer,
    input int imag
  );
  import "DPI-C" function int wh_b(
    input int g,
    input int row,
    input int layer,
    input int imag
  );
  import "DPI-C" function int wh_b_exponent(input int g);
  import "DPI-C" function int wh_norm_shift(input int g);
  import "DPI-C" function int wh_faults(input int g);
  import "DPI-C" function real wh_error(input int g);
  import "DPI-C" function real wh_error_limit(input int g);

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                               clk = 1'b0;
  logic                               rst_n;
  job_ctx_t                           job_ctx;
  logic                               job_clear;
  logic                               est_valid;
  est_beat_t                          est;
  logic                               est_ready;
  logic                               h_valid;
  est_beat_t                          h_beat;
  logic                               h_ready;
  logic       [      LinvBuffers-1:0] linv_valid;
  linv_info_t [      LinvBuffers-1:0] linv_info;
  logic                               linv_release;
  logic       [  LinvBufferWidth-1:0] linv_release_buf;
  logic                               linv_read_en;
  logic       [  LinvBufferWidth-1:0] linv_read_buf;
  logic       [AntennaIndexWidth-1:0] linv_read_row;
  logic       [   LinvChunkWidth-1:0] linv_read_chunk;
  row18_t                             linv_read_data;
  logic                               hbuf_write_en;
  logic       [       HSlotWidth-1:0] hbuf_write_slot;
  logic       [AntennaIndexWidth-1:0] hbuf_write_row;
  beat16_t                            hbuf_write_data;
  logic                               bdone_valid;
  bdone_t                             bdone;
  logic                               bdone_ready;

  always #1 clk = !clk;

  mtn_whiten #(
      .MaxN(MaxN)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .job_ctx_i         (job_ctx),
      .job_clear_i       (job_clear),
      .est_valid_i       (est_valid),
      .est_i             (est),
      .est_ready_o       (est_ready),
      .h_valid_o         (h_valid),
      .h_o               (h_beat),
      .h_ready_i         (h_ready),
      .linv_valid_i      (linv_valid),
      .linv_info_i       (linv_info),
      .linv_release_o    (linv_release),
      .linv_release_buf_o(linv_release_buf),
      .linv_read_en_o    (linv_read_en),
      .linv_read_buf_o   (linv_read_buf),
      .linv_read_row_o   (linv_read_row),
      .linv_read_chunk_o (linv_read_chunk),
      .linv_read_data_i  (linv_read_data),
      .hbuf_write_en_o   (hbuf_write_en),
      .hbuf_write_slot_o (hbuf_write_slot),
      .hbuf_write_row_o  (hbuf_write_row),
      .hbuf_write_data_o (hbuf_write_data),
      .bdone_valid_o     (bdone_valid),
      .bdone_o           (bdone),
      .bdone_ready_i     (bdone_ready)
  );

  // ===========================================================================
  // Job state
  // ===========================================================================

  int     antennas;
  int     layers;
  int     group_count;
  int     span_length;
  int     span_count;
  bit     irc_job;
  bit     job_active;
  int     errors;
  longint cycle;

  // Pace of the ports in percent and cycles
  int     gap_percent;
  int     h_ready_percent;
  int     bdone_ready_percent;
  int     present_delay;
  int     lead_cycles;
  bit     one_at_a_time;

  int     span_case           [ MaxSpans];
  bit     span_shown          [ MaxSpans];
  bit     span_released       [ MaxSpans];
  longint release_cycle       [ MaxSpans];
  int     beats_in            [MaxGroups];
  longint last_in_cycle       [MaxGroups];
  longint last_h_cycle        [MaxGroups];
  longint bdone_cycle         [MaxGroups];
  int     rows_written        [MaxGroups];
  int     writes_made         [MaxGroups];
  bit     row_written         [MaxGroups] [MaxAntennas];
  bit     bdone_sent          [MaxGroups];
  bit     mismatch_shown      [MaxGroups];
  int     tilde_issues        [MaxGroups];
  int     beta_issues         [MaxGroups];

  // Totals over the run
  int     groups_checked;
  int     beats_checked;
  int     writes_checked;
  int     rewrites;
  int     bdones_checked;
  int     releases_checked;
  int     reads_made;
  int     early_beats;
  int     order_errors;
  int     negative_shifts;
  real    worst_error;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  function automatic antennas_e antenna_code(int n);
    return (n == 16) ? ANT_16 : ((n == 32) ? ANT_32 : ANT_64);
  endfunction

  function automatic int random_size();
    return Lanes << wh_rand(SizeChoices);
  endfunction

  function automatic int span_of(int g);
    return g / span_length;
  endfunction

  function automatic bit span_failed(int s);
    return wh_span_failed(span_case[s]) != 0;
  endfunction

  // Groups of span s whose slot must be written before its release
  function automatic int last_group_of(int s);
    int last;
    last = (s + 1) * span_length - 1;
    return (last < group_count) ? last : group_count - 1;
  endfunction

  // ===========================================================================
  // Covariance unit model
  // ===========================================================================

  int buffer_span[LinvBuffers];

  function automatic row18_t linv_words(int s, int row, int chunk);
    row18_t words;
    int     sp;
    sp = span_case[s];
    for (int k = 0; k < Lanes; k++) begin
      words[k].i = MantWidth'(wh_linv(sp, row, Lanes * chunk + k, 0));
      words[k].q = MantWidth'(wh_linv(sp, row, Lanes * chunk + k, 1));
    end
    return words;
  endfunction

  function automatic row18_t noise_words();
    row18_t words;
    for (int k = 0; k < Lanes; k++) begin
      words[k].i = MantWidth'(wh_rand(1 << MantWidth));
      words[k].q = MantWidth'(wh_rand(1 << MantWidth));
    end
    return words;
  endfunction

  // Reads and releases, checked in the cycle they are made. Read data
  // follows the read by one cycle and is noise otherwise, also for the
  // buffer of a failed span.
  always @(posedge clk) begin
    int s;
    int b;
    linv_read_data <= noise_words();
    if (rst_n && !job_clear && linv_read_en) begin
      b = int'(linv_read_buf);
      reads_made++;
      if (!irc_job || !linv_valid[b]) begin
        $display("ERROR: cycle %0d: read of buffer %0d, which is not valid", cycle, b);
        errors++;
      end else if (int'(linv_read_row) >= antennas) begin
        $display("ERROR: cycle %0d: read of row %0d at N = %0d", cycle, linv_read_row, antennas);
        errors++;
      end else if (!span_failed(buffer_span[b])) begin
        linv_read_data <= linv_words(buffer_span[b], int'(linv_read_row), int'(linv_read_chunk));
      end
    end

    // The covariance unit clears its buffers with the job
    if (job_clear) begin
      linv_valid <= '0;
    end
    if (rst_n && !job_clear && linv_release) begin
      b = int'(linv_release_buf);
      if (!irc_job || !linv_valid[b]) begin
        $display("ERROR: cycle %0d: release of buffer %0d, which is not valid", cycle, b);
        errors++;
      end else begin
        s = buffer_span[b];
        check_release(s);
        span_released[s] = 1'b1;
        release_cycle[s] = cycle;
        linv_valid[b] <= 1'b0;
        releases_checked++;
      end
    end
  end

  // Every group of the span must be in the array, since the last one needs
  // the buffer until its last B issue
  function automatic void check_release(int s);
    if (span_released[s]) begin
      $display("ERROR: cycle %0d: buffer of span %0d released twice", cycle, s);
      errors++;
    end
    for (int g = s * span_length; g <= last_group_of(s); g++) begin
      if (beats_in[g] < antennas) begin
        $display(
            "ERROR: cycle %0d: buffer of span %0d released with %0d of %0d beats of group %0d taken",
            cycle, s, beats_in[g], antennas, g);
        errors++;
        return;
      end
    end
  endfunction

  // Span s is shown once its buffer is free, after a random delay
  task automatic present_spans();
    int         b;
    linv_info_t info;
    for (int s = 0; s < span_count; s++) begin
      b = s % 2;
      while (s >= 2 && !span_released[s-2]) begin
        @(posedge clk);
      end
      repeat (1 + wh_rand(present_delay + 1)) @(posedge clk);
      info           = '0;
      info.span      = SeqWidth'(s);
      info.exponent  = ExponentWidth'(wh_span_exponent(span_case[s]));
      info.retries   = 2'(wh_span_retries(span_case[s]));
      info.failed    = span_failed(s);
      buffer_span[b] = s;
      linv_info[b]  <= info;
      linv_valid[b] <= 1'b1;
      span_shown[s] = 1'b1;
    end
  endtask

  // ===========================================================================
  // Estimate driver
  // ===========================================================================

  task automatic drive_groups();
    est_beat_t next;
    repeat (lead_cycles) @(posedge clk);
    for (int g = 0; g < group_count; g++) begin
      if (one_at_a_time && g > 0) begin
        est_valid <= 1'b0;
        while (!bdone_sent[g-1]) begin
          @(posedge clk);
        end
        repeat (lead_cycles) @(posedge clk);
      end
      for (int n = 0; n < antennas; n++) begin
        if (wh_rand(100) < gap_percent) begin
          est_valid <= 1'b0;
          do begin
            @(posedge clk);
          end while (wh_rand(
              100
          ) < gap_percent);
        end
        next      = '0;
        next.seq  = SeqWidth'(g);
        next.row  = AntennaIndexWidth'(n);
        next.last = (n == antennas - 1);
        for (int l = 0; l < Lanes; l++) begin
          next.data[l].i = SampleWidth'(wh_h(g, n, l, 0));
          next.data[l].q = SampleWidth'(wh_h(g, n, l, 1));
        end
        est_valid <= 1'b1;
        est       <= next;
        do begin
          @(posedge clk);
        end while (!est_ready || !rst_n);
        if (irc_job && n == 0 && !span_shown[span_of(g)]) begin
          early_beats++;
        end
        beats_in[g]++;
        if (n == antennas - 1) begin
          last_in_cycle[g] = cycle;
        end
      end
    end
    est_valid <= 1'b0;
  endtask

  // ===========================================================================
  // Gram-side monitor
  // ===========================================================================

  int        out_group;
  int        out_row;
  logic      h_held;
  est_beat_t h_last;

  function automatic est_beat_t expected_beat(int g, int n);
    est_beat_t want;
    int        s;
    want      = '0;
    want.seq  = SeqWidth'(g);
    want.row  = AntennaIndexWidth'(n);
    want.last = (n == antennas - 1);
    if (irc_job) begin
      s                    = span_case[span_of(g)];
      want.irc.irc         = (wh_span_failed(s) == 0);
      want.irc.cov_retries = 2'(wh_span_retries(s));
      want.irc.cov_failed  = (wh_span_failed(s) != 0);
    end
    for (int l = 0; l < Lanes; l++) begin
      want.data[l].i = SampleWidth'(wh_ht(g, n, l, 0));
      want.data[l].q = SampleWidth'(wh_ht(g, n, l, 1));
    end
    return want;
  endfunction

  function automatic void check_h_beat();
    est_beat_t want;
    cplx16_t   got_word;
    cplx16_t   want_word;
    if (out_group >= group_count) begin
      $display("ERROR: cycle %0d: beat to the Gram array after the last group", cycle);
      errors++;
      return;
    end
    want = expected_beat(out_group, out_row);
    if (h_beat.seq != want.seq || h_beat.row != want.row || h_beat.last != want.last ||
        h_beat.irc != want.irc) begin
      $display(
          "ERROR: group %0d row %0d: beat seq %0d row %0d last %0b irc %b, expected %0d %0d %0b %b",
          out_group, out_row, h_beat.seq, h_beat.row, h_beat.last, h_beat.irc, want.seq, want.row,
          want.last, want.irc);
      errors++;
    end
    for (int l = 0; l < Lanes; l++) begin
      got_word  = h_beat.data[l];
      want_word = want.data[l];
      if (got_word != want_word) begin
        if (!mismatch_shown[out_group] && irc_job && !span_failed(span_of(out_group))) begin
          mismatch_shown[out_group] = 1'b1;
          $display(
              "ERROR: group %0d row %0d layer %0d: e %0d, linv[%0d][0] (%0d, %0d), h[0] (%0d, %0d)",
              out_group, out_row, l, wh_span_exponent(span_case[span_of(out_group)]), out_row,
              wh_linv(span_case[span_of(out_group)], out_row, 0, 0), wh_linv(
              span_case[span_of(out_group)], out_row, 0, 1), wh_h(out_group, 0, l, 0), wh_h(
              out_group, 0, l, 1));
        end
        if (errors < 40) begin
          $display("ERROR: group %0d row %0d layer %0d: H~ (%0d, %0d), expected (%0d, %0d)",
                   out_group, out_row, l, int'(got_word.i), int'(got_word.q), int'(want_word.i),
                   int'(want_word.q));
        end
        errors++;
      end
    end
    beats_checked++;
    if (out_row == antennas - 1) begin
      last_h_cycle[out_group] = cycle;
      out_group++;
      out_row = 0;
    end else begin
      out_row++;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && job_active) begin
      if (h_held && (!h_valid || h_beat != h_last)) begin
        $display("ERROR: cycle %0d: beat to the Gram array changed while held", cycle);
        errors++;
      end
      if (h_valid && h_ready) begin
        check_h_beat();
      end
      h_held = h_valid && !h_ready;
      h_last = h_beat;
      h_ready <= (wh_rand(100) < h_ready_percent);
    end else begin
      h_held = 1'b0;
      h_ready <= 1'b0;
    end
  end

  // ===========================================================================
  // H slot and slot message monitor
  // ===========================================================================

  int out_bdone;
  logic bdone_held;
  bdone_t bdone_last;

  // A write goes to the oldest group of its slot that has begun and has not
  // sent its message. Rows of b leave 15 down to 0, then 31 down to 16.
  function automatic void check_write();
    int g;
    int n;
    int want_row;
    g = -1;
    for (int k = out_bdone; k < group_count; k++) begin
      if (k % HSlots == int'(hbuf_write_slot) && beats_in[k] > 0) begin
        g = k;
        break;
      end
    end
    n = int'(hbuf_write_row);
    if (g < 0 || n >= antennas) begin
      $display("ERROR: cycle %0d: write of slot %0d row %0d with no group in progress there",
               cycle, hbuf_write_slot, n);
      errors++;
      return;
    end
    if (!span_failed(span_of(g))) begin
      want_row = (writes_made[g] / Lanes) * Lanes + Lanes - 1 - writes_made[g] % Lanes;
      if (n != want_row) begin
        if (order_errors < 10) begin
          $display("ERROR: group %0d: slot write %0d to row %0d, expected row %0d", g,
                   writes_made[g], n, want_row);
        end
        order_errors++;
        errors++;
      end
    end
    writes_made[g]++;
    for (int l = 0; l < Lanes; l++) begin
      if (int'(hbuf_write_data[l].i) != wh_b(
              g, n, l, 0
          ) || int'(hbuf_write_data[l].q) != wh_b(
              g, n, l, 1
          )) begin
        if (errors < 40) begin
          $display("ERROR: group %0d slot row %0d layer %0d: B (%0d, %0d), expected (%0d, %0d)", g,
                   n, l, int'(hbuf_write_data[l].i), int'(hbuf_write_data[l].q), wh_b(g, n, l, 0),
                   wh_b(g, n, l, 1));
        end
        errors++;
      end
    end
    if (row_written[g][n]) begin
      rewrites++;
    end else begin
      row_written[g][n] = 1'b1;
      rows_written[g]++;
    end
    writes_checked++;
  endfunction

  function automatic void check_bdone();
    int g;
    g = out_bdone;
    if (g >= group_count) begin
      $display("ERROR: cycle %0d: slot message after the last group", cycle);
      errors++;
      return;
    end
    if (int'(bdone.seq) != g || int'(bdone.slot) != g % HSlots ||
        int'(bdone.exponent) != wh_b_exponent(
            g
        ) || int'(bdone.norm_shift) != wh_norm_shift(
            g
        )) begin
      $display(
          "ERROR: group %0d: message seq %0d slot %0d exponent %0d norm_shift %0d, expected %0d %0d %0d %0d",
          g, int'(bdone.seq), int'(bdone.slot), int'(bdone.exponent), int'(bdone.norm_shift), g,
          g % HSlots, wh_b_exponent(g), wh_norm_shift(g));
      errors++;
    end
    if (rows_written[g] < antennas) begin
      $display("ERROR: group %0d: message with %0d of %0d slot rows written", g, rows_written[g],
               antennas);
      errors++;
    end
    if (wh_norm_shift(g) < 0) begin
      negative_shifts++;
    end
    bdone_sent[g]  = 1'b1;
    bdone_cycle[g] = cycle;
    bdones_checked++;
    out_bdone++;
  endfunction

  always @(posedge clk) begin
    if (rst_n && job_active) begin
      if (bdone_held && (!bdone_valid || bdone != bdone_last)) begin
        $display("ERROR: cycle %0d: slot message changed while held", cycle);
        errors++;
      end
      if (bdone_valid && !irc_job) begin
        $display("ERROR: cycle %0d: slot message in a job without IRC", cycle);
        errors++;
      end
      if (hbuf_write_en) begin
        if (irc_job) begin
          check_write();
        end else begin
          $display("ERROR: cycle %0d: slot write in a job without IRC", cycle);
          errors++;
        end
      end
      if (bdone_valid && bdone_ready && irc_job) begin
        check_bdone();
      end
      bdone_held = bdone_valid && !bdone_ready;
      bdone_last = bdone;
      bdone_ready <= (wh_rand(100) < bdone_ready_percent);
    end else begin
      bdone_held = 1'b0;
      bdone_ready <= 1'b0;
    end
  end

  // ===========================================================================
  // Jobs
  // ===========================================================================

  function automatic void reset_state();
    for (int g = 0; g < MaxGroups; g++) begin
      beats_in[g]       = 0;
      last_in_cycle[g]  = -1;
      last_h_cycle[g]   = -1;
      bdone_cycle[g]    = -1;
      rows_written[g]   = 0;
      writes_made[g]    = 0;
      bdone_sent[g]     = 1'b0;
      mismatch_shown[g] = 1'b0;
      tilde_issues[g]   = 0;
      beta_issues[g]    = 0;
      for (int n = 0; n < MaxAntennas; n++) begin
        row_written[g][n] = 1'b0;
      end
    end
    for (int s = 0; s < MaxSpans; s++) begin
      span_shown[s]    = 1'b0;
      span_released[s] = 1'b0;
      release_cycle[s] = -1;
    end
    for (int b = 0; b < LinvBuffers; b++) begin
      buffer_span[b] = -1;
    end
    out_group = 0;
    out_row   = 0;
    out_bdone = 0;
  endfunction

  // Spans of kind span_kind, with failed spans where fail_every divides
  // the span index plus one
  task automatic build_job(int n, int m, int groups, int length, bit irc, int span_kind,
                           int fail_every, int group_kind_choice);
    int sp;
    int kind;
    antennas    = n;
    layers      = m;
    group_count = groups;
    span_length = length;
    span_count  = (groups + length - 1) / length;
    irc_job     = irc;
    if (groups > MaxGroups || span_count > MaxSpans) begin
      $fatal(1, "job too large for the store");
    end
    for (int s = 0; s < span_count && irc; s++) begin
      kind = (fail_every > 0 && (s + 1) % fail_every == 0) ? SpanFailed :
          ((span_kind < 0) ? wh_rand(4) : span_kind);
      sp = wh_add_span(n, kind, (kind == SpanFailed) ? 2 : wh_rand(3));
      if (sp < 0) begin
        $fatal(1, "span store full");
      end
      span_case[s] = sp;
    end
    for (int g = 0; g < groups; g++) begin
      kind = (group_kind_choice < 0) ? wh_rand(4) : group_kind_choice;
      if (wh_add_group(irc ? span_case[span_of(g)] : -1, n, m, kind) != g) begin
        $fatal(1, "group store full");
      end
    end
  endtask

  task automatic start_job();
    reset_state();
    job_ctx.job_id           = job_ctx.job_id + 8'd1;
    job_ctx.tmpl.direction   = DIR_UPLINK;
    job_ctx.tmpl.antennas    = antenna_code(antennas);
    job_ctx.tmpl.layers      = LayerCountWidth'(layers);
    job_ctx.tmpl.irc_enable  = irc_job;
    job_ctx.tmpl.span_length = SpanLengthWidth'(span_length);
    job_ctx.antenna_count    = (AntennaIndexWidth + 1)'(antennas);
    job_ctx.group_count      = SeqWidth'(group_count);
    job_ctx.last_group_size  = GroupSizeWidth'(2);
    job_ctx.tmpl.group_size  = GroupSizeWidth'(2);
    @(posedge clk);
    job_active = 1'b1;
  endtask

  task automatic clear_job(string name);
    job_active = 1'b0;
    est_valid <= 1'b0;
    @(posedge clk);
    job_clear <= 1'b1;
    @(posedge clk);
    job_clear <= 1'b0;
    @(posedge clk);
    if (h_valid || bdone_valid || hbuf_write_en || linv_read_en || linv_release) begin
      $display(
          "ERROR: job %s: output left after the clear (h %0b bdone %0b write %0b read %0b release %0b)",
          name, h_valid, bdone_valid, hbuf_write_en, linv_read_en, linv_release);
      errors++;
    end
    wh_clear();
  endtask

  task automatic check_groups(string name);
    real error;
    for (int g = 0; g < group_count; g++) begin
      if (last_h_cycle[g] < 0) begin
        $display("ERROR: job %s group %0d: not every beat reached the Gram array", name, g);
        errors++;
      end
      if (irc_job && !bdone_sent[g]) begin
        $display("ERROR: job %s group %0d: no slot message", name, g);
        errors++;
      end
      if (wh_faults(g) != 0) begin
        $display("ERROR: job %s group %0d: %0d ranges of the arithmetic exceeded in the reference",
                 name, g, wh_faults(g));
        errors++;
      end
      error = wh_error(g);
      if (error > worst_error) begin
        worst_error = error;
      end
      if (error > wh_error_limit(g)) begin
        $display("ERROR: job %s group %0d: reference H~ or B off double precision by %g", name, g,
                 error);
        errors++;
      end
    end
    for (int s = 0; s < span_count && irc_job; s++) begin
      if (!span_released[s]) begin
        $display("ERROR: job %s: buffer of span %0d never released", name, s);
        errors++;
      end
    end
    groups_checked += group_count;
  endtask

  task automatic run_job(string name);
    longint start;
    start_job();
    start = cycle;
    fork
      drive_groups();
      if (irc_job) begin
        present_spans();
      end
    join_none
    while ((out_group < group_count || (irc_job && out_bdone < group_count) ||
            (irc_job && !span_released[span_count-1])) && cycle - start < JobTimeout) begin
      @(posedge clk);
    end
    if (cycle - start >= JobTimeout) begin
      $display("ERROR: job %s: timed out with %0d of %0d groups out, %0d messages", name,
               out_group, group_count, out_bdone);
      $fatal(1, "timeout");
    end
    disable fork;
    repeat (20) @(posedge clk);
    check_groups(name);
    $display("job %-14s N %2d M %2d groups %2d spans %2d irc %0b done in %0d cycles", name,
             antennas, layers, group_count, span_count, irc_job, cycle - start);
    clear_job(name);
  endtask

  // Reset between jobs, released with the next job waiting at the ports.
  // The entry registers of the norms keep the last L^-1 entry of the job
  // before. The first read must follow the release within ResetReadWindow
  // cycles, so that the new group reaches the 8-stage group-last pipeline
  // of the bound unit while that entry would still be in it.
  task automatic run_job_from_reset(string name, int release_cycles);
    rst_n <= 1'b0;
    fork
      begin
        longint released;
        repeat (release_cycles) @(posedge clk);
        rst_n <= 1'b1;
        released = cycle + 1;
        do begin
          @(posedge clk);
        end while (!linv_read_en);
        if (cycle - released > ResetReadWindow) begin
          $display("ERROR: job %s: first L^-1 read %0d cycles after the reset, over %0d", name,
                   cycle - released, ResetReadWindow);
          errors++;
        end
      end
    join_none
    run_job(name);
  endtask

  // Clear after a number of beats at the Gram side
  task automatic abort_job(string name, int beats);
    longint start;
    int     first;
    start_job();
    start = cycle;
    first = beats_checked;
    fork
      drive_groups();
      if (irc_job) begin
        present_spans();
      end
    join_none
    while (beats_checked - first < beats && cycle - start < JobTimeout) begin
      @(posedge clk);
    end
    repeat (wh_rand(30)) @(posedge clk);
    disable fork;
    $display("job %-14s N %2d cleared after %0d groups out, %0d messages", name, antennas,
             out_group, out_bdone);
    clear_job(name);
  endtask

  // Issues of each group, by pass
  always @(posedge clk) begin
    if (rst_n && !job_clear && job_active && u_dut.issue_d.valid &&
        int'(u_dut.seq_q) < MaxGroups) begin
      if (u_dut.issue_d.mode == ISSUE_BETA) begin
        beta_issues[u_dut.seq_q]++;
      end else begin
        tilde_issues[u_dut.seq_q]++;
      end
    end
  end

  // Worst latency over groups first to last, from the last H beat
  function automatic void group_latency(int first, int last, output longint tilde,
                                        output longint slot);
    tilde = 0;
    slot  = 0;
    for (int g = first; g <= last; g++) begin
      if (last_h_cycle[g] - last_in_cycle[g] > tilde) begin
        tilde = last_h_cycle[g] - last_in_cycle[g];
      end
      if (bdone_cycle[g] - last_in_cycle[g] > slot) begin
        slot = bdone_cycle[g] - last_in_cycle[g];
      end
    end
  endfunction

  // Schedule figures of one span: each group on an idle array with its L^-1
  // shown before the first beat, then back to back
  task automatic measure_schedule(int n, int m);
    longint tilde;
    longint slot;
    int     span_groups;
    span_groups = 6;
    set_pace(0, 100, 100, 0);
    lead_cycles   = 4;
    one_at_a_time = 1'b1;
    build_job(n, m, span_groups, span_groups, 1'b1, SpanWell, 0, GroupRandom);
    run_job("one at a time");
    group_latency(0, 0, tilde, slot);
    $display("MEASURE whiten N=%0d M=%0d first group of a span: last H beat to last H~ beat %0d, to bdone %0d cycles, %0d H~ and %0d B issues",
             antennas, layers, tilde, slot, tilde_issues[0], beta_issues[0]);
    group_latency(1, span_groups - 1, tilde, slot);
    $display("MEASURE whiten N=%0d M=%0d later groups: last H beat to last H~ beat %0d, to bdone %0d cycles, %0d H~ and %0d B issues",
             antennas, layers, tilde, slot, tilde_issues[1], beta_issues[1]);
    one_at_a_time = 1'b0;
    lead_cycles   = 0;
    build_job(n, m, span_groups, span_groups, 1'b1, SpanWell, 0, GroupRandom);
    run_job("back to back");
    $display("MEASURE whiten N=%0d M=%0d group interval back to back %0.1f cycles",
             antennas, layers,
             real'(bdone_cycle[span_groups-1] - bdone_cycle[1]) / real'(span_groups - 2));
    build_job(n, m, span_groups, 1, 1'b1, SpanWell, 0, GroupRandom);
    run_job("one per span");
    $display("MEASURE whiten N=%0d M=%0d group interval back to back, one group per span %0.1f cycles",
             antennas, layers,
             real'(bdone_cycle[span_groups-1] - bdone_cycle[1]) / real'(span_groups - 2));
  endtask

  task automatic set_pace(int gaps, int h_ready_in, int bdone_ready_in, int delay);
    gap_percent         = gaps;
    h_ready_percent     = h_ready_in;
    bdone_ready_percent = bdone_ready_in;
    present_delay       = delay;
  endtask

  // ===========================================================================
  // Sequences
  // ===========================================================================

  initial begin
    int seed;
    int n;
    int m;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    $display("parameter MaxN=%0d", MaxN);
    wh_seed(seed);
    wh_clear();
    errors           = 0;
    cycle            = 0;
    groups_checked   = 0;
    beats_checked    = 0;
    writes_checked   = 0;
    rewrites         = 0;
    bdones_checked   = 0;
    releases_checked = 0;
    reads_made       = 0;
    early_beats      = 0;
    order_errors     = 0;
    negative_shifts  = 0;
    lead_cycles      = 0;
    worst_error      = 0.0;
    job_active       = 1'b0;
    irc_job          = 1'b0;
    job_ctx          = '0;
    job_clear        = 1'b0;
    one_at_a_time    = 1'b0;
    est_valid        = 1'b0;
    est              = '0;
    h_held           = 1'b0;
    bdone_held       = 1'b0;
    for (int b = 0; b < LinvBuffers; b++) begin
      linv_valid[b] = 1'b0;
      linv_info[b]  = '0;
    end
    span_count = 0;
    reset_state();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Straight pass without IRC, at every size
    for (int size = 0; size < SizeChoices; size++) begin
      n = Lanes << size;
      set_pace(30, 60, 100, 0);
      build_job(n, 1 + wh_rand(16), 20, 4, 1'b0, 0, 0, -1);
      run_job("plain");
    end

    // Latency and interval at 1, 8 and 16 layers, and at 16 layers for the
    // smaller antenna counts
    measure_schedule(MaxN, 1);
    measure_schedule(MaxN, 8);
    for (int size = SizeChoices - 1; size >= 0; size--) begin
      measure_schedule(Lanes << size, 16);
    end

    // Every size and layer count, back-pressure on every side
    for (int size = 0; size < SizeChoices; size++) begin
      n = Lanes << size;
      for (int t = 0; t < 2; t++) begin
        m = 1 + wh_rand(16);
        set_pace(25, 50, 40, 400);
        build_job(n, m, 14 + wh_rand(10), 1 + wh_rand(8), 1'b1, -1, 0, -1);
        run_job("random");
      end
    end

    // Failed spans among whitened ones
    for (int size = 0; size < SizeChoices; size++) begin
      n = Lanes << size;
      set_pace(10, 70, 60, 200);
      build_job(n, 1 + wh_rand(16), 24, 3, 1'b1, -1, 2, -1);
      run_job("failed");
    end

    // One group per span, and spans of 16 with a short last span
    n = random_size();
    set_pace(20, 80, 80, 100);
    build_job(n, 1 + wh_rand(16), 20, 1, 1'b1, SpanWell, 5, -1);
    run_job("span-1");
    build_job(n, 1 + wh_rand(16), 37, 16, 1'b1, SpanBad, 0, -1);
    run_job("span-16");

    // Full-scale words, weak and zero channels
    for (int size = 0; size < SizeChoices; size++) begin
      n = Lanes << size;
      set_pace(10, 70, 70, 50);
      build_job(n, 16, 8, 2, 1'b1, SpanFull, 0, GroupFull);
      run_job("full-scale");
      build_job(n, 1 + wh_rand(16), 8, 4, 1'b1, SpanUnit, 0, -1);
      run_job("unit-factor");
      build_job(n, 1 + wh_rand(16), 8, 2, 1'b1, -1, 0, GroupWeak);
      run_job("weak");
    end

    // L^-1 late, long after the first beats
    set_pace(0, 90, 90, 3000);
    build_job(random_size(), 1 + wh_rand(16), 10, 2, 1'b1, -1, 3, -1);
    run_job("late-factor");

    // Clears in the H~ stream and between B and its message, each followed
    // by a clean job
    for (int t = 0; t < 3; t++) begin
      n = random_size();
      set_pace(10, 50, (t == 2) ? 0 : 50, 100);
      build_job(n, 1 + wh_rand(16), 12, 2, 1'b1, -1, (t == 1) ? 2 : 0, -1);
      abort_job("clear", 1 + wh_rand(n * 3));
      set_pace(10, 60, 60, 100);
      build_job(n, 1 + wh_rand(16), 8, 3, 1'b1, -1, 3, -1);
      run_job("after-clear");
    end

    // Resets between jobs, each job waiting at the release
    for (int t = 0; t < 3; t++) begin
      set_pace(0, 100, 100, 0);
      build_job(random_size(), 1 + wh_rand(16), 4, 2, 1'b1, SpanWell, 0, -1);
      run_job_from_reset("reset", 4);
    end

    $display("checked %0d groups, %0d H~ beats, %0d slot writes (%0d repeated), %0d messages",
             groups_checked, beats_checked, writes_checked, rewrites, bdones_checked);
    $display("%0d releases, %0d buffer reads, %0d groups begun before their L^-1",
             releases_checked, reads_made, early_beats);
    $display("worst reference error %g, %0d messages with a negative norm_shift", worst_error,
             negative_shifts);
    if (early_beats == 0 || releases_checked == 0 || negative_shifts == 0) begin
      $display("ERROR: no group arrived before its L^-1, no release or no negative norm_shift");
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
