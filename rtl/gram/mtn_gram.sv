// =============================================================================
// mtn_gram.sv
// Gram array with double-buffered accumulators
// =============================================================================

`include "mtn_assert.svh"

module mtn_gram
  import mtn_pkg::*;
  import mtn_gram_pkg::*;
#(
    parameter int unsigned MaxM = MaxLayers
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Only the template fields, group count and job id are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_ctx_t                          job_ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              job_clear_i,
    input  logic                              est_valid_i,
    input  est_beat_t                         est_i,
    output logic                              est_ready_o,
    output logic                              hbuf_write_en_o,
    output logic      [       HSlotWidth-1:0] hbuf_write_slot_o,
    output logic      [AntennaIndexWidth-1:0] hbuf_write_row_o,
    output beat16_t                           hbuf_write_data_o,
    output logic                              a_valid_o,
    output gram_row_t                         a_o,
    input  logic                              a_ready_i,
    output logic                              g_valid_o,
    output gram_row_t                         g_o,
    input  logic                              g_ready_i
);

  localparam int unsigned ProductWidth = 2 * SampleWidth;
  localparam int unsigned CreditWidth = $clog2(OutDepth + 1);
  localparam int unsigned RowWidth = $bits(gram_row_t);
  localparam int unsigned OperandCopies = MaxM;
  localparam int unsigned PeRowWidth = $clog2(MaxM);

  if ((1 << PeRowWidth) != MaxM || MaxM < 2 || MaxM > MaxLayers) begin : g_size_check
    $error("MaxM must be a power of two from 2 to MaxLayers");
  end

  logic [LayerCountWidth-1:0] layers;
  logic [        EsWidth-1:0] es_q;
  logic [     NoiseWidth-1:0] noise_q;

  assign layers = job_ctx_i.tmpl.layers;

  // The symbol energy and the noise level are first read by the scaling and
  // the exponent search, at least a group of beats after the job starts, so
  // they are registered here to keep the multiplies off the input port.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      es_q    <= '0;
      noise_q <= '0;
    end else begin
      es_q    <= job_ctx_i.tmpl.es;
      noise_q <= job_ctx_i.tmpl.noise;
    end
  end

  // ===========================================================================
  // Input and H buffer write
  // ===========================================================================

  logic                         take;
  logic                         write_bank_q;
  logic        [     Banks-1:0] busy_q;
  logic                         first_q;
  logic        [HSlotWidth-1:0] slot_q;
  logic        [  SeqWidth-1:0] seq_q        [Banks];
  irc_status_t                  group_irc_q;
  irc_status_t                  irc_q        [Banks];

  assign est_ready_o = !busy_q[write_bank_q];
  assign take        = est_valid_i && est_ready_o;

  logic release_bank;
  logic drain_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_bank_q <= 1'b0;
      busy_q       <= '0;
      first_q      <= 1'b1;
      slot_q       <= '0;
      seq_q        <= '{default: '0};
      group_irc_q  <= '0;
      irc_q        <= '{default: '0};
    end else if (job_clear_i) begin
      write_bank_q <= 1'b0;
      busy_q       <= '0;
      first_q      <= 1'b1;
      slot_q       <= '0;
      seq_q        <= '{default: '0};
      group_irc_q  <= '0;
      irc_q        <= '{default: '0};
    end else begin
      if (take) begin
        first_q <= est_i.last;
      end
      if (take && first_q) begin
        group_irc_q <= est_i.irc;
      end
      if (take && est_i.last) begin
        busy_q[write_bank_q] <= 1'b1;
        seq_q[write_bank_q]  <= est_i.seq;
        irc_q[write_bank_q]  <= group_irc_q;
        write_bank_q         <= !write_bank_q;
        slot_q               <= (slot_q == HSlotWidth'(HSlots - 1)) ? '0 : slot_q + 1'b1;
      end
      if (release_bank) begin
        busy_q[drain_bank_q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hbuf_write_en_o <= 1'b0;
    end else if (job_clear_i) begin
      hbuf_write_en_o <= 1'b0;
    end else begin
      hbuf_write_en_o <= take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      hbuf_write_slot_o <= slot_q;
      hbuf_write_row_o  <= est_i.row;
      hbuf_write_data_o <= est_i.data;
    end
  end

  // ===========================================================================
  // Product pipeline control
  // ===========================================================================

  typedef struct packed {
    logic beat_valid;
    logic prod_valid;
    logic pair_valid;
    logic high_valid;
    logic done;
  } valid_pipe_t;

  localparam valid_pipe_t PipeIdle = '0;

  valid_pipe_t pipe_q;
  logic    beat_bank_q;
  logic    beat_first_q;
  logic    beat_last_q;
  // The operands are held in one equal copy per value of (r + c) mod MaxM, so
  // that a copy feeds at most two PEs. With four copies the fan-out into the multipliers
  // took a quarter of the cycle. Keep stops synthesis merging them.
  (* keep *) cplx16_t [MaxM-1:0] beat_q[OperandCopies];
  logic    prod_bank_q;
  logic    prod_first_q;
  logic    prod_last_q;
  logic    pair_bank_q;
  logic    pair_first_q;
  logic    pair_last_q;
  logic    high_bank_q;
  logic    high_first_q;
  logic    high_last_q;
  logic    done_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_q <= PipeIdle;
    end else if (job_clear_i) begin
      pipe_q <= PipeIdle;
    end else begin
      pipe_q.beat_valid <= take;
      pipe_q.prod_valid <= pipe_q.beat_valid;
      pipe_q.pair_valid <= pipe_q.prod_valid;
      pipe_q.high_valid <= pipe_q.pair_valid;
      pipe_q.done       <= pipe_q.high_valid && high_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      beat_bank_q  <= write_bank_q;
      beat_first_q <= first_q;
      beat_last_q  <= est_i.last;
      for (int k = 0; k < OperandCopies; k++) begin
        for (int m = 0; m < MaxM; m++) begin
          beat_q[k][m] <= (LayerCountWidth'(m) < layers) ? est_i.data[m] : '0;
        end
      end
    end
    if (pipe_q.beat_valid) begin
      prod_bank_q  <= beat_bank_q;
      prod_first_q <= beat_first_q;
      prod_last_q  <= beat_last_q;
    end
    if (pipe_q.prod_valid) begin
      pair_bank_q  <= prod_bank_q;
      pair_first_q <= prod_first_q;
      pair_last_q  <= prod_last_q;
    end
    if (pipe_q.pair_valid) begin
      high_bank_q  <= pair_bank_q;
      high_first_q <= pair_first_q;
      high_last_q  <= pair_last_q;
    end
    if (pipe_q.high_valid && high_last_q) begin
      done_bank_q <= high_bank_q;
    end
  end

  // ===========================================================================
  // Processing elements, upper triangle
  // ===========================================================================

  cplx_gram_t gram[Banks][MaxM][MaxM];

  for (genvar r = 0; r < MaxM; r++) begin : g_row
    for (genvar c = 0; c < MaxM; c++) begin : g_col
      if (c >= r) begin : g_pe
        localparam int unsigned Copy = (r + c) % OperandCopies;

        logic signed [ProductWidth-1:0] prod_ii_q;
        logic signed [ProductWidth-1:0] prod_qq_q;
        logic signed [   PairWidth-1:0] pair_i_q;
        logic signed [   PairWidth-1:0] pair_q_q;
        cplx_gram_t                     acc       [Banks];

        // conj(h_r) h_c. The products load on every edge and are read only in
        // the cycle after pipe_q.beat_valid, so no enable sits behind the multipliers.
        always_ff @(posedge clk_i) begin
          prod_ii_q <= beat_q[Copy][r].i * beat_q[Copy][c].i;
          prod_qq_q <= beat_q[Copy][r].q * beat_q[Copy][c].q;
          if (pipe_q.prod_valid) begin
            pair_i_q <= PairWidth'(prod_ii_q) + PairWidth'(prod_qq_q);
          end
        end

        if (c > r) begin : g_cross
          logic signed [ProductWidth-1:0] prod_iq_q;
          logic signed [ProductWidth-1:0] prod_qi_q;

          always_ff @(posedge clk_i) begin
            prod_iq_q <= beat_q[Copy][r].i * beat_q[Copy][c].q;
            prod_qi_q <= beat_q[Copy][r].q * beat_q[Copy][c].i;
            if (pipe_q.prod_valid) begin
              pair_q_q <= PairWidth'(prod_iq_q) - PairWidth'(prod_qi_q);
            end
          end
        end else begin : g_diag
          assign pair_q_q = '0;
        end

        // The accumulator is split at bit AccLowWidth. The low half adds in the
        // pair stage and passes its carry to the high half one cycle later,
        // because a 40-bit add behind the bank select misses the clock.
        logic        [ AccLowWidth-1:0] low_i_q       [Banks];
        logic        [ AccLowWidth-1:0] low_q_q       [Banks];
        logic signed [AccHighWidth-1:0] high_i_q      [Banks];
        logic signed [AccHighWidth-1:0] high_q_q      [Banks];
        logic        [   AccLowWidth:0] low_i_sum;
        logic        [   AccLowWidth:0] low_q_sum;
        logic                           carry_i_q;
        logic                           carry_q_q;
        logic signed [AccHighWidth-1:0] pair_high_i_q;
        logic signed [AccHighWidth-1:0] pair_high_q_q;

        assign low_i_sum = (pair_first_q ? '0 : {1'b0, low_i_q[pair_bank_q]}) +
                           {1'b0, pair_i_q[AccLowWidth-1:0]};
        assign low_q_sum = (pair_first_q ? '0 : {1'b0, low_q_q[pair_bank_q]}) +
                           {1'b0, pair_q_q[AccLowWidth-1:0]};

        always_ff @(posedge clk_i) begin
          if (pipe_q.pair_valid) begin
            low_i_q[pair_bank_q] <= low_i_sum[AccLowWidth-1:0];
            low_q_q[pair_bank_q] <= low_q_sum[AccLowWidth-1:0];
            carry_i_q            <= low_i_sum[AccLowWidth];
            carry_q_q            <= low_q_sum[AccLowWidth];
            pair_high_i_q        <= AccHighWidth'(pair_i_q >>> AccLowWidth);
            pair_high_q_q        <= AccHighWidth'(pair_q_q >>> AccLowWidth);
          end
          if (pipe_q.high_valid) begin
            high_i_q[high_bank_q] <= (high_first_q ? '0 : high_i_q[high_bank_q]) +
                                     pair_high_i_q + AccHighWidth'(carry_i_q);
            high_q_q[high_bank_q] <= (high_first_q ? '0 : high_q_q[high_bank_q]) +
                                     pair_high_q_q + AccHighWidth'(carry_q_q);
          end
        end

        for (genvar b = 0; b < Banks; b++) begin : g_join
          assign acc[b].i = {high_i_q[b], low_i_q[b]};
          assign acc[b].q = {high_q_q[b], low_q_q[b]};
        end

        for (genvar b = 0; b < Banks; b++) begin : g_view
          assign gram[b][r][c] = acc[b];
        end
      end else begin : g_lower
        for (genvar b = 0; b < Banks; b++) begin : g_view
          assign gram[b][r][c] = '0;
        end
      end
    end
  end

  // ===========================================================================
  // Block exponents
  // ===========================================================================

  logic        [        Lanes-1:0][GramWidth-1:0] diag;
  logic                                           exp_valid;
  logic                                           exp_bank;
  logic signed [   ShiftWidth-1:0]                exp_shift_a;
  logic signed [   ShiftWidth-1:0]                exp_shift_g;
  logic signed [ExponentWidth-1:0]                exp_exponent;
  logic signed [ExponentWidth-1:0]                exp_g_exponent;

  // A whitened group takes the noise level of the whitened channel. The
  // bank under search does not change before the search has read it.
  logic        [   NoiseWidth-1:0]                exp_noise;

  assign exp_noise = irc_q[done_bank_q].irc ? WhitenedNoise : noise_q;

  // The exponent search keeps its full width, with no diagonal past MaxM
  for (genvar d = 0; d < Lanes; d++) begin : g_diag_view
    if (d < MaxM) begin : g_used
      assign diag[d] = (LayerCountWidth'(d) < layers) ? gram[done_bank_q][d][d].i : '0;
    end else begin : g_unused
      assign diag[d] = '0;
    end
  end

  mtn_gram_exp u_exp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (job_clear_i),
      .valid_i     (pipe_q.done),
      .bank_i      (done_bank_q),
      .diag_i      (diag),
      .es_i        (es_q),
      .noise_i     (exp_noise),
      .valid_o     (exp_valid),
      .bank_o      (exp_bank),
      .shift_a_o   (exp_shift_a),
      .shift_g_o   (exp_shift_g),
      .exponent_o  (exp_exponent),
      .g_exponent_o(exp_g_exponent)
  );

  logic        [        Banks-1:0] ready_q;
  logic signed [   ShiftWidth-1:0] shift_a_q   [Banks];
  logic signed [   ShiftWidth-1:0] shift_g_q   [Banks];
  logic signed [ExponentWidth-1:0] exponent_q  [Banks];
  logic signed [ExponentWidth-1:0] g_exponent_q[Banks];

  always_ff @(posedge clk_i) begin
    if (exp_valid) begin
      shift_a_q[exp_bank]    <= exp_shift_a;
      shift_g_q[exp_bank]    <= exp_shift_g;
      exponent_q[exp_bank]   <= exp_exponent;
      g_exponent_q[exp_bank] <= exp_g_exponent;
    end
  end

  // ===========================================================================
  // Row issue, one pointer per output port
  // ===========================================================================

  logic [LayerCountWidth-1:0] ptr_a_q;
  logic [LayerCountWidth-1:0] ptr_g_q;
  logic [    CreditWidth-1:0] credit_a_q;
  logic [    CreditWidth-1:0] credit_g_q;
  logic                       active;
  logic                       want_a;
  logic                       want_g;
  logic                       issue;
  logic [                1:0] ports;
  logic [LayerCountWidth-1:0] issue_row;
  logic [LayerCountWidth-1:0] ptr_a_next;
  logic [LayerCountWidth-1:0] ptr_g_next;
  logic                       pop_a;
  logic                       pop_g;

  assign active = ready_q[drain_bank_q];
  assign want_a = active && (ptr_a_q < layers) && (credit_a_q != '0);
  assign want_g = active && (ptr_g_q < layers) && (credit_g_q != '0);
  assign issue  = want_a || want_g;

  // The lagging port goes first, so the two pointers meet again
  always_comb begin
    ports     = 2'b00;
    issue_row = ptr_a_q;
    if (want_a && want_g && (ptr_a_q == ptr_g_q)) begin
      ports = 2'b11;
    end else if (want_a && (!want_g || (ptr_a_q < ptr_g_q))) begin
      ports[PortA] = 1'b1;
    end else if (want_g) begin
      ports[PortG] = 1'b1;
      issue_row    = ptr_g_q;
    end
  end

  assign ptr_a_next   = ptr_a_q + LayerCountWidth'(ports[PortA]);
  assign ptr_g_next   = ptr_g_q + LayerCountWidth'(ports[PortG]);
  assign release_bank = active && (ptr_a_next == layers) && (ptr_g_next == layers);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q      <= '0;
      drain_bank_q <= 1'b0;
      ptr_a_q      <= '0;
      ptr_g_q      <= '0;
      credit_a_q   <= CreditWidth'(OutDepth);
      credit_g_q   <= CreditWidth'(OutDepth);
    end else if (job_clear_i) begin
      ready_q      <= '0;
      drain_bank_q <= 1'b0;
      ptr_a_q      <= '0;
      ptr_g_q      <= '0;
      credit_a_q   <= CreditWidth'(OutDepth);
      credit_g_q   <= CreditWidth'(OutDepth);
    end else begin
      if (exp_valid) begin
        ready_q[exp_bank] <= 1'b1;
      end
      if (release_bank) begin
        ready_q[drain_bank_q] <= 1'b0;
        drain_bank_q          <= !drain_bank_q;
        ptr_a_q               <= '0;
        ptr_g_q               <= '0;
      end else begin
        ptr_a_q <= ptr_a_next;
        ptr_g_q <= ptr_g_next;
      end
      credit_a_q <= credit_a_q - CreditWidth'(ports[PortA]) + CreditWidth'(pop_a);
      credit_g_q <= credit_g_q - CreditWidth'(ports[PortG]) + CreditWidth'(pop_g);
    end
  end

  // ===========================================================================
  // Row select
  // ===========================================================================

  logic                  select_valid_q;
  cplx_gram_t [MaxM-1:0] line_q;
  row_meta_t             meta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_valid_q <= 1'b0;
    end else if (job_clear_i) begin
      select_valid_q <= 1'b0;
    end else begin
      select_valid_q <= issue;
    end
  end

  // Row r takes G_rc above the diagonal and G_cr below it, conjugated later
  always_ff @(posedge clk_i) begin
    if (issue) begin
      for (int c = 0; c < MaxM; c++) begin
        if (LayerCountWidth'(c) >= issue_row) begin
          line_q[c] <= gram[drain_bank_q][issue_row[PeRowWidth-1:0]][c];
        end else begin
          line_q[c] <= gram[drain_bank_q][c][issue_row[PeRowWidth-1:0]];
        end
      end
      meta_q.ports          <= ports;
      meta_q.row            <= issue_row[LayerIndexWidth-1:0];
      meta_q.last           <= (issue_row == layers - 1'b1);
      meta_q.tag.seq        <= seq_q[drain_bank_q];
      meta_q.tag.last_group <= (seq_q[drain_bank_q] == job_ctx_i.group_count - 1'b1);
      meta_q.tag.job_id     <= job_ctx_i.job_id;
      meta_q.tag.exponent   <= exponent_q[drain_bank_q];
      meta_q.tag.divergent  <= 1'b0;
      meta_q.tag.fallback   <= 1'b0;
      meta_q.tag.phi        <= '0;
      meta_q.tag.irc        <= irc_q[drain_bank_q];
      meta_q.g_exponent     <= g_exponent_q[drain_bank_q];
      meta_q.shift_a        <= shift_a_q[drain_bank_q];
      meta_q.shift_g        <= shift_g_q[drain_bank_q];
    end
  end

  // ===========================================================================
  // Scaling and output queues
  // ===========================================================================

  logic            norm_valid;
  gram_row_t       norm_row;
  logic      [1:0] norm_ports;
  logic            a_push_ready;
  logic            g_push_ready;

  mtn_gram_norm #(
      .MaxM(MaxM)
  ) u_norm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(job_clear_i),
      .valid_i(select_valid_q),
      .line_i (line_q),
      .meta_i (meta_q),
      .es_i   (es_q),
      .noise_i(noise_q),
      .valid_o(norm_valid),
      .row_o  (norm_row),
      .ports_o(norm_ports)
  );

  mtn_gram_queue #(
      .Width(RowWidth),
      .Depth(RowQueueDepth)
  ) u_a_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (job_clear_i),
      .in_valid_i (norm_valid && norm_ports[PortA]),
      .in_ready_o (a_push_ready),
      .in_data_i  (norm_row),
      .out_valid_o(a_valid_o),
      .out_ready_i(a_ready_i),
      .out_data_o (a_o)
  );

  mtn_gram_queue #(
      .Width(RowWidth),
      .Depth(RowQueueDepth)
  ) u_g_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (job_clear_i),
      .in_valid_i (norm_valid && norm_ports[PortG]),
      .in_ready_o (g_push_ready),
      .in_data_i  (norm_row),
      .out_valid_o(g_valid_o),
      .out_ready_i(g_ready_i),
      .out_data_o (g_o)
  );

  assign pop_a = a_valid_o && a_ready_i;
  assign pop_g = g_valid_o && g_ready_i;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MTN_ASSERT_KNOWN(gram_est_ready_known, est_ready_o)
  `MTN_ASSERT_KNOWN(gram_a_valid_known, a_valid_o)
  `MTN_ASSERT_KNOWN(gram_g_valid_known, g_valid_o)
  // A clear empties the ports, so it counts as a take
  `MTN_ASSERT_HANDSHAKE(gram_a_out, a_valid_o, a_ready_i || job_clear_i, a_o)
  `MTN_ASSERT_HANDSHAKE(gram_g_out, g_valid_o, g_ready_i || job_clear_i, g_o)
  `MTN_ASSERT(gram_a_credit, (norm_valid && norm_ports[PortA]) |-> a_push_ready)
  `MTN_ASSERT(gram_g_credit, (norm_valid && norm_ports[PortG]) |-> g_push_ready)
  `MTN_ASSERT(gram_credit_range,
              (credit_a_q <= CreditWidth'(OutDepth)) && (credit_g_q <= CreditWidth'(OutDepth)))
  `MTN_ASSERT(gram_slot_range, slot_q < HSlotWidth'(HSlots))
  `MTN_ASSERT(gram_rows_in_order, take |-> (est_i.row == '0) == first_q)
  `MTN_ASSERT(gram_layers_range, issue |-> (layers != '0) && (layers <= LayerCountWidth'(MaxM)))
  `MTN_COVER(gram_ports_split, issue && (ports != 2'b11))
  `MTN_COVER(gram_both_banks_busy, busy_q == 2'b11)

endmodule
