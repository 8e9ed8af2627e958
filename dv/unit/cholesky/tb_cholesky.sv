// =============================================================================
// tb_cholesky.sv
// Cholesky array unit testbench
// =============================================================================

module tb_cholesky;

  import mtn_pkg::*;

  localparam int Dim = 16;
  localparam int MaxCases = 48;
  localparam int Timeout = 200000;

  // Matrix interval and busy latency at M = 16, in cycles
  localparam int IntervalLimit = 256;
  localparam int LatencyLimit = 500;

  // Double-precision tolerances in units of a_hat
  localparam real BackwardLimit = 1.0 / 1024.0;
  localparam real ForwardLimit = 1.0 / 512.0;

  import "DPI-C" function void chol_seed(input int seed);
  import "DPI-C" function int chol_rand(input int bound);
  import "DPI-C" function void chol_clear_cases();
  import "DPI-C" function int chol_add_random(
    input int  m,
    input int  n,
    input real noise,
    input int  collinear,
    input int  zero_col,
    input int  load_step
  );
  import "DPI-C" function int chol_add_diagonal(
    input int m,
    input int row,
    input int value,
    input int load_step
  );
  import "DPI-C" function int chol_a(
    input int c,
    input int r,
    input int k,
    input int imag
  );
  import "DPI-C" function int chol_l(
    input int c,
    input int r,
    input int k,
    input int imag
  );
  import "DPI-C" function int chol_rinv_mant(
    input int c,
    input int r
  );
  import "DPI-C" function int chol_rinv_exp(
    input int c,
    input int r
  );
  import "DPI-C" function int chol_retries(input int c);
  import "DPI-C" function int chol_failed(input int c);
  import "DPI-C" function real chol_backward(input int c);
  import "DPI-C" function real chol_forward(input int c);

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic      clk = 1'b0;
  logic      rst_n;
  job_ctx_t  job_ctx;
  logic      job_clear;
  logic      a_valid;
  gram_row_t a_row;
  logic      a_ready;
  logic      l_valid;
  chol_row_t l_row;
  logic      l_ready;

  always #1 clk = !clk;

  mtn_cholesky u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .job_ctx_i  (job_ctx),
      .job_clear_i(job_clear),
      .a_valid_i  (a_valid),
      .a_i        (a_row),
      .a_ready_o  (a_ready),
      .l_valid_o  (l_valid),
      .l_o        (l_row),
      .l_ready_i  (l_ready)
  );

  // ===========================================================================
  // Case store
  // ===========================================================================

  int     case_count;
  int     case_m         [MaxCases];
  int     case_kind      [MaxCases];
  int     case_forward   [MaxCases];
  longint last_in_cycle  [MaxCases];
  longint first_out_cycle[MaxCases];

  int     load_step;
  int     ready_percent;
  int     gap_percent;
  int     pace_cycles;
  longint job_start;
  int     retry_beside;
  int     errors;
  int     rows_checked;
  int     cases_done;
  int     retried_cases;
  int     failed_cases;
  real    worst_backward;
  real    worst_forward;
  longint cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  function automatic void add_case(int index, int m, int kind, int forward);
    if (index != case_count) begin
      $fatal(1, "case store full");
    end
    case_m[case_count]       = m;
    case_kind[case_count]    = kind;
    case_forward[case_count] = forward;
    case_count++;
  endfunction

  function automatic void add_random(int m, int n, real noise, int forward);
    add_case(chol_add_random(m, n, noise, 0, -1, load_step), m, 0, forward);
  endfunction

  function automatic void add_diagonal(int m, int row, int value);
    add_case(chol_add_diagonal(m, row, value, load_step), m, 3, 1);
  endfunction

  // ===========================================================================
  // Driver
  // ===========================================================================

  task automatic drive_cases();
    gram_row_t next;
    for (int c = 0; c < case_count; c++) begin
      if (pace_cycles > 0) begin
        a_valid <= 1'b0;
        while (cycle < job_start + longint'(c) * pace_cycles) begin
          @(posedge clk);
        end
      end
      for (int r = 0; r < case_m[c]; r++) begin
        if (chol_rand(100) < gap_percent) begin
          a_valid <= 1'b0;
          do begin
            @(posedge clk);
          end while (chol_rand(
              100
          ) < gap_percent);
        end
        next              = '0;
        next.tag.seq      = SeqWidth'(c);
        next.tag.job_id   = job_ctx.job_id;
        next.tag.exponent = ExponentWidth'(c - 20);
        next.row          = LayerIndexWidth'(r);
        next.last         = (r == case_m[c] - 1);
        for (int k = 0; k < Dim; k++) begin
          // Upper entries carry the conjugate, and the array must ignore them
          if (k <= r) begin
            next.a[k].i = MantWidth'(chol_a(c, r, k, 0));
            next.a[k].q = MantWidth'(chol_a(c, r, k, 1));
            next.g[k].i = MantWidth'(chol_a(c, r, k, 0) ^ 12345);
          end else begin
            next.a[k].i = MantWidth'(chol_a(c, k, r, 0));
            next.a[k].q = MantWidth'(-chol_a(c, k, r, 1));
          end
        end
        a_valid <= 1'b1;
        a_row   <= next;
        do begin
          @(posedge clk);
        end while (!a_ready);
        if (r == case_m[c] - 1) begin
          last_in_cycle[c] = cycle;
        end
      end
    end
    a_valid <= 1'b0;
  endtask

  // ===========================================================================
  // Monitor and checker
  // ===========================================================================

  int out_case;
  int out_row;

  task automatic check_row();
    int c;
    int r;
    c = out_case;
    r = out_row;
    if (int'(l_row.tag.seq) != c || int'(l_row.row) != r || l_row.last != (r == case_m[c] - 1)) begin
      $display("ERROR: case %0d row %0d: got seq %0d row %0d last %0b", c, r, l_row.tag.seq,
               l_row.row, l_row.last);
      errors++;
    end
    if (l_row.tag.exponent != ExponentWidth'(c - 20) || l_row.tag.job_id != job_ctx.job_id) begin
      $display("ERROR: case %0d row %0d: tag not carried", c, r);
      errors++;
    end
    if (int'(l_row.flags.retries) != chol_retries(
            c
        ) || int'(l_row.flags.failed) != chol_failed(
            c
        ) || l_row.flags.mode != INV_CHOLESKY || l_row.flags.divergent ||
            l_row.flags.fallback) begin
      $display("ERROR: case %0d row %0d: flags retries %0d failed %0b, expected %0d %0d", c, r,
               l_row.flags.retries, l_row.flags.failed, chol_retries(c), chol_failed(c));
      errors++;
    end
    if (int'(l_row.rinv_mant) != chol_rinv_mant(
            c, r
        ) || int'(l_row.rinv_exp) != chol_rinv_exp(
            c, r
        )) begin
      $display("ERROR: case %0d row %0d: rinv %0d 2^%0d, expected %0d 2^%0d", c, r,
               int'(l_row.rinv_mant), int'(l_row.rinv_exp), chol_rinv_mant(c, r), chol_rinv_exp(
               c, r));
      errors++;
    end
    for (int k = 0; k < Dim; k++) begin
      int want_re;
      int want_im;
      want_re = (k <= r) ? chol_l(c, r, k, 0) : 0;
      want_im = (k <= r) ? chol_l(c, r, k, 1) : 0;
      if (int'(l_row.l[k].i) != want_re || int'(l_row.l[k].q) != want_im) begin
        $display("ERROR: case %0d row %0d col %0d: l (%0d, %0d), expected (%0d, %0d)", c, r, k,
                 int'(l_row.l[k].i), int'(l_row.l[k].q), want_re, want_im);
        errors++;
      end
    end
    rows_checked++;
  endtask

  task automatic check_case(int c);
    real backward;
    real forward;
    if (chol_retries(c) != 0) begin
      retried_cases++;
    end
    if (case_kind[c] == 1 && chol_retries(c) == 0) begin
      $display("ERROR: case %0d: collinear users did not retry", c);
      errors++;
    end
    if (chol_failed(c) != 0) begin
      failed_cases++;
      return;
    end
    backward = chol_backward(c);
    if (backward > worst_backward) begin
      worst_backward = backward;
    end
    if (backward > BackwardLimit) begin
      $display("ERROR: case %0d kind %0d M %0d: backward error %g", c, case_kind[c], case_m[c],
               backward);
      errors++;
    end
    if (case_forward[c] != 0) begin
      forward = chol_forward(c);
      if (forward > worst_forward) begin
        worst_forward = forward;
      end
      if (forward > ForwardLimit) begin
        $display("ERROR: case %0d kind %0d M %0d: forward error %g", c, case_kind[c], case_m[c],
                 forward);
        errors++;
      end
    end
  endtask

  task automatic collect_cases();
    out_case = 0;
    out_row  = 0;
    while (out_case < case_count) begin
      l_ready <= (chol_rand(100) < ready_percent);
      @(posedge clk);
      if (l_valid && out_row == 0 && first_out_cycle[out_case] < 0) begin
        first_out_cycle[out_case] = cycle;
      end
      if (l_valid && l_ready) begin
        check_row();
        if (out_row == case_m[out_case] - 1) begin
          check_case(out_case);
          out_case++;
          out_row = 0;
          cases_done++;
        end else begin
          out_row++;
        end
      end
    end
    l_ready <= 1'b0;
  endtask

  // A column written in one context while the other retries
  always @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      if (u_dut.attempt_q[c] != '0 && u_dut.working[c] && u_dut.writing[1-c]) begin
        retry_beside <= retry_beside + 1;
      end
    end
  end

  // Interval from the third matrix on, so the empty start is not counted
  task automatic check_timing(string name);
    longint worst;
    longint interval;
    worst = 0;
    for (int c = 0; c < case_count; c++) begin
      if (first_out_cycle[c] - last_in_cycle[c] > worst) begin
        worst = first_out_cycle[c] - last_in_cycle[c];
      end
    end
    interval = (first_out_cycle[case_count-1] - first_out_cycle[2]) / (case_count - 3);
    $display("%s M=16: interval %0d cycles, worst last input row to first output row %0d cycles",
             name, interval, worst);
    if (interval > IntervalLimit) begin
      $display("ERROR: %s: interval %0d above %0d", name, interval, IntervalLimit);
      errors++;
    end
    if (worst > LatencyLimit) begin
      $display("ERROR: %s: latency %0d above %0d", name, worst, LatencyLimit);
      errors++;
    end
  endtask

  // ===========================================================================
  // Jobs
  // ===========================================================================

  task automatic run_job(string name, bit timed = 1'b0);
    longint start;
    for (int c = 0; c < case_count; c++) begin
      first_out_cycle[c] = -1;
    end
    job_ctx.tmpl.load_step = 16'(load_step);
    job_ctx.job_id         = job_ctx.job_id + 8'd1;
    start                  = cycle;
    job_start              = cycle;
    fork
      drive_cases();
      collect_cases();
      begin
        while (out_case < case_count && cycle - start < Timeout) begin
          @(posedge clk);
        end
        if (out_case < case_count) begin
          $display("ERROR: job %s: timed out with %0d of %0d cases", name, out_case, case_count);
          errors++;
          $fatal(1, "timeout");
        end
      end
    join
    $display("job %-12s cases %2d load_step %0d done in %0d cycles", name, case_count, load_step,
             cycle - start);
    if (timed) begin
      check_timing(name);
    end
    @(posedge clk);
    job_clear <= 1'b1;
    @(posedge clk);
    job_clear <= 1'b0;
    @(posedge clk);
    case_count = 0;
    chol_clear_cases();
  endtask

  // Clears the array with rows queued, a matrix in work and results held
  task automatic abort_job(string name, int hold_cycles);
    job_ctx.tmpl.load_step = 16'(load_step);
    job_ctx.job_id         = job_ctx.job_id + 8'd1;
    l_ready <= 1'b0;
    fork
      drive_cases();
    join_none
    repeat (hold_cycles) @(posedge clk);
    disable fork;
    a_valid   <= 1'b0;
    job_clear <= 1'b1;
    @(posedge clk);
    job_clear <= 1'b0;
    @(posedge clk);
    if (l_valid || !a_ready) begin
      $display("ERROR: job %s: state left after the clear", name);
      errors++;
    end
    $display("job %-12s cases %2d cleared after %0d cycles", name, case_count, hold_cycles);
    case_count = 0;
    chol_clear_cases();
  endtask

  initial begin
    int seed;
    int m;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    chol_seed(seed);
    chol_clear_cases();
    errors         = 0;
    pace_cycles    = 0;
    retry_beside   = 0;
    rows_checked   = 0;
    cases_done     = 0;
    retried_cases  = 0;
    failed_cases   = 0;
    worst_backward = 0.0;
    worst_forward  = 0.0;
    case_count     = 0;
    cycle          = 0;
    job_ctx        = '0;
    job_clear      = 1'b0;
    a_valid        = 1'b0;
    a_row          = '0;
    l_ready        = 1'b0;
    rst_n          = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Latency of one 16 x 16 matrix with an idle array and no back-pressure
    load_step     = 1;
    ready_percent = 100;
    gap_percent   = 0;
    add_random(16, 64, 0.01, 1);
    run_job("latency");
    $display("latency M=16: last input row to first output row %0d cycles",
             first_out_cycle[0] - last_in_cycle[0]);

    // Back-to-back matrices keep both contexts busy
    for (int t = 0; t < 12; t++) begin
      add_random(16, 64, 0.01, 1);
    end
    run_job("stream", 1'b1);

    // One matrix every IntervalLimit cycles must not queue up
    pace_cycles = IntervalLimit;
    for (int t = 0; t < 12; t++) begin
      add_random(16, 16 + chol_rand(49), 0.01, 1);
    end
    run_job("paced", 1'b1);
    pace_cycles = 0;

    // A retry in one context while the other factorizes
    load_step = 16;
    retry_beside = 0;
    for (int t = 0; t < 8; t++) begin
      if (t % 3 == 1) begin
        add_case(chol_add_random(16, 64, 1.0e-6, 1, -1, load_step), 16, 1, 0);
      end else begin
        add_random(16, 64, 0.01, 1);
      end
    end
    run_job("retry-beside");
    $display("retry-beside: %0d columns written beside a retry", retry_beside);
    if (retry_beside == 0) begin
      $display("ERROR: no column finished beside a retry");
      errors++;
    end
    load_step   = 1;

    // Clears in the middle of input, factorization and output
    gap_percent = 0;
    for (int hold = 0; hold < 3; hold++) begin
      add_random(16, 32, 0.01, 1);
      add_random(12, 32, 0.01, 1);
      add_random(16, 32, 0.01, 1);
      abort_job("abort", (hold == 0) ? 20 : ((hold == 1) ? 300 : 1200));
      add_random(5 + hold, 64, 0.01, 1);
      add_random(3, 64, 0.01, 1);
      run_job("after-abort");
    end

    // Well-conditioned matrices at every M, back-pressure on both sides
    load_step     = 1;
    ready_percent = 60;
    gap_percent   = 30;
    for (m = 1; m <= Dim; m++) begin
      add_random(m, 64, 0.01, 1);
      add_random(m, 2 * m + chol_rand(64 - 2 * m + 1), 0.05, 1);
    end
    run_job("random");

    // Ill-conditioned, up to the square i.i.d. channel
    load_step     = 1;
    ready_percent = 40;
    gap_percent   = 10;
    for (int t = 0; t < 8; t++) begin
      add_random(16, 16, 0.0, 0);
      add_random(8 + chol_rand(9), 16, 0.001, 0);
    end
    for (m = 1; m <= Dim; m++) begin
      add_random(m, m, 0.0, 0);
    end
    run_job("illcond");

    // Collinear users with almost no noise must retry
    load_step     = 16;
    ready_percent = 80;
    gap_percent   = 0;
    for (int t = 0; t < 4; t++) begin
      m = 2 + chol_rand(15);
      add_case(chol_add_random(m, 64, 1.0e-6, 1, -1, load_step), m, 1, 0);
    end
    run_job("collinear");

    // All-zero channel column with loading, then without loading (fails)
    for (int step = 0; step < 2; step++) begin
      load_step     = (step == 0) ? 16 : 0;
      ready_percent = 70;
      gap_percent   = 20;
      for (int t = 0; t < 4; t++) begin
        m = 2 + chol_rand(15);
        add_case(chol_add_random(m, 64, 0.0, 0, chol_rand(m), load_step), m, 2, 1);
      end
      run_job(step == 0 ? "zerocol" : "zerocol-fail");
    end

    // Pivots at the underflow limit (16 in mantissa units) and one step above it
    load_step     = 0;
    ready_percent = 50;
    gap_percent   = 50;
    add_diagonal(2, 1, 16);
    add_diagonal(4, 3, 17);
    add_diagonal(16, 7, 16);
    add_diagonal(16, 0, 65537);
    run_job("limit");
    load_step = 1;
    add_diagonal(3, 2, 0);
    add_diagonal(16, 15, 0);
    add_diagonal(16, 5, 16);
    add_diagonal(16, 9, 15);
    run_job("limit-load");

    $display("checked %0d cases, %0d rows, %0d retried, %0d failed", cases_done, rows_checked,
             retried_cases, failed_cases);
    $display("worst backward error %g, worst forward error %g", worst_backward, worst_forward);
    if (retried_cases == 0 || failed_cases == 0) begin
      $display("ERROR: retry or failure path not exercised");
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
