// =============================================================================
// mtn_covariance.sv
// Covariance factor unit, L^-1 of every span
// =============================================================================

`include "mtn_assert.svh"

module mtn_covariance
  import mtn_pkg::*;
  import mtn_chol_pkg::*;
  import mtn_cov_pkg::*;
#(
    parameter int unsigned MaxN = MaxAntennas
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // Only the antenna count and the IRC fields of the context are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_ctx_t                           job_ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               job_start_i,
    input  logic                               job_clear_i,
    input  logic                               cov_valid_i,
    input  cov_beat_t                          cov_i,
    output logic                               cov_ready_o,
    output logic       [           SeqWidth:0] cov_taken_o,
    output logic       [           SeqWidth:0] linv_ready_o,
    output logic       [CovRemainingWidth-1:0] factor_remaining_o,
    output logic       [      LinvBuffers-1:0] linv_valid_o,
    output linv_info_t [      LinvBuffers-1:0] linv_info_o,
    input  logic                               linv_release_i,
    input  logic       [  LinvBufferWidth-1:0] linv_release_buf_i,
    input  logic                               linv_read_en_i,
    input  logic       [  LinvBufferWidth-1:0] linv_read_buf_i,
    input  logic       [AntennaIndexWidth-1:0] linv_read_row_i,
    input  logic       [   LinvChunkWidth-1:0] linv_read_chunk_i,
    output row18_t                             linv_read_data_o,
    output logic                               cov_retry_o
);

  localparam int unsigned Banks = MaxN / Lanes;
  localparam int unsigned StoreDepth = MaxN / 2;
  localparam int unsigned StoreAddrWidth = $clog2(StoreDepth);
  localparam int unsigned LaneWidth = $clog2(MaxN);
  localparam int unsigned Thermometer = 2 ** ValueWidth;

  typedef enum logic [2:0] {
    SeqIdle,
    SeqPrep,
    SeqFill,
    SeqRun,
    SeqReduce,
    SeqCopy,
    SeqPublish
  } seq_e;

  // ===========================================================================
  // Job
  // ===========================================================================

  logic                  active_q;
  logic [CountWidth-1:0] count;
  logic [ StepWidth-1:0] last_step;

  assign count     = job_ctx_i.antenna_count;
  assign last_step = StepWidth'(count - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else if (job_clear_i) begin
      active_q <= 1'b0;
    end else if (job_start_i) begin
      active_q <= job_ctx_i.tmpl.irc_enable;
    end
  end

  // ===========================================================================
  // Kept covariance
  // ===========================================================================

  logic                             rbuf_full;
  logic        [      SeqWidth-1:0] rbuf_span;
  logic signed [   SampleWidth-1:0] diag_max;
  logic signed [ ExponentWidth-1:0] span_exp;
  logic                             rbuf_release;
  logic                             fill_start;
  logic        [LinvChunkWidth-1:0] fill_chunk;
  logic                             fill_busy;
  logic        [          MaxN-1:0] win_write;
  beat16_t     [         Banks-1:0] win_data;

  mtn_cov_rbuf #(
      .MaxN(MaxN)
  ) u_rbuf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (job_clear_i),
      .accept_i    (active_q),
      .count_i     (count),
      .cov_valid_i (cov_valid_i),
      .cov_i       (cov_i),
      .cov_ready_o (cov_ready_o),
      .full_o      (rbuf_full),
      .span_o      (rbuf_span),
      .diag_max_o  (diag_max),
      .span_exp_o  (span_exp),
      .release_i   (rbuf_release),
      .fill_start_i(fill_start),
      .fill_chunk_i(fill_chunk),
      .fill_busy_o (fill_busy),
      .win_write_o (win_write),
      .win_data_o  (win_data)
  );

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  seq_e                             state_q;
  logic        [  AttemptWidth-1:0] attempt_q;
  logic        [               1:0] phase_q;
  logic                             failed_q;
  logic        [     StepWidth-1:0] issue_step_q;
  logic        [     StepWidth-1:0] issue_pair_q;
  logic                             issue_done_q;
  logic        [    CountWidth-1:0] words_q;
  logic        [LinvChunkWidth-1:0] win_chunk_q;
  logic        [     StepWidth-1:0] copy_row_q;
  logic                             copy_done_q;
  logic                             saturated_q;

  logic                             start;
  logic                             pivot_check;
  logic                             underflow;
  logic                             root_start;
  logic                             retry;
  logic                             fail;
  logic                             taken;
  logic                             issue;
  logic                             refill;
  logic                             write_q;
  logic                             copy_write_q;
  issue_t                           issue_info;
  issue_t                           st_q             [1:SumStages];
  logic        [     StepWidth-1:0] pairs;
  logic                             first_pair;
  logic                             last_pair;
  logic                             depend_ok;
  logic                             window_ok;
  logic        [     StepWidth-1:0] pivot_step_q;
  logic                             pivot_valid_q;
  logic signed [    PivotWidth-1:0] pivot_q;
  logic        [     StepWidth-1:0] scale_step_q;
  logic        [     StepWidth-1:0] copy_write_row_q;
  logic        [      SeqWidth-1:0] rbuf_span_q;

  assign start = (state_q == SeqIdle) && active_q && rbuf_full && !linv_valid_o[rbuf_span[0]];
  assign pivot_check = pivot_valid_q && (state_q == SeqRun);
  assign underflow = (pivot_q <= PivotLimitWide);
  assign root_start = pivot_check && !underflow;
  assign retry = pivot_check && underflow && (attempt_q != AttemptWidth'(MaxAttempt));
  assign fail = pivot_check && underflow && (attempt_q == AttemptWidth'(MaxAttempt));
  assign taken = (root_start && (pivot_step_q == last_step)) || fail;
  assign rbuf_release = taken;

  // Step c issues ceil(c / 2) pairs, step 0 one pair without terms. Only
  // the last pair holds term c - 1, which needs word c - 1 written.
  assign pairs = (issue_step_q == '0) ? StepWidth'(1) : StepWidth'((CountWidth'(issue_step_q) + 1'b1) >> 1);

  assign first_pair = (issue_pair_q == '0);
  assign last_pair = (issue_pair_q == pairs - 1'b1);
  assign depend_ok = !last_pair || (CountWidth'(issue_step_q) <= words_q);
  assign window_ok = !first_pair || (issue_step_q[WindowWidth-1:0] != '0) ||
                     ((win_chunk_q == LinvChunkWidth'(issue_step_q >> WindowWidth)) && !fill_busy);
  assign issue = (state_q == SeqRun) && !issue_done_q && depend_ok && window_ok;

  always_comb begin
    issue_info       = '0;
    issue_info.valid = issue;
    issue_info.step  = issue_step_q;
    issue_info.term  = issue_pair_q;
    issue_info.term0 = ({issue_pair_q[StepWidth-2:0], 1'b0} < issue_step_q);
    issue_info.term1 = ({issue_pair_q[StepWidth-2:0], 1'b1} < issue_step_q);
    issue_info.first = first_pair;
    issue_info.last  = last_pair;
  end

  // The next 16 covariance columns load once the last step of the current 16
  // has read its window, at stage 6 of its first pair
  assign refill = st_q[6].valid && st_q[6].first && (st_q[6].step[WindowWidth-1:0] == '1) &&
                  (st_q[6].step != last_step);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= SeqIdle;
      attempt_q    <= '0;
      phase_q      <= '0;
      failed_q     <= 1'b0;
      issue_step_q <= '0;
      issue_pair_q <= '0;
      issue_done_q <= 1'b0;
      words_q      <= '0;
      win_chunk_q  <= '0;
      copy_row_q   <= '0;
      copy_done_q  <= 1'b0;
    end else if (job_clear_i) begin
      state_q      <= SeqIdle;
      attempt_q    <= '0;
      phase_q      <= '0;
      failed_q     <= 1'b0;
      issue_step_q <= '0;
      issue_pair_q <= '0;
      issue_done_q <= 1'b0;
      words_q      <= '0;
      win_chunk_q  <= '0;
      copy_row_q   <= '0;
      copy_done_q  <= 1'b0;
    end else begin
      unique case (state_q)
        SeqIdle: begin
          if (start) begin
            state_q   <= SeqPrep;
            attempt_q <= '0;
            failed_q  <= 1'b0;
            phase_q   <= '0;
          end
        end
        SeqPrep: begin
          // A refill of the failed attempt may still run
          if (phase_q != 2'd3) begin
            phase_q <= phase_q + 1'b1;
          end else if (!fill_busy) begin
            state_q     <= SeqFill;
            win_chunk_q <= '0;
          end
        end
        SeqFill: begin
          if (!fill_busy) begin
            state_q      <= SeqRun;
            issue_step_q <= '0;
            issue_pair_q <= '0;
            issue_done_q <= 1'b0;
            words_q      <= '0;
          end
        end
        SeqRun: begin
          if (retry) begin
            state_q   <= SeqPrep;
            attempt_q <= attempt_q + 1'b1;
            phase_q   <= '0;
          end else if (fail) begin
            state_q  <= SeqPublish;
            failed_q <= 1'b1;
          end else if ((words_q == count) && saturated_q) begin
            state_q  <= SeqPublish;
            failed_q <= 1'b1;
          end else if (words_q == count) begin
            state_q <= SeqReduce;
            phase_q <= '0;
          end
          if (issue) begin
            if (last_pair) begin
              issue_pair_q <= '0;
              issue_step_q <= issue_step_q + 1'b1;
              issue_done_q <= (issue_step_q == last_step);
            end else begin
              issue_pair_q <= issue_pair_q + 1'b1;
            end
          end
          if (write_q) begin
            words_q <= words_q + 1'b1;
          end
          if (refill) begin
            win_chunk_q <= win_chunk_q + 1'b1;
          end
        end
        SeqReduce: begin
          phase_q <= phase_q + 1'b1;
          if (phase_q == 2'd3) begin
            state_q     <= SeqCopy;
            copy_row_q  <= '0;
            copy_done_q <= 1'b0;
          end
        end
        SeqCopy: begin
          if (!copy_done_q) begin
            copy_row_q  <= copy_row_q + 1'b1;
            copy_done_q <= (copy_row_q == last_step);
          end
          if (copy_write_q && (copy_write_row_q == last_step)) begin
            state_q <= SeqPublish;
          end
        end
        SeqPublish: begin
          state_q <= SeqIdle;
        end
        default: begin
          state_q <= SeqIdle;
        end
      endcase
    end
  end

  assign fill_start  = ((state_q == SeqPrep) && (phase_q == 2'd3) && !fill_busy) || refill;
  assign fill_chunk  = refill ? LinvChunkWidth'((st_q[6].step + 1'b1) >> WindowWidth) : '0;
  assign cov_retry_o = retry;

  // ===========================================================================
  // Attempt constants
  // ===========================================================================

  logic        [NormShiftWidth-1:0] norm_shift;
  logic        [InitShiftWidth-1:0] init_shift;
  logic        [     LoadWidth-1:0] load;
  logic signed [  ExpWideWidth-1:0] v;

  mtn_cov_attempt u_attempt (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (state_q == SeqPrep),
      .phase_i     (phase_q),
      .attempt_i   (attempt_q),
      .load_step_i (job_ctx_i.tmpl.cov_load_step),
      .diag_max_i  (diag_max),
      .span_exp_i  (span_exp),
      .norm_shift_o(norm_shift),
      .init_shift_o(init_shift),
      .load_o      (load),
      .v_o         (v)
  );

  // ===========================================================================
  // Term pipeline
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 1; s <= SumStages; s++) begin
        st_q[s] <= '0;
      end
    end else if (job_clear_i || pivot_check && underflow) begin
      for (int s = 1; s <= SumStages; s++) begin
        st_q[s] <= '0;
      end
    end else begin
      st_q[1] <= issue_info;
      for (int s = 2; s <= SumStages; s++) begin
        st_q[s] <= st_q[s-1];
      end
    end
  end

  // ===========================================================================
  // Working store
  // ===========================================================================

  logic                        copy_read;
  logic                        copy_pass_q;
  logic                        copy_odd_q;
  logic        [StepWidth-1:0] copy_pass_row_q;
  cplx_wide_t  [     MaxN-1:0] store_even;
  cplx_wide_t  [     MaxN-1:0] store_odd;
  cplx_wide_t  [     MaxN-1:0] write_word;
  cplx_bcast_t                 bcast0;
  cplx_bcast_t                 bcast1;

  assign copy_read = (state_q == SeqCopy) && !copy_done_q;

  mtn_cov_store #(
      .MaxN(MaxN)
  ) u_store (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .read_even_i  (issue || (copy_read && !copy_row_q[0])),
      .read_odd_i   (issue || (copy_read && copy_row_q[0])),
      .read_addr_i  (issue ? StoreAddrWidth'(issue_pair_q) : StoreAddrWidth'(copy_row_q >> 1)),
      .write_i      (write_q),
      .write_word_i (scale_step_q),
      .write_data_i (write_word),
      .bcast_i      (st_q[1].valid),
      .bcast_step_i (st_q[1].step),
      .bcast_term0_i(st_q[1].term0),
      .bcast_term1_i(st_q[1].term1),
      .even_o       (store_even),
      .odd_o        (store_odd),
      .bcast0_o     (bcast0),
      .bcast1_o     (bcast1)
  );

  // ===========================================================================
  // Lanes
  // ===========================================================================

  cplx_sum_t                      hold           [MaxN];
  logic      [    ValueWidth-1:0] value          [MaxN];
  logic      [          MaxN-1:0] lane_saturated;
  logic      [          MaxN-1:0] lane_active;
  logic      [RootShiftWidth-1:0] root_shift;
  logic      [     RinvWidth-1:0] root_rsqrt;
  logic      [    RootStages-1:0] root_live_q;
  logic                           root_valid;
  logic                           prod_en_q;
  logic                           lower_en_q;
  logic                           combine_en_q;
  logic                           out_en_q;
  logic                           norm_clear;
  logic                           shift_load;
  logic      [    ValueWidth-1:0] span_max_q;
  row18_t    [         Banks-1:0] copy_data;

  assign norm_clear = (state_q == SeqFill);
  assign shift_load = (state_q == SeqReduce) && (phase_q == 2'd3);

  for (genvar lane = 0; lane < MaxN; lane++) begin : g_lane
    assign lane_active[lane] = (CountWidth'(lane) < count);

    mtn_cov_lane #(
        .Index(lane)
    ) u_lane (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .active_i    (lane_active[lane]),
        .win_write_i (win_write[lane]),
        .win_data_i  (win_data[lane/Lanes]),
        .norm_shift_i(norm_shift),
        .init_shift_i(init_shift),
        .load_i      (load),
        .st1_i       (st_q[1]),
        .st3_i       (st_q[3]),
        .st6_i       (st_q[6]),
        .st7_i       (st_q[7]),
        .st2_valid_i (st_q[2].valid),
        .st4_valid_i (st_q[4].valid),
        .st5_valid_i (st_q[5].valid),
        .st8_valid_i (st_q[8].valid),
        .st8_first_i (st_q[8].first),
        .st8_last_i  (st_q[8].last),

        .even_i      (store_even[lane]),
        .odd_i       (store_odd[lane]),
        .bcast0_i    (bcast0),
        .bcast1_i    (bcast1),
        .hold_o      (hold[lane]),
        .scale_step_i(scale_step_q),
        .shift_en_i  (root_live_q[1]),
        .m_en_i      (root_live_q[2]),
        .root_en_i   (root_valid),
        .prod_en_i   (prod_en_q),
        .lower_en_i  (lower_en_q),
        .combine_en_i(combine_en_q),
        .out_en_i    (out_en_q),
        .write_i     (write_q),
        .root_shift_i(root_shift),
        .rsqrt_i     (root_rsqrt),
        .out_o       (write_word[lane]),
        .saturated_o (lane_saturated[lane]),
        .norm_clear_i(norm_clear),
        .value_en_i  ((state_q == SeqReduce) && (phase_q == 2'd0)),
        .value_o     (value[lane]),
        .shift_load_i(shift_load),
        .span_max_i  (span_max_q),
        .pass_i      (copy_pass_q),
        .pass_odd_i  (copy_odd_q),
        .pass_row_i  (copy_pass_row_q),
        .linv_o      (copy_data[lane/Lanes][lane%Lanes])
    );
  end

  // ===========================================================================
  // Saturation
  // ===========================================================================

  // Held for the attempt and read once its last word is written, so that an
  // underflow later in the attempt still retries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saturated_q <= 1'b0;
    end else if (job_clear_i || norm_clear) begin
      saturated_q <= 1'b0;
    end else if (|lane_saturated) begin
      saturated_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Pivot and roots
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pivot_valid_q <= 1'b0;
      root_live_q   <= '0;
      prod_en_q     <= 1'b0;
      lower_en_q    <= 1'b0;
      combine_en_q  <= 1'b0;
      out_en_q      <= 1'b0;
      write_q       <= 1'b0;
    end else if (job_clear_i) begin
      pivot_valid_q <= 1'b0;
      root_live_q   <= '0;
      prod_en_q     <= 1'b0;
      lower_en_q    <= 1'b0;
      combine_en_q  <= 1'b0;
      out_en_q      <= 1'b0;
      write_q       <= 1'b0;
    end else begin
      pivot_valid_q <= st_q[SumStages].valid && st_q[SumStages].last && !(pivot_check && underflow);
      root_live_q <= {root_live_q[RootStages-2:0], root_start};
      prod_en_q <= root_valid;
      lower_en_q <= prod_en_q;
      combine_en_q <= lower_en_q;
      out_en_q <= combine_en_q;
      write_q <= out_en_q;
    end
  end

  // A pivot sum always fits 56 bits, and the root unit takes it without its
  // lowest 12 bits
  logic signed [SumWidth-1:0] pivot_sum;

  assign pivot_sum = hold[LaneWidth'(st_q[SumStages].step)].i;

  always_ff @(posedge clk_i) begin
    if (st_q[SumStages].valid && st_q[SumStages].last) begin
      pivot_q      <= PivotWidth'(pivot_sum);
      pivot_step_q <= st_q[SumStages].step;
    end
    if (root_start) begin
      scale_step_q <= pivot_step_q;
    end
  end

  // The square root of the pivot is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [ MantWidth-1:0] root_sqrt;
  logic signed [ShiftWidth-1:0] root_exp;
  /* verilator lint_on UNUSEDSIGNAL */

  mtn_chol_root u_root (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (job_clear_i),
      .valid_i    (root_start),
      .pivot_i    (AccWidth'(pivot_q >>> PivotDropBits)),
      .shift_o    (root_shift),
      .valid_o    (root_valid),
      .sqrt_o     (root_sqrt),
      .rsqrt_o    (root_rsqrt),
      .rsqrt_exp_o(root_exp)
  );

  // ===========================================================================
  // Normalization and copy-out
  // ===========================================================================

  logic [Thermometer-1:0] therm_q;
  logic [ ValueWidth-1:0] therm_msb;

  always_comb begin
    therm_msb = '0;
    for (int b = 0; b < Thermometer; b++) begin
      if (therm_q[b]) begin
        therm_msb = ValueWidth'(b);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == SeqReduce) && (phase_q == 2'd1)) begin
      therm_q <= '0;
      for (int lane = 0; lane < MaxN; lane++) begin
        if (lane_active[lane]) begin
          therm_q[value[lane]] <= 1'b1;
        end
      end
    end
    if ((state_q == SeqReduce) && (phase_q == 2'd2)) begin
      span_max_q <= therm_msb;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_pass_q      <= 1'b0;
      copy_write_q     <= 1'b0;
      copy_odd_q       <= 1'b0;
      copy_pass_row_q  <= '0;
      copy_write_row_q <= '0;
    end else if (job_clear_i) begin
      copy_pass_q      <= 1'b0;
      copy_write_q     <= 1'b0;
      copy_odd_q       <= 1'b0;
      copy_pass_row_q  <= '0;
      copy_write_row_q <= '0;
    end else begin
      copy_pass_q      <= copy_read;
      copy_odd_q       <= copy_row_q[0];
      copy_pass_row_q  <= copy_row_q;
      copy_write_q     <= copy_pass_q;
      copy_write_row_q <= copy_pass_row_q;
    end
  end

  // ===========================================================================
  // L^-1 buffers
  // ===========================================================================

  logic                           publish;
  linv_info_t                     publish_info;
  logic signed [ExpWideWidth-1:0] exponent;

  assign publish  = (state_q == SeqPublish);
  assign exponent = ExpWideWidth'(span_max_q) - ExpWideWidth'(24) - v;

  always_comb begin
    publish_info          = '0;
    publish_info.span     = rbuf_span_q;
    publish_info.retries  = attempt_q;
    publish_info.failed   = failed_q;
    publish_info.exponent = failed_q ? '0 : ExponentWidth'(exponent);
  end

  // The kept covariance may hold the next span by the time of publication
  always_ff @(posedge clk_i) begin
    if (start) begin
      rbuf_span_q <= rbuf_span;
    end
  end

  mtn_cov_linv #(
      .MaxN(MaxN)
  ) u_linv (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(job_clear_i),
      .count_i(count),
      .write_i(copy_write_q),

      .write_buf_i  (rbuf_span_q[0]),
      .write_row_i  (copy_write_row_q),
      .write_data_i (copy_data),
      .set_i        (publish),
      .set_buf_i    (rbuf_span_q[0]),
      .set_info_i   (publish_info),
      .release_i    (linv_release_i),
      .release_buf_i(linv_release_buf_i),
      .valid_o      (linv_valid_o),
      .info_o       (linv_info_o),
      .read_en_i    (linv_read_en_i),
      .read_buf_i   (linv_read_buf_i),
      .read_row_i   (linv_read_row_i),
      .read_chunk_i (linv_read_chunk_i),
      .read_data_o  (linv_read_data_o)
  );

  // ===========================================================================
  // Span counters and remaining cycles
  // ===========================================================================

  logic [           SeqWidth:0] taken_q;
  logic [           SeqWidth:0] ready_q;
  logic [CovRemainingWidth-1:0] remaining_q;
  logic [CovRemainingWidth-1:0] bound;
  logic                         attempt_start;
  logic                         prep_wait;

  // A retry waits in SeqPrep for the refill that the failed attempt started,
  // and the count stands still until the retry really begins, so that the
  // attempt after the wait keeps its whole bound.
  assign attempt_start = start || retry;
  assign prep_wait = (state_q == SeqPrep) && (phase_q == 2'd3) && fill_busy;
  assign bound = (count > CountWidth'(32)) ? RemainingN64 :
                 (count > CountWidth'(16)) ? RemainingN32 : RemainingN16;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q     <= '0;
      ready_q     <= '0;
      remaining_q <= '1;
    end else if (job_clear_i) begin
      taken_q     <= '0;
      ready_q     <= '0;
      remaining_q <= '1;
    end else begin
      if (taken) begin
        taken_q <= taken_q + 1'b1;
      end
      if (publish) begin
        ready_q     <= ready_q + 1'b1;
        remaining_q <= '1;
      end else if (attempt_start) begin
        remaining_q <= bound;
      end else if ((state_q != SeqIdle) && !prep_wait && (remaining_q != '0)) begin
        remaining_q <= remaining_q - 1'b1;
      end
    end
  end

  assign cov_taken_o        = taken_q;
  assign linv_ready_o       = ready_q;
  assign factor_remaining_o = remaining_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MTN_ASSERT_KNOWN(cov_taken_known, cov_taken_o)
  `MTN_ASSERT_KNOWN(cov_ready_known, linv_ready_o)
  `MTN_ASSERT_KNOWN(cov_retry_known, cov_retry_o)
  `MTN_ASSERT(cov_ready_behind_taken, linv_ready_o <= cov_taken_o)
  // The counts return to zero after a clear and otherwise step by one
  `MTN_ASSERT(cov_taken_step, ((cov_taken_o != $past(cov_taken_o)) && !$past(job_clear_i)
                              ) |-> (cov_taken_o == $past(cov_taken_o) + 1'b1))
  `MTN_ASSERT(cov_ready_step, ((linv_ready_o != $past(linv_ready_o)) && !$past(job_clear_i)
                              ) |-> (linv_ready_o == $past(linv_ready_o) + 1'b1))
  `MTN_ASSERT(cov_pivot_positive, root_start |-> (pivot_q > PivotLimitWide))
  `MTN_ASSERT(cov_root_match, root_live_q[RootStages-1] == root_valid)
  `MTN_ASSERT(
      cov_root_apart,
      root_start |-> (root_live_q == '0) && !prod_en_q && !lower_en_q && !combine_en_q && !out_en_q && !write_q)
  `MTN_ASSERT(
      cov_pivot_fits,
      (st_q[SumStages].valid && st_q[SumStages].last) |-> (pivot_sum == SumWidth'(PivotWidth'(pivot_sum))))
  `MTN_ASSERT(cov_words_in_order, write_q |-> (CountWidth'(scale_step_q) == words_q))
  `MTN_ASSERT(
      cov_depend_written,
      (issue && last_pair && (issue_step_q != '0)) |-> (CountWidth'(issue_step_q) == words_q))
  `MTN_ASSERT(cov_pivot_step, pivot_check |-> (CountWidth'(pivot_step_q) == words_q))
  `MTN_ASSERT(
      cov_window_ready,
      (issue && first_pair) |-> (win_chunk_q == LinvChunkWidth'(issue_step_q >> WindowWidth)))
  `MTN_ASSERT(cov_remaining_bound,
              ((state_q != SeqIdle) && (state_q != SeqPublish)) |-> (remaining_q != '0))
  `MTN_ASSERT(
      cov_exponent_range,
      (publish && !failed_q) |-> ((exponent >= -ExpWideWidth'(91)) && (exponent <= ExpWideWidth'(69))))
  `MTN_ASSERT(cov_saturation_settled,
              ((state_q == SeqRun) && (words_q == count)) |-> !(|lane_saturated))
  `MTN_ASSERT(
      cov_saturation_fails,
      ((state_q == SeqRun) && (words_q == count) && saturated_q) |=> ((state_q == SeqPublish) && failed_q))
  `MTN_ASSERT(cov_published_clean, (publish && !failed_q) |-> !saturated_q)
  `MTN_ASSERT(cov_lanes_fit, active_q |-> (count <= CountWidth'(MaxN)))
  `MTN_ASSERT(cov_retry_counted, retry |-> (attempt_q < AttemptWidth'(MaxAttempt)))
  `MTN_COVER(cov_retried, retry)
  `MTN_COVER(cov_failed, fail)
  `MTN_COVER(cov_saturated, (state_q == SeqRun) && (words_q == count) && saturated_q)
  `MTN_COVER(cov_refilled, refill)

endmodule
