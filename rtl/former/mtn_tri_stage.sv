// =============================================================================
// mtn_tri_stage.sv
// Triangular stage forming L^-1, Y and K
// =============================================================================

`include "mtn_assert.svh"

module mtn_tri_stage
  import mtn_pkg::*;
  import mtn_former_pkg::*;
  import mtn_round_pkg::*;
#(
    parameter int unsigned        MaxM       = MaxLayers,
    parameter logic        [31:0] NoiseLevel = WhitenedNoise
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                clear_i,
    input  logic         [ LayerCountWidth-1:0] layers_i,
    input  logic         [                15:0] es_i,
    input  logic         [                31:0] noise_i,
    input  logic         [                15:0] load_step_i,
    // Cholesky rows
    input  logic                                l_valid_i,
    input  chol_row_t                           l_i,
    output logic                                l_ready_o,
    // G store
    output logic                                g_pop_o,
    input  cplx18_t      [            MaxM-1:0] g_pop_row_i,
    input  logic signed  [   ExponentWidth-1:0] g_pop_exponent_i,
    input  logic         [GStoreCountWidth-1:0] g_count_i,
    // Group waiting for its Y slot
    output logic                                out_request_o,
    output logic         [        SeqWidth-1:0] out_seq_o,
    input  logic                                out_grant_i,
    // Rows of Y and K, layer exponents and shifts
    output logic                                row_valid_o,
    output logic         [ LayerIndexWidth-1:0] row_index_o,
    output cplx18_t      [            MaxM-1:0] y_row_o,
    output cplx18_t      [            MaxM-1:0] k_row_o,
    output logic                                diag_valid_o,
    output logic         [ LayerIndexWidth-1:0] diag_index_o,
    output cplx18_t                             diag_o,
    output logic                                layer_valid_o,
    output logic         [ LayerIndexWidth-1:0] layer_index_o,
    output logic         [      ShiftWidth-1:0] layer_w_exp_o,
    output logic         [     AmountWidth-1:0] layer_shift_o,
    output logic         [       MantWidth-1:0] layer_noise_mant_o,
    output logic         [   NoiseExpWidth-1:0] layer_noise_exp_o,
    output logic                                commit_o,
    output group_tag_t                          commit_tag_o,
    output group_flags_t                        commit_flags_o
);

  typedef enum logic [2:0] {
    StLoad  = 3'd0,
    StExp   = 3'd1,
    StPrep  = 3'd2,
    StSub   = 3'd3,
    StXWait = 3'd4,
    StX     = 3'd5
  } state_e;

  localparam int unsigned TreeLevels = $clog2(MaxM);
  localparam int unsigned RowWidth = $clog2(MaxM);
  localparam int unsigned ChunkWidth = $clog2(MaxM / Terms);

  if ((1 << RowWidth) != MaxM || MaxM < 2 * Terms || MaxM > MaxLayers) begin : g_size_check
    $error("MaxM must be a power of two from 8 to MaxLayers");
  end

  // ===========================================================================
  // Group state
  // ===========================================================================

  typedef struct packed {
    state_e                        state;
    logic [LayerIndexWidth-1:0]    row;
    logic [ChunkWidth-1:0]         chunk;
    logic                          waiting;
    logic                          l_done;
    logic [LayerCountWidth-1:0]    l_rows;
    logic [LayerCountWidth-1:0]    t_rows;
    group_tag_t                    load_tag;
    group_flags_t                  load_flags;
    logic signed [ShiftWidth-1:0]  load_min;
    group_tag_t                    tag;
    group_flags_t                  flags;
    logic signed [ExpSumWidth-1:0] block_exp;
    logic signed [ExpSumWidth-1:0] c_base;
    logic                          noise_ready;
    // Group in the X pipeline
    logic                          x_busy;
    group_tag_t                    x_tag;
    group_flags_t                  x_flags;
    logic signed [ExpSumWidth-1:0] x_c_base;
    logic [NoiseWidth-1:0]         x_noise_mant;
    logic signed [ExpSumWidth-1:0] x_noise_exp;
    logic [LayerCountWidth-1:0]    layers_done;
  } seq_t;

  // StLoad with every field zero
  localparam seq_t SeqIdle = '0;

  seq_t                                        seq_q;

  logic        [      RinvWidth-1:0]           rinv_q         [MaxM];
  logic signed [     ShiftWidth-1:0]           rinv_exp_q     [MaxM];
  logic signed [    AmountWidth-1:0]           sub_amount_q   [MaxM];
  logic signed [    AmountWidth-1:0]           diag_amount_q  [MaxM];

  cplx18_t     [          Terms-1:0][MaxM-1:0] lt_read;
  cplx18_t     [          Terms-1:0][MaxM-1:0] lt_pivot_part;
  cplx18_t     [           MaxM-1:0]           lt_pivot;
  logic        [LayerIndexWidth-1:0]           last_row;
  logic        [     ChunkWidth-1:0]           last_chunk_all;
  logic        [     ChunkWidth-1:0]           sub_last_chunk;
  logic        [LayerCountWidth-1:0]           sub_needed;
  logic signed [    ExpSumWidth-1:0]           window_top;
  logic signed [    ExpSumWidth-1:0]           group_exp;
  logic                                        l_accept;
  logic                                        t_write;
  logic        [LayerIndexWidth-1:0]           t_write_row;
  cplx18_t     [           MaxM-1:0]           t_write_data;
  logic                                        layer_done;
  logic                                        commit;
  logic                                        noise_done;
  logic        [     NoiseWidth-1:0]           noise_mant;
  logic signed [    ExpSumWidth-1:0]           noise_exp;

  assign last_row = LayerIndexWidth'(layers_i - 1'b1);
  assign last_chunk_all = ChunkWidth'(last_row >> TermIndexWidth);
  // A chunk may issue once every T row that it reads has been written
  assign sub_needed = (LayerCountWidth'({seq_q.chunk, TermIndexWidth'(0)}) +
                       LayerCountWidth'(Terms) < LayerCountWidth'(seq_q.row)) ?
      LayerCountWidth'({seq_q.chunk, TermIndexWidth'(0)}) + LayerCountWidth'(Terms) :
      LayerCountWidth'(seq_q.row);
  assign sub_last_chunk = (seq_q.row == '0) ? '0 :
      ChunkWidth'((seq_q.row - 1'b1) >> TermIndexWidth);
  // L and T share the row store, so the next group loads once X has read T
  assign l_ready_o = (seq_q.state == StLoad) && !seq_q.l_done;
  assign l_accept = l_valid_i && l_ready_o;
  // A layer far weaker than the others would take every bit from them, so
  // the group exponent is the largest one within a window above the smallest,
  // and a layer above the window saturates instead.
  assign window_top = ExpSumWidth'(seq_q.load_min) + ExpSumWidth'(ExpWindow);

  // Largest eligible exponent, as a balanced tree
  logic signed [ExpSumWidth-1:0] exp_tree[TreeLevels+1][MaxM];

  always_comb begin
    for (int layer = 0; layer < MaxM; layer++) begin
      exp_tree[0][layer] = ExpSumWidth'(seq_q.load_min);
      if ((layer < int'(layers_i)) && (ExpSumWidth'(rinv_exp_q[layer]) <= window_top)) begin
        exp_tree[0][layer] = ExpSumWidth'(rinv_exp_q[layer]);
      end
    end
    for (int level = 1; level <= TreeLevels; level++) begin
      for (int node = 0; node < MaxM; node++) begin
        exp_tree[level][node] = exp_tree[level-1][node];
        if (node < (MaxM >> level)) begin
          exp_tree[level][node] = (exp_tree[level-1][2*node] > exp_tree[level-1][2*node+1]) ?
              exp_tree[level-1][2*node] : exp_tree[level-1][2*node+1];
        end
      end
    end
  end

  assign group_exp = exp_tree[TreeLevels][0];

  // ===========================================================================
  // Regularization of the group
  // ===========================================================================

  // A whitened group was regularized with the whitened noise level
  logic [31:0] group_noise;

  assign group_noise = seq_q.load_tag.irc.irc ? NoiseLevel : noise_i;

  mtn_noise_scale u_noise_scale (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .start_i    (seq_q.state == StExp),
      .noise_i    (group_noise),
      .load_step_i(load_step_i),
      .retries_i  (seq_q.load_flags.retries),
      .exponent_i (seq_q.load_tag.exponent),
      .done_o     (noise_done),
      .mant_o     (noise_mant),
      .exp_o      (noise_exp)
  );

  // ===========================================================================
  // Issue
  // ===========================================================================

  logic                              issue_valid;
  logic                              issue_first;
  logic                              issue_last;
  engine_tag_t                       issue_tag;
  cplx18_t     [Terms-1:0]           issue_coef;
  cplx18_t     [Terms-1:0][MaxM-1:0] issue_rows;

  always_comb begin
    issue_valid = 1'b0;
    issue_first = 1'b0;
    issue_last  = 1'b0;
    issue_tag   = '{phase: PhaseSub, row: seq_q.row};
    issue_coef  = '0;
    issue_rows  = '0;

    unique case (seq_q.state)
      StSub: begin
        // The T row being written is forwarded, which saves a cycle per row
        issue_valid = !seq_q.waiting && ((seq_q.t_rows + LayerCountWidth'(t_write)) >= sub_needed);
        issue_first = (seq_q.chunk == '0);
        issue_last  = (seq_q.chunk == sub_last_chunk);
        for (int term = 0; term < Terms; term++) begin
          logic [LayerIndexWidth:0] index;
          index = (LayerIndexWidth + 1)'({seq_q.chunk, TermIndexWidth'(term)});
          if (index < {1'b0, seq_q.row}) begin
            issue_coef[term] = lt_pivot[index[RowWidth-1:0]];
            issue_rows[term] = (t_write && (t_write_row == index[LayerIndexWidth-1:0])) ?
                t_write_data : lt_read[term];
          end
        end
      end
      StX: begin
        issue_valid = 1'b1;
        issue_first = (seq_q.chunk == ChunkWidth'(seq_q.row >> TermIndexWidth));
        issue_last  = (seq_q.chunk == last_chunk_all);
        issue_tag   = '{phase: PhaseX, row: seq_q.row};
        for (int term = 0; term < Terms; term++) begin
          logic [LayerIndexWidth:0] index;
          index = (LayerIndexWidth + 1)'({seq_q.chunk, TermIndexWidth'(term)});
          if (index < (LayerIndexWidth + 1)'(layers_i)) begin
            issue_coef[term].i = lt_read[term][RowWidth'(seq_q.row)].i;
            issue_coef[term].q = -lt_read[term][RowWidth'(seq_q.row)].q;
            issue_rows[term]   = lt_read[term];
          end
        end
      end
      default: ;
    endcase
  end

  // ===========================================================================
  // Sequencing
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= SeqIdle;
    end else if (clear_i) begin
      seq_q <= SeqIdle;
    end else begin
      // Row loading
      if (l_accept) begin
        seq_q.l_rows <= seq_q.l_rows + 1'b1;
        if (l_i.row == '0) begin
          seq_q.load_tag   <= l_i.tag;
          seq_q.load_flags <= l_i.flags;
          seq_q.load_min   <= l_i.rinv_exp;
        end else if (l_i.rinv_exp < seq_q.load_min) begin
          seq_q.load_min <= l_i.rinv_exp;
        end
        if (l_i.last) begin
          seq_q.l_done <= 1'b1;
        end
      end
      if (t_write) begin
        seq_q.t_rows <= seq_q.t_rows + 1'b1;
      end
      if (noise_done) begin
        seq_q.noise_ready <= 1'b1;
      end
      if (commit) begin
        seq_q.layers_done <= '0;
        seq_q.x_busy      <= 1'b0;
      end else if (layer_done) begin
        seq_q.layers_done <= seq_q.layers_done + 1'b1;
      end

      unique case (seq_q.state)
        StLoad: begin
          if (seq_q.l_done) begin
            seq_q.state <= StExp;
          end
        end
        StExp: begin
          seq_q.block_exp   <= group_exp;
          seq_q.noise_ready <= 1'b0;
          seq_q.state       <= StPrep;
        end
        StPrep: begin
          seq_q.tag <= seq_q.load_tag;
          seq_q.flags <= seq_q.load_flags;
          seq_q.c_base <= (seq_q.block_exp <<< 1) - ExpSumWidth'(CBias) - ExpSumWidth'(XShift) -
              ExpSumWidth'(seq_q.load_tag.exponent);
          seq_q.l_done <= 1'b0;
          seq_q.l_rows <= '0;
          seq_q.t_rows <= '0;
          seq_q.row <= '0;
          seq_q.chunk <= '0;
          seq_q.waiting <= 1'b0;
          seq_q.state <= StSub;
        end
        StSub: begin
          if (issue_valid) begin
            seq_q.chunk <= issue_last ? '0 : seq_q.chunk + 1'b1;
            if (issue_last && (seq_q.row == last_row)) begin
              seq_q.waiting <= 1'b1;
            end else if (issue_last) begin
              seq_q.row <= seq_q.row + 1'b1;
            end
          end
          if (seq_q.waiting && (seq_q.t_rows == layers_i)) begin
            seq_q.state <= StXWait;
          end
        end
        // The previous group must have committed and the Y slot must be free
        StXWait: begin
          if (out_grant_i) begin
            seq_q.state        <= StX;
            seq_q.row          <= '0;
            seq_q.chunk        <= '0;
            seq_q.x_busy       <= 1'b1;
            seq_q.x_tag        <= seq_q.tag;
            seq_q.x_flags      <= seq_q.flags;
            seq_q.x_c_base     <= seq_q.c_base;
            seq_q.x_noise_mant <= noise_mant;
            seq_q.x_noise_exp  <= noise_exp;
          end
        end
        StX: begin
          if (issue_last) begin
            if (seq_q.row == last_row) begin
              seq_q.state <= StLoad;
              seq_q.row   <= '0;
              seq_q.chunk <= '0;
            end else begin
              seq_q.row   <= seq_q.row + 1'b1;
              seq_q.chunk <= ChunkWidth'((seq_q.row + 1'b1) >> TermIndexWidth);
            end
          end else begin
            seq_q.chunk <= seq_q.chunk + 1'b1;
          end
        end
        default: seq_q.state <= StLoad;
      endcase
    end
  end

  // X waits for the G rows of its group, which K reads one per row
  assign out_request_o = (seq_q.state == StXWait) && !seq_q.x_busy && seq_q.noise_ready &&
      (g_count_i >= GStoreCountWidth'(layers_i));
  assign out_seq_o = seq_q.tag.seq;
  assign commit = seq_q.x_busy && (seq_q.layers_done == layers_i);
  assign commit_o = commit;
  assign commit_tag_o = seq_q.x_tag;
  assign commit_flags_o = seq_q.x_flags;

  // ===========================================================================
  // Row storage
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (l_accept) begin
      rinv_q[RowWidth'(l_i.row)] <= l_i.rinv_mant;
      rinv_exp_q[RowWidth'(l_i.row)] <= l_i.rinv_exp;
      sub_amount_q[RowWidth'(l_i.row)] <= clamp_amount(
          ExpSumWidth'(UBias) - ExpSumWidth'(l_i.rinv_exp)
      );
    end
    if (seq_q.state == StPrep) begin
      for (int layer = 0; layer < MaxM; layer++) begin
        diag_amount_q[layer] <= clamp_amount(
            seq_q.block_exp + ExpSumWidth'(DiagBias) - ExpSumWidth'(rinv_exp_q[layer]));
      end
    end
  end

  // Row i of L is replaced by row i of T once it has been used. Substitution
  // reads four T rows and the L row being solved in every cycle, so the store
  // is kept in registers, four rows to a read port.
  for (genvar term = 0; term < Terms; term++) begin : lt_bank
    cplx18_t [MaxM-1:0] bank_q[MaxM/Terms];

    always_ff @(posedge clk_i) begin
      if (l_accept && (l_i.row[TermIndexWidth-1:0] == TermIndexWidth'(term))) begin
        bank_q[l_i.row[RowWidth-1:TermIndexWidth]] <= l_i.l[MaxM-1:0];
      end
      if (t_write && (t_write_row[TermIndexWidth-1:0] == TermIndexWidth'(term))) begin
        bank_q[t_write_row[RowWidth-1:TermIndexWidth]] <= t_write_data;
      end
    end

    assign lt_read[term]       = bank_q[seq_q.chunk];
    assign lt_pivot_part[term] = bank_q[seq_q.row[RowWidth-1:TermIndexWidth]];
  end

  assign lt_pivot = lt_pivot_part[seq_q.row[TermIndexWidth-1:0]];

  // ===========================================================================
  // Engine
  // ===========================================================================

  logic                   engine_valid;
  engine_tag_t            engine_tag;
  cplx_acc_t   [MaxM-1:0] engine_sum;

  mtn_tri_engine #(
      .MaxM(MaxM)
  ) u_engine (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (issue_valid),
      .in_first_i (issue_first),
      .in_last_i  (issue_last),
      .in_tag_i   (issue_tag),
      .in_coef_i  (issue_coef),
      .in_rows_i  (issue_rows),
      .out_valid_o(engine_valid),
      .out_tag_o  (engine_tag),
      .out_sum_o  (engine_sum)
  );

  // ===========================================================================
  // Rows of T
  // ===========================================================================

  mtn_t_rows #(
      .MaxM(MaxM)
  ) u_t_rows (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .in_valid_i   (engine_valid && (engine_tag.phase == PhaseSub)),
      .in_row_i     (engine_tag.row),
      .in_sum_i     (engine_sum),
      .sub_amount_i (sub_amount_q[RowWidth'(engine_tag.row)]),
      .diag_amount_i(diag_amount_q[RowWidth'(engine_tag.row)]),
      .rinv_i       (rinv_q[RowWidth'(engine_tag.row)]),
      .write_o      (t_write),
      .write_row_o  (t_write_row),
      .write_data_o (t_write_data)
  );

  // ===========================================================================
  // Rows of X
  // ===========================================================================

  mtn_x_rows #(
      .MaxM      (MaxM),
      .NoiseLevel(NoiseLevel)
  ) u_x_rows (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear_i),
      .layers_i          (layers_i),
      .es_i              (es_i),
      .failed_i          (seq_q.x_flags.failed),
      .irc_i             (seq_q.x_tag.irc.irc),
      .c_base_i          (seq_q.x_c_base),
      .noise_mant_i      (seq_q.x_noise_mant),
      .noise_exp_i       (seq_q.x_noise_exp),
      .g_pop_o           (g_pop_o),
      .g_row_i           (g_pop_row_i),
      .g_exponent_i      (g_pop_exponent_i),
      .in_valid_i        (engine_valid && (engine_tag.phase == PhaseX)),
      .in_row_i          (engine_tag.row),
      .in_sum_i          (engine_sum),
      .row_valid_o       (row_valid_o),
      .row_index_o       (row_index_o),
      .y_row_o           (y_row_o),
      .k_row_o           (k_row_o),
      .diag_valid_o      (diag_valid_o),
      .diag_index_o      (diag_index_o),
      .diag_o            (diag_o),
      .layer_valid_o     (layer_done),
      .layer_index_o     (layer_index_o),
      .layer_w_exp_o     (layer_w_exp_o),
      .layer_shift_o     (layer_shift_o),
      .layer_noise_mant_o(layer_noise_mant_o),
      .layer_noise_exp_o (layer_noise_exp_o)
  );

  assign layer_valid_o = layer_done;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic row_accept;
  logic layers_legal;

  assign row_accept   = l_accept && !clear_i;
  assign layers_legal = (layers_i != '0) && (layers_i <= LayerCountWidth'(MaxM));
`endif

  `MTN_ASSERT_KNOWN(tri_state_known, seq_q.state)
  `MTN_ASSERT(tri_rows_in_order, row_accept |-> (LayerCountWidth'(l_i.row) == seq_q.l_rows))
  `MTN_ASSERT(tri_last_row, row_accept |-> (l_i.last == (l_i.row == last_row)))
  `MTN_ASSERT(tri_rows_owned, (row_valid_o || layer_valid_o) |-> seq_q.x_busy)
  `MTN_ASSERT(tri_grant_requested, out_grant_i |-> out_request_o)
  `MTN_ASSERT(tri_layers_range, (l_valid_i || (seq_q.state != StLoad)) |-> layers_legal)
  `MTN_COVER(tri_failed_group, commit_o && seq_q.x_flags.failed)
  `MTN_COVER(tri_retried_group, commit_o && (seq_q.x_flags.retries != '0))
  `MTN_COVER(tri_sub_during_x_drain, (seq_q.state == StSub) && seq_q.x_busy)

endmodule
