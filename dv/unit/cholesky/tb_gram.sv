// =============================================================================
// tb_gram.sv
// Gram array and H buffer unit testbench
// =============================================================================

module tb_gram
  import mtn_pkg::*;
#(
    parameter int MaxM = MaxLayers
);

  localparam int Dim = 16;
  localparam int MaxGroups = 64;
  localparam int Timeout = 100000;

  // Last H beat to the first row on a_o, idle array, N = 64 and M = MaxM
  localparam int DrainLatencyLimit = 22;

  // Mantissa error against Es G + N0 I in double, in output LSBs
  localparam real ErrorLimit = 1.0;

  import "DPI-C" function void gram_seed(input int seed);
  import "DPI-C" function int gram_rand(input int bound);
  import "DPI-C" function void gram_clear();
  import "DPI-C" function int gram_add_group(
    input int n,
    input int m,
    input int es,
    input int noise,
    input int kind
  );
  import "DPI-C" function int gram_h(
    input int g,
    input int row,
    input int layer,
    input int imag
  );
  import "DPI-C" function int gram_a(
    input int g,
    input int row,
    input int col,
    input int imag
  );
  import "DPI-C" function int gram_g(
    input int g,
    input int row,
    input int col,
    input int imag
  );
  import "DPI-C" function int gram_a_exponent(input int g);
  import "DPI-C" function int gram_g_exponent(input int g);
  import "DPI-C" function real gram_a_error(input int g);

  // ===========================================================================
  // Devices under test
  // ===========================================================================

  logic                              clk = 1'b0;
  logic                              rst_n;
  job_ctx_t                          job_ctx;
  logic                              job_clear;
  logic                              est_valid;
  est_beat_t                         est;
  logic                              est_ready;
  logic                              hbuf_write_en;
  logic      [       HSlotWidth-1:0] hbuf_write_slot;
  logic      [AntennaIndexWidth-1:0] hbuf_write_row;
  beat16_t                           hbuf_write_data;
  logic                              hbuf_read_en;
  logic      [       HSlotWidth-1:0] hbuf_read_slot;
  logic      [AntennaIndexWidth-1:0] hbuf_read_row;
  beat16_t                           hbuf_read_data;
  logic                              a_valid;
  gram_row_t                         a_row;
  logic                              a_ready;
  logic                              g_valid;
  gram_row_t                         g_row;
  logic                              g_ready;

  always #1 clk = !clk;

  mtn_gram #(
      .MaxM(MaxM)
  ) u_gram (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .job_ctx_i        (job_ctx),
      .job_clear_i      (job_clear),
      .est_valid_i      (est_valid),
      .est_i            (est),
      .est_ready_o      (est_ready),
      .hbuf_write_en_o  (hbuf_write_en),
      .hbuf_write_slot_o(hbuf_write_slot),
      .hbuf_write_row_o (hbuf_write_row),
      .hbuf_write_data_o(hbuf_write_data),
      .a_valid_o        (a_valid),
      .a_o              (a_row),
      .a_ready_i        (a_ready),
      .g_valid_o        (g_valid),
      .g_o              (g_row),
      .g_ready_i        (g_ready)
  );

  mtn_hbuf u_hbuf (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .write_en_i  (hbuf_write_en),
      .write_slot_i(hbuf_write_slot),
      .write_row_i (hbuf_write_row),
      .write_data_i(hbuf_write_data),
      .read_en_i   (hbuf_read_en),
      .read_slot_i (hbuf_read_slot),
      .read_row_i  (hbuf_read_row),
      .read_data_o (hbuf_read_data)
  );

  // ===========================================================================
  // Job state
  // ===========================================================================

  int     group_count;
  int     antennas;
  int     layers;
  int     ready_percent;
  int     gap_percent;
  int     errors;
  int     rows_checked;
  int     writes_checked;
  int     reads_checked;
  int     out_a;
  int     out_g;
  real    worst_error;
  longint cycle;
  longint last_beat_cycle[MaxGroups];
  longint first_a_cycle  [MaxGroups];
  longint last_a_cycle   [MaxGroups];

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Layer counts of the jobs, cut to the array's own size
  function automatic int clamp_layers(int m);
    return (m < MaxM) ? m : MaxM;
  endfunction

  function automatic cplx16_t sample (int g, int row, int layer);
    cplx16_t value;
    value.i = SampleWidth'(gram_h(g, row, layer, 0));
    value.q = SampleWidth'(gram_h(g, row, layer, 1));
    return value;
  endfunction

  // ===========================================================================
  // Estimate driver
  // ===========================================================================

  task automatic drive_groups();
    est_beat_t next;
    for (int g = 0; g < group_count; g++) begin
      for (int n = 0; n < antennas; n++) begin
        if (gram_rand(100) < gap_percent) begin
          est_valid <= 1'b0;
          do begin
            @(posedge clk);
          end while (gram_rand(
              100
          ) < gap_percent);
        end
        next.seq  = SeqWidth'(g);
        next.row  = AntennaIndexWidth'(n);
        next.last = (n == antennas - 1);
        next.irc  = '0;
        for (int l = 0; l < Dim; l++) begin
          next.data[l] = sample (g, n, l);
        end
        est_valid <= 1'b1;
        est       <= next;
        do begin
          @(posedge clk);
        end while (!est_ready);
        if (n == antennas - 1) begin
          last_beat_cycle[g] = cycle;
        end
      end
    end
    est_valid <= 1'b0;
  endtask

  // ===========================================================================
  // H buffer write check and read back
  // ===========================================================================

  int write_group;
  int write_row;

  always @(posedge clk) begin
    if (rst_n && hbuf_write_en) begin
      if (int'(hbuf_write_slot) != write_group % HSlots || int'(hbuf_write_row) != write_row) begin
        $display("ERROR: H write of group %0d row %0d went to slot %0d row %0d", write_group,
                 write_row, hbuf_write_slot, hbuf_write_row);
        errors++;
      end
      for (int l = 0; l < Dim; l++) begin
        if (hbuf_write_data[l] != sample (write_group, write_row, l)) begin
          $display("ERROR: H write of group %0d row %0d layer %0d data", write_group, write_row, l);
          errors++;
        end
      end
      writes_checked++;
      if (write_row == antennas - 1) begin
        write_row = 0;
        write_group++;
      end else begin
        write_row++;
      end
    end
  end

  // Reads back the newest complete slot rows, one cycle of latency
  task automatic read_back(int first_group);
    for (int g = first_group; g < group_count && g < first_group + HSlots; g++) begin
      for (int n = 0; n < antennas; n++) begin
        hbuf_read_en   <= 1'b1;
        hbuf_read_slot <= HSlotWidth'(g % HSlots);
        hbuf_read_row  <= AntennaIndexWidth'(n);
        @(posedge clk);
        hbuf_read_en <= 1'b0;
        @(posedge clk);
        for (int l = 0; l < Dim; l++) begin
          if (hbuf_read_data[l] != sample (g, n, l)) begin
            $display("ERROR: H read of group %0d row %0d layer %0d", g, n, l);
            errors++;
          end
        end
        reads_checked++;
      end
    end
  endtask

  // ===========================================================================
  // Output checks
  // ===========================================================================

  task automatic check_row(string port, int g, int r, gram_row_t row);
    if (int'(row.tag.seq) != g || int'(row.row) != r || row.last != (r == layers - 1)) begin
      $display("ERROR: %s group %0d row %0d: got seq %0d row %0d last %0b", port, g, r,
               row.tag.seq, row.row, row.last);
      errors++;
    end
    if (row.tag.job_id != job_ctx.job_id || row.tag.last_group != (g == group_count - 1)) begin
      $display("ERROR: %s group %0d row %0d: tag job or last group", port, g, r);
      errors++;
    end
    if (int'(row.tag.exponent) != gram_a_exponent(
            g
        ) || int'(row.g_exponent) != gram_g_exponent(
            g
        )) begin
      $display("ERROR: %s group %0d: exponents %0d %0d, expected %0d %0d", port, g,
               row.tag.exponent, row.g_exponent, gram_a_exponent(g), gram_g_exponent(g));
      errors++;
    end
    for (int c = 0; c < Dim; c++) begin
      if (int'(row.a[c].i) != gram_a(
              g, r, c, 0
          ) || int'(row.a[c].q) != gram_a(
              g, r, c, 1
          ) || int'(row.g[c].i) != gram_g(
              g, r, c, 0
          ) || int'(row.g[c].q) != gram_g(
              g, r, c, 1
          )) begin
        $display(
            "ERROR: %s group %0d row %0d col %0d: a (%0d, %0d) g (%0d, %0d), expected a (%0d, %0d) g (%0d, %0d)",
            port, g, r, c, int'(row.a[c].i), int'(row.a[c].q), int'(row.g[c].i), int'(row.g[c].q),
            gram_a(g, r, c, 0), gram_a(g, r, c, 1), gram_g(g, r, c, 0), gram_g(g, r, c, 1));
        errors++;
      end
    end
    rows_checked++;
  endtask

  task automatic collect_rows();
    int row_a;
    int row_g;
    out_a = 0;
    out_g = 0;
    row_a = 0;
    row_g = 0;
    while (out_a < group_count || out_g < group_count) begin
      a_ready <= (gram_rand(100) < ready_percent);
      g_ready <= (gram_rand(100) < ready_percent / 2 + 10) || (ready_percent == 100);
      @(posedge clk);
      if (a_valid && row_a == 0 && out_a < group_count && first_a_cycle[out_a] < 0) begin
        first_a_cycle[out_a] = cycle;
      end
      if (a_valid && a_ready) begin
        check_row("a", out_a, row_a, a_row);
        if (row_a == layers - 1) begin
          last_a_cycle[out_a] = cycle;
          if (gram_a_error(out_a) > worst_error) begin
            worst_error = gram_a_error(out_a);
          end
          row_a = 0;
          out_a++;
        end else begin
          row_a++;
        end
      end
      if (g_valid && g_ready) begin
        check_row("g", out_g, row_g, g_row);
        if (row_g == layers - 1) begin
          row_g = 0;
          out_g++;
        end else begin
          row_g++;
        end
      end
    end
    a_ready <= 1'b0;
    g_ready <= 1'b0;
  endtask

  // ===========================================================================
  // Jobs
  // ===========================================================================

  task automatic setup_job(int n, int m, int es, int noise, int groups, int kind);
    gram_clear();
    antennas    = n;
    layers      = m;
    group_count = groups;
    write_group = 0;
    write_row   = 0;
    for (int g = 0; g < groups; g++) begin
      void'(gram_add_group(n, m, es, noise, (kind < 0) ? gram_rand(4) : kind));
      first_a_cycle[g] = -1;
    end
    job_ctx.job_id        = job_ctx.job_id + 8'd3;
    job_ctx.antenna_count = (AntennaIndexWidth + 1)'(n);
    job_ctx.group_count   = SeqWidth'(groups);
    job_ctx.tmpl.layers   = LayerCountWidth'(m);
    job_ctx.tmpl.es       = 16'(es);
    job_ctx.tmpl.noise    = 32'(noise);
  endtask

  // Clears the array with beats in flight and rows held on both ports
  task automatic abort_job(string name, int n, int m, int groups, int hold_cycles);
    setup_job(n, m, 32768, 100, groups, 0);
    a_ready <= 1'b0;
    g_ready <= 1'b0;
    fork
      drive_groups();
    join_none
    repeat (hold_cycles) @(posedge clk);
    disable fork;
    est_valid <= 1'b0;
    job_clear <= 1'b1;
    @(posedge clk);
    job_clear <= 1'b0;
    @(posedge clk);
    if (a_valid || g_valid || !est_ready || hbuf_write_en) begin
      $display("ERROR: job %s: state left after the clear", name);
      errors++;
    end
    $display("job %-10s N %2d M %2d groups %2d cleared after %0d cycles", name, n, m, groups,
             hold_cycles);
  endtask

  task automatic run_job(string name, int n, int m, int es, int noise, int groups, int kind);
    longint start;
    setup_job(n, m, es, noise, groups, kind);
    start = cycle;
    fork
      drive_groups();
      collect_rows();
      begin
        while ((out_a < group_count || out_g < group_count) && cycle - start < Timeout) begin
          @(posedge clk);
        end
        if (out_a < group_count || out_g < group_count) begin
          $fatal(1, "job %s: timed out with %0d and %0d of %0d groups", name, out_a, out_g,
                 group_count);
        end
      end
    join
    read_back((groups > HSlots) ? groups - HSlots : 0);
    if (write_group != groups) begin
      $display("ERROR: job %s: %0d groups written to the H buffer", name, write_group);
      errors++;
    end
    $display("job %-10s N %2d M %2d es %5d noise %8d groups %2d done in %0d cycles", name, n, m,
             es, noise, groups, cycle - start);
    @(posedge clk);
    job_clear <= 1'b1;
    @(posedge clk);
    job_clear <= 1'b0;
    @(posedge clk);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    gram_seed(seed);
    $display("parameter MaxM=%0d", MaxM);
    errors         = 0;
    rows_checked   = 0;
    writes_checked = 0;
    reads_checked  = 0;
    worst_error    = 0.0;
    cycle          = 0;
    job_ctx        = '0;
    job_clear      = 1'b0;
    est_valid      = 1'b0;
    est            = '0;
    a_ready        = 1'b0;
    g_ready        = 1'b0;
    hbuf_read_en   = 1'b0;
    hbuf_read_slot = '0;
    hbuf_read_row  = '0;
    rst_n          = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Latency with an idle array and no back-pressure
    ready_percent = 100;
    gap_percent   = 0;
    run_job("latency", 64, MaxM, 32768, 1000, 1, 0);
    $display("latency N=64 M=%0d: last H beat to first a row %0d cycles, %0d rows in %0d cycles",
             MaxM, first_a_cycle[0] - last_beat_cycle[0], layers,
             last_a_cycle[0] - first_a_cycle[0] + 1);
    if (first_a_cycle[0] - last_beat_cycle[0] > DrainLatencyLimit) begin
      $display("ERROR: drain latency %0d above %0d", first_a_cycle[0] - last_beat_cycle[0],
               DrainLatencyLimit);
      errors++;
    end
    if (last_a_cycle[0] - first_a_cycle[0] + 1 != layers) begin
      $display("ERROR: %0d rows took %0d cycles on a_o without back-pressure", layers,
               last_a_cycle[0] - first_a_cycle[0] + 1);
      errors++;
    end

    // Every antenna count, random M, back-pressure on both ports
    ready_percent = 70;
    gap_percent   = 20;
    run_job("n16", 16, 1 + gram_rand(MaxM), 16384 + gram_rand(16384), gram_rand(1 << 20), 8, 0);
    run_job("n32", 32, 1 + gram_rand(MaxM), 32768, gram_rand(1 << 12), 8, 1);
    run_job("n64", 64, 1 + gram_rand(MaxM), 1 + gram_rand(65535), gram_rand(1 << 24), 8, -1);

    // Back-to-back groups of 16 beats with slow consumers
    ready_percent = 30;
    gap_percent   = 0;
    run_job("burst", 16, MaxM, 65535, 0, 14, -1);

    // Clears in the middle of a group, of the drain and with rows held
    ready_percent = 80;
    gap_percent   = 10;
    abort_job("abort", 64, MaxM, 4, 30);
    run_job("after", 32, clamp_layers(7), 30000, 99, 3, 0);
    abort_job("abort", 16, clamp_layers(9), 6, 70);
    run_job("after", 64, MaxM, 30000, 99, 2, -1);
    abort_job("abort", 32, MaxM, 3, 400);
    run_job("after", 16, 2, 30000, 99, 7, -1);

    // Zero groups, no noise and no Es
    ready_percent = 90;
    gap_percent   = 10;
    run_job("zero", 32, 4, 32768, 0, 3, 2);
    run_job("noise", 16, 3, 0, 5000, 3, 0);
    run_job("m1", 64, 1, 40000, 7, 4, -1);

    $display("checked %0d rows, %0d H writes, %0d H reads, worst a error %0.3f LSB", rows_checked,
             writes_checked, reads_checked, worst_error);
    if (worst_error > ErrorLimit) begin
      $display("ERROR: mantissa error %0.3f LSB above %0.1f", worst_error, ErrorLimit);
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
