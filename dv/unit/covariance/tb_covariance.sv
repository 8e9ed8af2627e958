// =============================================================================
// tb_covariance.sv
// Covariance factor unit testbench
// =============================================================================

module tb_covariance
  import mtn_pkg::*;
#(
    parameter int MaxN = MaxAntennas
);

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int MaxSpans = 24;
  localparam int JobTimeout = 600000;
  localparam int IdleCycles = 3000;

  // Last beat to L^-1 ready at N = 64 without retry, and the slack of the
  // beat check on top of the attempt bound F(N) on an idle unit
  localparam int LatencyLimit = 2300;
  localparam int BeatCheckCycles = 4;

  // A retry may wait for the lane window fill of the failed attempt, 16
  // rows and the write behind them, while the remaining count holds
  localparam int FillCycles = Lanes + 1;

  localparam logic [CovRemainingWidth-1:0] NotFactoring = '1;
  localparam longint Never = 64'h7fff_ffff_ffff_ffff;

  // Case kinds of the generator
  localparam int KindWell = 0;
  localparam int KindBad = 1;
  localparam int KindRetry1 = 2;
  localparam int KindRetry2 = 3;
  localparam int KindFail = 4;
  localparam int KindDiagonal = 5;
  localparam int KindFull = 6;
  localparam int KindZero = 7;
  localparam int KindInr30 = 8;
  localparam int KindInr40 = 9;
  localparam int KindInr50 = 10;
  localparam int KindGrowth = 11;
  localparam int KindClamp = 12;
  localparam int KindInput = 13;
  localparam int KindUnderflow = 14;

  // Unit size, N of 16 up to MaxN
  localparam int SizeChoices = $clog2(MaxN / Lanes) + 1;

  import "DPI-C" function void cov_seed(input int seed);
  import "DPI-C" function int cov_rand(input int bound);
  import "DPI-C" function void cov_clear();
  import "DPI-C" function int cov_add(
    input int n,
    input int kind,
    input int load_step
  );
  import "DPI-C" function int cov_word(
    input int c,
    input int row,
    input int col
  );
  import "DPI-C" function int cov_linv(
    input int c,
    input int row,
    input int col,
    input int imag
  );
  import "DPI-C" function int cov_add_underflow(
    input int n,
    input int row,
    input int load_step
  );
  import "DPI-C" function int cov_exponent(input int c);
  import "DPI-C" function int cov_retries(input int c);
  import "DPI-C" function int cov_failed(input int c);
  import "DPI-C" function int cov_faults(input int c);
  import "DPI-C" function int cov_saturated(input int c);
  import "DPI-C" function real cov_growth(input int c);
  import "DPI-C" function real cov_error(input int c);
  import "DPI-C" function real cov_error_limit(input int c);
  import "DPI-C" function void cov_seen(
    input int c,
    input int row,
    input int col,
    input int re,
    input int im
  );
  import "DPI-C" function void cov_seen_exponent(
    input int c,
    input int exponent
  );
  import "DPI-C" function real cov_seen_error(input int c);
  import "DPI-C" function int cov_row_mismatches(
    input int c,
    input int row
  );

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                               clk = 1'b0;
  logic                               rst_n;
  job_ctx_t                           job_ctx;
  logic                               job_start;
  logic                               job_clear;
  logic                               cov_valid;
  cov_beat_t                          cov;
  logic                               cov_ready;
  logic       [           SeqWidth:0] cov_taken;
  logic       [           SeqWidth:0] linv_ready;
  logic       [CovRemainingWidth-1:0] factor_remaining;
  logic       [      LinvBuffers-1:0] linv_valid;
  linv_info_t [      LinvBuffers-1:0] linv_info;
  logic                               linv_release;
  logic       [  LinvBufferWidth-1:0] linv_release_buf;
  logic                               linv_read_en;
  logic       [  LinvBufferWidth-1:0] linv_read_buf;
  logic       [AntennaIndexWidth-1:0] linv_read_row;
  logic       [   LinvChunkWidth-1:0] linv_read_chunk;
  row18_t                             linv_read_data;
  logic                               cov_retry;

  always #1 clk = !clk;

  mtn_covariance #(
      .MaxN(MaxN)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .job_ctx_i         (job_ctx),
      .job_start_i       (job_start),
      .job_clear_i       (job_clear),
      .cov_valid_i       (cov_valid),
      .cov_i             (cov),
      .cov_ready_o       (cov_ready),
      .cov_taken_o       (cov_taken),
      .linv_ready_o      (linv_ready),
      .factor_remaining_o(factor_remaining),
      .linv_valid_o      (linv_valid),
      .linv_info_o       (linv_info),
      .linv_release_i    (linv_release),
      .linv_release_buf_i(linv_release_buf),
      .linv_read_en_i    (linv_read_en),
      .linv_read_buf_i   (linv_read_buf),
      .linv_read_row_i   (linv_read_row),
      .linv_read_chunk_i (linv_read_chunk),
      .linv_read_data_o  (linv_read_data),
      .cov_retry_o       (cov_retry)
  );

  // ===========================================================================
  // Job state
  // ===========================================================================

  int         span_total;
  int         antennas;
  int         load_step;
  int         span_length;
  int         gap_percent;
  int         read_percent;
  int         release_delay;
  int         fetch_delay;
  bit         job_active;
  int         errors;
  longint     cycle;

  int         span_kind         [   MaxSpans];
  int         beats_taken       [   MaxSpans];
  longint     last_beat_cycle   [   MaxSpans];
  longint     ready_cycle       [   MaxSpans];
  longint     release_cycle     [   MaxSpans];
  longint     release_due       [   MaxSpans];
  longint     bound_deadline    [   MaxSpans];
  longint     first_bound_cycle [   MaxSpans];
  longint     first_bound       [   MaxSpans];
  longint     bound_skip_until  [   MaxSpans];
  int         retry_pulses      [   MaxSpans];
  int         hold_cycles       [   MaxSpans];
  int         sweep_position    [   MaxSpans];
  bit         swept             [   MaxSpans];
  bit         released          [   MaxSpans];
  int         holder            [LinvBuffers];
  linv_info_t held_info         [LinvBuffers];

  // Totals over the run
  int         spans_checked;
  int         words_checked;
  int         retried_spans;
  int         failed_spans;
  int         saturated_spans;
  real        worst_inr_growth;
  real        least_chain_growth;
  int         bounds_checked;
  int         reversed_releases;
  int         latency_spans;
  longint     worst_latency;
  longint     worst_bound_slack;
  real        worst_error;
  real        worst_seen_error;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  function automatic int words_per_row(int n);
    return n / Lanes + 1;
  endfunction

  function automatic int beats_per_span(int n);
    return (n / Lanes) * (n / Lanes + 1) * Lanes / 2;
  endfunction

  // Attempt bound of the remaining count
  function automatic int attempt_bound(int n);
    return (n == 16) ? 448 : ((n == 32) ? 864 : 1745);
  endfunction

  function automatic antennas_e antenna_code(int n);
    return (n == 16) ? ANT_16 : ((n == 32) ? ANT_32 : ANT_64);
  endfunction

  function automatic int random_size();
    return Lanes << cov_rand(SizeChoices);
  endfunction

  // The row applies to KindUnderflow alone, whose attempt 0 underflows at
  // the step of that row. Such a span without a row is refused.
  function automatic void add_span(int n, int kind, int row = -1);
    int    c;
    string drawn;
    if (span_total >= MaxSpans) begin
      $fatal(1, "span store full");
    end

    if (kind == KindUnderflow) begin
      c     = cov_add_underflow(n, row, load_step);
      drawn = $sformatf("underflow at step %0d", row);
    end else begin
      c     = cov_add(n, kind, load_step);
      drawn = $sformatf("case of kind %0d", kind);
    end

    if (c != span_total) begin
      $fatal(1, "no %s at N = %0d with load step %0d", drawn, n, load_step);
    end
    span_kind[span_total] = kind;
    span_total++;
  endfunction

  // ===========================================================================
  // Covariance beats, as the DMA sends them
  // ===========================================================================

  // Span s is sent only once cov_taken_o has reached s
  task automatic drive_spans();
    cov_beat_t next;
    int        word;
    for (int s = 0; s < span_total; s++) begin
      cov_valid <= 1'b0;
      while (int'(cov_taken) < s) begin
        @(posedge clk);
      end
      repeat (cov_rand(fetch_delay + 1)) @(posedge clk);
      for (int n = 0; n < antennas; n++) begin
        for (int b = 0; b < words_per_row(n); b++) begin
          if (cov_rand(100) < gap_percent) begin
            cov_valid <= 1'b0;
            do begin
              @(posedge clk);
            end while (cov_rand(
                100
            ) < gap_percent);
          end
          next      = '0;
          next.span = SeqWidth'(s);
          next.last = (n == antennas - 1) && (b == words_per_row(n) - 1);
          for (int k = 0; k < Lanes; k++) begin
            word         = cov_word(s, n, Lanes * b + k);
            next.data[k] = cplx16_t'(word);
          end
          cov_valid <= 1'b1;
          cov       <= next;
          do begin
            @(posedge clk);
          end while (!cov_ready);
          beats_taken[s]++;
        end
      end
      last_beat_cycle[s] = cycle;
    end
    cov_valid <= 1'b0;
  endtask

  // ===========================================================================
  // Buffer reads and releases, as the whitening array makes them
  // ===========================================================================

  int read_span;
  int spans_released;
  int zero_reads;
  int zero_mismatches;

  // Buffer b is free, and the next span it takes has not all its beats
  function automatic bit buffer_idle(int b);
    int next;
    if (holder[b] >= 0 && (!released[holder[b]] || release_cycle[holder[b]] + 2 > cycle)) begin
      return 1'b0;
    end
    next = (holder[b] >= 0) ? holder[b] + 2 : b;
    return next >= span_total || beats_taken[next] < beats_per_span(antennas);
  endfunction

  // Every word of a span is read once in order, with random reads of both
  // held buffers in between, also of a failed span, which reads as zero. A
  // released buffer is not read again.
  task automatic serve_buffers();
    int count;
    int s;
    int target;
    int candidates[2];
    int row;
    int chunk;
    int chunks;
    spans_released = 0;
    while (spans_released < span_total) begin
      linv_release <= 1'b0;
      linv_read_en <= 1'b0;

      // Release of a swept span
      count = 0;
      for (int b = 0; b < LinvBuffers; b++) begin
        s = holder[b];
        if (s >= 0 && swept[s] && !released[s] && cycle >= release_due[s]) begin
          candidates[count] = s;
          count++;
        end
      end
      target = -1;
      if (count > 0) begin
        target = candidates[cov_rand(count)];
        if (target > 0 && !released[target-1]) begin
          reversed_releases++;
        end
        linv_release     <= 1'b1;
        linv_release_buf <= LinvBufferWidth'(target % 2);
        released[target]      = 1'b1;
        release_cycle[target] = cycle;
        spans_released++;
      end

      // Read of a row past N or of a buffer that is not valid and cannot
      // become valid for the next few hundred cycles, which returns zero
      if (cov_rand(16) == 0 && cov_rand(100) < read_percent) begin
        s = cov_rand(LinvBuffers);
        if (antennas < 64 && holder[s] >= 0 && holder[s] != target && !released[holder[s]]) begin
          linv_read_en    <= 1'b1;
          linv_read_buf   <= LinvBufferWidth'(s);
          linv_read_row   <= AntennaIndexWidth'(antennas + cov_rand(64 - antennas));
          linv_read_chunk <= LinvChunkWidth'(cov_rand(MaxN / Lanes));
          read_span       <= -1;
          zero_reads++;
          @(posedge clk);
          continue;
        end
        if (buffer_idle(s)) begin
          linv_read_en    <= 1'b1;
          linv_read_buf   <= LinvBufferWidth'(s);
          linv_read_row   <= AntennaIndexWidth'(cov_rand(antennas));
          linv_read_chunk <= LinvChunkWidth'(cov_rand(MaxN / Lanes));
          read_span       <= -1;
          zero_reads++;
          @(posedge clk);
          continue;
        end
      end

      // Read of a held span
      count = 0;
      for (int b = 0; b < LinvBuffers; b++) begin
        s = holder[b];
        if (s >= 0 && s != target && !released[s]) begin
          candidates[count] = s;
          count++;
        end
      end
      if (count > 0 && cov_rand(100) < read_percent) begin
        s      = candidates[cov_rand(count)];
        chunks = antennas / Lanes;
        if (!swept[s] && cov_rand(4) != 0) begin
          row   = sweep_position[s] / chunks;
          chunk = sweep_position[s] % chunks;
          sweep_position[s]++;
          if (sweep_position[s] == antennas * chunks) begin
            swept[s]       = 1'b1;
            release_due[s] = cycle + cov_rand(release_delay + 1);
          end
        end else begin
          // Chunks past N read as zero
          row   = cov_rand(antennas);
          chunk = cov_rand(MaxN / Lanes);
        end
        linv_read_en    <= 1'b1;
        linv_read_buf   <= LinvBufferWidth'(s % 2);
        linv_read_row   <= AntennaIndexWidth'(row);
        linv_read_chunk <= LinvChunkWidth'(chunk);
        read_span       <= s;
      end
      @(posedge clk);
    end
    linv_release <= 1'b0;
    linv_read_en <= 1'b0;
  endtask

  // Data of the read taken at one edge is compared at the next
  logic                         read_q_en;
  int                           read_q_span;
  logic [AntennaIndexWidth-1:0] read_q_row;
  logic [   LinvChunkWidth-1:0] read_q_chunk;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      read_q_en <= 1'b0;
    end else begin
      if (read_q_en) begin
        check_read(read_q_span, int'(read_q_row), int'(read_q_chunk));
      end
      read_q_en    <= linv_read_en;
      read_q_span  <= read_span;
      read_q_row   <= linv_read_row;
      read_q_chunk <= linv_read_chunk;
    end
  end

  // A span below zero stands for a read that must return zero
  function automatic void check_read(int s, int row, int chunk);
    int want_re;
    int want_im;
    int col;
    for (int k = 0; k < Lanes; k++) begin
      col     = Lanes * chunk + k;
      want_re = (s < 0) ? 0 : cov_linv(s, row, col, 0);
      want_im = (s < 0) ? 0 : cov_linv(s, row, col, 1);
      if (s >= 0) begin
        cov_seen(s, row, col, int'(linv_read_data[k].i), int'(linv_read_data[k].q));
      end
      if (int'(linv_read_data[k].i) != want_re || int'(linv_read_data[k].q) != want_im) begin
        if (s < 0) begin
          zero_mismatches++;
        end
        if (errors < 40) begin
          $display(
              "ERROR: span %0d (kind %0d) L^-1 row %0d col %0d: (%0d, %0d), expected (%0d, %0d)",
              s, (s < 0) ? -1 : span_kind[s], row, col, int'(linv_read_data[k].i),
              int'(linv_read_data[k].q), want_re, want_im);
        end
        errors++;
      end
      words_checked++;
    end
  endfunction

  // ===========================================================================
  // Status monitor
  // ===========================================================================

  int     seen_ready;
  int     seen_taken;
  longint retry_cycle;

  function automatic void check_info(int s, linv_info_t info);
    if (int'(info.span) != s || int'(info.exponent) != cov_exponent(
            s
        ) || int'(info.retries) != cov_retries(
            s
        ) || int'(info.failed) != cov_failed(
            s
        )) begin
      $display(
          "ERROR: span %0d info: span %0d exponent %0d retries %0d failed %0b, expected %0d %0d %0d %0d",
          s, info.span, int'(info.exponent), info.retries, info.failed, s, cov_exponent(s),
          cov_retries(s), cov_failed(s));
      errors++;
    end
  endfunction

  // Remaining count of the previous cycle
  logic [CovRemainingWidth-1:0] remaining_q;

  // Runs once per cycle while a job is active, on the values of that cycle
  function automatic void watch_cycle();
    int ready_now;
    int taken_now;
    int pending;
    int s;
    int bound;
    bit held;

    ready_now = int'(linv_ready);
    taken_now = int'(cov_taken);
    bound     = attempt_bound(antennas);

    // Counters
    if (ready_now < seen_ready || taken_now < seen_taken) begin
      $display("ERROR: cycle %0d: linv_ready %0d or cov_taken %0d went back from %0d, %0d", cycle,
               ready_now, taken_now, seen_ready, seen_taken);
      errors++;
    end
    if (ready_now > taken_now || taken_now > span_total) begin
      $display("ERROR: cycle %0d: linv_ready %0d, cov_taken %0d of %0d spans", cycle, ready_now,
               taken_now, span_total);
      errors++;
    end
    for (s = seen_taken; s < taken_now && s < span_total; s++) begin
      if (beats_taken[s] < beats_per_span(antennas)) begin
        $display("ERROR: span %0d taken with %0d of %0d beats", s, beats_taken[s], beats_per_span(
                 antennas));
        errors++;
      end
      if (retry_pulses[s] != cov_retries(s)) begin
        $display("ERROR: span %0d: %0d retry pulses, expected %0d", s, retry_pulses[s],
                 cov_retries(s));
        errors++;
      end
    end
    for (s = seen_ready; s < ready_now && s < span_total; s++) begin
      ready_cycle[s] = cycle;
      if (!linv_valid[s%2] || int'(linv_info[s%2].span) != s) begin
        $display("ERROR: span %0d counted ready without its buffer %0d valid", s, s % 2);
        errors++;
      end
      if (cycle > bound_deadline[s]) begin
        $display("ERROR: span %0d ready in cycle %0d, after its bound of cycle %0d", s, cycle,
                 bound_deadline[s]);
        errors++;
      end
      // The cycles in which the count held are not counted down
      if (first_bound_cycle[s] >= 0 && first_bound[s] - (cycle - first_bound_cycle[s]) +
          hold_cycles[s] < worst_bound_slack) begin
        worst_bound_slack = first_bound[s] - (cycle - first_bound_cycle[s]) + hold_cycles[s];
      end
    end
    seen_ready = (ready_now > seen_ready) ? ready_now : seen_ready;
    seen_taken = (taken_now > seen_taken) ? taken_now : seen_taken;

    // Retry pulses belong to the span in the R buffer
    if (cov_retry) begin
      if (taken_now >= span_total || beats_taken[taken_now] < beats_per_span(antennas)) begin
        $display("ERROR: cycle %0d: retry pulse with no full span in the R buffer", cycle);
        errors++;
      end else begin
        retry_pulses[taken_now]++;
        bound_deadline[taken_now]    = Never;
        bound_skip_until[taken_now]  = cycle + 1;
        first_bound_cycle[taken_now] = -1;
      end
    end

    // Remaining count: all ones, or loaded with F(N) and counted down to zero
    pending = ready_now;
    if (pending < span_total && cycle > bound_deadline[pending]) begin
      $display("ERROR: span %0d not ready in cycle %0d, past its bound of cycle %0d", pending,
               cycle, bound_deadline[pending]);
      errors++;
      bound_deadline[pending]   = Never;
      bound_skip_until[pending] = Never;
    end
    if (factor_remaining != NotFactoring) begin
      held = (pending < span_total) && (retry_pulses[pending] != 0) &&
          (factor_remaining == remaining_q) && (factor_remaining != '0);
      if (held) begin
        hold_cycles[pending]++;
        if (hold_cycles[pending] > FillCycles * retry_pulses[pending]) begin
          $display("ERROR: cycle %0d: factor_remaining held at %0d for %0d cycles after %0d retries",
                   cycle, factor_remaining, hold_cycles[pending], retry_pulses[pending]);
          errors++;
        end
      end else if (int'(factor_remaining) != bound && !(remaining_q != NotFactoring &&
          (factor_remaining == remaining_q - 1 || (remaining_q == '0 && factor_remaining == '0)))) begin
        $display("ERROR: cycle %0d: factor_remaining %0d after %0d, F(N) = %0d", cycle,
                 factor_remaining, remaining_q, bound);
        errors++;
      end
      if (pending >= span_total || beats_taken[pending] < beats_per_span(
              antennas
          ) || (pending >= 2 && !released[pending-2])) begin
        $display("ERROR: cycle %0d: factor_remaining %0d for span %0d, which cannot be factored",
                 cycle, factor_remaining, pending);
        errors++;
      end else if (cycle > bound_skip_until[pending]) begin
        // A held count moves the bound along with it
        if (held || cycle + longint'(factor_remaining) < bound_deadline[pending]) begin
          bound_deadline[pending] = cycle + longint'(factor_remaining);
        end
        if (first_bound_cycle[pending] < 0) begin
          first_bound_cycle[pending] = cycle;
          first_bound[pending]       = longint'(factor_remaining);
        end
        bounds_checked++;
      end
    end
    remaining_q = factor_remaining;

    // Buffers stay as published until released, and a new one is counted
    for (int b = 0; b < LinvBuffers; b++) begin
      s = holder[b];
      if (s >= 0 && !released[s]) begin
        if (!linv_valid[b] || linv_info[b] != held_info[b]) begin
          $display("ERROR: cycle %0d: buffer %0d of span %0d changed before its release", cycle, b,
                   s);
          errors++;
        end
      end else if (linv_valid[b] && int'(linv_info[b].span) != s) begin
        s = int'(linv_info[b].span);
        if (s % 2 != b || s >= span_total || (s >= 2 && !released[s-2]) ||
            (holder[b] >= 0 && s != holder[b] + 2) || (holder[b] < 0 && s >= 2)) begin
          $display("ERROR: cycle %0d: buffer %0d shows span %0d out of turn", cycle, b, s);
          errors++;
        end else begin
          check_info(s, linv_info[b]);
          cov_seen_exponent(s, int'(linv_info[b].exponent));
          if (ready_now <= s) begin
            $display("ERROR: cycle %0d: buffer %0d valid for span %0d, linv_ready %0d", cycle, b,
                     s, ready_now);
            errors++;
          end
          holder[b]    = s;
          held_info[b] = linv_info[b];
        end
      end else if (s >= 0 && released[s] && linv_valid[b] && release_cycle[s] + 1 < cycle) begin
        $display("ERROR: cycle %0d: buffer %0d still valid after the release of span %0d", cycle,
                 b, s);
        errors++;
        holder[b] = -1;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && job_active) begin
      watch_cycle();
    end
  end

  // ===========================================================================
  // Jobs
  // ===========================================================================

  task automatic start_job(int length = 0);
    for (int s = 0; s < MaxSpans; s++) begin
      beats_taken[s]       = 0;
      last_beat_cycle[s]   = -1;
      ready_cycle[s]       = -1;
      release_cycle[s]     = -1;
      release_due[s]       = Never;
      bound_deadline[s]    = Never;
      first_bound_cycle[s] = -1;
      first_bound[s]       = 0;
      bound_skip_until[s]  = -1;
      retry_pulses[s]      = 0;
      hold_cycles[s]       = 0;
      sweep_position[s]    = 0;
      swept[s]             = 1'b0;
      released[s]          = 1'b0;
    end
    for (int b = 0; b < LinvBuffers; b++) begin
      holder[b] = -1;
    end
    seen_ready = 0;
    seen_taken = 0;
    remaining_q = NotFactoring;
    span_length = (length != 0) ? length : 1 + cov_rand(MaxSpanGroups);
    job_ctx.job_id = job_ctx.job_id + 8'd1;
    job_ctx.tmpl.direction = DIR_UPLINK;
    job_ctx.tmpl.antennas = antenna_code(antennas);
    job_ctx.tmpl.irc_enable = 1'b1;
    job_ctx.tmpl.span_length = SpanLengthWidth'(span_length);
    job_ctx.tmpl.cov_load_step = 16'(load_step);
    job_ctx.antenna_count = (AntennaIndexWidth + 1)'(antennas);
    job_ctx.group_count = SeqWidth'((span_total - 1) * span_length + 1 + cov_rand(span_length));
    job_ctx.desc.covariance_base = 32'h0010_0000;
    job_ctx.desc.span_stride = 32'h0000_4000;
    @(posedge clk);
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
    job_active = 1'b1;
  endtask

  // Job clear, after which no state of the job may be left
  task automatic clear_job(string name);
    job_active = 1'b0;
    cov_valid    <= 1'b0;
    linv_read_en <= 1'b0;
    linv_release <= 1'b0;
    @(posedge clk);
    job_clear <= 1'b1;
    @(posedge clk);
    job_clear <= 1'b0;
    @(posedge clk);
    if (linv_valid[0] || linv_valid[1] || linv_ready != '0 || cov_taken != '0 ||
        factor_remaining != NotFactoring || cov_retry) begin
      $display(
          "ERROR: job %s: state left after the clear (valid %0b%0b ready %0d taken %0d remaining %0d)",
          name, linv_valid[1], linv_valid[0], linv_ready, cov_taken, factor_remaining);
      errors++;
    end
    span_total = 0;
    cov_clear();
  endtask

  // Rows of a span with words that differ from the reference, in runs
  function automatic void report_rows(string name, int s);
    string rows;
    int    total;
    int    first;
    rows  = "";
    total = 0;
    first = -1;
    for (int row = 0; row <= antennas; row++) begin
      if (row < antennas && cov_row_mismatches(s, row) != 0) begin
        total += cov_row_mismatches(s, row);
        first = (first < 0) ? row : first;
      end else if (first >= 0) begin
        rows  = {rows, $sformatf(" %0d-%0d", first, row - 1)};
        first = -1;
      end
    end
    if (total != 0) begin
      $display("job %s span %0d (kind %0d): %0d words differ, rows%s", name, s, span_kind[s],
               total, rows);
    end
  endfunction

  // Spans of interferers up to 50 dB INR and chains that grow past the
  // former 24-bit word must not saturate, and the chains built to reach
  // the range of n must fail by saturation
  function automatic void check_kind(string name, int s);
    bit ok;
    case (span_kind[s])
      KindInr30, KindInr40, KindInr50: begin
        ok = !cov_saturated(s) && !cov_failed(s);
        if (cov_growth(s) > worst_inr_growth) begin
          worst_inr_growth = cov_growth(s);
        end
      end
      KindGrowth: begin
        ok = !cov_saturated(s) && !cov_failed(s) && cov_retries(s) == 0 && cov_growth(s) >= 256.0;
        if (least_chain_growth == 0.0 || cov_growth(s) < least_chain_growth) begin
          least_chain_growth = cov_growth(s);
        end
      end
      KindClamp: ok = cov_saturated(s) && cov_failed(s) && cov_retries(s) == 0;
      KindInput: ok = cov_saturated(s) && cov_failed(s) && cov_retries(s) < 2;
      default:   ok = !cov_saturated(s);
    endcase
    if (cov_saturated(s)) begin
      saturated_spans++;
    end
    if (!ok) begin
      $display(
          "ERROR: job %s span %0d (kind %0d): reference retries %0d failed %0d saturated %0d growth %g",
          name, s, span_kind[s], cov_retries(s), cov_failed(s), cov_saturated(s), cov_growth(s));
      errors++;
    end
  endfunction

  task automatic check_spans(string name);
    real error;
    for (int s = 0; s < span_total; s++) begin
      if (cov_faults(s) != 0) begin
        $display("ERROR: job %s span %0d: %0d ranges of the arithmetic exceeded in the reference",
                 name, s, cov_faults(s));
        errors++;
      end
      if (cov_retries(s) != 0) begin
        retried_spans++;
      end
      check_kind(name, s);
      if (cov_failed(s) != 0) begin
        failed_spans++;
        continue;
      end
      error = cov_error(s);
      if (error > worst_error) begin
        worst_error = error;
      end
      if (error > cov_error_limit(s)) begin
        $display("ERROR: job %s span %0d: reference L^-1 off double precision by %g", name, s,
                 error);
        errors++;
      end
      report_rows(name, s);
      error = cov_seen_error(s);
      if (error > worst_seen_error) begin
        worst_seen_error = error;
      end
      if (error > cov_error_limit(s)) begin
        $display("ERROR: job %s span %0d: L^-1 read from the unit off double precision by %g",
                 name, s, error);
        errors++;
      end
    end
  endtask

  // Latency from the last beat, or from the release that frees the buffer,
  // within 2,300 cycles at N = 64, and within one attempt bound per attempt
  // once the unit is also idle
  task automatic measure_latency(string name);
    longint start;
    longint latency;
    int     attempts;
    for (int s = 0; s < span_total; s++) begin
      start = last_beat_cycle[s];
      if (s >= 2 && release_cycle[s-2] > start) begin
        start = release_cycle[s-2];
      end
      latency = ready_cycle[s] - start;
      if (antennas == 64 && cov_retries(s) == 0) begin
        latency_spans++;
        if (latency > worst_latency) begin
          worst_latency = latency;
        end
        if (latency > LatencyLimit) begin
          $display("ERROR: job %s span %0d: L^-1 ready %0d cycles after its last beat, limit %0d",
                   name, s, latency, LatencyLimit);
          errors++;
        end
      end
      if (s >= 1 && ready_cycle[s-1] > start) begin
        start = ready_cycle[s-1];
      end
      latency  = ready_cycle[s] - start;
      attempts = cov_retries(s) + 1;
      if (latency > attempts * attempt_bound(antennas) + BeatCheckCycles) begin
        $display(
            "ERROR: job %s span %0d: ready %0d cycles after the unit was free, %0d attempts of at most %0d",
            name, s, latency, attempts, attempt_bound(antennas));
        errors++;
      end
    end
  endtask

  function automatic longint ready_cycle_latency();
    return ready_cycle[0] - last_beat_cycle[0];
  endfunction

  task automatic run_job(string name, int length = 0);
    longint start;
    bit     done;
    start_job(length);
    start = cycle;
    done  = 1'b0;
    fork
      drive_spans();
      begin
        serve_buffers();
        done = 1'b1;
      end
      begin
        while (!done && cycle - start < JobTimeout) begin
          @(posedge clk);
        end
        if (!done) begin
          $display("ERROR: job %s: timed out with %0d of %0d spans ready, %0d taken", name,
                   linv_ready, span_total, cov_taken);
          $fatal(1, "timeout");
        end
      end
    join

    // The data of the last reads is compared two edges after they are made
    repeat (3) @(posedge clk);
    for (int s = 0; s < span_total; s++) begin
      if (!swept[s]) begin
        $display("ERROR: job %s span %0d never fully read", name, s);
        errors++;
      end
    end
    check_spans(name);
    measure_latency(name);
    spans_checked += span_total;
    $display("job %-14s N %2d spans %2d load_step %4d done in %0d cycles", name, antennas,
             span_total, load_step, cycle - start);
    clear_job(name);
  endtask

  // Clear once the job has reached a chosen point
  task automatic abort_job(string name, int ready_spans, int taken_spans, int beats, int pulses,
                           int hold);
    bit reached;
    start_job();
    fork
      drive_spans();
      serve_buffers();
    join_none
    reached = 1'b0;
    for (int t = 0; t < JobTimeout && !reached; t++) begin
      @(posedge clk);
      reached = int'(linv_ready) >= ready_spans && int'(cov_taken) >= taken_spans &&
          beats_taken[int'(cov_taken) < span_total ? int'(cov_taken) : 0] >= beats &&
          retry_pulses[int'(cov_taken) < span_total ? int'(cov_taken) : 0] >= pulses;
    end
    repeat (hold) @(posedge clk);
    disable fork;
    $display("job %-14s N %2d cleared with %0d ready, %0d taken, %0d retry pulses", name, antennas,
             linv_ready, cov_taken, retry_pulses[int'(cov_taken)]);
    if (!reached) begin
      $display("ERROR: job %s: point of the clear not reached", name);
      errors++;
    end
    clear_job(name);
  endtask

  // A job without IRC leaves the unit idle
  task automatic plain_job();
    job_ctx.job_id           = job_ctx.job_id + 8'd1;
    job_ctx.tmpl.irc_enable  = 1'b0;
    job_ctx.tmpl.span_length = SpanLengthWidth'(4);
    job_ctx.antenna_count    = (AntennaIndexWidth + 1)'(antennas);
    job_ctx.tmpl.antennas    = antenna_code(antennas);
    job_ctx.group_count      = SeqWidth'(40);
    @(posedge clk);
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
    repeat (IdleCycles) begin
      @(posedge clk);
      if (linv_valid[0] || linv_valid[1] || linv_ready != '0 || cov_taken != '0 ||
          factor_remaining != NotFactoring || cov_retry) begin
        $display("ERROR: plain job: unit not idle in cycle %0d", cycle);
        errors++;
        break;
      end
    end
    $display("job %-14s N %2d idle for %0d cycles", "plain", antennas, IdleCycles);
    clear_job("plain");
  endtask

  // ===========================================================================
  // Sequences
  // ===========================================================================

  task automatic set_pace(int gaps, int reads, int release_max, int fetch_max);
    gap_percent   = gaps;
    read_percent  = reads;
    release_delay = release_max;
    fetch_delay   = fetch_max;
  endtask

  initial begin
    int seed;
    int n;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    $display("parameter MaxN=%0d", MaxN);
    cov_seed(seed);
    cov_clear();
    errors            = 0;
    cycle             = 0;
    span_total        = 0;
    spans_checked     = 0;
    words_checked     = 0;
    retried_spans     = 0;
    failed_spans      = 0;
    saturated_spans   = 0;
    worst_inr_growth  = 0.0;
    least_chain_growth = 0.0;
    bounds_checked    = 0;
    reversed_releases = 0;
    latency_spans     = 0;
    worst_latency     = 0;
    worst_bound_slack = Never;
    worst_error       = 0.0;
    worst_seen_error  = 0.0;
    zero_reads        = 0;
    zero_mismatches   = 0;
    job_active        = 1'b0;
    job_ctx           = '0;
    job_start         = 1'b0;
    job_clear         = 1'b0;
    cov_valid         = 1'b0;
    cov               = '0;
    linv_release      = 1'b0;
    linv_release_buf  = '0;
    linv_read_en      = 1'b0;
    linv_read_buf     = '0;
    linv_read_row     = '0;
    linv_read_chunk   = '0;
    read_span         = 0;
    load_step         = 64;
    rst_n             = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // One span on an idle unit, read at full rate and released at once
    antennas = MaxN;
    set_pace(0, 100, 0, 0);
    add_span(antennas, KindWell);
    run_job("latency");
    $display("MEASURE covariance N=%0d last beat to L^-1 ready on an idle unit %0d cycles",
             antennas, ready_cycle_latency());

    // Back to back through both buffers
    set_pace(0, 100, 20, 0);
    for (int t = 0; t < 8; t++) begin
      add_span(antennas, (t % 3 == 2) ? KindBad : KindWell);
    end
    run_job("stream");

    // Every size, with gaps, slow reads and releases in random order
    for (int size = 0; size < SizeChoices; size++) begin
      antennas  = Lanes << size;
      load_step = 16 + cov_rand(240);
      set_pace(30, 40, 3000, 200);
      for (int t = 0; t < 6; t++) begin
        add_span(antennas, cov_rand(2));
      end
      run_job("random");
      set_pace(5, 70, 400, 0);
      for (int t = 0; t < 5; t++) begin
        add_span(antennas, KindBad);
      end
      run_job("illcond");
    end

    // Retries and failures among plain spans
    for (int size = 0; size < SizeChoices; size++) begin
      antennas  = Lanes << size;
      load_step = 32 + cov_rand(96);
      set_pace(10, 60, 800, 50);
      add_span(antennas, KindWell);
      add_span(antennas, KindRetry1);
      add_span(antennas, KindWell);
      add_span(antennas, KindRetry2);
      add_span(antennas, KindFail);
      add_span(antennas, KindRetry1);
      add_span(antennas, KindFail);
      add_span(antennas, KindWell);
      run_job("retry");
    end

    // Interferers at 30, 40 and 50 dB INR, and chains whose L^-1 grows
    // 2^9 to 2^10 over its diagonal, at every size
    for (int size = 0; size < SizeChoices; size++) begin
      antennas  = Lanes << size;
      load_step = 64;
      set_pace(10, 60, 400, 20);
      for (int t = 0; t < 2; t++) begin
        add_span(antennas, KindInr30);
        add_span(antennas, KindInr40);
        add_span(antennas, KindInr50);
      end
      add_span(antennas, KindGrowth);
      add_span(antennas, KindWell);
      add_span(antennas, KindGrowth);
      run_job("inr-growth");
    end

    // Saturation of the working word and of an input word. The input
    // saturation needs a load that makes the clamped matrix factor.
    for (int size = 0; size < SizeChoices; size++) begin
      antennas  = Lanes << size;
      load_step = 65535;
      set_pace(10, 60, 400, 20);
      add_span(antennas, KindWell);
      add_span(antennas, KindClamp);
      add_span(antennas, KindInput);
      add_span(antennas, KindGrowth);
      add_span(antennas, KindClamp);
      add_span(antennas, KindWell);
      run_job("saturation");
    end

    // Load steps that scale the loaded matrix down. No covariance of
    // positive largest diagonal fails under such a load.
    antennas  = random_size();
    load_step = (cov_rand(2) == 0) ? 65535 : 4096 + cov_rand(8192);
    set_pace(10, 60, 200, 0);
    add_span(antennas, KindRetry1);
    // At N = 16 a covariance that still underflows with the largest load has
    // words beyond its largest diagonal, and fails by input saturation
    add_span(antennas, (antennas == 16 && load_step == 65535) ? KindRetry1 : KindRetry2);
    add_span(antennas, KindWell);
    add_span(antennas, KindDiagonal);
    add_span(antennas, KindZero);
    run_job("large-load");

    // Without loading every underflow fails the span
    antennas  = random_size();
    load_step = 0;
    set_pace(0, 80, 100, 0);
    add_span(antennas, KindFail);
    add_span(antennas, KindWell);
    add_span(antennas, KindZero);
    run_job("no-load");

    // Diagonal, zero and full-scale covariances over the range of e_R
    load_step = 64;
    for (int size = 0; size < SizeChoices; size++) begin
      antennas = Lanes << size;
      set_pace(20, 50, 200, 20);
      add_span(antennas, KindDiagonal);
      add_span(antennas, KindFull);
      add_span(antennas, KindZero);
      add_span(antennas, KindDiagonal);
      add_span(antennas, KindFull);
      run_job("edge");
    end

    // Clears in the stream, in the factorization, during a retry and with
    // both buffers held, each followed by a clean job
    for (int point = 0; point < 4; point++) begin
      antennas  = random_size();
      load_step = 64;
      set_pace(10, 30, 5000, 0);
      add_span(antennas, KindWell);
      add_span(antennas, (point == 2) ? KindRetry2 : KindWell);
      add_span(antennas, KindWell);
      add_span(antennas, KindWell);
      case (point)
        0: abort_job("clear-stream", 0, 0, 3 + cov_rand(8), 0, 0);
        1: abort_job("clear-factor", 0, 0, beats_per_span(antennas), 0, 3 + cov_rand(40));
        2: abort_job("clear-retry", 1, 1, beats_per_span(antennas), 1, cov_rand(antennas * 8));
        default: abort_job("clear-held", 2, 2, 0, 0, cov_rand(20));
      endcase
      set_pace(10, 60, 100, 0);
      add_span(antennas, KindWell);
      add_span(antennas, KindBad);
      add_span(antennas, KindWell);
      run_job("after-clear");
    end

    // Attempt 0 underflows at step 16b + 14, while the first pair of step
    // 16b + 15 has started the fill of the next lane window, and the retry
    // waits for that fill
    load_step = 16'h3467;
    set_pace(0, 100, 0, 0);
    if (MaxN >= 32) begin
      antennas = 32;
      add_span(antennas, KindUnderflow, 14);
      add_span(antennas, KindWell);
      run_job("window-wait", 4);
    end
    if (MaxN >= 64) begin
      antennas = 64;
      for (int row = 14; row < 64; row += 16) begin
        add_span(antennas, KindUnderflow, row);
      end
      add_span(antennas, KindWell);
      run_job("window-wait", 4);
    end

    plain_job();

    // Random jobs
    for (int j = 0; j < 4; j++) begin
      antennas  = random_size();
      load_step = 1 + cov_rand(255);
      set_pace(cov_rand(40), 20 + cov_rand(80), cov_rand(2000), cov_rand(300));
      n = 3 + cov_rand(8);
      for (int t = 0; t < n; t++) begin
        add_span(antennas, (cov_rand(6) == 0) ? KindRetry1 : cov_rand(2));
      end
      run_job("mixed");
    end

    $display("checked %0d spans, %0d L^-1 words, %0d retried, %0d failed, %0d bounds",
             spans_checked, words_checked, retried_spans, failed_spans, bounds_checked);
    $display(
        "releases out of order %0d, %0d reads of zeros (%0d words not zero), tightest bound slack %0d",
        reversed_releases, zero_reads, zero_mismatches, worst_bound_slack);
    $display("worst whitening error of the reference %g, of the L^-1 read from the unit %g",
             worst_error, worst_seen_error);
    $display("MEASURE covariance largest L^-1 growth at 30 to 50 dB INR %.1f, least of the chains %.1f, %0d spans saturated",
             worst_inr_growth, least_chain_growth, saturated_spans);
    if (MaxN == 64) begin
      $display(
          "MEASURE covariance N=64 worst last beat to L^-1 ready %0d cycles over %0d spans, limit %0d",
          worst_latency, latency_spans, LatencyLimit);
    end
    if (retried_spans == 0 || failed_spans == 0 || reversed_releases == 0 || bounds_checked == 0 ||
        zero_reads == 0 || saturated_spans == 0 || least_chain_growth == 0.0) begin
      $display(
          "ERROR: retry, failure, saturation, growth, reversed release, remaining count or zero read not exercised");
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
