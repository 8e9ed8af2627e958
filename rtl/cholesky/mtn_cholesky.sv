// =============================================================================
// mtn_cholesky.sv
// Left-looking Cholesky array, two interleaved matrices
// =============================================================================

`include "mtn_assert.svh"

module mtn_cholesky
  import mtn_pkg::*;
  import mtn_chol_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    // Only the load step of the context and the a field of a row are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_ctx_t  job_ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      job_clear_i,
    input  logic      a_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  gram_row_t a_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      a_ready_o,
    output logic      l_valid_o,
    output chol_row_t l_o,
    input  logic      l_ready_i
);

  localparam int unsigned Contexts = 2;
  localparam int unsigned LoadWidth = 24;
  localparam int unsigned ScaledWidth = ProductWidth + 1;
  localparam int unsigned Products = 4;
  localparam logic signed [MantWidth-1:0] MantMax = MantWidth'(131071);
  localparam logic signed [MantWidth-1:0] MantMin = -MantWidth'(131072);

  typedef enum logic [3:0] {
    StIdle,
    StWait,
    StInit,
    StIssue,
    StDrain,
    StCheck,
    StRoot,
    StScale,
    StWrite,
    StDone
  } state_e;

  localparam int unsigned PairLow = 19;
  localparam int unsigned PairHigh = PairWidth - PairLow;

  // a + b or a - b as a carry select at bit PairLow, because one carry chain
  // over the pair is as long as the cycle
  function automatic logic signed [PairWidth-1:0] pair_add(
      logic signed [ProductWidth-1:0] a, logic signed [ProductWidth-1:0] b, logic subtract);
    logic [PairWidth-1:0] a_wide;
    logic [PairWidth-1:0] b_wide;
    logic [PairLow:0] low;
    logic [PairHigh-1:0] high_carry_0;
    logic [PairHigh-1:0] high_carry_1;
    a_wide = PairWidth'(a);
    b_wide = subtract ? ~PairWidth'(b) : PairWidth'(b);
    low = {1'b0, a_wide[PairLow-1:0]} + {1'b0, b_wide[PairLow-1:0]} + (PairLow + 1)'(subtract);
    high_carry_0 = a_wide[PairWidth-1:PairLow] + b_wide[PairWidth-1:PairLow];
    high_carry_1 = a_wide[PairWidth-1:PairLow] + b_wide[PairWidth-1:PairLow] + PairHigh'(1);
    return {low[PairLow] ? high_carry_1 : high_carry_0, low[PairLow-1:0]};
  endfunction

  function automatic logic signed [MantWidth-1:0] sat_mant(logic signed [AccWidth-1:0] value);
    if (value > AccWidth'(MantMax)) begin
      return MantMax;
    end else if (value < AccWidth'(MantMin)) begin
      return MantMin;
    end
    return MantWidth'(value);
  endfunction

  // ===========================================================================
  // Control state
  // ===========================================================================

  state_e                            state_q      [Contexts];
  logic        [LayerIndexWidth-1:0] col_q        [Contexts];
  logic        [   AttemptWidth-1:0] attempt_q    [Contexts];
  logic        [       Contexts-1:0] failed_q;
  logic                              owner_q;
  logic        [LayerIndexWidth-1:0] term_q;
  logic                              ctx_load_q;
  logic                              ctx_out_q;
  logic        [       Contexts-1:0] full_q;
  logic        [LayerIndexWidth-1:0] load_row_q;
  logic        [LayerCountWidth-1:0] rows_q       [Contexts];
  group_tag_t                        tag_q        [Contexts];
  logic                              opnd_valid_q;
  logic                              prod_valid_q;
  logic                              pair_valid_q;
  logic        [     RootStages-1:0] root_live_q;
  logic        [     RootStages-1:0] root_ctx_q;
  logic signed [       AccWidth-1:0] pivot_q;

  state_e                            own_state;
  logic        [LayerIndexWidth-1:0] own_col;
  logic                              load;
  logic                              busy;
  logic                              issue;
  logic                              underflow;
  logic                              root_start;
  logic                              root_valid;
  logic                              root_ctx;
  logic                              out_take;
  logic                              out_copy;
  logic                              scale_q;
  logic                              scale_ctx_q;
  logic        [       Contexts-1:0] last_col;
  logic        [       Contexts-1:0] request;
  logic        [       Contexts-1:0] grant;
  logic        [       Contexts-1:0] working;
  logic        [       Contexts-1:0] scaling;
  logic        [       Contexts-1:0] writing;
  logic        [      LoadWidth-1:0] loading;

  assign own_state = state_q[owner_q];
  assign own_col = col_q[owner_q];
  assign load = a_valid_i && a_ready_o;
  assign a_ready_o = !full_q[ctx_load_q];
  assign issue = (own_state == StIssue);
  assign underflow = (pivot_q <= PivotLimit);
  assign root_start = (own_state == StCheck) && !underflow;
  assign root_ctx = root_ctx_q[RootStages-1];
  assign out_copy = (state_q[ctx_out_q] == StDone) && !l_valid_o;

  // Retry r adds load_step * 16^r to the diagonal, the first attempt nothing
  assign loading = (attempt_q[owner_q] == '0) ? '0 :
                   LoadWidth'(job_ctx_i.tmpl.load_step) << {attempt_q[owner_q], 2'b00};

  // ===========================================================================
  // Column arbiter
  // ===========================================================================

  // One matrix at a time holds the product pipeline and the column sums, from
  // its Init to its Check. The other matrix takes them while the first waits
  // for its roots. The older matrix wins a tie.
  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      last_col[c] = (LayerCountWidth'(col_q[c]) == rows_q[c] - 1'b1);
      working[c] = (state_q[c] == StInit) || (state_q[c] == StIssue) ||
                   (state_q[c] == StDrain) || (state_q[c] == StCheck);
      scaling[c] = (state_q[c] == StScale);
      writing[c] = (state_q[c] == StWrite);
      request[c] = (state_q[c] == StWait) || ((state_q[c] == StIdle) && full_q[c]) ||
                   ((state_q[c] == StWrite) && !last_col[c]);
    end
    busy = |working;
    for (int c = 0; c < Contexts; c++) begin
      grant[c] = request[c] && !busy && (!request[1-c] || (ctx_out_q == 1'(c)));
    end
  end

  // ===========================================================================
  // Input contexts
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_load_q <= 1'b0;
      load_row_q <= '0;
      full_q     <= '0;
      rows_q     <= '{default: '0};
      tag_q      <= '{default: '0};
    end else if (job_clear_i) begin
      ctx_load_q <= 1'b0;
      load_row_q <= '0;
      full_q     <= '0;
      rows_q     <= '{default: '0};
      tag_q      <= '{default: '0};
    end else begin
      if (load) begin
        load_row_q <= a_i.last ? '0 : load_row_q + 1'b1;
        if (a_i.last) begin
          full_q[ctx_load_q] <= 1'b1;
          rows_q[ctx_load_q] <= LayerCountWidth'(a_i.row) + 1'b1;
          tag_q[ctx_load_q]  <= a_i.tag;
          ctx_load_q         <= !ctx_load_q;
        end
      end
      if (out_copy) begin
        full_q[ctx_out_q] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Column sequencers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= '{default: StIdle};
      col_q     <= '{default: '0};
      attempt_q <= '{default: '0};
      failed_q  <= '0;
      ctx_out_q <= 1'b0;
    end else if (job_clear_i) begin
      state_q   <= '{default: StIdle};
      col_q     <= '{default: '0};
      attempt_q <= '{default: '0};
      failed_q  <= '0;
      ctx_out_q <= 1'b0;
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        unique case (state_q[c])
          StIdle: begin
            if (full_q[c]) begin
              state_q[c]   <= grant[c] ? StInit : StWait;
              col_q[c]     <= '0;
              attempt_q[c] <= '0;
              failed_q[c]  <= 1'b0;
            end
          end
          StWait: begin
            if (grant[c]) begin
              state_q[c] <= StInit;
            end
          end
          StInit: begin
            state_q[c] <= (col_q[c] == '0) ? StDrain : StIssue;
          end
          StIssue: begin
            if (term_q == col_q[c] - 1'b1) begin
              state_q[c] <= StDrain;
            end
          end
          StDrain: begin
            if (!opnd_valid_q && !prod_valid_q && !pair_valid_q) begin
              state_q[c] <= StCheck;
            end
          end
          StCheck: begin
            if (!underflow) begin
              state_q[c] <= StRoot;
            end else if (attempt_q[c] != AttemptWidth'(MaxAttempt)) begin
              attempt_q[c] <= attempt_q[c] + 1'b1;
              col_q[c]     <= '0;
              state_q[c]   <= StInit;
            end else begin
              failed_q[c] <= 1'b1;
              state_q[c]  <= StDone;
            end
          end
          StRoot: begin
            if (root_valid && (root_ctx == 1'(c))) begin
              state_q[c] <= StScale;
            end
          end
          StScale: begin
            state_q[c] <= StWrite;
          end
          StWrite: begin
            if (last_col[c]) begin
              state_q[c] <= StDone;
            end else begin
              col_q[c]   <= col_q[c] + 1'b1;
              state_q[c] <= grant[c] ? StInit : StWait;
            end
          end
          StDone: begin
            if (out_copy && (ctx_out_q == 1'(c))) begin
              state_q[c] <= StIdle;
            end
          end
          default: begin
            state_q[c] <= StIdle;
          end
        endcase
      end
      if (out_copy) begin
        ctx_out_q <= !ctx_out_q;
      end
    end
  end

  // Pipeline owner and term counter
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q <= 1'b0;
      term_q  <= '0;
    end else if (job_clear_i) begin
      owner_q <= 1'b0;
      term_q  <= '0;
    end else begin
      if (grant[1]) begin
        owner_q <= 1'b1;
      end else if (grant[0]) begin
        owner_q <= 1'b0;
      end
      if (own_state == StInit) begin
        term_q <= '0;
      end else if (issue) begin
        term_q <= term_q + 1'b1;
      end
    end
  end

  // Product, root and scale valids
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opnd_valid_q <= 1'b0;
      prod_valid_q <= 1'b0;
      pair_valid_q <= 1'b0;
      root_live_q  <= '0;
      root_ctx_q   <= '0;
      scale_q      <= 1'b0;
      scale_ctx_q  <= 1'b0;
    end else if (job_clear_i) begin
      opnd_valid_q <= 1'b0;
      prod_valid_q <= 1'b0;
      pair_valid_q <= 1'b0;
      root_live_q  <= '0;
      root_ctx_q   <= '0;
      scale_q      <= 1'b0;
      scale_ctx_q  <= 1'b0;
    end else begin
      opnd_valid_q <= issue;
      prod_valid_q <= opnd_valid_q;
      pair_valid_q <= prod_valid_q;
      root_live_q  <= {root_live_q[RootStages-2:0], root_start};
      root_ctx_q   <= {root_ctx_q[RootStages-2:0], owner_q};
      scale_q      <= root_valid;
      scale_ctx_q  <= root_ctx;
    end
  end

  // ===========================================================================
  // Root units
  // ===========================================================================

  cplx_acc_t                        acc        [   Lanes];
  cplx18_t                          l_matrix   [Contexts] [Lanes] [Lanes];
  logic        [RootShiftWidth-1:0] root_shift;
  logic        [     MantWidth-1:0] root_sqrt;
  logic        [     RinvWidth-1:0] root_rsqrt;
  logic signed [    ShiftWidth-1:0] root_exp;
  cplx18_t                          opnd_b;
  logic        [     RinvWidth-1:0] rinv_mant_q[Contexts] [Lanes];
  logic signed [    ShiftWidth-1:0] rinv_exp_q [Contexts] [Lanes];

  always_ff @(posedge clk_i) begin
    if (own_state == StDrain) begin
      pivot_q <= acc[own_col].i;
    end
  end

  mtn_chol_root u_root (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (job_clear_i),
      .valid_i    (root_start),
      .pivot_i    (pivot_q),
      .shift_o    (root_shift),
      .valid_o    (root_valid),
      .sqrt_o     (root_sqrt),
      .rsqrt_o    (root_rsqrt),
      .rsqrt_exp_o(root_exp)
  );

  assign opnd_b = l_matrix[owner_q][own_col][term_q];

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < Contexts; c++) begin
      if (writing[c]) begin
        rinv_mant_q[c][col_q[c]] <= root_rsqrt;
        rinv_exp_q[c][col_q[c]]  <= root_exp;
      end
    end
  end

  // ===========================================================================
  // Row lanes
  // ===========================================================================

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane

    cplx18_t                        a_row_q    [Contexts] [lane+1];
    cplx18_t                        l_row_q    [Contexts] [lane+1];
    logic signed [   MantWidth-1:0] opnd_a_q   [Products];
    logic signed [   MantWidth-1:0] opnd_b_q   [Products];
    logic signed [ProductWidth-1:0] prod_ii_q;
    logic signed [ProductWidth-1:0] prod_qq_q;
    logic signed [ProductWidth-1:0] prod_qi_q;
    logic signed [ProductWidth-1:0] prod_iq_q;
    cplx_pair_t                     pair_q;
    cplx_acc_t                      acc_q;
    cplx18_t                        a_entry;
    cplx18_t                        l_entry;
    cplx_acc_t                      shifted_q;
    cplx18_t                        m_q        [Contexts];
    cplx18_t                        m_scale_q;
    logic signed [ ScaledWidth-1:0] scaled_i_q;
    logic signed [ ScaledWidth-1:0] scaled_q_q;
    cplx18_t                        l_new;

    for (genvar ctx = 0; ctx < Contexts; ctx++) begin : g_ctx
      for (genvar c = 0; c < Lanes; c++) begin : g_view
        if (c <= lane) begin : g_lower
          assign l_matrix[ctx][lane][c] = l_row_q[ctx][c];
        end else begin : g_upper
          assign l_matrix[ctx][lane][c] = '0;
        end
      end
    end

    assign acc[lane] = acc_q;

    // Input rows
    always_ff @(posedge clk_i) begin
      if (load && (a_i.row == LayerIndexWidth'(lane))) begin
        for (int c = 0; c <= lane; c++) begin
          a_row_q[ctx_load_q][c] <= a_i.a[c];
        end
      end
    end

    // Column entry and own operand
    always_comb begin
      a_entry = '0;
      l_entry = '0;
      for (int c = 0; c <= lane; c++) begin
        if (own_col == LayerIndexWidth'(c)) begin
          a_entry = a_row_q[owner_q][c];
        end
        if (term_q == LayerIndexWidth'(c)) begin
          l_entry = l_row_q[owner_q][c];
        end
      end
    end

    // Products
    // Every multiplier has its own operand registers, loaded under enables that
    // differ per lane and per product pair, because synthesis joins equal
    // registers and the shared load missed the clock. Lanes above the column
    // keep stale operands, and their sums are reloaded at the next Init.
    localparam logic [Lanes-1:0] RowMask = Lanes'((2 ** (lane + 1)) - 1);
    localparam logic [Lanes-1:0] TermMask = Lanes'((2 ** lane) - 1);

    logic row_load;
    logic term_load;

    assign row_load  = issue && RowMask[own_col];
    assign term_load = issue && TermMask[term_q];

    always_ff @(posedge clk_i) begin
      if (row_load) begin
        opnd_a_q[0] <= l_entry.i;
        opnd_b_q[0] <= opnd_b.i;
        opnd_a_q[1] <= l_entry.q;
        opnd_b_q[1] <= opnd_b.q;
      end
      if (term_load) begin
        opnd_a_q[2] <= l_entry.q;
        opnd_b_q[2] <= opnd_b.i;
        opnd_a_q[3] <= l_entry.i;
        opnd_b_q[3] <= opnd_b.q;
      end
      if (opnd_valid_q) begin
        prod_ii_q <= opnd_a_q[0] * opnd_b_q[0];
        prod_qq_q <= opnd_a_q[1] * opnd_b_q[1];
        prod_qi_q <= opnd_a_q[2] * opnd_b_q[2];
        prod_iq_q <= opnd_a_q[3] * opnd_b_q[3];
      end
      if (prod_valid_q) begin
        pair_q.i <= pair_add(prod_ii_q, prod_qq_q, 1'b0);
        pair_q.q <= pair_add(prod_qi_q, prod_iq_q, 1'b1);
      end
    end

    // Column sums
    always_ff @(posedge clk_i) begin
      if (own_state == StInit) begin
        if (own_col == LayerIndexWidth'(lane)) begin
          acc_q.i <= (AccWidth'(a_entry.i) + AccWidth'(loading)) <<< 16;
          acc_q.q <= '0;
        end else begin
          acc_q.i <= AccWidth'(a_entry.i) <<< 16;
          acc_q.q <= AccWidth'(a_entry.q) <<< 16;
        end
      end else if (pair_valid_q) begin
        acc_q.i <= acc_q.i - AccWidth'(pair_q.i);
        acc_q.q <= acc_q.q - AccWidth'(pair_q.q);
      end
    end

    // Column scaling, m = sat18(rnd(C, 9 + k)) then l = sat18(rnd(m * rinv, 16))
    // The sums are shifted two cycles after the root start, when the root
    // shift is out and before the other matrix's Init overwrites them.
    always_ff @(posedge clk_i) begin
      if (root_live_q[1]) begin
        shifted_q.i <= acc_q.i >>> ({1'b0, root_shift} + 5'd8);
        shifted_q.q <= acc_q.q >>> ({1'b0, root_shift} + 5'd8);
      end
      if (root_live_q[2]) begin
        m_q[root_ctx_q[2]].i <= sat_mant((shifted_q.i + AccWidth'(1)) >>> 1);
        m_q[root_ctx_q[2]].q <= sat_mant((shifted_q.q + AccWidth'(1)) >>> 1);
      end
      // The column is picked with the root result, a cycle ahead of the
      // multipliers, so that the context select stays out of their stage
      if (root_valid) begin
        m_scale_q <= m_q[root_ctx];
      end
      if (scale_q) begin
        scaled_i_q <= m_scale_q.i * $signed({1'b0, root_rsqrt});
        scaled_q_q <= m_scale_q.q * $signed({1'b0, root_rsqrt});
      end
    end

    assign l_new.i = sat_mant(AccWidth'(scaled_i_q + ScaledWidth'(1 << 15)) >>> 16);
    assign l_new.q = sat_mant(AccWidth'(scaled_q_q + ScaledWidth'(1 << 15)) >>> 16);

    always_ff @(posedge clk_i) begin
      for (int ctx = 0; ctx < Contexts; ctx++) begin
        if (writing[ctx]) begin
          for (int c = 0; c <= lane; c++) begin
            if (col_q[ctx] == LayerIndexWidth'(c)) begin
              if (c == lane) begin
                l_row_q[ctx][c].i <= root_sqrt;
                l_row_q[ctx][c].q <= '0;
              end else begin
                l_row_q[ctx][c] <= l_new;
              end
            end
          end
        end
      end
    end

  end

  // ===========================================================================
  // Output buffer
  // ===========================================================================

  typedef struct packed {
    logic                       valid;
    logic [LayerIndexWidth-1:0] row;
    logic [LayerCountWidth-1:0] rows;
    group_tag_t                 tag;
    group_flags_t               flags;
  } out_state_t;

  localparam out_state_t OutIdle = '0;

  out_state_t                   out_q;
  cplx18_t                      out_matrix     [Lanes] [Lanes];
  logic        [ RinvWidth-1:0] out_rinv_mant_q[Lanes];
  logic signed [ShiftWidth-1:0] out_rinv_exp_q [Lanes];

  assign out_take = l_valid_o && l_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= OutIdle;
    end else if (job_clear_i) begin
      out_q <= OutIdle;
    end else if (out_copy) begin
      out_q.valid           <= 1'b1;
      out_q.row             <= '0;
      out_q.rows            <= rows_q[ctx_out_q];
      out_q.tag             <= tag_q[ctx_out_q];
      out_q.flags           <= '0;
      out_q.flags.retries   <= attempt_q[ctx_out_q];
      out_q.flags.failed    <= failed_q[ctx_out_q];
      out_q.flags.mode      <= INV_CHOLESKY;
      out_q.flags.divergent <= tag_q[ctx_out_q].divergent;
      out_q.flags.fallback  <= tag_q[ctx_out_q].fallback;
    end else if (out_take) begin
      out_q.row <= out_q.row + 1'b1;
      if (l_o.last) begin
        out_q.valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_copy) begin
      for (int r = 0; r < Lanes; r++) begin
        out_rinv_mant_q[r] <= failed_q[ctx_out_q] ? '0 : rinv_mant_q[ctx_out_q][r];
        out_rinv_exp_q[r]  <= failed_q[ctx_out_q] ? '0 : rinv_exp_q[ctx_out_q][r];
      end
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_out
    cplx18_t out_l_q[lane+1];

    always_ff @(posedge clk_i) begin
      if (out_copy) begin
        for (int c = 0; c <= lane; c++) begin
          out_l_q[c] <= failed_q[ctx_out_q] ? '0 : l_matrix[ctx_out_q][lane][c];
        end
      end
    end

    for (genvar c = 0; c < Lanes; c++) begin : g_view
      if (c <= lane) begin : g_lower
        assign out_matrix[lane][c] = out_l_q[c];
      end else begin : g_upper
        assign out_matrix[lane][c] = '0;
      end
    end
  end

  assign l_valid_o = out_q.valid;

  always_comb begin
    l_o           = '0;
    l_o.tag       = out_q.tag;
    l_o.flags     = out_q.flags;
    l_o.row       = out_q.row;
    l_o.last      = (LayerCountWidth'(out_q.row) == out_q.rows - 1'b1);
    l_o.rinv_mant = out_rinv_mant_q[out_q.row];
    l_o.rinv_exp  = out_rinv_exp_q[out_q.row];
    for (int c = 0; c < Lanes; c++) begin
      l_o.l[c] = out_matrix[out_q.row][c];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MTN_ASSERT_KNOWN(chol_ready_known, a_ready_o)
  `MTN_ASSERT_KNOWN(chol_valid_known, l_valid_o)
  // A clear empties the port, so it counts as a take
  `MTN_ASSERT_HANDSHAKE(chol_out, l_valid_o, l_ready_i || job_clear_i, l_o)
  `MTN_ASSERT(chol_input_order, load |-> (a_i.row == load_row_q))
  `MTN_ASSERT(chol_pivot_positive, root_start |-> (pivot_q > PivotLimit))
  `MTN_ASSERT(
      chol_pivot_or_flag,
      (l_valid_o && !l_o.flags.failed) |-> ((l_o.l[l_o.row].i > 0) && (l_o.rinv_mant != '0)))
  `MTN_ASSERT(chol_failed_zero,
              (l_valid_o && l_o.flags.failed) |-> ((l_o.l == '0) && (l_o.rinv_mant == '0)))
  `MTN_ASSERT(chol_rows_in_range,
              (!full_q[0] || (rows_q[0] != '0)) && (!full_q[1] || (rows_q[1] != '0)))
  // The younger matrix is loaded only after the older one, and leaves after it
  `MTN_ASSERT(chol_output_order, full_q[!ctx_out_q] |-> full_q[ctx_out_q])
  `MTN_ASSERT(chol_one_owner, $onehot0(working) && (!busy || working[owner_q]))
  `MTN_ASSERT(chol_root_match, root_live_q[RootStages-1] == root_valid)
  `MTN_ASSERT(chol_scale_match, (scale_q == |scaling) && (!scale_q || scaling[scale_ctx_q]))
  // Root results and the scale stage are shared, so root starts must be apart
  `MTN_ASSERT(chol_root_spacing, root_start |-> (root_live_q[1:0] == '0))
  `MTN_ASSERT(chol_one_writer, $onehot0(writing) && $onehot0(scaling))
  `MTN_COVER(chol_retry, root_start && (attempt_q[owner_q] != '0))
  `MTN_COVER(chol_failed, out_copy && failed_q[ctx_out_q])
  `MTN_COVER(chol_interleave, (state_q[0] == StRoot) && (state_q[1] == StRoot))
  `MTN_COVER(chol_retry_beside,
             (own_state == StCheck) && underflow && (state_q[!owner_q] == StRoot))

endmodule
