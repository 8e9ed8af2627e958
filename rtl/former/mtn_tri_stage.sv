// =============================================================================
// mtn_tri_stage.sv
// Triangular stage forming L^-1, Y and K
// =============================================================================

`include "mtn_assert.svh"

module mtn_tri_stage
  import mtn_pkg::*;
  import mtn_former_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                clear_i,
    input  logic         [ LayerCountWidth-1:0] layers_i,
    input  logic         [                15:0] es_i,
    // Cholesky rows
    input  logic                                l_valid_i,
    input  chol_row_t                           l_i,
    output logic                                l_ready_o,
    // G store
    output logic                                g_pop_o,
    input  logic                                g_pop_valid_i,
    input  row18_t                              g_pop_row_i,
    input  logic signed  [   ExponentWidth-1:0] g_pop_exponent_i,
    input  logic         [GStoreCountWidth-1:0] g_count_i,
    // Gain rows
    output logic                                gain_push_o,
    output gain_row_t                           gain_row_o,
    input  logic                                gain_empty_i,
    // Y slots
    input  logic                                slot_free_i,
    input  matrix18_t                           slot_matrix_i,
    output logic                                slot_row_write_o,
    output logic         [ LayerIndexWidth-1:0] slot_row_index_o,
    output row18_t                              slot_row_data_o,
    output logic                                slot_layer_write_o,
    output logic         [ LayerIndexWidth-1:0] slot_layer_index_o,
    output logic         [      ShiftWidth-1:0] slot_layer_w_exp_o,
    output logic         [     AmountWidth-1:0] slot_layer_shift_o,
    output logic                                slot_commit_o,
    output group_tag_t                          slot_commit_tag_o,
    output group_flags_t                        slot_commit_flags_o
);

  typedef enum logic [2:0] {
    StLoad  = 3'd0,
    StPrep  = 3'd1,
    StSub   = 3'd2,
    StXWait = 3'd3,
    StX     = 3'd4,
    StKWait = 3'd5,
    StK     = 3'd6,
    StExp   = 3'd7
  } state_e;

  localparam int unsigned TreeLevels = $clog2(Lanes);

  // ===========================================================================
  // Group state
  // ===========================================================================

  state_e                             state_q;
  logic         [LayerIndexWidth-1:0] row_q;
  logic         [     ChunkWidth-1:0] chunk_q;
  logic                               wait_q;
  logic                               l_done_q;
  logic         [LayerCountWidth-1:0] g_requested_q;
  logic         [LayerCountWidth-1:0] g_loaded_q;
  logic         [LayerCountWidth-1:0] y_rows_q;
  logic         [LayerCountWidth-1:0] layers_done_q;
  group_tag_t                         load_tag_q;
  group_flags_t                       load_flags_q;
  logic signed  [     ShiftWidth-1:0] load_min_q;
  logic signed  [    ExpSumWidth-1:0] window_top;
  logic signed  [    ExpSumWidth-1:0] group_exp;
  logic signed  [  ExponentWidth-1:0] g_exp_q;
  group_tag_t                         tag_q;
  group_flags_t                       flags_q;
  logic signed  [    ExpSumWidth-1:0] block_exp_q;
  logic signed  [    ExpSumWidth-1:0] c_exp_q;
  logic                               k_busy_q;
  group_tag_t                         k_tag_q;
  group_flags_t                       k_flags_q;
  logic signed  [    ExpSumWidth-1:0] k_base_q;
  logic signed  [    ExpSumWidth-1:0] k_c_base_q;
  logic signed  [    AmountWidth-1:0] xs_q           [MaxLayers];
  logic                               k_commit;

  row18_t       [          Terms-1:0] lt_read;
  row18_t       [          Terms-1:0] lt_pivot_part;
  row18_t                             lt_pivot;
  row18_t       [          Terms-1:0] g_read;
  logic         [      RinvWidth-1:0] rinv_q         [MaxLayers];
  logic signed  [     ShiftWidth-1:0] rinv_exp_q     [MaxLayers];
  logic signed  [    AmountWidth-1:0] sub_amount_q   [MaxLayers];
  logic signed  [    AmountWidth-1:0] diag_amount_q  [MaxLayers];

  logic         [LayerIndexWidth-1:0] last_row;
  logic         [     ChunkWidth-1:0] last_chunk_all;
  logic         [     ChunkWidth-1:0] sub_last_chunk;
  logic                               l_accept;
  logic                               sub_row_done;
  logic         [LayerCountWidth-1:0] t_rows_q;
  logic                               t_write;
  logic         [LayerIndexWidth-1:0] t_write_row;
  row18_t                             t_write_data;
  logic         [LayerCountWidth-1:0] sub_needed;
  logic                               y_row_done;
  logic                               layer_done;
  logic signed  [    ExpSumWidth-1:0] double_exp;
  logic         [LayerCountWidth-1:0] l_rows_q;

  assign last_row = LayerIndexWidth'(layers_i - 1'b1);
  assign last_chunk_all = ChunkWidth'(last_row >> TermIndexWidth);
  // A chunk may issue once every T row that it reads has been written
  assign sub_needed = (LayerCountWidth'({chunk_q, TermIndexWidth'(0)}) + LayerCountWidth'(Terms) <
                       LayerCountWidth'(row_q)) ?
      LayerCountWidth'({chunk_q, TermIndexWidth'(0)}) + LayerCountWidth'(Terms) :
      LayerCountWidth'(row_q);
  assign sub_last_chunk = (row_q == '0) ? '0 : ChunkWidth'((row_q - 1'b1) >> TermIndexWidth);
  // The next group loads while K runs, because K reads neither L nor T
  assign l_ready_o = ((state_q == StLoad) || (state_q == StKWait) || (state_q == StK)) && !l_done_q;
  assign l_accept = l_valid_i && l_ready_o;
  // A layer far weaker than the others would take every bit from them, so
  // the group exponent is the largest one within a window above the smallest,
  // and a layer above the window saturates instead.
  assign window_top = ExpSumWidth'(load_min_q) + ExpSumWidth'(ExpWindow);

  // Largest eligible exponent, as a balanced tree
  logic signed [ExpSumWidth-1:0] exp_tree[TreeLevels+1][MaxLayers];

  always_comb begin
    for (int layer = 0; layer < MaxLayers; layer++) begin
      exp_tree[0][layer] = ExpSumWidth'(load_min_q);
      if ((layer < int'(layers_i)) && (ExpSumWidth'(rinv_exp_q[layer]) <= window_top)) begin
        exp_tree[0][layer] = ExpSumWidth'(rinv_exp_q[layer]);
      end
    end
    for (int level = 1; level <= TreeLevels; level++) begin
      for (int node = 0; node < MaxLayers; node++) begin
        exp_tree[level][node] = exp_tree[level-1][node];
        if (node < (MaxLayers >> level)) begin
          exp_tree[level][node] = (exp_tree[level-1][2*node] > exp_tree[level-1][2*node+1]) ?
              exp_tree[level-1][2*node] : exp_tree[level-1][2*node+1];
        end
      end
    end
  end

  assign group_exp = exp_tree[TreeLevels][0];
  assign double_exp = block_exp_q <<< 1;
  // The G count restarts when K has issued its last row, so the next
  // group's G rows load during its own substitution
  assign g_pop_o = (g_requested_q != layers_i) && (g_count_i != '0);

  // ===========================================================================
  // Issue
  // ===========================================================================

  logic                    issue_valid;
  logic                    issue_first;
  logic                    issue_last;
  engine_tag_t             issue_tag;
  cplx18_t     [Terms-1:0] issue_coef;
  row18_t      [Terms-1:0] issue_rows;

  always_comb begin
    issue_valid = 1'b0;
    issue_first = 1'b0;
    issue_last  = 1'b0;
    issue_tag   = '{phase: PhaseSub, row: row_q};
    issue_coef  = '0;
    issue_rows  = '0;

    unique case (state_q)
      StSub: begin
        // The T row being written is forwarded, which saves a cycle per row
        issue_valid = !wait_q && ((t_rows_q + LayerCountWidth'(t_write)) >= sub_needed);
        issue_first = (chunk_q == '0);
        issue_last  = (chunk_q == sub_last_chunk);
        for (int term = 0; term < Terms; term++) begin
          logic [LayerIndexWidth:0] index;
          index = {1'b0, chunk_q, TermIndexWidth'(term)};
          if (index < {1'b0, row_q}) begin
            issue_coef[term] = lt_pivot[index[LayerIndexWidth-1:0]];
            issue_rows[term] = (t_write && (t_write_row == index[LayerIndexWidth-1:0])) ?
                t_write_data : lt_read[term];
          end
        end
      end
      StX: begin
        issue_valid = 1'b1;
        issue_first = (chunk_q == ChunkWidth'(row_q >> TermIndexWidth));
        issue_last  = (chunk_q == last_chunk_all);
        issue_tag   = '{phase: PhaseX, row: row_q};
        for (int term = 0; term < Terms; term++) begin
          logic [LayerIndexWidth:0] index;
          index = {1'b0, chunk_q, TermIndexWidth'(term)};
          if (index < (LayerIndexWidth + 1)'(layers_i)) begin
            issue_coef[term].i = lt_read[term][row_q].i;
            issue_coef[term].q = -lt_read[term][row_q].q;
            issue_rows[term]   = lt_read[term];
          end
        end
      end
      StK: begin
        issue_valid = (y_rows_q > (LayerCountWidth)'(row_q));
        issue_first = (chunk_q == '0);
        issue_last  = (chunk_q == last_chunk_all);
        issue_tag   = '{phase: PhaseK, row: row_q};
        for (int term = 0; term < Terms; term++) begin
          logic [LayerIndexWidth:0] index;
          index = {1'b0, chunk_q, TermIndexWidth'(term)};
          if (index < (LayerIndexWidth + 1)'(layers_i)) begin
            issue_coef[term] = slot_matrix_i[row_q][index[LayerIndexWidth-1:0]];
            issue_rows[term] = g_read[term];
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
      state_q       <= StLoad;
      row_q         <= '0;
      chunk_q       <= '0;
      wait_q        <= 1'b0;
      l_done_q      <= 1'b0;
      l_rows_q      <= '0;
      g_requested_q <= '0;
      g_loaded_q    <= '0;
      y_rows_q      <= '0;
      layers_done_q <= '0;
      t_rows_q      <= '0;
      load_tag_q    <= '0;
      load_flags_q  <= '0;
      load_min_q    <= '0;
      g_exp_q       <= '0;
      tag_q         <= '0;
      flags_q       <= '0;
      block_exp_q   <= '0;
      c_exp_q       <= '0;
      k_busy_q      <= 1'b0;
      k_tag_q       <= '0;
      k_flags_q     <= '0;
      k_base_q      <= '0;
      k_c_base_q    <= '0;
    end else if (clear_i) begin
      state_q       <= StLoad;
      row_q         <= '0;
      chunk_q       <= '0;
      wait_q        <= 1'b0;
      l_done_q      <= 1'b0;
      l_rows_q      <= '0;
      g_requested_q <= '0;
      g_loaded_q    <= '0;
      y_rows_q      <= '0;
      layers_done_q <= '0;
      t_rows_q      <= '0;
      load_tag_q    <= '0;
      load_flags_q  <= '0;
      load_min_q    <= '0;
      g_exp_q       <= '0;
      tag_q         <= '0;
      flags_q       <= '0;
      block_exp_q   <= '0;
      c_exp_q       <= '0;
      k_busy_q      <= 1'b0;
      k_tag_q       <= '0;
      k_flags_q     <= '0;
      k_base_q      <= '0;
      k_c_base_q    <= '0;
    end else begin
      // Row and G loading
      if (l_accept) begin
        l_rows_q <= l_rows_q + 1'b1;
        if (l_i.row == '0) begin
          load_tag_q   <= l_i.tag;
          load_flags_q <= l_i.flags;
          load_min_q   <= l_i.rinv_exp;
        end else begin
          if (l_i.rinv_exp < load_min_q) begin
            load_min_q <= l_i.rinv_exp;
          end
        end
        if (l_i.last) begin
          l_done_q <= 1'b1;
        end
      end
      if (g_pop_o) begin
        g_requested_q <= g_requested_q + 1'b1;
      end
      if (g_pop_valid_i) begin
        g_loaded_q <= g_loaded_q + 1'b1;
        g_exp_q    <= g_pop_exponent_i;
      end
      if (y_row_done) begin
        y_rows_q <= y_rows_q + 1'b1;
      end
      if (sub_row_done) begin
        t_rows_q <= t_rows_q + 1'b1;
      end
      if (k_commit) begin
        layers_done_q <= '0;
        k_busy_q      <= 1'b0;
      end else if (layer_done) begin
        layers_done_q <= layers_done_q + 1'b1;
      end

      unique case (state_q)
        StLoad: begin
          if (l_done_q) begin
            state_q <= StExp;
          end
        end
        StExp: begin
          block_exp_q <= group_exp;
          state_q     <= StPrep;
        end
        StPrep: begin
          tag_q <= load_tag_q;
          flags_q <= load_flags_q;
          c_exp_q <= double_exp - ExpSumWidth'(CBias) - ExpSumWidth'(load_tag_q.exponent);
          l_done_q <= 1'b0;
          l_rows_q <= '0;
          t_rows_q <= '0;
          row_q <= '0;
          chunk_q <= '0;
          wait_q <= 1'b0;
          state_q <= StSub;
        end
        StSub: begin
          if (issue_valid) begin
            chunk_q <= issue_last ? '0 : chunk_q + 1'b1;
            if (issue_last && (row_q == last_row)) begin
              wait_q <= 1'b1;
            end else if (issue_last) begin
              row_q <= row_q + 1'b1;
            end
          end
          if (wait_q && (t_rows_q == layers_i)) begin
            state_q <= StXWait;
          end
        end
        // The previous group must have committed its Y entry first
        StXWait: begin
          if (slot_free_i && !k_busy_q) begin
            state_q <= StX;
            row_q   <= '0;
            chunk_q <= '0;
          end
        end
        StX: begin
          if (issue_last) begin
            if (row_q == last_row) begin
              state_q <= StKWait;
              row_q   <= '0;
              chunk_q <= '0;
            end else begin
              row_q   <= row_q + 1'b1;
              chunk_q <= ChunkWidth'((row_q + 1'b1) >> TermIndexWidth);
            end
          end else begin
            chunk_q <= chunk_q + 1'b1;
          end
        end
        StKWait: begin
          if (gain_empty_i && (g_loaded_q == layers_i)) begin
            state_q <= StK;
            k_busy_q <= 1'b1;
            k_tag_q <= tag_q;
            k_flags_q <= flags_q;
            k_base_q <= ExpSumWidth'(KBias) + ExpSumWidth'(XShift) + ExpSumWidth'(tag_q.exponent) -
                ExpSumWidth'(g_exp_q) - (block_exp_q <<< 1);
            k_c_base_q <= c_exp_q - ExpSumWidth'(XShift);
          end
        end
        StK: begin
          if (issue_valid) begin
            if (issue_last) begin
              chunk_q <= '0;
              if (row_q == last_row) begin
                state_q       <= StLoad;
                row_q         <= '0;
                y_rows_q      <= '0;
                g_requested_q <= '0;
                g_loaded_q    <= '0;
              end else begin
                row_q <= row_q + 1'b1;
              end
            end else begin
              chunk_q <= chunk_q + 1'b1;
            end
          end
        end
        default: state_q <= StLoad;
      endcase
    end
  end

  assign k_commit            = k_busy_q && (layers_done_q == layers_i);
  assign slot_commit_o       = k_commit;
  assign slot_commit_tag_o   = k_tag_q;
  assign slot_commit_flags_o = k_flags_q;

  // ===========================================================================
  // Row storage
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (l_accept) begin
      rinv_q[l_i.row]       <= l_i.rinv_mant;
      rinv_exp_q[l_i.row]   <= l_i.rinv_exp;
      sub_amount_q[l_i.row] <= clamp_amount(ExpSumWidth'(UBias) - ExpSumWidth'(l_i.rinv_exp));
    end
    if (state_q == StPrep) begin
      for (int layer = 0; layer < MaxLayers; layer++) begin
        diag_amount_q[layer] <=
            clamp_amount(block_exp_q + ExpSumWidth'(DiagBias) - ExpSumWidth'(rinv_exp_q[layer]));
      end
    end
  end

  // L and T rows are banked by term, which keeps each bank under the size
  // that layout takes as registers and gives every engine term its own read
  // port. The row being solved is read from all banks and picked by its low
  // bits.
  for (genvar term = 0; term < Terms; term++) begin : lt_bank
    row18_t bank_q[MaxLayers/Terms];

    always_ff @(posedge clk_i) begin
      if (l_accept && (l_i.row[TermIndexWidth-1:0] == TermIndexWidth'(term))) begin
        bank_q[l_i.row[LayerIndexWidth-1:TermIndexWidth]] <= l_i.l;
      end
      if (t_write && (t_write_row[TermIndexWidth-1:0] == TermIndexWidth'(term))) begin
        bank_q[t_write_row[LayerIndexWidth-1:TermIndexWidth]] <= t_write_data;
      end
    end

    assign lt_read[term]       = bank_q[chunk_q];
    assign lt_pivot_part[term] = bank_q[row_q[LayerIndexWidth-1:TermIndexWidth]];
  end

  assign lt_pivot = lt_pivot_part[row_q[TermIndexWidth-1:0]];

  // G rows are banked the same way
  for (genvar term = 0; term < Terms; term++) begin : g_bank
    row18_t bank_q[MaxLayers/Terms];

    always_ff @(posedge clk_i) begin
      if (g_pop_valid_i && (g_loaded_q[TermIndexWidth-1:0] == TermIndexWidth'(term))) begin
        bank_q[g_loaded_q[LayerIndexWidth-1:TermIndexWidth]] <= g_pop_row_i;
      end
    end

    assign g_read[term] = bank_q[chunk_q];
  end

  // ===========================================================================
  // Engine
  // ===========================================================================

  logic        engine_valid;
  engine_tag_t engine_tag;
  acc_row_t    engine_sum;

  mtn_tri_engine u_engine (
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
  // Post-processing
  // ===========================================================================

  localparam int unsigned PostStages = 3;

  logic         [PostStages-1:0] post_valid_q;
  engine_tag_t  [PostStages-1:0] post_tag_q;

  cplx_wide_t   [     Lanes-1:0] aligned_q;
  logic                          aligned_round_q;
  logic signed  [ WideWidth-1:0] diag_aligned_q;
  logic                          diag_round_q;
  cplx18_t      [     Lanes-1:0] rounded_q;
  row18_t                        k_y_row_q;
  logic signed  [ MantWidth-1:0] diag_q          [2];

  cplx_scaled_t [     Lanes-1:0] scaled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      post_valid_q <= '0;
      post_tag_q   <= '0;
    end else if (clear_i) begin
      post_valid_q <= '0;
      post_tag_q   <= '0;
    end else begin
      post_valid_q <= {post_valid_q[PostStages-2:0], engine_valid && (engine_tag.phase != PhaseX)};
      post_tag_q   <= {post_tag_q[PostStages-2:0], engine_tag};
    end
  end

  // Align
  logic signed [AmountWidth-1:0] align_amount;

  always_comb begin
    unique case (engine_tag.phase)
      PhaseSub: align_amount = sub_amount_q[engine_tag.row];
      default:  align_amount = clamp_amount(k_base_q - ExpSumWidth'(xs_q[engine_tag.row]));
    endcase
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      if (engine_tag.phase == PhaseSub) begin
        aligned_q[lane].i <= align(-WideWidth'(engine_sum[lane].i), align_amount);
        aligned_q[lane].q <= align(-WideWidth'(engine_sum[lane].q), align_amount);
      end else begin
        aligned_q[lane].i <= align(WideWidth'(engine_sum[lane].i), align_amount);
        aligned_q[lane].q <= align(WideWidth'(engine_sum[lane].q), align_amount);
      end
    end
    aligned_round_q <= (align_amount >= AmountWidth'(1));
    diag_aligned_q  <= align(WideWidth'(rinv_q[engine_tag.row]), diag_amount_q[engine_tag.row]);
    diag_round_q    <= (diag_amount_q[engine_tag.row] >= AmountWidth'(1));
  end

  // Round and saturate
  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      rounded_q[lane].i <= sat18(round_half(aligned_q[lane].i, aligned_round_q));
      rounded_q[lane].q <= sat18(round_half(aligned_q[lane].q, aligned_round_q));
    end
    diag_q[0] <= sat18(round_half(diag_aligned_q, diag_round_q));
    diag_q[1] <= diag_q[0];
  end

  // The Y row for the K scaling is selected a stage early to keep the slot
  // multiplexer off the multiply. The slot cannot change while K runs.
  always_ff @(posedge clk_i) begin
    k_y_row_q <= slot_matrix_i[post_tag_q[0].row];
  end

  // Gain row
  logic   [LayerIndexWidth-1:0] k_row;
  row18_t                       k_masked;

  assign k_row = post_tag_q[1].row;

  always_comb begin
    k_masked = rounded_q;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (k_flags_q.failed || (lane >= int'(layers_i))) begin
        k_masked[lane] = '0;
      end
    end
  end

  assign gain_push_o      = post_valid_q[1] && (post_tag_q[1].phase == PhaseK);
  assign gain_row_o.tag   = k_tag_q;
  assign gain_row_o.flags = k_flags_q;
  assign gain_row_o.row   = k_row;
  assign gain_row_o.last  = (k_row == last_row);
  assign gain_row_o.k     = k_masked;

  // Scale by the reciprocal, or by y for the row energy
  logic signed [MantWidth:0] factor;

  assign factor = {1'b0, rinv_q[post_tag_q[1].row]};

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      if (post_tag_q[1].phase == PhaseK) begin
        scaled_q[lane].i <= k_masked[lane].i * k_y_row_q[lane].i;
        scaled_q[lane].q <= k_masked[lane].q * k_y_row_q[lane].q;
      end else begin
        scaled_q[lane].i <= rounded_q[lane].i * factor;
        scaled_q[lane].q <= rounded_q[lane].q * factor;
      end
    end
  end

  // Write T or Y, or form the energy terms
  logic        [LayerIndexWidth-1:0] out_row;
  phase_e                            out_phase;
  logic signed [         RWidth-1:0] energy_terms[Lanes];

  assign out_row   = post_tag_q[2].row;
  assign out_phase = post_tag_q[2].phase;

  always_comb begin
    t_write_data = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (lane < int'(out_row)) begin
        t_write_data[lane].i = sat18(round_fixed(WideWidth'(scaled_q[lane].i), TShift));
        t_write_data[lane].q = sat18(round_fixed(WideWidth'(scaled_q[lane].q), TShift));
      end else if (lane == int'(out_row)) begin
        t_write_data[lane].i = diag_q[1];
      end
      energy_terms[lane] =
          RWidth'(select_add(SelectWidth'(scaled_q[lane].i), SelectWidth'(scaled_q[lane].q), 1'b0));
    end
  end

  assign t_write      = post_valid_q[2] && (out_phase == PhaseSub);
  assign t_write_row  = out_row;
  assign sub_row_done = t_write;

  // ===========================================================================
  // X rows
  // ===========================================================================

  logic                              x_shift_valid;
  logic        [LayerIndexWidth-1:0] x_shift_row;
  logic signed [    AmountWidth-1:0] x_shift;

  mtn_x_rows u_x_rows (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .layers_i     (layers_i),
      .es_i         (es_i),
      .failed_i     (flags_q.failed),
      .in_valid_i   (engine_valid && (engine_tag.phase == PhaseX)),
      .in_row_i     (engine_tag.row),
      .in_sum_i     (engine_sum),
      .shift_valid_o(x_shift_valid),
      .shift_row_o  (x_shift_row),
      .shift_o      (x_shift),
      .y_valid_o    (y_row_done),
      .y_row_o      (slot_row_index_o),
      .y_data_o     (slot_row_data_o)
  );

  always_ff @(posedge clk_i) begin
    if (x_shift_valid) begin
      xs_q[x_shift_row] <= x_shift;
    end
  end

  assign slot_row_write_o = y_row_done;

  // ===========================================================================
  // Row energy and layer shift
  // ===========================================================================

  logic        [       TreeLevels:0] energy_valid_q;
  logic        [LayerIndexWidth-1:0] energy_row_q    [TreeLevels+1];
  logic signed [         RWidth-1:0] energy_tree_q   [TreeLevels+1] [Lanes];
  logic        [    BitlenWidth-1:0] energy_length_q;
  logic                              length_valid_q;
  logic        [LayerIndexWidth-1:0] length_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      energy_valid_q <= '0;
      length_valid_q <= 1'b0;
    end else if (clear_i) begin
      energy_valid_q <= '0;
      length_valid_q <= 1'b0;
    end else begin
      energy_valid_q <= {energy_valid_q[TreeLevels-1:0], post_valid_q[2] && (out_phase == PhaseK)};
      length_valid_q <= energy_valid_q[TreeLevels];
    end
  end

  always_ff @(posedge clk_i) begin
    energy_row_q[0] <= out_row;
    for (int lane = 0; lane < Lanes; lane++) begin
      energy_tree_q[0][lane] <= energy_terms[lane];
    end
    for (int level = 1; level <= TreeLevels; level++) begin
      energy_row_q[level] <= energy_row_q[level-1];
      for (int lane = 0; lane < (Lanes >> level); lane++) begin
        energy_tree_q[level][lane] <= RWidth'(select_add(
            SelectWidth'(energy_tree_q[level-1][2*lane]),
            SelectWidth'(energy_tree_q[level-1][2*lane+1]),
            1'b0
        ));
      end
    end
    energy_length_q <= bitlen(energy_tree_q[TreeLevels][0]);
    length_row_q    <= energy_row_q[TreeLevels];
  end

  logic signed [ExpSumWidth-1:0] level_scale;
  logic signed [ExpSumWidth-1:0] level_value;
  logic signed [ExpSumWidth-1:0] level_shift;
  logic signed [ExpSumWidth-1:0] level_exp;

  always_comb begin
    level_scale = k_c_base_q + ExpSumWidth'(xs_q[length_row_q]);
    level_value = ExpSumWidth'($signed({1'b0, energy_length_q})) - ExpSumWidth'(TShift) -
        level_scale;
    level_shift = ((level_value + ExpSumWidth'(1)) >>> 1) - ExpSumWidth'(SHeadroom);
    level_exp = level_shift + level_scale;
    if (level_exp < ExpSumWidth'(WExpMin)) begin
      level_exp = ExpSumWidth'(WExpMin);
    end else if (level_exp > ExpSumWidth'(WExpMax)) begin
      level_exp = ExpSumWidth'(WExpMax);
    end
    if (k_flags_q.failed) begin
      level_exp = '0;
    end
  end

  assign layer_done         = length_valid_q;
  assign slot_layer_write_o = length_valid_q;
  assign slot_layer_index_o = length_row_q;
  assign slot_layer_w_exp_o = ShiftWidth'(level_exp);
  assign slot_layer_shift_o = clamp_amount(level_exp - level_scale);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic row_accept;
  logic layers_legal;

  assign row_accept   = l_accept && !clear_i;
  assign layers_legal = (layers_i != '0) && (layers_i <= LayerCountWidth'(MaxLayers));
`endif

  `MTN_ASSERT_KNOWN(tri_state_known, state_q)
  `MTN_ASSERT(tri_rows_in_order, row_accept |-> (LayerCountWidth'(l_i.row) == l_rows_q))
  `MTN_ASSERT(tri_last_row, row_accept |-> (l_i.last == (l_i.row == last_row)))
  `MTN_ASSERT(tri_gain_owned, gain_push_o |-> k_busy_q)
  `MTN_ASSERT(tri_one_k_group, (state_q == StKWait && gain_empty_i) |-> !k_busy_q)
  `MTN_ASSERT(tri_slot_owned, slot_row_write_o |-> slot_free_i)
  `MTN_ASSERT(tri_layers_range, (l_valid_i || (state_q != StLoad)) |-> layers_legal)
  `MTN_COVER(tri_failed_group, slot_commit_o && k_flags_q.failed)
  `MTN_COVER(tri_retried_group, slot_commit_o && (k_flags_q.retries != '0))
  `MTN_COVER(tri_load_during_k, l_accept && (state_q == StK))

endmodule
