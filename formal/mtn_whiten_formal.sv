// =============================================================================
// mtn_whiten_formal.sv
// Proof harness of the L^-1 buffer ownership, whitening side
// =============================================================================

module mtn_whiten_formal
  import mtn_pkg::*;
(
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  job_ctx_t                         job_ctx_i,
  input  logic                             job_clear_i,
  input  logic                             est_valid_i,
  input  est_beat_t                        est_i,
  input  logic                             h_ready_i,
  input  logic       [    LinvBuffers-1:0] linv_valid_i,
  input  linv_info_t [    LinvBuffers-1:0] linv_info_i,
  input  row18_t                           linv_read_data_i,
  input  logic                             bdone_ready_i
);

  localparam int unsigned FormalN = 16;

  logic                               est_ready;
  logic                               h_valid;
  est_beat_t                          h;
  logic                               linv_release;
  logic       [  LinvBufferWidth-1:0] linv_release_buf;
  logic                               linv_read_en;
  logic       [  LinvBufferWidth-1:0] linv_read_buf;
  logic       [AntennaIndexWidth-1:0] linv_read_row;
  logic       [   LinvChunkWidth-1:0] linv_read_chunk;
  logic                               hbuf_write_en;
  logic       [       HSlotWidth-1:0] hbuf_write_slot;
  logic       [AntennaIndexWidth-1:0] hbuf_write_row;
  beat16_t                            hbuf_write_data;
  logic                               bdone_valid;
  bdone_t                             bdone;

  mtn_whiten #(
    .MaxN (FormalN)
  ) u_whiten (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .job_ctx_i          (job_ctx_i),
    .job_clear_i        (job_clear_i),
    .est_valid_i        (est_valid_i),
    .est_i              (est_i),
    .est_ready_o        (est_ready),
    .h_valid_o          (h_valid),
    .h_o                (h),
    .h_ready_i          (h_ready_i),
    .linv_valid_i       (linv_valid_i),
    .linv_info_i        (linv_info_i),
    .linv_release_o     (linv_release),
    .linv_release_buf_o (linv_release_buf),
    .linv_read_en_o     (linv_read_en),
    .linv_read_buf_o    (linv_read_buf),
    .linv_read_row_o    (linv_read_row),
    .linv_read_chunk_o  (linv_read_chunk),
    .linv_read_data_i   (linv_read_data_i),
    .hbuf_write_en_o    (hbuf_write_en),
    .hbuf_write_slot_o  (hbuf_write_slot),
    .hbuf_write_row_o   (hbuf_write_row),
    .hbuf_write_data_o  (hbuf_write_data),
    .bdone_valid_o      (bdone_valid),
    .bdone_o            (bdone),
    .bdone_ready_i      (bdone_ready_i)
  );

  // ===========================================================================
  // Records
  // ===========================================================================

  logic [     SeqWidth-1:0] span;
  logic [       SeqWidth:0] arrived;
  logic [       SeqWidth:0] span_first;
  logic [AntennaIndexWidth+3:0] reads;
  logic [SpanLengthWidth-1:0] groups_read;
  logic                     read_in_span;
  logic                     release_in_order;
  logic                     release_after_last;

  mtn_linv_user_check u_user (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .job_ctx_i            (job_ctx_i),
    .job_clear_i          (job_clear_i),
    .est_valid_i          (est_valid_i),
    .est_ready_i          (est_ready),
    .est_last_i           (est_i.last),
    .linv_valid_i         (linv_valid_i),
    .linv_info_i          (linv_info_i),
    .linv_release_i       (linv_release),
    .linv_release_buf_i   (linv_release_buf),
    .linv_read_en_i       (linv_read_en),
    .linv_read_buf_i      (linv_read_buf),
    .span_o               (span),
    .arrived_o            (arrived),
    .span_first_o         (span_first),
    .reads_o              (reads),
    .groups_read_o        (groups_read),
    .read_in_span_o       (read_in_span),
    .release_in_order_o   (release_in_order),
    .release_after_last_o (release_after_last)
  );

  // The covariance unit's buffers as its own proof shows them
  logic [LinvBuffers-1:0] held;
  logic [   SeqWidth-1:0] published;
  logic                   owner_write_free;
  logic                   owner_write_in_span_buffer;
  logic                   owner_held_kept;
  logic                   owner_released_freed;
  logic                   owner_published_in_order;

  mtn_linv_owner_check u_owner (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .job_clear_i            (job_clear_i),
    .linv_valid_i           (linv_valid_i),
    .linv_info_i            (linv_info_i),
    .linv_release_i         (linv_release),
    .linv_release_buf_i     (linv_release_buf),
    .write_i                ('0),
    .held_o                 (held),
    .published_o            (published),
    .write_free_o           (owner_write_free),
    .write_in_span_buffer_o (owner_write_in_span_buffer),
    .held_kept_o            (owner_held_kept),
    .released_freed_o       (owner_released_freed),
    .published_in_order_o   (owner_published_in_order)
  );

  // ===========================================================================
  // Environment state
  // ===========================================================================

  logic                         first_cycle_q = 1'b1;
  logic                         cleared_q;
  logic [  AntennaIndexWidth:0] count_q;
  logic [         SeqWidth-1:0] groups_q;
  logic [  SpanLengthWidth-1:0] span_length_q;
  logic                         irc_q;
  logic [AntennaIndexWidth-1:0] row_q;
  logic [         SeqWidth-1:0] group_q;
  logic                         take;
  logic [  AntennaIndexWidth:0] count;

  assign count = job_ctx_i.antenna_count;
  assign take  = est_valid_i && est_ready;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
    count_q       <= job_ctx_i.antenna_count;
    groups_q      <= job_ctx_i.group_count;
    span_length_q <= job_ctx_i.tmpl.span_length;
    irc_q         <= job_ctx_i.tmpl.irc_enable;
  end

  // The estimate walker's place: group and row
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cleared_q <= 1'b1;
      row_q     <= '0;
      group_q   <= '0;
    end else if (job_clear_i) begin
      cleared_q <= 1'b1;
      row_q     <= '0;
      group_q   <= '0;
    end else begin
      cleared_q <= 1'b0;
      if (take) begin
        if (est_i.last) begin
          row_q   <= '0;
          group_q <= group_q + 1'b1;
        end else begin
          row_q <= row_q + 1'b1;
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

  // The job's context changes only in the cycle after a clear, with 1 to 16
  // antennas, spans of 1 to 16 groups and at least one group. The fields
  // left out drive only the datapath.
  context_valid : assume property (@(posedge clk_i)
                                   count != '0 && count <= (AntennaIndexWidth + 1)'(FormalN) &&
                                   job_ctx_i.tmpl.span_length != '0 &&
                                   job_ctx_i.tmpl.span_length <= SpanLengthWidth'(MaxSpanGroups) &&
                                   job_ctx_i.group_count != '0);
  context_held : assume property (@(posedge clk_i)
                                  cleared_q ||
                                  (count == count_q && job_ctx_i.group_count == groups_q &&
                                   job_ctx_i.tmpl.span_length == span_length_q &&
                                   job_ctx_i.tmpl.irc_enable == irc_q));

  // Groups in order from 0, rows in order, last on row N - 1
  beats_in_order : assume property (@(posedge clk_i)
                                    !est_valid_i ||
                                    (est_i.seq == group_q && est_i.row == row_q &&
                                     est_i.last == ((AntennaIndexWidth + 1)'(row_q) == count - 1'b1) &&
                                     group_q < job_ctx_i.group_count && est_i.irc == '0));

  // The buffers behave as the covariance proof shows
  held_kept : assume property (@(posedge clk_i) owner_held_kept);
  released_freed : assume property (@(posedge clk_i) owner_released_freed);
  published_in_order : assume property (@(posedge clk_i) owner_published_in_order);

  // ===========================================================================
  // Properties
  // ===========================================================================

  linv_read_in_span : assert property (@(posedge clk_i) disable iff (!rst_ni) read_in_span);
  linv_release_in_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                           release_in_order);
  linv_release_after_last : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                             release_after_last);

  // ===========================================================================
  // Strengthening invariants
  // ===========================================================================

  // Induction assumes these in the steps before the one it checks, so each
  // is asserted and proved with the properties. They tie the engine's group,
  // span and issue state to the records of releases, reads and H beats. A
  // release is pending for two cycles after the span's last issue.

  localparam logic [2:0] EngineWait  = 3'd0;
  localparam logic [2:0] EngineTilde = 3'd1;
  localparam logic [2:0] EngineHold  = 3'd2;
  localparam logic [2:0] EngineBeta  = 3'd3;
  localparam logic [2:0] EngineFlush = 3'd4;
  localparam logic [1:0] IssueTilde  = 2'd0;
  localparam logic [1:0] IssuePass   = 2'd1;
  localparam logic [1:0] IssueBeta   = 2'd2;
  localparam int unsigned ReadWidth  = AntennaIndexWidth + 4;

  logic [                2:0] state;
  logic [           SeqWidth:0] seq;
  logic [           SeqWidth:0] groups;
  logic [ SpanLengthWidth-1:0] position;
  logic [ SpanLengthWidth-1:0] span_length;
  logic                        irc;
  logic                        pending;
  logic                        span_last;
  logic                        span_done;
  logic                        span_open;
  logic [           SeqWidth:0] span_end;
  logic [           SeqWidth:0] span_groups;
  logic [           SeqWidth:0] base;
  logic                        read_pending;
  logic                        beta_closing;
  logic                        copy_pending;
  logic [           SeqWidth:0] copy_base;
  logic [       ReadWidth-1:0] engine_reads;
  logic [       ReadWidth-1:0] tilde_reads;
  logic [       ReadWidth-1:0] group_reads;
  logic                        kept_now;
  logic [ LinvBufferWidth-1:0] span_buffer;
  logic [ LinvBufferWidth-1:0] engine_buffer;
  logic                        span_failed;

  logic inv_plain;
  logic inv_groups;
  logic inv_buffers;
  logic inv_issue;
  logic inv_reads;
  logic inv_copy;
  logic inv_kept;

  assign state        = u_whiten.state_q;
  assign seq          = (SeqWidth + 1)'(u_whiten.seq_q);
  assign groups       = (SeqWidth + 1)'(job_ctx_i.group_count);
  assign position     = u_whiten.span_pos_q;
  assign span_length  = job_ctx_i.tmpl.span_length;
  assign irc          = job_ctx_i.tmpl.irc_enable;
  assign pending      = u_whiten.release_issue_q || u_whiten.linv_release_o;
  assign span_last    = position == span_length - 1'b1 || seq == groups - 1'b1;
  assign span_done    = (state == EngineFlush && span_last) || (seq == groups && position != '0);
  assign span_open    = !span_done && (state != EngineWait || position != '0);
  assign span_end     = (span_first + (SeqWidth + 1)'(span_length) < groups) ?
                        span_first + (SeqWidth + 1)'(span_length) : groups;
  assign span_groups  = span_end - span_first;
  assign base         = !span_done ? seq - (SeqWidth + 1)'(position) :
                        (state == EngineFlush) ? seq + 1'b1 : seq;
  assign read_pending = u_whiten.issue_q.valid && u_whiten.issue_q.mode != IssuePass &&
                        !u_whiten.issue_q.kept_diag;
  assign beta_closing = u_whiten.issue_q.valid && u_whiten.issue_q.mode == IssueBeta &&
                        u_whiten.issue_q.group_last;
  assign copy_pending = (u_whiten.issue_q.valid && u_whiten.issue_q.group_last &&
                         u_whiten.issue_q.mode != IssueBeta) ||
                        (u_whiten.tag_q[0].valid && u_whiten.tag_q[0].group_last &&
                         u_whiten.tag_q[0].mode != IssueBeta);
  assign copy_base    = seq + (SeqWidth + 1)'(state inside {EngineHold, EngineBeta, EngineFlush});
  // A group that uses the kept rows takes rows 0 to 6 from them, and reads
  // 9 row chunks for H~ at N = 16
  assign tilde_reads  = u_whiten.kept_q ? ReadWidth'(9) : ReadWidth'(count);
  assign group_reads  = tilde_reads + ReadWidth'(count);
  assign kept_now     = u_whiten.kept_valid_q && u_whiten.kept_span_q == u_whiten.span_q;
  assign span_buffer  = LinvBufferWidth'(span);
  assign engine_buffer = LinvBufferWidth'(u_whiten.span_q);
  assign span_failed  = linv_info_i[span_buffer].failed;

  // Reads the engine has issued for its group
  always_comb begin
    unique case (state)
      EngineTilde: engine_reads = u_whiten.pass_q ? '0 :
                                  !u_whiten.kept_q ? ReadWidth'(u_whiten.row_q) :
                                  (u_whiten.row_q > 7) ? ReadWidth'(u_whiten.row_q - 7) : '0;
      EngineHold:  engine_reads = u_whiten.pass_q ? '0 : tilde_reads;
      EngineBeta:  engine_reads = tilde_reads + ReadWidth'(count) - 1'b1 -
                                  ReadWidth'(u_whiten.row_q);
      default:     engine_reads = '0;
    endcase
  end

  // A plain job, or none, leaves the engine and the records at rest
  assign inv_plain = irc ||
                     (state == EngineWait && !u_whiten.issue_q.valid && !pending &&
                      u_whiten.seq_q == '0 && position == '0 && u_whiten.span_q == '0 &&
                      span == '0 && span_first == '0 && reads == '0 && groups_read == '0 &&
                      !u_whiten.copy_full_q && u_whiten.rows_in_q == '0 &&
                      u_whiten.in_seq_q == '0);

  // Group, span and release counts
  assign inv_groups = !irc ||
                      (state <= EngineFlush && position < span_length && seq <= groups &&
                       (seq != groups || state == EngineWait) &&
                       span + SeqWidth'(pending) == u_whiten.span_q + SeqWidth'(span_done) &&
                       base == (pending ? span_end : span_first) &&
                       !(u_whiten.release_issue_q && u_whiten.linv_release_o));

  // The open span's buffer and a pending release's buffer are held for them
  assign inv_buffers =
      !irc ||
      ((!span_open ||
        (held[engine_buffer] && linv_info_i[engine_buffer].span == u_whiten.span_q &&
         linv_info_i[engine_buffer].failed == u_whiten.pass_q)) &&
       (!pending ||
        (held[span_buffer] && linv_info_i[span_buffer].span == span &&
         span_end <= arrived)) &&
       (!u_whiten.release_issue_q || u_whiten.release_buffer_q == span_buffer) &&
       (!u_whiten.linv_release_o || u_whiten.linv_release_buf_o == span_buffer));

  // The issue in flight to the buffer
  assign inv_issue =
      (!u_whiten.issue_q.valid ||
       (irc && u_whiten.read_span_q == span &&
        u_whiten.read_buffer_q == span_buffer &&
        (u_whiten.issue_q.mode == IssuePass) == u_whiten.pass_q &&
        u_whiten.issue_q.mode != 2'd3 &&
        (u_whiten.issue_q.mode != IssueBeta ||
         (u_whiten.issue_q.group_last ? state == EngineWait : state == EngineBeta)) &&
        (u_whiten.issue_q.mode != IssueTilde ||
         (u_whiten.issue_q.group_last ? state == EngineHold : state == EngineTilde)))) &&
      (!u_whiten.release_issue_q ||
       (u_whiten.issue_q.valid && u_whiten.issue_q.group_last &&
        u_whiten.issue_q.mode != IssueTilde)) &&
      (!u_whiten.linv_release_o || !u_whiten.issue_q.valid) &&
      (state != EngineTilde || (SeqWidth + 1)'(u_whiten.row_q) < (SeqWidth + 1)'(count)) &&
      (state != EngineBeta || (SeqWidth + 1)'(u_whiten.row_q) < (SeqWidth + 1)'(count)) &&
      (state != EngineBeta || !u_whiten.pass_q) &&
      (state != EngineHold || !u_whiten.pass_q) &&
      (state != EngineFlush || u_whiten.pass_q) &&
      (!(state inside {EngineTilde, EngineBeta}) || u_whiten.chunk_q == '0);

  // Reads of the group and of the span against the engine
  assign inv_reads =
      !irc ||
      (u_whiten.release_issue_q ?
       (reads == (span_failed ? '0 : group_reads - 1'b1) &&
        (SeqWidth + 1)'(groups_read) == (span_failed ? '0 : span_groups - 1'b1)) :
       u_whiten.linv_release_o ?
       (reads == '0 &&
        (SeqWidth + 1)'(groups_read) == (span_failed ? '0 : span_groups)) :
       !span_open ? (reads == '0 && groups_read == '0 && !read_pending) :
       u_whiten.pass_q ? (reads == '0 && groups_read == '0) :
       (groups_read == position - SpanLengthWidth'(beta_closing) &&
        (beta_closing ? reads == group_reads - 1'b1 :
                        reads + ReadWidth'(read_pending) == engine_reads)));

  // H beats in the copy against the beats taken
  assign inv_copy =
      !irc ||
      (arrived == copy_base + (SeqWidth + 1)'(u_whiten.copy_full_q) -
                  (SeqWidth + 1)'(copy_pending) &&
       u_whiten.in_seq_q == SeqWidth'(arrived) && SeqWidth'(arrived) == group_q &&
       (!copy_pending || u_whiten.copy_full_q) &&
       (u_whiten.copy_full_q ?
        (u_whiten.rows_in_q == (AntennaIndexWidth + 1)'(count) && row_q == '0) :
        (u_whiten.rows_in_q == (AntennaIndexWidth + 1)'(row_q) &&
         (AntennaIndexWidth + 1)'(row_q) < count)));

  // The kept rows belong to the open span once its first group has begun,
  // and every later group of a whitened span uses them. At N = 16 the
  // program issues the rows in order either way, one row chunk each.
  assign inv_kept =
      !irc ||
      (u_whiten.span_q <= u_whiten.seq_q &&
       (!u_whiten.kept_valid_q || u_whiten.kept_span_q <= u_whiten.span_q) &&
       (span_open ?
        (kept_now == (!linv_info_i[engine_buffer].failed &&
                      (state != EngineWait || position != '0))) :
        (!kept_now || seq == groups)) &&
       (!(state inside {EngineTilde, EngineHold, EngineBeta}) ||
        (u_whiten.kept_q == (!u_whiten.pass_q && position != '0 && count[3:0] == '0))) &&
       (state != EngineFlush || !u_whiten.kept_q) &&
       (state != EngineTilde || u_whiten.pass_q ||
        (u_whiten.u_program.step_q == '0 && u_whiten.u_program.block_q == '0 &&
         32'(u_whiten.u_program.item_q) == 32'(u_whiten.row_q) &&
         !u_whiten.u_program.paired_q)));

  plain : assert property (@(posedge clk_i) disable iff (!rst_ni) inv_plain);
  kept : assert property (@(posedge clk_i) disable iff (!rst_ni) inv_kept);
  groups_spans : assert property (@(posedge clk_i) disable iff (!rst_ni) inv_groups);
  buffers : assert property (@(posedge clk_i) disable iff (!rst_ni) inv_buffers);
  issue : assert property (@(posedge clk_i) disable iff (!rst_ni) inv_issue);
  reads_counted : assert property (@(posedge clk_i) disable iff (!rst_ni) inv_reads);
  copy : assert property (@(posedge clk_i) disable iff (!rst_ni) inv_copy);

  // ===========================================================================
  // Reachability
  // ===========================================================================

  // The release comes with the data of the span's last read, before the last
  // group's B rows reach its H slot and its bdone message
  logic [SeqWidth:0] bdone_pushed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bdone_pushed_q <= '0;
    end else if (job_clear_i) begin
      bdone_pushed_q <= '0;
    end else if (u_whiten.bdone_push) begin
      bdone_pushed_q <= bdone_pushed_q + 1'b1;
    end
  end

  third_span_read  : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                     linv_read_en && span == SeqWidth'(2));
  failed_released  : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                     linv_release && linv_info_i[linv_release_buf].failed);
  both_held        : cover property (@(posedge clk_i) disable iff (!rst_ni) &held);
  released_early   : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                     linv_release && !linv_info_i[linv_release_buf].failed &&
                                     bdone_pushed_q < span_end);

endmodule
