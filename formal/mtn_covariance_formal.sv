// =============================================================================
// mtn_covariance_formal.sv
// Proof harness of the L^-1 buffer ownership, factor side
// =============================================================================

module mtn_covariance_formal
  import mtn_pkg::*;
(
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  job_ctx_t                         job_ctx_i,
  input  logic                             job_start_i,
  input  logic                             job_clear_i,
  input  logic                             cov_valid_i,
  input  cov_beat_t                        cov_i,
  input  logic                             linv_release_i,
  input  logic       [LinvBufferWidth-1:0] linv_release_buf_i,
  input  logic                             linv_read_en_i,
  input  logic       [LinvBufferWidth-1:0] linv_read_buf_i,
  input  logic     [AntennaIndexWidth-1:0] linv_read_row_i,
  input  logic        [LinvChunkWidth-1:0] linv_read_chunk_i
);

  localparam int unsigned FormalN = 16;

  logic                               cov_ready;
  logic       [           SeqWidth:0] cov_taken;
  logic       [           SeqWidth:0] linv_ready;
  logic       [CovRemainingWidth-1:0] factor_remaining;
  logic       [      LinvBuffers-1:0] linv_valid;
  linv_info_t [      LinvBuffers-1:0] linv_info;
  row18_t                             linv_read_data;
  logic                               cov_retry;

  mtn_covariance #(
    .MaxN (FormalN)
  ) u_cov (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .job_ctx_i          (job_ctx_i),
    .job_start_i        (job_start_i),
    .job_clear_i        (job_clear_i),
    .cov_valid_i        (cov_valid_i),
    .cov_i              (cov_i),
    .cov_ready_o        (cov_ready),
    .cov_taken_o        (cov_taken),
    .linv_ready_o       (linv_ready),
    .factor_remaining_o (factor_remaining),
    .linv_valid_o       (linv_valid),
    .linv_info_o        (linv_info),
    .linv_release_i     (linv_release_i),
    .linv_release_buf_i (linv_release_buf_i),
    .linv_read_en_i     (linv_read_en_i),
    .linv_read_buf_i    (linv_read_buf_i),
    .linv_read_row_i    (linv_read_row_i),
    .linv_read_chunk_i  (linv_read_chunk_i),
    .linv_read_data_o   (linv_read_data),
    .cov_retry_o        (cov_retry)
  );

  // ===========================================================================
  // Ownership record
  // ===========================================================================

  logic [LinvBuffers-1:0] buffer_write;
  logic [LinvBuffers-1:0] held;
  logic [   SeqWidth-1:0] published;
  logic                   write_free;
  logic                   write_in_span_buffer;
  logic                   held_kept;
  logic                   released_freed;
  logic                   published_in_order;

  always_comb begin
    for (int b = 0; b < LinvBuffers; b++) begin
      buffer_write[b] = u_cov.u_linv.write_i &&
                        (u_cov.u_linv.write_buf_i == LinvBufferWidth'(b));
    end
  end

  mtn_linv_owner_check u_owner (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .job_clear_i            (job_clear_i),
    .linv_valid_i           (linv_valid),
    .linv_info_i            (linv_info),
    .linv_release_i         (linv_release_i),
    .linv_release_buf_i     (linv_release_buf_i),
    .write_i                (buffer_write),
    .held_o                 (held),
    .published_o            (published),
    .write_free_o           (write_free),
    .write_in_span_buffer_o (write_in_span_buffer),
    .held_kept_o            (held_kept),
    .released_freed_o       (released_freed),
    .published_in_order_o   (published_in_order)
  );

  // ===========================================================================
  // Environment state
  // ===========================================================================

  logic                               first_cycle_q = 1'b1;
  logic                               running_q;
  logic                               cleared_q;
  logic [AntennaIndexWidth:0]         count_q;
  logic                               irc_q;
  logic [AntennaIndexWidth-1:0]       beat_q;
  logic [SeqWidth-1:0]                span_q;
  logic                               take;
  logic [AntennaIndexWidth:0]         count;

  assign count = job_ctx_i.antenna_count;
  assign take  = cov_valid_i && cov_ready;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  // Job and the covariance walker's place in its span
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      cleared_q <= 1'b0;
      count_q   <= '0;
      irc_q     <= 1'b0;
      beat_q    <= '0;
      span_q    <= '0;
    end else if (job_clear_i) begin
      running_q <= 1'b0;
      cleared_q <= 1'b1;
      beat_q    <= '0;
      span_q    <= '0;
    end else begin
      cleared_q <= 1'b0;
      if (job_start_i) begin
        running_q <= 1'b1;
        count_q   <= count;
        irc_q     <= job_ctx_i.tmpl.irc_enable;
      end
      if (take) begin
        if ((AntennaIndexWidth + 1)'(beat_q) == count - 1'b1) begin
          beat_q <= '0;
          span_q <= span_q + 1'b1;
        end else begin
          beat_q <= beat_q + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Interface contract
  // ===========================================================================

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // One job between clears, with 1 to 16 antennas held until its clear
  start_when_idle : assume property (@(posedge clk_i)
                                     !job_start_i ||
                                     (!running_q && count != '0 &&
                                      count <= (AntennaIndexWidth + 1)'(FormalN)));
  context_held : assume property (@(posedge clk_i)
                                  !running_q || (count == count_q &&
                                                 job_ctx_i.tmpl.irc_enable == irc_q));

  // Spans in order from 0, one beat per row, last on row N - 1
  beats_in_order : assume property (@(posedge clk_i)
                                    !cov_valid_i ||
                                    (running_q && cov_i.span == span_q &&
                                     cov_i.last == ((AntennaIndexWidth + 1)'(beat_q) ==
                                                    count - 1'b1)));

  // The whitening array releases only a valid buffer
  release_valid : assume property (@(posedge clk_i)
                                   !linv_release_i || linv_valid[linv_release_buf_i]);

  // ===========================================================================
  // Properties
  // ===========================================================================

  linv_write_free : assert property (@(posedge clk_i) disable iff (!rst_ni) write_free);
  linv_write_in_span_buffer : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                               write_in_span_buffer);
  linv_held_kept : assert property (@(posedge clk_i) disable iff (!rst_ni) held_kept);
  linv_released_freed : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                         released_freed);
  linv_published_in_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                             published_in_order);
  linv_clear_empties : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                        !cleared_q ||
                                        (linv_valid == '0 && linv_ready == '0 &&
                                         cov_taken == '0 && buffer_write == '0));

  // ===========================================================================
  // Strengthening invariants
  // ===========================================================================

  // Induction assumes these in the steps before the one it checks, so each
  // is asserted and proved with the properties. They follow a span from its
  // beats through the kept covariance, the sequencer and the copy-out to its
  // buffer, and the last pair of each step through the term pipeline, the
  // pivot and the root to the written word.

  localparam logic [2:0] StateIdle    = 3'd0;
  localparam logic [2:0] StateRun     = 3'd3;
  localparam logic [2:0] StateReduce  = 3'd4;
  localparam logic [2:0] StateCopy    = 3'd5;
  localparam logic [2:0] StatePublish = 3'd6;
  localparam int unsigned Stages      = mtn_cov_pkg::SumStages;
  localparam int unsigned CountWidth  = AntennaIndexWidth + 1;

  logic [             2:0] state;
  logic [  CountWidth-1:0] words;
  logic [  CountWidth-1:0] issued;
  logic [AntennaIndexWidth-1:0] last_step;
  logic [LinvBuffers-1:0]  rising;
  logic [    SeqWidth-1:0] next_span;
  logic                    root_busy;
  logic                    step_closing;
  logic                    current_taken;
  int unsigned             closings;

  logic inv_inactive;
  logic inv_kept_covariance;
  logic inv_idle_spans;
  logic inv_factor_spans;
  logic inv_buffers;
  logic inv_steps;
  logic inv_pipeline;
  logic inv_copy;

  assign state     = u_cov.state_q;
  assign words     = u_cov.words_q;
  assign issued    = CountWidth'(u_cov.issue_step_q);
  assign last_step = AntennaIndexWidth'(count_q - 1'b1);
  assign rising    = linv_valid & ~held;
  assign next_span = published + SeqWidth'(|rising);
  assign root_busy = |u_cov.root_live_q || u_cov.combine_en_q || u_cov.out_en_q || u_cov.write_q;

  // The last pair of a step is in flight from its issue to its written word
  always_comb begin
    closings = 0;
    for (int s = 1; s <= Stages; s++) begin
      if (u_cov.st_q[s].valid && u_cov.st_q[s].last) begin
        closings++;
      end
    end
    closings += 32'(u_cov.pivot_valid_q) + 32'(u_cov.combine_en_q) + 32'(u_cov.out_en_q) +
                32'(u_cov.write_q) + $countones(u_cov.root_live_q);
    step_closing = closings != 0;
  end

  assign current_taken = state inside {StateReduce, StateCopy, StatePublish} ||
                         (state == StateRun &&
                          (words == count_q || (root_busy && words == count_q - 1'b1)));

  // No job, or a job without IRC
  assign inv_inactive = u_cov.active_q == (running_q && irc_q) &&
                        (!running_q || (count_q != '0 &&
                                        count_q <= (AntennaIndexWidth + 1)'(FormalN))) &&
                        (u_cov.active_q ||
                         (state == StateIdle && !u_cov.u_rbuf.full_q &&
                          !u_cov.u_rbuf.started_q && u_cov.u_rbuf.row_q == '0 &&
                          span_q == '0 && beat_q == '0 && published == '0 &&
                          linv_valid == '0 && held == '0));

  // The kept covariance against the beats taken
  assign inv_kept_covariance =
      u_cov.u_rbuf.chunk_q == '0 &&
      (u_cov.u_rbuf.full_q ?
       (u_cov.u_rbuf.started_q && u_cov.u_rbuf.row_q == '0 && beat_q == '0) :
       (u_cov.u_rbuf.row_q == beat_q && u_cov.u_rbuf.started_q == (beat_q != '0) &&
        (!u_cov.active_q || (AntennaIndexWidth + 1)'(beat_q) < count_q)));

  // Between spans every span taken is published, except one that may wait
  // whole in the kept covariance
  assign inv_idle_spans = state != StateIdle ||
                          (span_q == next_span + SeqWidth'(u_cov.u_rbuf.full_q) &&
                           (!u_cov.u_rbuf.started_q || u_cov.u_rbuf.span_q == next_span));

  // The span being factored is the next to publish, its buffer is free, and
  // the kept covariance holds it until it is taken
  assign inv_factor_spans =
      state == StateIdle ||
      (u_cov.rbuf_span_q == published && rising == '0 && !linv_valid[published[0]] &&
       (current_taken ?
        (span_q == published + 1'b1 + SeqWidth'(u_cov.u_rbuf.full_q) &&
         (!u_cov.u_rbuf.started_q || u_cov.u_rbuf.span_q == published + 1'b1)) :
        (u_cov.u_rbuf.full_q && u_cov.u_rbuf.span_q == published &&
         span_q == published + 1'b1)));

  // Buffer states against the port record
  always_comb begin
    inv_buffers = 1'b1;
    for (int b = 0; b < LinvBuffers; b++) begin
      if ((held[b] && (!u_cov.u_linv.valid_q[b] ||
                       u_owner.info_q[b] != u_cov.u_linv.info_q[b])) ||
          (u_owner.freed_q[b] && u_cov.u_linv.valid_q[b]) ||
          (rising[b] && (state != StateIdle || linv_info[b].span != published ||
                         LinvBufferWidth'(b) != LinvBufferWidth'(published)))) begin
        inv_buffers = 1'b0;
      end
    end
  end

  // Steps issued, closing and written
  assign inv_steps = u_cov.root_live_q == u_cov.u_root.valid_q &&
                     ((state != StateRun && !step_closing) ||
                      (state == StateRun && closings <= 1 && words <= issued && issued <= count_q &&
                       u_cov.issue_done_q == (issued == count_q) &&
                       words + CountWidth'(step_closing) == issued &&
                       (!u_cov.pivot_valid_q || CountWidth'(u_cov.pivot_step_q) == words)));

  // Pairs in the term pipeline. Once the last step is issued, nothing is
  // newer than its last pair.
  logic closing_ahead;

  always_comb begin
    inv_pipeline  = 1'b1;
    closing_ahead = 1'b0;
    for (int s = 1; s <= Stages; s++) begin
      if (u_cov.st_q[s].valid && u_cov.st_q[s].last) begin
        closing_ahead = 1'b1;
      end
      if (u_cov.st_q[s].valid &&
          (state != StateRun || u_cov.st_q[s].step > last_step ||
           (u_cov.st_q[s].last && CountWidth'(u_cov.st_q[s].step) != words) ||
           (u_cov.issue_done_q && !closing_ahead))) begin
        inv_pipeline = 1'b0;
      end
    end
  end

  // Copy-out rows
  assign inv_copy =
      (state == StateCopy || (!u_cov.copy_pass_q && !u_cov.copy_write_q)) &&
      (state != StateCopy || u_cov.copy_done_q || u_cov.copy_row_q <= last_step) &&
      (!u_cov.copy_pass_q ||
       (u_cov.copy_pass_row_q <= last_step &&
        (u_cov.copy_done_q ? u_cov.copy_pass_row_q == last_step :
                             u_cov.copy_pass_row_q + 1'b1 == u_cov.copy_row_q))) &&
      (!u_cov.copy_write_q || u_cov.copy_write_row_q <= last_step) &&
      (!u_cov.copy_write_q || !u_cov.copy_pass_q ||
       u_cov.copy_pass_row_q == u_cov.copy_write_row_q + 1'b1);

  inactive : assert property (@(posedge clk_i) disable iff (!rst_ni) inv_inactive);
  kept_covariance : assert property (@(posedge clk_i) disable iff (!rst_ni) inv_kept_covariance);
  idle_spans : assert property (@(posedge clk_i) disable iff (!rst_ni) inv_idle_spans);
  factor_spans : assert property (@(posedge clk_i) disable iff (!rst_ni) inv_factor_spans);
  buffers : assert property (@(posedge clk_i) disable iff (!rst_ni) inv_buffers);
  steps : assert property (@(posedge clk_i) disable iff (!rst_ni) inv_steps);
  pipeline : assert property (@(posedge clk_i) disable iff (!rst_ni) inv_pipeline);
  copy : assert property (@(posedge clk_i) disable iff (!rst_ni) inv_copy);

  // ===========================================================================
  // Reachability
  // ===========================================================================

  // Each point is a cover for the cover task and, with FORMAL_REACH, a
  // negated assertion whose counterexample the reach tasks expect, because
  // the bounded check reaches the deeper points sooner than the cover task
  logic reach_retried;
  logic reach_released;
  logic reach_clear_held;
  logic reach_both_held;
  logic reach_failed;
  logic reach_reused;

  assign reach_retried    = cov_retry;
  assign reach_released   = linv_release_i;
  assign reach_clear_held = job_clear_i && held != '0;
  assign reach_both_held  = &held;
  assign reach_failed     = linv_valid[0] && linv_info[0].failed;
  assign reach_reused     = buffer_write[0] && published == SeqWidth'(2);

  span_retried    : cover property (@(posedge clk_i) disable iff (!rst_ni) reach_retried);
  buffer_released : cover property (@(posedge clk_i) disable iff (!rst_ni) reach_released);
  clear_held      : cover property (@(posedge clk_i) disable iff (!rst_ni) reach_clear_held);

`ifdef FORMAL_REACH
  both_held    : assert property (@(posedge clk_i) disable iff (!rst_ni) !reach_both_held);
  span_failed  : assert property (@(posedge clk_i) disable iff (!rst_ni) !reach_failed);
  buffer_reuse : assert property (@(posedge clk_i) disable iff (!rst_ni) !reach_reused);
`endif

endmodule
