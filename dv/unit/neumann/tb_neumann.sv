// =============================================================================
// tb_neumann.sv
// Conditioning monitor and Neumann unit testbench
// =============================================================================

module tb_neumann
  import mtn_pkg::*;
#(
    parameter int MaxM = MaxLayers
);

  localparam int Dim = 16;
  localparam int MaxCases = 64;
  localparam int Timeout = 400000;

  // First A row at the monitor to last inverse row, N = 64, M = MaxM, k = 2
  localparam int LatencyLimit = 70;
  localparam int IntervalLimit = 256;
  localparam int FirstPassRows = (MaxM < 8) ? MaxM : 8;

  // Double-precision limits for groups that are not divergent
  localparam real YLimit = 1.0 / 256.0;
  localparam real KLimit = 1.0 / 256.0;
  localparam real NoiseLimit = 1.0 / 256.0;

  import "DPI-C" function void nm_seed(input int seed);
  import "DPI-C" function int nm_rand(input int bound);
  import "DPI-C" function void nm_clear_cases();
  import "DPI-C" function void nm_set_irc(
    input int on,
    input int noise_w
  );
  import "DPI-C" function int nm_irc(input int c);
  import "DPI-C" function int nm_noise_mant(
    input int c,
    input int r
  );
  import "DPI-C" function int nm_noise_exp(
    input int c,
    input int r
  );
  import "DPI-C" function real nm_noise_error(input int c);
  import "DPI-C" function void nm_set_job(
    input int mode,
    input int terms,
    input int fallback,
    input int tau,
    input int level,
    input int es,
    input int noise,
    input int antenna_code
  );
  import "DPI-C" function int nm_bound_ok(input int m);
  import "DPI-C" function int nm_add_random(
    input int n,
    input int m,
    input int kind,
    input int arg
  );
  import "DPI-C" function int nm_a(
    input int c,
    input int r,
    input int k,
    input int imag
  );
  import "DPI-C" function int nm_g(
    input int c,
    input int r,
    input int k,
    input int imag
  );
  import "DPI-C" function int nm_ea(input int c);
  import "DPI-C" function int nm_eg(input int c);
  import "DPI-C" function int nm_phi(input int c);
  import "DPI-C" function int nm_divergent(input int c);
  import "DPI-C" function int nm_fallback(input int c);
  import "DPI-C" function int nm_route_neumann(input int c);
  import "DPI-C" function int nm_terms(input int c);
  import "DPI-C" function int nm_failed(input int c);
  import "DPI-C" function int nm_erased(input int c);
  import "DPI-C" function int nm_y(
    input int c,
    input int r,
    input int k,
    input int imag
  );
  import "DPI-C" function int nm_k(
    input int c,
    input int r,
    input int k,
    input int imag
  );
  import "DPI-C" function int nm_w_exp(
    input int c,
    input int r
  );
  import "DPI-C" function int nm_shift(
    input int c,
    input int r
  );
  import "DPI-C" function real nm_phi_double(input int c);
  import "DPI-C" function real nm_y_error(input int c);
  import "DPI-C" function real nm_k_error(input int c);

  // ===========================================================================
  // Devices under test
  // ===========================================================================

  logic         clk = 1'b0;
  logic         rst_n;
  job_ctx_t     job_ctx;
  logic         job_clear;
  logic         a_valid;
  gram_row_t    a_row;
  logic         a_ready;
  logic         g_valid;
  gram_row_t    g_row;
  logic         g_ready;
  logic         chol_valid;
  gram_row_t    chol_row;
  logic         chol_ready;
  logic         former_valid;
  gram_row_t    former_row;
  logic         former_ready;
  logic         neu_a_valid;
  gram_row_t    neu_a;
  logic         neu_a_ready;
  logic         neu_g_valid;
  gram_row_t    neu_g;
  logic         neu_g_ready;
  logic         check_valid;
  group_check_t check;
  logic         check_ready;
  logic         inv_valid;
  inv_row_t     inv_row;
  logic         inv_ready;

  always #1 clk = !clk;

  mtn_monitor u_monitor (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .job_ctx_i        (job_ctx),
      .job_clear_i      (job_clear),
      .a_valid_i        (a_valid),
      .a_i              (a_row),
      .a_ready_o        (a_ready),
      .g_valid_i        (g_valid),
      .g_i              (g_row),
      .g_ready_o        (g_ready),
      .chol_valid_o     (chol_valid),
      .chol_o           (chol_row),
      .chol_ready_i     (chol_ready),
      .neu_a_valid_o    (neu_a_valid),
      .neu_a_o          (neu_a),
      .neu_a_ready_i    (neu_a_ready),
      .neu_g_valid_o    (neu_g_valid),
      .neu_g_o          (neu_g),
      .neu_g_ready_i    (neu_g_ready),
      .neu_check_valid_o(check_valid),
      .neu_check_o      (check),
      .neu_check_ready_i(check_ready),
      .former_g_valid_o (former_valid),
      .former_g_o       (former_row),
      .former_g_ready_i (former_ready)
  );

  mtn_neumann #(
      .MaxM(MaxM)
  ) u_neumann (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .job_ctx_i    (job_ctx),
      .job_clear_i  (job_clear),
      .a_valid_i    (neu_a_valid),
      .a_i          (neu_a),
      .a_ready_o    (neu_a_ready),
      .g_valid_i    (neu_g_valid),
      .g_i          (neu_g),
      .g_ready_o    (neu_g_ready),
      .check_valid_i(check_valid),
      .check_i      (check),
      .check_ready_o(check_ready),
      .inv_valid_o  (inv_valid),
      .inv_o        (inv_row),
      .inv_ready_i  (inv_ready)
  );

  // ===========================================================================
  // Case store and job settings
  // ===========================================================================

  int     case_count;
  int     case_m;
  int     case_n;
  longint first_in_cycle    [MaxCases];
  longint last_in_cycle     [MaxCases];
  longint last_out_cycle    [MaxCases];
  longint head_out_cycle    [MaxCases];
  longint row_in_cycle      [MaxCases] [Dim];
  longint worst_neumann_row;
  longint worst_chol_last;

  int     mode;
  int     terms;
  int     fallback;
  int     tau;
  int     level;
  int     es;
  int     noise;
  int     ready_percent;
  int     gap_percent;
  int     pace_cycles;
  longint job_start;
  int     errors;
  int     rows_checked;
  int     noise_rows;
  int     groups_neumann;
  int     groups_cholesky;
  int     groups_failed;
  int     groups_erased       [1:3] [1:2];
  int     groups_fallback;
  int     groups_divergent;
  int     groups_calm;
  int     auto_neumann;
  int     auto_cholesky;
  int     auto_above_level;
  int     groups_one_tiny;
  int     groups_all_tiny;
  int     groups_leak;
  real    worst_y;
  real    worst_noise;
  real    worst_k;
  real    worst_phi;
  longint cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  function automatic int antenna_code(int n);
    return (n == 16) ? 0 : ((n == 32) ? 1 : 2);
  endfunction

  // Layer counts of the sequences, cut to the unit's own size
  function automatic int clamp_layers(int m);
    return (m < MaxM) ? m : MaxM;
  endfunction

  task automatic set_job(int n, int m);
    case_n                       = n;
    case_m                       = m;
    job_ctx.tmpl.antennas        = antennas_e'(antenna_code(n));
    job_ctx.tmpl.layers          = LayerCountWidth'(m);
    job_ctx.tmpl.inverse_mode    = inverse_mode_e'(mode);
    job_ctx.tmpl.neumann_terms   = 2'(terms);
    job_ctx.tmpl.fallback_enable = (fallback != 0);
    job_ctx.tmpl.neumann_tau     = 16'(tau);
    job_ctx.tmpl.neumann_level   = 16'(level);
    job_ctx.tmpl.es              = 16'(es);
    job_ctx.tmpl.noise           = 32'(noise);
    job_ctx.job_id               = job_ctx.job_id + 8'd1;
    nm_set_job(mode, terms, fallback, tau, level, es, noise, antenna_code(n));
  endtask

  function automatic void add_case(int kind, int arg);
    int index;
    index = nm_add_random(case_n, case_m, kind, arg);
    if (index != case_count) begin
      $fatal(1, "case store full");
    end
    case_count++;
  endfunction

  // ===========================================================================
  // Drivers, A and G rows as the Gram array sends them
  // ===========================================================================

  function automatic gram_row_t make_row(int c, int r);
    gram_row_t row;
    row                = '0;
    row.tag.seq        = SeqWidth'(c);
    row.tag.last_group = (c == case_count - 1);
    row.tag.job_id     = job_ctx.job_id;
    row.tag.exponent   = ExponentWidth'(nm_ea(c));
    row.tag.irc.irc    = (nm_irc(c) != 0);
    row.g_exponent     = ExponentWidth'(nm_eg(c));
    row.row            = LayerIndexWidth'(r);
    row.last           = (r == case_m - 1);
    for (int k = 0; k < Dim; k++) begin
      row.a[k].i = MantWidth'(nm_a(c, r, k, 0));
      row.a[k].q = MantWidth'(nm_a(c, r, k, 1));
      row.g[k].i = MantWidth'(nm_g(c, r, k, 0));
      row.g[k].q = MantWidth'(nm_g(c, r, k, 1));
    end
    return row;
  endfunction

  task automatic drive_a();
    for (int c = 0; c < case_count; c++) begin
      if (pace_cycles > 0) begin
        a_valid <= 1'b0;
        while (cycle < job_start + longint'(c) * pace_cycles) begin
          @(posedge clk);
        end
      end
      for (int r = 0; r < case_m; r++) begin
        if (nm_rand(100) < gap_percent) begin
          a_valid <= 1'b0;
          do begin
            @(posedge clk);
          end while (nm_rand(
              100
          ) < gap_percent);
        end
        a_valid <= 1'b1;
        a_row   <= make_row(c, r);
        do begin
          @(posedge clk);
        end while (!a_ready);
        row_in_cycle[c][r] = cycle;
        if (r == 0) begin
          first_in_cycle[c] = cycle;
        end
        if (r == case_m - 1) begin
          last_in_cycle[c] = cycle;
        end
      end
    end
    a_valid <= 1'b0;
  endtask

  task automatic drive_g();
    for (int c = 0; c < case_count; c++) begin
      for (int r = 0; r < case_m; r++) begin
        while (pace_cycles > 0 && cycle < job_start + longint'(c) * pace_cycles) begin
          g_valid <= 1'b0;
          @(posedge clk);
        end
        if (nm_rand(100) < gap_percent) begin
          g_valid <= 1'b0;
          do begin
            @(posedge clk);
          end while (nm_rand(
              100
          ) < gap_percent);
        end
        g_valid <= 1'b1;
        g_row   <= make_row(c, r);
        do begin
          @(posedge clk);
        end while (!g_ready);
      end
    end
    g_valid <= 1'b0;
  endtask

  // ===========================================================================
  // Checkers
  // ===========================================================================

  int chol_case;
  int chol_r;
  int former_case;
  int former_r;
  int inv_case;
  int inv_r;
  int cases_done;

  function automatic int next_route(int from, int neumann);
    int c;
    c = from;
    while (c < case_count && nm_route_neumann(
        c
    ) != neumann) begin
      c++;
    end
    return c;
  endfunction

  task automatic error(string text);
    $display("ERROR: %s", text);
    errors++;
  endtask

  task automatic check_a_row(gram_row_t row, int c, int r, string port);
    logic last;
    last = (r == case_m - 1);
    if (int'(row.tag.seq) != c || int'(row.row) != r || row.last != last) begin
      error($sformatf(
            "%s: case %0d row %0d: got seq %0d row %0d last %0b",
            port,
            c,
            r,
            row.tag.seq,
            row.row,
            row.last
            ));
    end
    if (int'(row.tag.phi) != (last ? nm_phi(
            c
        ) : 0) || row.tag.divergent != (last ? nm_divergent(
            c
        ) != 0 : 1'b0) || row.tag.fallback != (last ? nm_fallback(
            c
        ) != 0 : 1'b0)) begin
      error($sformatf(
            "%s: case %0d row %0d: tag phi %0d div %0b fb %0b, expected %0d %0d %0d",
            port,
            c,
            r,
            row.tag.phi,
            row.tag.divergent,
            row.tag.fallback,
            last ? nm_phi(
                c
            ) : 0,
            last ? nm_divergent(
                c
            ) : 0,
            last ? nm_fallback(
                c
            ) : 0
            ));
    end
    for (int k = 0; k < Dim; k++) begin
      if (int'(row.a[k].i) != nm_a(c, r, k, 0) || int'(row.a[k].q) != nm_a(c, r, k, 1)) begin
        error($sformatf("%s: case %0d row %0d col %0d: a not carried", port, c, r, k));
      end
    end
  endtask

  task automatic check_inv_row(int c, int r);
    int want_failed;
    int want_mode;
    want_failed = nm_failed(c);
    want_mode   = (nm_terms(c) == 1) ? int'(INV_MATCHED) : int'(INV_NEUMANN);
    if (int'(inv_row.tag.seq) != c || int'(inv_row.row) != r ||
        inv_row.last != (r == case_m - 1)) begin
      error($sformatf(
            "inv: case %0d row %0d: got seq %0d row %0d last %0b",
            c,
            r,
            inv_row.tag.seq,
            inv_row.row,
            inv_row.last
            ));
    end
    if (int'(inv_row.tag.phi) != nm_phi(
            c
        ) || inv_row.tag.divergent != (nm_divergent(
            c
        ) != 0) || inv_row.tag.fallback || inv_row.tag.job_id != job_ctx.job_id ||
            int'(inv_row.tag.exponent) != nm_ea(
            c
        )) begin
      error($sformatf("inv: case %0d row %0d: tag", c, r));
    end
    if (int'(inv_row.flags.mode) != want_mode || int'(inv_row.flags.failed) != want_failed ||
        inv_row.flags.divergent != (nm_divergent(
            c
        ) != 0) || inv_row.flags.fallback || inv_row.flags.retries != '0 ||
            inv_row.flags.erased) begin
      error($sformatf(
            "inv: case %0d row %0d: flags mode %0d failed %0b, expected %0d %0d",
            c,
            r,
            inv_row.flags.mode,
            inv_row.flags.failed,
            want_mode,
            want_failed
            ));
    end
    if (int'($signed(
            inv_row.w_exp
        )) != nm_w_exp(
            c, r
        ) || int'($signed(
            inv_row.shift
        )) != nm_shift(
            c, r
        )) begin
      error($sformatf(
            "inv: case %0d row %0d: w_exp %0d shift %0d, expected %0d %0d",
            c,
            r,
            $signed(
                inv_row.w_exp
            ),
            $signed(
                inv_row.shift
            ),
            nm_w_exp(
                c, r
            ),
            nm_shift(
                c, r
            )
            ));
    end
    if (inv_row.tag.irc.irc != (nm_irc(c) != 0) || int'(inv_row.noise_mant) != nm_noise_mant(
            c, r
        ) || int'($signed(inv_row.noise_exp)) != nm_noise_exp(c, r)) begin
      error($sformatf(
            "inv: case %0d row %0d: irc %0b noise %0d * 2^%0d, expected %0d %0d * 2^%0d",
            c,
            r,
            inv_row.tag.irc.irc,
            inv_row.noise_mant,
            $signed(inv_row.noise_exp),
            nm_irc(c),
            nm_noise_mant(c, r),
            nm_noise_exp(c, r)
            ));
    end
    if (nm_noise_mant(c, r) != 0) begin
      noise_rows++;
    end
    for (int k = 0; k < Dim; k++) begin
      if (int'(inv_row.y[k].i) != nm_y(
              c, r, k, 0
          ) || int'(inv_row.y[k].q) != nm_y(
              c, r, k, 1
          )) begin
        error($sformatf(
              "inv: case %0d row %0d col %0d: y (%0d, %0d), expected (%0d, %0d)",
              c,
              r,
              k,
              int'(inv_row.y[k].i),
              int'(inv_row.y[k].q),
              nm_y(
                  c, r, k, 0
              ),
              nm_y(
                  c, r, k, 1
              )
              ));
      end
      if (int'(inv_row.k[k].i) != nm_k(
              c, r, k, 0
          ) || int'(inv_row.k[k].q) != nm_k(
              c, r, k, 1
          )) begin
        error($sformatf(
              "inv: case %0d row %0d col %0d: k (%0d, %0d), expected (%0d, %0d)",
              c,
              r,
              k,
              int'(inv_row.k[k].i),
              int'(inv_row.k[k].q),
              nm_k(
                  c, r, k, 0
              ),
              nm_k(
                  c, r, k, 1
              )
              ));
      end
    end
    rows_checked++;
  endtask

  function automatic bit erased_gain_kept(int c);
    for (int r = 0; r < case_m; r++) begin
      for (int j = 0; j < case_m; j++) begin
        if (nm_a(c, r, r, 0) > 16 && nm_a(c, j, j, 0) <= 16) begin
          if (nm_k(c, r, j, 0) != 0 || nm_k(c, r, j, 1) != 0) begin
            return 1'b1;
          end
        end
      end
    end
    return 1'b0;
  endfunction

  task automatic check_group(int c);
    real phi_error;
    // A tiny row adds nothing to phi unless every row is tiny
    if (nm_erased(c) == case_m) begin
      groups_all_tiny++;
      if (nm_phi(c) != 16'hffff || nm_divergent(c) == 0) begin
        error($sformatf("case %0d: every row tiny but phi %0d", c, nm_phi(c)));
      end
    end else if (nm_erased(c) == 1 && nm_phi(c) < 16'hffff) begin
      groups_one_tiny++;
    end
    if (nm_divergent(c) != 0) begin
      groups_divergent++;
    end else begin
      groups_calm++;
    end
    if (nm_fallback(c) != 0) begin
      groups_fallback++;
    end
    if (mode == int'(INV_AUTO)) begin
      if (nm_route_neumann(c) != 0) begin
        auto_neumann++;
      end else begin
        auto_cholesky++;
      end
      if (nm_bound_ok(case_m) != 0 && nm_phi(c) > level) begin
        auto_above_level++;
      end
    end
    // Each row term is rounded to 2^-9 at worst, and the reciprocal and the
    // truncated squares add well under 2^-8 of phi
    if (nm_failed(c) == 0 && nm_phi(c) < 16'hffff) begin
      phi_error = nm_phi_double(c) - real'(nm_phi(c)) / 256.0;
      phi_error = (phi_error < 0.0) ? -phi_error : phi_error;
      phi_error = phi_error / (real'(case_m) / 512.0 + nm_phi_double(c) / 256.0);
      if (phi_error > worst_phi) begin
        worst_phi = phi_error;
      end
      if (phi_error > 1.0) begin
        error($sformatf("case %0d: phi %0d against %g", c, nm_phi(c), nm_phi_double(c)));
      end
    end
    if (nm_route_neumann(c) == 0) begin
      groups_cholesky++;
      return;
    end
    groups_neumann++;
    if (nm_failed(c) != 0) begin
      groups_failed++;
      return;
    end
    if (nm_erased(c) == 1 || nm_erased(c) == 2) begin
      groups_erased[nm_terms(c)][nm_erased(c)]++;
    end
    if (erased_gain_kept(c)) begin
      groups_leak++;
    end
    if (nm_divergent(c) == 0) begin
      real y_error;
      real k_error;
      y_error = nm_y_error(c);
      k_error = nm_k_error(c);
      if (y_error > worst_y) begin
        worst_y = y_error;
      end
      if (k_error > worst_k) begin
        worst_k = k_error;
      end
      if (y_error > YLimit || k_error > KLimit) begin
        error($sformatf("case %0d: Y error %g, K error %g", c, y_error, k_error));
      end
      if (nm_irc(c) != 0) begin
        real noise_error;
        noise_error = nm_noise_error(c);
        if (noise_error > worst_noise) begin
          worst_noise = noise_error;
        end
        if (noise_error > NoiseLimit) begin
          error($sformatf("case %0d: noise term error %g", c, noise_error));
        end
      end
    end
  endtask

  task automatic collect();
    chol_case   = next_route(0, 0);
    former_case = next_route(0, 0);
    inv_case    = next_route(0, 1);
    chol_r      = 0;
    former_r    = 0;
    inv_r       = 0;
    cases_done  = 0;
    while (cases_done < case_count || chol_case < case_count) begin
      chol_ready   <= (nm_rand(100) < ready_percent);
      former_ready <= (nm_rand(100) < ready_percent);
      inv_ready    <= (nm_rand(100) < ready_percent);
      @(posedge clk);
      if (chol_valid && chol_ready) begin
        if (chol_case >= case_count) begin
          error("chol: row after the last Cholesky group");
        end else begin
          check_a_row(chol_row, chol_case, chol_r, "chol");
          if (chol_r == case_m - 1 && cycle - row_in_cycle[chol_case][chol_r] > worst_chol_last) begin
            worst_chol_last = cycle - row_in_cycle[chol_case][chol_r];
          end
          if (chol_r == case_m - 1) begin
            chol_r    = 0;
            chol_case = next_route(chol_case + 1, 0);
          end else begin
            chol_r++;
          end
        end
      end
      if (former_valid && former_ready) begin
        if (former_case >= case_count) begin
          error("former: row after the last Cholesky group");
        end else begin
          if (int'(former_row.tag.seq) != former_case || int'(former_row.row) != former_r) begin
            error($sformatf(
                  "former: got seq %0d row %0d, expected %0d %0d",
                  former_row.tag.seq,
                  former_row.row,
                  former_case,
                  former_r
                  ));
          end
          for (int k = 0; k < Dim; k++) begin
            if (int'(former_row.g[k].i) != nm_g(former_case, former_r, k, 0)) begin
              error($sformatf("former: case %0d row %0d: g not carried", former_case, former_r));
            end
          end
          if (former_r == case_m - 1) begin
            check_group(former_case);
            cases_done++;
            former_r    = 0;
            former_case = next_route(former_case + 1, 0);
          end else begin
            former_r++;
          end
        end
      end
      if (inv_valid && inv_ready) begin
        if (inv_case >= case_count) begin
          error("inv: row after the last Neumann group");
        end else begin
          check_inv_row(inv_case, inv_r);
          if (inv_r == FirstPassRows - 1) begin
            head_out_cycle[inv_case] = cycle;
          end
          if (inv_r == case_m - 1) begin
            last_out_cycle[inv_case] = cycle;
            check_group(inv_case);
            cases_done++;
            inv_r    = 0;
            inv_case = next_route(inv_case + 1, 1);
          end else begin
            inv_r++;
          end
        end
      end
    end
    chol_ready   <= 1'b0;
    former_ready <= 1'b0;
    inv_ready    <= 1'b0;
  endtask

  // Rows of a fixed route on their way to the Neumann unit
  always @(posedge clk) begin
    if (neu_a_valid && neu_a_ready && int'(neu_a.tag.seq) < case_count) begin
      if (cycle - row_in_cycle[neu_a.tag.seq][neu_a.row] > worst_neumann_row) begin
        worst_neumann_row <= cycle - row_in_cycle[neu_a.tag.seq][neu_a.row];
      end
    end
  end

  // ===========================================================================
  // Jobs
  // ===========================================================================

  // Clears both units with rows queued, a group in work and results held
  task automatic abort_job(string name, int hold_cycles);
    chol_ready   <= 1'b0;
    former_ready <= 1'b0;
    inv_ready    <= 1'b0;
    repeat (4) @(posedge clk);
    job_start = cycle;
    fork
      drive_a();
      drive_g();
    join_none
    repeat (hold_cycles) @(posedge clk);
    // The Gram array holds its outputs through the clear cycle
    disable fork;
    job_clear <= 1'b1;
    @(posedge clk);
    a_valid   <= 1'b0;
    g_valid   <= 1'b0;
    job_clear <= 1'b0;
    @(posedge clk);
    if (chol_valid || neu_a_valid || inv_valid || check_valid || !a_ready) begin
      error($sformatf("job %s: state left after the clear", name));
    end
    $display("job %-14s groups %2d cleared after %0d cycles", name, case_count, hold_cycles);
    case_count = 0;
    nm_clear_cases();
  endtask

  task automatic run_job(string name);
    longint start;
    repeat (4) @(posedge clk);
    start     = cycle;
    job_start = cycle;
    fork
      drive_a();
      drive_g();
      collect();
      begin
        while (cases_done < case_count && cycle - start < Timeout) begin
          @(posedge clk);
        end
        if (cases_done < case_count) begin
          error($sformatf("job %s: timed out with %0d of %0d groups", name, cases_done, case_count
                ));
          $fatal(1, "timeout");
        end
      end
    join
    $display("job %-14s N %2d M %2d mode %0d k %0d groups %2d done in %0d cycles", name, case_n,
             case_m, mode, terms, case_count, cycle - start);
    @(posedge clk);
    job_clear <= 1'b1;
    @(posedge clk);
    job_clear <= 1'b0;
    @(posedge clk);
    if (chol_valid || former_valid || inv_valid || !a_ready) begin
      error($sformatf("job %s: state left after the clear", name));
    end
    case_count = 0;
    nm_clear_cases();
  endtask

  function automatic longint worst_latency(int count);
    longint worst;
    worst = 0;
    for (int c = 0; c < count; c++) begin
      if (last_out_cycle[c] - first_in_cycle[c] > worst) begin
        worst = last_out_cycle[c] - first_in_cycle[c];
      end
    end
    return worst;
  endfunction

  function automatic longint worst_head_latency(int count);
    longint worst;
    worst = 0;
    for (int c = 0; c < count; c++) begin
      if (head_out_cycle[c] - first_in_cycle[c] > worst) begin
        worst = head_out_cycle[c] - first_in_cycle[c];
      end
    end
    return worst;
  endfunction

  function automatic longint mean_interval(int count);
    return (last_out_cycle[count-1] - last_out_cycle[1]) / (count - 2);
  endfunction

  initial begin
    int seed;
    int count;
    longint latency;
    longint interval;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    nm_seed(seed);
    $display("parameter MaxM=%0d", MaxM);
    nm_clear_cases();
    errors            = 0;
    rows_checked      = 0;
    noise_rows        = 0;
    worst_noise       = 0.0;
    groups_neumann    = 0;
    groups_cholesky   = 0;
    groups_failed     = 0;
    groups_erased     = '{default: 0};
    groups_fallback   = 0;
    groups_divergent  = 0;
    groups_calm       = 0;
    auto_neumann      = 0;
    auto_cholesky     = 0;
    auto_above_level  = 0;
    groups_one_tiny   = 0;
    groups_all_tiny   = 0;
    groups_leak       = 0;
    worst_y           = 0.0;
    worst_k           = 0.0;
    worst_phi         = 0.0;
    worst_neumann_row = 0;
    worst_chol_last   = 0;
    case_count        = 0;
    cycle             = 0;
    pace_cycles       = 0;
    job_ctx           = '0;
    job_clear         = 1'b0;
    a_valid           = 1'b0;
    g_valid           = 1'b0;
    a_row             = '0;
    g_row             = '0;
    chol_ready        = 1'b0;
    former_ready      = 1'b0;
    inv_ready         = 1'b0;
    es                = 32768;
    noise             = 4096;
    tau               = 0;
    level             = 256;
    rst_n             = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Use case 2 latency: N = 64, M = MaxM, k = 2, fallback off, one group per 64 cycles
    mode          = int'(INV_NEUMANN);
    terms         = 2;
    fallback      = 0;
    ready_percent = 100;
    gap_percent   = 0;
    pace_cycles   = 64;
    set_job(64, MaxM);
    repeat (12) add_case(0, 0);
    count = case_count;
    repeat (8) @(posedge clk);
    run_job("latency");
    latency = worst_latency(count);
    $display("monitor: A row accepted to the same row at the Neumann unit, fixed route, %0d cycles",
             worst_neumann_row);
    if (worst_neumann_row > 1) begin
      error($sformatf("fixed-route row latency %0d above 1", worst_neumann_row));
    end
    $display("latency N=64 M=%0d k=2: first A row to inverse row %0d %0d cycles", MaxM,
             FirstPassRows - 1, worst_head_latency(count));
    $display("latency N=64 M=%0d k=2: first A row to last inverse row %0d cycles", MaxM, latency);
    if (latency > LatencyLimit) begin
      error($sformatf("latency %0d above %0d", latency, LatencyLimit));
    end

    // Interval at M = MaxM with back-to-back groups: matched filter, k = 2 and 3,
    // auto, then Cholesky and fallback, which only pass through
    pace_cycles = 0;
    for (int step = 0; step < 6; step++) begin
      int neumann_groups;
      mode     = (step == 0) ? int'(INV_MATCHED) : ((step == 3) ? int'(INV_AUTO) :
                 ((step == 4) ? int'(INV_CHOLESKY) : int'(INV_NEUMANN)));
      terms = (step == 2) ? 3 : 2;
      fallback = (step == 5) ? 1 : 0;
      tau = 65535;
      level = 16'hffff;
      set_job(64, MaxM);
      repeat (10) add_case(0, 0);
      count          = case_count;
      neumann_groups = 0;
      for (int c = 0; c < count; c++) begin
        neumann_groups += nm_route_neumann(c);
      end
      worst_chol_last = 0;
      run_job($sformatf("interval-%0d", step));
      if (mode == int'(INV_CHOLESKY)) begin
        $display("monitor: last A row accepted to last Cholesky row, %0d cycles", worst_chol_last);
        if (worst_chol_last > 17) begin
          error($sformatf("Cholesky last-row latency %0d above 17", worst_chol_last));
        end
      end
      if (neumann_groups == count) begin
        interval = mean_interval(count);
        $display("interval M=%0d mode %0d k %0d: %0d cycles per group", MaxM, mode, terms,
                 interval);
        if (interval > IntervalLimit) begin
          error($sformatf("interval %0d above %0d", interval, IntervalLimit));
        end
      end
    end

    // Every mode and k at random N and M, back-pressure everywhere
    ready_percent = 60;
    gap_percent   = 30;
    tau           = 0;
    level         = 256;
    for (int step = 0; step < 12; step++) begin
      int n;
      int m;
      n        = 16 << nm_rand(3);
      m        = 1 + nm_rand(clamp_layers(n));
      mode     = nm_rand(4);
      terms    = 1 + nm_rand(3);
      fallback = nm_rand(2);
      set_job(n, m);
      for (int t = 0; t < 6; t++) begin
        add_case((nm_rand(4) == 0) ? 2 : 0, 1 + nm_rand(16));
      end
      run_job("random");
    end

    // phi on both sides of 1 with fallback, k = 2 and 3, and zero diagonals
    ready_percent = 70;
    gap_percent   = 20;
    for (int step = 0; step < 4; step++) begin
      mode     = (step < 2) ? int'(INV_NEUMANN) : int'(INV_MATCHED);
      terms    = 2 + (step % 2);
      fallback = step % 2;
      noise    = (step == 3) ? 0 : 4096;
      set_job(32, clamp_layers(8));
      add_case(2, 2);
      add_case(0, 0);
      add_case(1, nm_rand(clamp_layers(8)));
      add_case(2, 8);
      add_case(0, 0);
      add_case(1, 0);
      // Below M = 8 an i.i.d. channel at N = 32 is seldom divergent, so a group
      // of nearly collinear columns is added
      if (case_m < 8) begin
        add_case(3, 16);
      end
      run_job("divergence");
    end
    noise    = 4096;

    // Floored diagonals without fallback: one or two erased layers in k = 1, 2
    // and 3, and a group with every layer floored, which fails
    for (int step = 0; step < 6; step++) begin
      int m;
      terms    = 1 + step % 3;
      mode     = (terms == 1) ? int'(INV_MATCHED) : int'(INV_NEUMANN);
      fallback = 0;
      noise    = (step < 3) ? 0 : 4096;
      m        = clamp_layers((step < 3) ? 8 : 16);
      set_job(step < 3 ? 32 : 64, m);
      add_case(1, nm_rand(m));
      add_case(4, nm_rand(m));
      add_case(0, 0);
      add_case(4, m - 1);
      add_case(1, 0);
      add_case(6, nm_rand(m));
      add_case(6, nm_rand(m));
      if (step < 3) begin
        add_case(5, 0);
      end
      run_job("floored");
    end
    noise = 4096;

    // Auto mode: C(N, M) on both sides of tau a, and phi on both sides of a
    mode     = int'(INV_AUTO);
    terms    = 3;
    fallback = 0;
    for (int step = 0; step < 4; step++) begin
      level = (step == 2) ? 64 : 1024;
      tau   = (step == 1) ? 256 : ((step == 3) ? 40000 : 65535);
      set_job(64, clamp_layers(8));
      $display("auto: tau %0d a %0d, bound %s", tau, level, nm_bound_ok(case_m) ? "met" : "missed");
      for (int t = 0; t < 6; t++) begin
        add_case(t % 4, (t % 4 == 1) ? nm_rand(case_m) : 4 + 8 * t);
      end
      run_job("auto");
    end

    // Clears in the middle of input, of the series and of the output
    ready_percent = 100;
    gap_percent   = 0;
    for (int hold = 0; hold < 3; hold++) begin
      mode     = (hold == 1) ? int'(INV_AUTO) : int'(INV_NEUMANN);
      terms    = 2 + (hold % 2);
      fallback = 0;
      tau      = 65535;
      level    = 1024;
      set_job(64, MaxM);
      repeat (4) add_case(0, 0);
      abort_job("abort", (hold == 0) ? 10 : ((hold == 1) ? 40 : 90));
      set_job(32, clamp_layers(4 + hold));
      repeat (3) add_case(0, 0);
      run_job("after-abort");
    end

    // Whitened groups among plain ones: every mode, erased layers, back-pressure
    ready_percent = 70;
    gap_percent   = 20;
    tau           = 0;
    level         = 256;
    for (int step = 0; step < 8; step++) begin
      int n;
      int m;
      n        = 16 << nm_rand(3);
      m        = 1 + nm_rand(clamp_layers(n));
      mode     = (step % 4 == 3) ? int'(INV_AUTO) : ((step % 4 == 0) ? int'(INV_MATCHED) :
                 int'(INV_NEUMANN));
      terms    = 2 + step % 2;
      fallback = nm_rand(2);
      set_job(n, m);
      for (int t = 0; t < 6; t++) begin
        nm_set_irc((t % 3 != 2) ? 1 : 0, int'(WhitenedNoise));
        add_case((t == 4) ? 1 : ((t == 5) ? 6 : 0), nm_rand(m));
      end
      nm_set_irc(0, 0);
      run_job("irc");
    end
    $display("IRC: %0d rows with a noise term, worst noise term error %g (limit %g)", noise_rows,
             worst_noise, NoiseLimit);
    if (noise_rows == 0) begin
      error("no row carried a noise term");
    end

    // N = 16 and M = MaxM in auto mode with the largest tau a
    tau   = 65535;
    level = 65535;
    set_job(16, MaxM);
    repeat (4) add_case(0, 0);
    run_job("auto-square");

    $display("checked %0d inverse rows, %0d Neumann and %0d Cholesky groups, %0d failed",
             rows_checked, groups_neumann, groups_cholesky, groups_failed);
    $display("%0d divergent, %0d not, %0d fallback, auto %0d Neumann and %0d Cholesky",
             groups_divergent, groups_calm, groups_fallback, auto_neumann, auto_cholesky);
    $display("auto with the bound met and phi above a: %0d groups", auto_above_level);
    $display("worst Y error %g, worst K error %g, worst phi error %g of its limit", worst_y,
             worst_k, worst_phi);
    for (int k = 1; k <= 3; k++) begin
      $display("k %0d: %0d groups with one layer erased, %0d with two", k, groups_erased[k][1],
               groups_erased[k][2]);
      if (groups_erased[k][1] == 0 || groups_erased[k][2] == 0) begin
        error($sformatf("k %0d: no group with one or with two erased layers", k));
      end
    end
    $display("tiny rows: %0d groups with one and a finite phi, %0d with all", groups_one_tiny,
             groups_all_tiny);
    $display("erased layers with a nonzero column of K: %0d groups", groups_leak);
    if (groups_failed == 0 || groups_fallback == 0 || groups_divergent == 0 || groups_calm == 0 ||
        auto_neumann == 0 || auto_cholesky == 0 || auto_above_level == 0 ||
        groups_one_tiny == 0 || groups_all_tiny == 0 || groups_leak == 0) begin
      error("a route or a special case was not exercised");
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
