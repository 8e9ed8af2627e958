// =============================================================================
// mtn_neumann.sv
// Neumann series inverse, Y, K and layer shifts
// =============================================================================

`include "mtn_assert.svh"

module mtn_neumann
  import mtn_pkg::*;
  import mtn_neumann_pkg::*;
  import mtn_round_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input job_ctx_t job_ctx_i,
    input logic     job_clear_i,

    input  logic      a_valid_i,
    input  gram_row_t a_i,
    output logic      a_ready_o,

    input  logic      g_valid_i,
    input  gram_row_t g_i,
    output logic      g_ready_o,

    input  logic         check_valid_i,
    input  group_check_t check_i,
    output logic         check_ready_o,

    output logic     inv_valid_o,
    output inv_row_t inv_o,
    input  logic     inv_ready_i
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned Contexts = 2;
  localparam int unsigned ARamDepth = Contexts * MaxLayers;
  localparam int unsigned RecipLatency = 6;
  localparam int unsigned OutRows = 2 * MaxLayers;
  localparam int unsigned ReservedWidth = $clog2(OutRows + 1);

  typedef logic [1:0] terms_t;

  // ===========================================================================
  // A rows and diagonal reciprocals
  // ===========================================================================

  logic                              load_ctx_q;
  logic        [       Contexts-1:0] full_q;
  logic        [       Contexts-1:0] ready_q;
  logic        [       Contexts-1:0] failed_q;
  group_tag_t                        tag_q           [      Contexts];
  logic        [LayerCountWidth-1:0] rows_q          [      Contexts];
  logic        [     RecipWidth-1:0] rc_q            [      Contexts] [MaxLayers];
  logic        [       MsbWidth-1:0] msb_q           [      Contexts] [MaxLayers];
  logic                              a_accept;
  logic signed [      MantWidth-1:0] diag;
  logic        [       MsbWidth-1:0] diag_msb;

  logic                              ld_valid_q;
  logic        [     RecipLatency:1] ld_valid_pipe_q;
  logic        [      MantWidth-1:0] ld_xm_q;
  logic        [     RecipLatency:0] ld_ctx_q;
  logic        [     RecipLatency:0] ld_last_q;
  logic        [     RecipLatency:0] ld_tiny_q;
  logic        [LayerIndexWidth-1:0] ld_row_q        [RecipLatency+1];
  logic        [       MsbWidth-1:0] ld_msb_q        [RecipLatency+1];
  logic        [LayerIndexWidth-1:0] load_row_q;
  logic        [      MantWidth-1:0] recip;
  logic        [     RecipWidth-1:0] recip_clamped;

  // Group under way and its reads of the A rows
  logic                              busy_q;
  logic                              grp_ctx_q;
  logic                              release_ctx;
  logic                              f_read;
  logic        [LayerIndexWidth-1:0] f_read_row_q;
  logic        [LayerIndexWidth-1:0] f_read_row;
  logic        [LayerCountWidth-1:0] f_read_m;
  logic                              f_read_ctx;
  logic                              start;
  row18_t                            a_row;

  assign a_ready_o = !full_q[load_ctx_q];
  assign a_accept  = a_valid_i && a_ready_o;
  assign diag      = a_i.a[a_i.row].i;
  assign diag_msb  = msb18(diag);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_ctx_q      <= 1'b0;
      load_row_q      <= '0;
      full_q          <= '0;
      ready_q         <= '0;
      failed_q        <= '0;
      ld_valid_q      <= 1'b0;
      ld_valid_pipe_q <= '0;
      rows_q          <= '{default: '0};
      tag_q           <= '{default: '0};
    end else if (job_clear_i) begin
      load_ctx_q      <= 1'b0;
      load_row_q      <= '0;
      full_q          <= '0;
      ready_q         <= '0;
      failed_q        <= '0;
      ld_valid_q      <= 1'b0;
      ld_valid_pipe_q <= '0;
    end else begin
      ld_valid_q      <= a_accept;
      ld_valid_pipe_q <= {ld_valid_pipe_q[RecipLatency-1:1], ld_valid_q};

      if (a_accept) begin
        load_row_q <= a_i.last ? '0 : load_row_q + 1'b1;
      end
      if (a_accept && a_i.last) begin
        full_q[load_ctx_q] <= 1'b1;
        rows_q[load_ctx_q] <= LayerCountWidth'(a_i.row) + LayerCountWidth'(1);
        tag_q[load_ctx_q]  <= a_i.tag;
        load_ctx_q         <= !load_ctx_q;
      end

      // Reciprocal written back, context ready after its last row
      if (ld_valid_pipe_q[RecipLatency]) begin
        rc_q[ld_ctx_q[RecipLatency]][ld_row_q[RecipLatency]] <=
            ld_tiny_q[RecipLatency] ? RecipMax : recip_clamped;
        msb_q[ld_ctx_q[RecipLatency]][ld_row_q[RecipLatency]] <=
            ld_tiny_q[RecipLatency] ? TinyMsb : ld_msb_q[RecipLatency];
        if (ld_tiny_q[RecipLatency]) begin
          failed_q[ld_ctx_q[RecipLatency]] <= 1'b1;
        end
        if (ld_last_q[RecipLatency]) begin
          ready_q[ld_ctx_q[RecipLatency]] <= 1'b1;
        end
      end

      if (release_ctx) begin
        full_q[f_read_ctx]   <= 1'b0;
        ready_q[f_read_ctx]  <= 1'b0;
        failed_q[f_read_ctx] <= 1'b0;
      end
    end
  end

  // A tiny diagonal still goes through the reciprocal, with a normalized
  // stand-in, and its result is replaced on the way back
  always_ff @(posedge clk_i) begin
    if (a_accept) begin
      ld_xm_q      <= (diag <= DiagFloor) ? MantWidth'(1 << (MantWidth - 1)) :
          MantWidth'(diag << (MsbWidth'(MantWidth - 1) - diag_msb));
      ld_ctx_q[0] <= load_ctx_q;
      ld_last_q[0] <= a_i.last;
      ld_tiny_q[0] <= (diag <= DiagFloor);
      ld_row_q[0] <= a_i.row;
      ld_msb_q[0] <= diag_msb;
    end
    for (int stage = 1; stage <= RecipLatency; stage++) begin
      ld_ctx_q[stage]  <= ld_ctx_q[stage-1];
      ld_last_q[stage] <= ld_last_q[stage-1];
      ld_tiny_q[stage] <= ld_tiny_q[stage-1];
      ld_row_q[stage]  <= ld_row_q[stage-1];
      ld_msb_q[stage]  <= ld_msb_q[stage-1];
    end
  end

  mtn_recip u_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(ld_valid_q),
      .x_i    (ld_xm_q),
      .y_o    (recip)
  );

  assign recip_clamped = (recip > MantWidth'(RecipMax)) ? RecipMax : RecipWidth'(recip);

  mtn_ram_1r1w #(
      .Width($bits(row18_t)),
      .Depth(ARamDepth)
  ) u_a_rows (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_en_i  (a_accept),
      .write_addr_i({load_ctx_q, a_i.row}),
      .write_data_i(a_i.a),
      .read_en_i   (f_read),
      .read_addr_i ({f_read_ctx, f_read_row}),
      .read_data_o (a_row)
  );

  // ===========================================================================
  // G rows
  // ===========================================================================

  logic                            g_full_q;
  matrix18_t                       g_bank_q;
  logic signed [ExponentWidth-1:0] g_exp_q;
  logic                            g_release;

  assign g_ready_o = !g_full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g_full_q <= 1'b0;
      g_exp_q  <= '0;
    end else if (job_clear_i) begin
      g_full_q <= 1'b0;
    end else begin
      if (g_valid_i && g_ready_o && g_i.last) begin
        g_full_q <= 1'b1;
        g_exp_q  <= g_i.g_exponent;
      end else if (g_release) begin
        g_full_q <= 1'b0;
      end
    end
  end

  // The array reads every row of G and F in every cycle, so both are held in
  // registers rather than in a RAM
  always_ff @(posedge clk_i) begin
    if (g_valid_i && g_ready_o) begin
      g_bank_q[g_i.row] <= g_i.g;
    end
  end

  // ===========================================================================
  // Group start
  // ===========================================================================

  logic                               cur_ctx_q;
  logic         [  ReservedWidth-1:0] reserved_q;
  logic         [LayerCountWidth-1:0] grp_m_q;
  terms_t                             grp_terms_q;
  logic                               fresh;
  logic                               check_taken_q;
  group_check_t                       grp_check_q;
  logic                               fresh_ready;
  logic                               fresh_tiny;
  logic         [     RecipWidth-1:0] fresh_rc;
  logic         [       MsbWidth-1:0] fresh_msb;
  logic                               grp_failed_q;
  group_tag_t                         grp_tag_q;
  group_flags_t                       grp_flags_q;
  logic signed  [  ExponentWidth-1:0] grp_ea_q;
  logic signed  [  ExponentWidth-1:0] grp_eg_q;
  logic         [               15:0] grp_es_q;
  logic         [     RecipWidth-1:0] grp_rc_q      [MaxLayers];
  logic         [       MsbWidth-1:0] grp_msb_q     [MaxLayers];
  logic         [      MaxLayers-1:0] grp_mask_q;
  terms_t                             job_terms;
  logic                               last_push;
  logic                               inv_pop;

  always_comb begin
    if (job_ctx_i.tmpl.inverse_mode == INV_MATCHED) begin
      job_terms = 2'd1;
    end else if (job_ctx_i.tmpl.neumann_terms == 2'd3) begin
      job_terms = 2'd3;
    end else begin
      job_terms = 2'd2;
    end
  end

  // A group may start in the cycle its last reciprocal is written, which
  // takes that reciprocal from the write-back rather than from rc_q
  assign fresh = ld_valid_pipe_q[RecipLatency] && (ld_ctx_q[RecipLatency] == cur_ctx_q);
  assign fresh_rc = ld_tiny_q[RecipLatency] ? RecipMax : recip_clamped;
  assign fresh_msb = ld_tiny_q[RecipLatency] ? TinyMsb : ld_msb_q[RecipLatency];
  assign fresh_ready = fresh && ld_last_q[RecipLatency];
  assign fresh_tiny = fresh && ld_tiny_q[RecipLatency];

  // The monitor fields are needed only at the first output row. They reach
  // the unit at most 15 cycles after the group's last A row, while the first
  // output row leaves at least 18 cycles after the start, so the start does
  // not wait for them.
  assign start = !busy_q && (ready_q[cur_ctx_q] || fresh_ready) && g_full_q &&
                 (32'(reserved_q) + 32'(rows_q[cur_ctx_q]) <= OutRows);
  assign check_ready_o = busy_q && !check_taken_q;
  assign inv_pop = inv_valid_o && inv_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q        <= 1'b0;
      check_taken_q <= 1'b0;
      cur_ctx_q     <= 1'b0;
      grp_ctx_q     <= 1'b0;
      reserved_q    <= '0;
    end else if (job_clear_i) begin
      busy_q        <= 1'b0;
      check_taken_q <= 1'b0;
      cur_ctx_q     <= 1'b0;
      grp_ctx_q     <= 1'b0;
      reserved_q    <= '0;
    end else begin
      if (start) begin
        busy_q        <= 1'b1;
        check_taken_q <= 1'b0;
        cur_ctx_q     <= !cur_ctx_q;
        grp_ctx_q     <= cur_ctx_q;
      end else if (last_push) begin
        busy_q <= 1'b0;
      end
      if (check_valid_i && check_ready_o) begin
        check_taken_q <= 1'b1;
      end
      reserved_q <= reserved_q + (start ? ReservedWidth'(rows_q[cur_ctx_q]) : '0) -
          ReservedWidth'(inv_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      grp_m_q            <= rows_q[cur_ctx_q];
      grp_terms_q        <= job_terms;
      grp_failed_q       <= failed_q[cur_ctx_q] || fresh_tiny;
      grp_tag_q          <= tag_q[cur_ctx_q];
      grp_flags_q        <= '0;
      grp_flags_q.failed <= failed_q[cur_ctx_q] || fresh_tiny;
      grp_flags_q.mode   <= (job_terms == 2'd1) ? INV_MATCHED : INV_NEUMANN;
      grp_ea_q           <= tag_q[cur_ctx_q].exponent;
      grp_eg_q           <= g_exp_q;
      grp_es_q           <= job_ctx_i.tmpl.es;
      for (int lane = 0; lane < MaxLayers; lane++) begin
        grp_mask_q[lane] <= (LayerCountWidth'(lane) < rows_q[cur_ctx_q]);
        if (LayerCountWidth'(lane) >= rows_q[cur_ctx_q]) begin
          grp_rc_q[lane] <= '0;
        end else if (fresh && (ld_row_q[RecipLatency] == LayerIndexWidth'(lane))) begin
          grp_rc_q[lane] <= fresh_rc;
        end else begin
          grp_rc_q[lane] <= rc_q[cur_ctx_q][lane];
        end
        if (fresh && (ld_row_q[RecipLatency] == LayerIndexWidth'(lane))) begin
          grp_msb_q[lane] <= fresh_msb;
        end else begin
          grp_msb_q[lane] <= msb_q[cur_ctx_q][lane];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_valid_i && check_ready_o) begin
      grp_check_q <= check_i;
    end
  end

  // ===========================================================================
  // Rows of F
  // ===========================================================================

  logic                              f_active_q;
  logic                              f_last_read;
  logic                              fr1_valid_q;
  logic        [LayerIndexWidth-1:0] fr1_row_q;
  logic                              fr2_valid_q;
  logic        [LayerIndexWidth-1:0] fr2_row_q;
  logic signed [   ProductWidth-1:0] fr2_i_q     [MaxLayers];
  logic signed [   ProductWidth-1:0] fr2_q_q     [MaxLayers];
  logic                              fr3_valid_q;
  logic        [LayerIndexWidth-1:0] fr3_row_q;
  row18_t                            fr3_f_q;
  row18_t                            fr3_s_q;
  logic signed [      MantWidth-1:0] fr3_rc_q;

  // Row 0 is read in the cycle of the start, row r from the row counter
  assign f_read      = start || f_active_q;
  assign f_read_row  = start ? '0 : f_read_row_q;
  assign f_last_read = f_read && (LayerCountWidth'(f_read_row) == f_read_m - 1'b1);
  assign f_read_m    = start ? rows_q[cur_ctx_q] : grp_m_q;
  assign f_read_ctx  = start ? cur_ctx_q : grp_ctx_q;
  assign release_ctx = f_last_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f_active_q   <= 1'b0;
      f_read_row_q <= '0;
      fr1_valid_q  <= 1'b0;
      fr2_valid_q  <= 1'b0;
      fr3_valid_q  <= 1'b0;
    end else if (job_clear_i) begin
      f_active_q   <= 1'b0;
      f_read_row_q <= '0;
      fr1_valid_q  <= 1'b0;
      fr2_valid_q  <= 1'b0;
      fr3_valid_q  <= 1'b0;
    end else begin
      if (f_last_read) begin
        f_active_q <= 1'b0;
      end else if (f_read) begin
        f_active_q   <= 1'b1;
        f_read_row_q <= f_read_row + 1'b1;
      end
      fr1_valid_q <= f_read;
      fr2_valid_q <= fr1_valid_q;
      fr3_valid_q <= fr2_valid_q;
    end
  end

  // a_ij times the reciprocal of column j
  always_ff @(posedge clk_i) begin
    fr1_row_q <= f_read_row;
    fr2_row_q <= fr1_row_q;
    fr3_row_q <= fr2_row_q;
    for (int lane = 0; lane < MaxLayers; lane++) begin
      fr2_i_q[lane] <= a_row[lane].i * $signed({1'b0, grp_rc_q[lane]});
      fr2_q_q[lane] <= a_row[lane].q * $signed({1'b0, grp_rc_q[lane]});
    end
    for (int lane = 0; lane < MaxLayers; lane++) begin
      logic signed [AmountWidth-1:0] amount;
      cplx18_t                       f;
      amount = AmountWidth'(grp_msb_q[lane]) + AmountWidth'(1);
      f.i    = sat18(round_half(align(WideWidth'(fr2_i_q[lane]), amount), 1'b1));
      f.q    = sat18(round_half(align(WideWidth'(fr2_q_q[lane]), amount), 1'b1));
      if ((LayerIndexWidth'(lane) == fr2_row_q) || !grp_mask_q[lane]) begin
        f = '0;
      end
      fr3_f_q[lane] <= f;

      // Row of S for k <= 2, negated, so that X takes it times -rc_i. The
      // diagonal is 2^15, and rnd(-f, 1) equals -(f >> 1).
      if (LayerIndexWidth'(lane) == fr2_row_q) begin
        fr3_s_q[lane].i <= -MantWidth'(1 << (DiagShift - XShift));
        fr3_s_q[lane].q <= '0;
      end else if (grp_terms_q == 2'd1) begin
        fr3_s_q[lane] <= '0;
      end else begin
        fr3_s_q[lane].i <= f.i >>> 1;
        fr3_s_q[lane].q <= f.q >>> 1;
      end
    end
    fr3_rc_q <= -$signed({1'b0, grp_rc_q[fr2_row_q]});
  end

  // ===========================================================================
  // F bank and the pass for F^2
  // ===========================================================================

  matrix18_t                       f_bank_q;
  logic                            square_active_q;
  logic      [LayerIndexWidth-1:0] square_row_q;
  row18_t                          square_u_q;
  logic                            square_issue;
  logic                            gain_issue;
  logic                            y2_valid_q;
  logic      [LayerIndexWidth-1:0] y2_row_q;
  row18_t                          y2_y_q;

  // One copy of y2_valid_q per term selects that term's operands, so that no
  // single flop drives the operand select of the whole array
  (* keep *)logic      [      MaxLayers-1:0] gain_select_q;

  // Rows of Y enter the array as soon as they are formed, ahead of F^2
  assign gain_issue   = y2_valid_q;
  assign square_issue = square_active_q && !gain_issue;
  assign g_release    = gain_issue && (LayerCountWidth'(y2_row_q) == grp_m_q - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      square_active_q <= 1'b0;
      square_row_q    <= '0;
    end else if (job_clear_i) begin
      square_active_q <= 1'b0;
      square_row_q    <= '0;
    end else begin
      if (fr3_valid_q && (grp_terms_q == 2'd3) &&
          (LayerCountWidth'(fr3_row_q) == grp_m_q - 1'b1)) begin
        square_active_q <= 1'b1;
        square_row_q    <= '0;
      end else if (square_issue) begin
        if (LayerCountWidth'(square_row_q) == grp_m_q - 1'b1) begin
          square_active_q <= 1'b0;
        end
        square_row_q <= square_row_q + 1'b1;
      end
    end
  end

  // The row of F for the next issue is looked up a cycle ahead, so that the
  // multipliers see only a two-way select in front of them
  always_ff @(posedge clk_i) begin
    if (fr3_valid_q && (grp_terms_q == 2'd3)) begin
      f_bank_q[fr3_row_q] <= fr3_f_q;
    end
    if (fr3_valid_q && (grp_terms_q == 2'd3) && (fr3_row_q == '0)) begin
      square_u_q <= fr3_f_q;
    end else if (square_issue) begin
      square_u_q <= f_bank_q[square_row_q+1'b1];
    end
  end

  // ===========================================================================
  // Product array
  // ===========================================================================

  array_tag_t issue_tag;
  row18_t     issue_u;
  matrix18_t  issue_v;
  logic       array_valid;
  array_tag_t array_tag;
  acc_row_t   array_p;

  always_comb begin
    issue_tag.pass = gain_issue ? PassGain : PassSquare;
    issue_tag.row  = gain_issue ? y2_row_q : square_row_q;
    for (int term = 0; term < MaxLayers; term++) begin
      issue_u[term] = gain_select_q[term] ? y2_y_q[term] : square_u_q[term];
      if (!grp_mask_q[term]) begin
        issue_v[term] = '0;
      end else begin
        issue_v[term] = gain_select_q[term] ? g_bank_q[term] : f_bank_q[term];
      end
    end
  end

  mtn_neumann_array u_array (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (job_clear_i),
      .issue_valid_i(gain_issue || square_issue),
      .issue_tag_i  (issue_tag),
      .u_i          (issue_u),
      .v_i          (issue_v),
      .out_valid_o  (array_valid),
      .out_tag_o    (array_tag),
      .out_o        (array_p)
  );

  // ===========================================================================
  // Series sum and row normalization
  // ===========================================================================

  logic                              s_in_valid;
  logic        [LayerIndexWidth-1:0] s_in_row;
  row18_t                            s_in_f;
  acc_row_t                          s_in_p;
  logic                              s1_valid_q;
  logic        [LayerIndexWidth-1:0] s1_row_q;
  acc_row_t                          s1_sum_q;
  logic                              s2_valid_q;
  logic        [LayerIndexWidth-1:0] s2_row_q;
  acc_row_t                          s2_sum_q;
  logic signed [    AmountWidth-1:0] s2_xs_q;
  logic                              s3_valid_q;
  logic        [LayerIndexWidth-1:0] s3_row_q;
  acc_row_t                          s3_aligned_q;
  logic signed [    AmountWidth-1:0] s3_xs_q;
  logic                              s4_valid_q;
  logic        [LayerIndexWidth-1:0] s4_row_q;
  row18_t                            s4_s_q;
  logic signed [    AmountWidth-1:0] s4_xs_q;
  logic signed [      MantWidth-1:0] s4_rc_q;
  logic        [       AccWidth-1:0] s1_or;
  logic                              s_short;

  // The full row normalization serves k = 3 only. For k <= 2 the diagonal
  // 2^32 sets bit 32 and no other entry reaches 2^33, so xs_i is always 17 and
  // the rows of s are formed straight from the rows of F.
  assign s_in_valid = array_valid && (array_tag.pass == PassSquare);
  assign s_in_row   = array_tag.row;
  assign s_in_f     = f_bank_q[array_tag.row];
  assign s_in_p     = array_p;
  assign s_short    = fr3_valid_q && (grp_terms_q != 2'd3);

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < MaxLayers; lane++) begin
      logic signed [AccWidth-1:0] base_i;
      logic signed [AccWidth-1:0] base_q;
      base_i = (LayerIndexWidth'(lane) == s_in_row) ? (AccWidth'(1) <<< DiagShift) : '0;
      base_i = base_i - (AccWidth'(s_in_f[lane].i) <<< OffShift);
      base_q = -(AccWidth'(s_in_f[lane].q) <<< OffShift);
      s1_sum_q[lane].i <= AccWidth'(select_add(SelectWidth'(base_i), SelectWidth'(s_in_p[lane].i)));
      s1_sum_q[lane].q <= AccWidth'(select_add(SelectWidth'(base_q), SelectWidth'(s_in_p[lane].q)));
    end
    s1_row_q <= s_in_row;
  end

  always_comb begin
    s1_or = '0;
    for (int lane = 0; lane < MaxLayers; lane++) begin
      s1_or = s1_or | magnitude(s1_sum_q[lane].i) | magnitude(s1_sum_q[lane].q);
    end
  end

  always_ff @(posedge clk_i) begin
    s2_row_q <= s1_row_q;
    s2_sum_q <= s1_sum_q;
    s2_xs_q  <= AmountWidth'(bitlen_acc(s1_or)) - AmountWidth'(RowTarget);
    s3_row_q <= s2_row_q;
    s3_xs_q  <= s2_xs_q;
    for (int lane = 0; lane < MaxLayers; lane++) begin
      s3_aligned_q[lane].i <= AccWidth'(align(WideWidth'(s2_sum_q[lane].i), s2_xs_q));
      s3_aligned_q[lane].q <= AccWidth'(align(WideWidth'(s2_sum_q[lane].q), s2_xs_q));
    end

    // Row normalization rounding, and the reciprocal of the row for X
    s4_row_q <= s3_row_q;
    s4_xs_q  <= s3_xs_q;
    s4_rc_q  <= $signed({1'b0, grp_rc_q[s3_row_q]});
    for (int lane = 0; lane < MaxLayers; lane++) begin
      s4_s_q[lane].i <= sat18(round_half(WideWidth'(s3_aligned_q[lane].i), 1'b1));
      s4_s_q[lane].q <= sat18(round_half(WideWidth'(s3_aligned_q[lane].q), 1'b1));
    end
  end

  // ===========================================================================
  // X and Y
  // ===========================================================================

  logic                              x1_valid_q;
  logic                              x2_valid_q;
  logic                              y1_valid_q;
  logic        [LayerIndexWidth-1:0] x1_row_q;
  logic        [LayerIndexWidth-1:0] x2_row_q;
  logic        [LayerIndexWidth-1:0] y1_row_q;
  logic signed [    AmountWidth-1:0] x1_xs_q;
  logic signed [    AmountWidth-1:0] x2_xs_q;
  logic signed [    AmountWidth-1:0] y1_xs_q;
  logic signed [   ProductWidth-1:0] x1_i_q     [MaxLayers];
  logic signed [   ProductWidth-1:0] x1_q_q     [MaxLayers];
  row18_t                            x2_x_q;
  logic signed [   ProductWidth-1:0] y1_i_q     [MaxLayers];
  logic signed [   ProductWidth-1:0] y1_q_q     [MaxLayers];
  logic signed [    ExpSumWidth-1:0] row_c;
  logic        [LayerIndexWidth-1:0] x_row;
  logic signed [    AmountWidth-1:0] x_xs;
  logic signed [      MantWidth-1:0] x_rc;
  row18_t                            x_s_row;
  logic signed [    ExpSumWidth-1:0] c_q        [MaxLayers];
  logic signed [    AmountWidth-1:0] k_amount_q [MaxLayers];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q    <= 1'b0;
      s2_valid_q    <= 1'b0;
      s3_valid_q    <= 1'b0;
      s4_valid_q    <= 1'b0;
      x1_valid_q    <= 1'b0;
      x2_valid_q    <= 1'b0;
      y1_valid_q    <= 1'b0;
      y2_valid_q    <= 1'b0;
      gain_select_q <= '0;
    end else if (job_clear_i) begin
      s1_valid_q    <= 1'b0;
      s2_valid_q    <= 1'b0;
      s3_valid_q    <= 1'b0;
      s4_valid_q    <= 1'b0;
      x1_valid_q    <= 1'b0;
      x2_valid_q    <= 1'b0;
      y1_valid_q    <= 1'b0;
      y2_valid_q    <= 1'b0;
      gain_select_q <= '0;
    end else begin
      s1_valid_q    <= s_in_valid;
      s2_valid_q    <= s1_valid_q;
      s3_valid_q    <= s2_valid_q;
      s4_valid_q    <= s3_valid_q;
      x1_valid_q    <= s4_valid_q || s_short;
      x2_valid_q    <= x1_valid_q;
      y1_valid_q    <= x2_valid_q;
      y2_valid_q    <= y1_valid_q;
      gain_select_q <= {MaxLayers{y1_valid_q}};
    end
  end

  assign row_c = ExpSumWidth'(y1_xs_q) - ExpSumWidth'(grp_msb_q[y1_row_q]) -
      ExpSumWidth'(DiagShift) - ExpSumWidth'(grp_ea_q);

  // Series row for X
  always_comb begin
    if (s_short) begin
      x_row   = fr3_row_q;
      x_xs    = AmountWidth'(DiagShift - RowTarget + 1);
      x_rc    = fr3_rc_q;
      x_s_row = fr3_s_q;
    end else begin
      x_row   = s4_row_q;
      x_xs    = s4_xs_q;
      x_rc    = s4_rc_q;
      x_s_row = s4_s_q;
    end
  end

  always_ff @(posedge clk_i) begin
    x1_row_q <= x_row;
    x1_xs_q  <= x_xs;
    for (int lane = 0; lane < MaxLayers; lane++) begin
      x1_i_q[lane] <= x_s_row[lane].i * x_rc;
      x1_q_q[lane] <= x_s_row[lane].q * x_rc;
    end

    x2_row_q <= x1_row_q;
    x2_xs_q  <= x1_xs_q;
    for (int lane = 0; lane < MaxLayers; lane++) begin
      x2_x_q[lane].i <= sat18(round_fixed(WideWidth'(x1_i_q[lane]), XShift));
      x2_x_q[lane].q <= sat18(round_fixed(WideWidth'(x1_q_q[lane]), XShift));
    end

    y1_row_q <= x2_row_q;
    y1_xs_q  <= x2_xs_q;
    for (int lane = 0; lane < MaxLayers; lane++) begin
      y1_i_q[lane] <= x2_x_q[lane].i * $signed({1'b0, grp_es_q});
      y1_q_q[lane] <= x2_x_q[lane].q * $signed({1'b0, grp_es_q});
    end

    y2_row_q <= y1_row_q;
    for (int lane = 0; lane < MaxLayers; lane++) begin
      y2_y_q[lane].i <= sat18(round_fixed(WideWidth'(y1_i_q[lane]), YShift));
      y2_y_q[lane].q <= sat18(round_fixed(WideWidth'(y1_q_q[lane]), YShift));
    end

    // Row exponent c_i and the K shift of the row
    if (y1_valid_q) begin
      c_q[y1_row_q]        <= row_c;
      k_amount_q[y1_row_q] <= clamp_amount(-ExpSumWidth'(KBias) - row_c - ExpSumWidth'(grp_eg_q));
    end
  end

  // ===========================================================================
  // K, row energy and layer shift
  // ===========================================================================

  logic                              gain_valid;
  logic        [LayerIndexWidth-1:0] gain_row;
  row18_t                            gain_y;
  row18_t                            gain_k;
  logic signed [     ShiftWidth-1:0] gain_w_exp;
  logic signed [    AmountWidth-1:0] gain_shift;

  mtn_neumann_gain u_gain (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (job_clear_i),
      .y_i        (y2_y_q),
      .y_row_i    (y2_row_q),
      .p_valid_i  (array_valid && (array_tag.pass == PassGain)),
      .p_row_i    (array_tag.row),
      .p_i        (array_p),
      .amount_i   (k_amount_q[array_tag.row]),
      .c_i        (c_q[array_tag.row]),
      .out_valid_o(gain_valid),
      .out_row_o  (gain_row),
      .out_y_o    (gain_y),
      .out_k_o    (gain_k),
      .out_w_exp_o(gain_w_exp),
      .out_shift_o(gain_shift)
  );

  // ===========================================================================
  // Output rows
  // ===========================================================================

  logic     push;
  inv_row_t push_row;

  assign push      = gain_valid;
  assign last_push = push && (LayerCountWidth'(gain_row) == grp_m_q - 1'b1);

  always_comb begin
    push_row                 = '0;
    push_row.tag             = grp_tag_q;
    push_row.tag.divergent   = grp_check_q.divergent;
    push_row.tag.fallback    = grp_check_q.fallback;
    push_row.tag.phi         = grp_check_q.phi;
    push_row.flags           = grp_flags_q;
    push_row.flags.divergent = grp_check_q.divergent;
    push_row.flags.fallback  = grp_check_q.fallback;
    push_row.row             = gain_row;
    push_row.last            = (LayerCountWidth'(gain_row) == grp_m_q - 1'b1);
    if (!grp_failed_q) begin
      push_row.y     = gain_y;
      push_row.k     = gain_k;
      push_row.w_exp = gain_w_exp;
      push_row.shift = gain_shift;
    end
  end

  mtn_neumann_queue #(
      .Depth(OutRows)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (job_clear_i),
      .push_i     (push),
      .row_i      (push_row),
      .out_valid_o(inv_valid_o),
      .out_o      (inv_o),
      .out_ready_i(inv_ready_i)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================


  `MTN_ASSERT(neumann_rows_in_order, a_accept && !job_clear_i |-> (a_i.row == load_row_q))
  `MTN_ASSERT(neumann_g_held, gain_issue |-> g_full_q)
  `MTN_ASSERT(neumann_gain_select_copies, gain_select_q == {MaxLayers{y2_valid_q}})
  `MTN_ASSERT(neumann_square_only_k3, square_issue |-> (grp_terms_q == 2'd3))
  `MTN_ASSERT(neumann_reserved, push |-> (reserved_q != '0))
  `MTN_ASSERT(neumann_busy_push, push |-> busy_q)
  `MTN_ASSERT(neumann_one_series_source, !(s4_valid_q && s_short))
  `MTN_ASSERT(neumann_row_shift_right, s3_valid_q |-> (s3_xs_q >= AmountWidth'(RowTarget)))
  `MTN_ASSERT(neumann_check_in_time, push |-> check_taken_q)
  `MTN_ASSERT_HANDSHAKE(neumann_inv, inv_valid_o, inv_ready_i || job_clear_i, inv_o)
  `MTN_ASSERT_KNOWN(neumann_inv_valid_known, inv_valid_o)
  `MTN_ASSERT_KNOWN(neumann_a_ready_known, a_ready_o)

endmodule
