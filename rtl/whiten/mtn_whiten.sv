// =============================================================================
// mtn_whiten.sv
// Whitening array of interference-rejection combining
// =============================================================================

`include "mtn_assert.svh"

module mtn_whiten
  import mtn_pkg::*;
  import mtn_round_pkg::*;
  import mtn_whiten_pkg::*;
#(
    parameter int unsigned MaxN = MaxAntennas
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // Only the template fields, antenna count and group count are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_ctx_t                           job_ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               job_clear_i,
    input  logic                               est_valid_i,
    input  est_beat_t                          est_i,
    output logic                               est_ready_o,
    output logic                               h_valid_o,
    output est_beat_t                          h_o,
    input  logic                               h_ready_i,
    input  logic       [      LinvBuffers-1:0] linv_valid_i,
    input  linv_info_t [      LinvBuffers-1:0] linv_info_i,
    output logic                               linv_release_o,
    output logic       [  LinvBufferWidth-1:0] linv_release_buf_o,
    output logic                               linv_read_en_o,
    output logic       [  LinvBufferWidth-1:0] linv_read_buf_o,
    output logic       [AntennaIndexWidth-1:0] linv_read_row_o,
    output logic       [   LinvChunkWidth-1:0] linv_read_chunk_o,
    input  row18_t                             linv_read_data_i,
    output logic                               hbuf_write_en_o,
    output logic       [       HSlotWidth-1:0] hbuf_write_slot_o,
    output logic       [AntennaIndexWidth-1:0] hbuf_write_row_o,
    output beat16_t                            hbuf_write_data_o,
    output logic                               bdone_valid_o,
    output bdone_t                             bdone_o,
    input  logic                               bdone_ready_i
);

  localparam int unsigned CopyRowWidth = $clog2(MaxN);
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  localparam int unsigned BdoneCountWidth = $clog2(BdoneDepth + 1);
  localparam int unsigned RowCountWidth = AntennaIndexWidth + 1;
  localparam int unsigned TagStages = 5;

  if ((MaxN % Terms) != 0 || MaxN < Terms || MaxN > MaxAntennas) begin : g_size_check
    $error("MaxN must be a multiple of 16 from 16 to MaxAntennas");
  end

  // The noise level of a whitened group follows from the scale of H~
  if (WhitenedNoise != (32'd1 << (2 * TildeScale + 8))) begin : g_noise_check
    $error("WhitenedNoise must be 2^(2 TildeScale) in Q24.8");
  end

  logic                         irc;
  logic [    RowCountWidth-1:0] antennas;
  logic [AntennaIndexWidth-1:0] last_row;
  logic [   LinvChunkWidth-1:0] last_chunk;
  logic [  LayerCountWidth-1:0] layers;

  assign irc        = job_ctx_i.tmpl.irc_enable;
  assign antennas   = job_ctx_i.antenna_count;
  assign last_row   = AntennaIndexWidth'(antennas - 1'b1);
  assign last_chunk = LinvChunkWidth'(last_row >> TermIndexWidth);
  assign layers     = job_ctx_i.tmpl.layers;

  // The kept rows cover whole blocks of 16 rows only
  logic whole_blocks;

  assign whole_blocks = (TermIndexWidth'(antennas) == '0);

  // ===========================================================================
  // Copy of H
  // ===========================================================================

  beat16_t                     copy_q       [MaxN];
  logic    [RowCountWidth-1:0] rows_in_q;
  logic                        copy_full_q;
  logic    [     SeqWidth-1:0] copy_seq_q;
  logic    [     SeqWidth-1:0] in_seq_q;
  logic                        copy_take;
  logic                        copy_release;
  logic                        out_in_ready;

  assign est_ready_o = irc ? !copy_full_q : out_in_ready;
  assign copy_take   = irc && est_valid_i && !copy_full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_in_q   <= '0;
      copy_full_q <= 1'b0;
      in_seq_q    <= '0;
    end else if (job_clear_i) begin
      rows_in_q   <= '0;
      copy_full_q <= 1'b0;
      in_seq_q    <= '0;
    end else begin
      if (copy_release) begin
        rows_in_q   <= '0;
        copy_full_q <= 1'b0;
      end else if (copy_take) begin
        rows_in_q <= rows_in_q + 1'b1;
        if (est_i.last) begin
          copy_full_q <= 1'b1;
        end
      end
      if (copy_take && est_i.last) begin
        in_seq_q <= in_seq_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (copy_take) begin
      copy_q[CopyRowWidth'(est_i.row)] <= est_i.data;
      if (est_i.row == '0) begin
        copy_seq_q <= est_i.seq;
      end
    end
  end

  // ===========================================================================
  // Engine
  // ===========================================================================

  typedef enum logic [2:0] {
    ENG_WAIT  = 3'd0,
    ENG_TILDE = 3'd1,
    ENG_HOLD  = 3'd2,
    ENG_BETA  = 3'd3,
    ENG_FLUSH = 3'd4
  } engine_state_e;

  engine_state_e                         state_q;
  logic          [         SeqWidth-1:0] seq_q;
  logic          [       HSlotWidth-1:0] slot_q;
  logic          [         SeqWidth-1:0] span_q;
  logic          [  SpanLengthWidth-1:0] span_pos_q;
  logic                                  pass_q;
  logic          [                  1:0] retries_q;
  logic signed   [    ExponentWidth-1:0] linv_exponent_q;
  logic signed   [      AmountWidth-1:0] tilde_shift_q;
  logic          [AntennaIndexWidth-1:0] row_q;
  logic          [   LinvChunkWidth-1:0] chunk_q;
  logic                                  kept_q;
  logic                                  kept_valid_q;
  logic          [         SeqWidth-1:0] kept_span_q;
  logic                                  program_ready;
  issue_t                                program_issue;
  logic          [  LinvBufferWidth-1:0] buffer;
  linv_info_t                            info;
  logic                                  span_end;
  logic                                  start;
  logic                                  tilde_ready;
  logic                                  reader_done;
  logic                                  group_advance;
  issue_t                                issue_d;
  issue_t                                issue_q;
  issue_t                                tag_q             [TagStages];
  logic          [  BdoneCountWidth-1:0] bdone_count;
  logic                                  closing_pending_q;
  bdone_t                                closing_q;
  logic                                  norms_ready;
  logic signed   [      AmountWidth-1:0] norms_shift;
  logic signed   [    ExponentWidth-1:0] norms_exponent;
  logic signed   [    ExponentWidth-1:0] norms_growth;
  logic          [    RowCountWidth-1:0] reader_ptr_q;

  assign buffer = LinvBufferWidth'(span_q);
  assign info = linv_info_i[buffer];
  assign span_end = (span_pos_q == job_ctx_i.tmpl.span_length - 1'b1) ||
                    (seq_q == job_ctx_i.group_count - 1'b1);
  assign start = irc && (seq_q < job_ctx_i.group_count) && linv_valid_i[buffer] &&
                 (info.span == span_q) &&
                 ((BdoneCountWidth + 1)'(bdone_count) + (BdoneCountWidth + 1)'(closing_pending_q) <
                  (BdoneCountWidth + 1)'(BdoneDepth));
  assign tilde_ready = (rows_in_q > RowCountWidth'(row_q));
  assign reader_done = (reader_ptr_q == antennas);

  // H~ rows of a whitened group follow the program. A failed span passes
  // its rows in order, one issue each.
  mtn_whiten_program u_program (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (job_clear_i),
      .start_i   ((state_q == ENG_WAIT) && start),
      .kept_i    (kept_q),
      .last_row_i(last_row),
      .rows_in_i (rows_in_q),
      .take_i    ((state_q == ENG_TILDE) && !pass_q && program_ready),
      .ready_o   (program_ready),
      .issue_o   (program_issue)
  );

  // Next issue
  always_comb begin
    issue_d = '0;
    if (state_q == ENG_TILDE && !pass_q) begin
      if (program_ready) begin
        issue_d = program_issue;
      end
    end else if (state_q == ENG_TILDE && tilde_ready) begin
      issue_d.valid       = 1'b1;
      issue_d.mode        = ISSUE_PASS;
      issue_d.row         = row_q;
      issue_d.chunk       = LinvChunkWidth'(row_q >> TermIndexWidth);
      issue_d.first       = 1'b1;
      issue_d.done        = 1'b1;
      issue_d.group_first = (row_q == '0);
      issue_d.group_last  = (row_q == last_row);
    end else if (state_q == ENG_BETA) begin
      issue_d.valid = 1'b1;
      issue_d.mode = ISSUE_BETA;
      issue_d.row = row_q;
      issue_d.chunk = chunk_q;
      issue_d.first = (row_q == last_row);
      issue_d.done = (LinvChunkWidth'(row_q >> TermIndexWidth) == chunk_q);
      issue_d.group_first = (chunk_q == '0) && (row_q == last_row);
      issue_d.group_last  = (chunk_q == last_chunk) && issue_d.done &&
                            (TermIndexWidth'(row_q) == '0);
    end
  end

  // The last issue reads the copy two cycles after it, on the same edge
  // that writes the next group's first beat at the earliest
  assign copy_release = tag_q[0].valid && tag_q[0].group_last && (tag_q[0].mode != ISSUE_BETA);
  assign group_advance = ((state_q == ENG_BETA) && issue_d.group_last) ||
                         ((state_q == ENG_FLUSH) && reader_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= ENG_WAIT;
      seq_q      <= '0;
      slot_q     <= '0;
      span_q     <= '0;
      span_pos_q <= '0;
      row_q      <= '0;
      chunk_q    <= '0;
      pass_q     <= 1'b0;
      kept_q     <= 1'b0;
      issue_q    <= '0;
    end else if (job_clear_i) begin
      state_q    <= ENG_WAIT;
      seq_q      <= '0;
      slot_q     <= '0;
      span_q     <= '0;
      span_pos_q <= '0;
      row_q      <= '0;
      chunk_q    <= '0;
      pass_q     <= 1'b0;
      kept_q     <= 1'b0;
      issue_q    <= '0;
    end else begin
      issue_q <= issue_d;
      unique case (state_q)
        ENG_WAIT: begin
          if (start) begin
            state_q <= ENG_TILDE;
            pass_q  <= info.failed;
            kept_q  <= !info.failed && kept_valid_q && (kept_span_q == span_q) && whole_blocks;
            row_q   <= '0;
            chunk_q <= '0;
          end
        end
        ENG_TILDE: begin
          if (issue_d.valid) begin
            row_q <= row_q + 1'b1;
            if (issue_d.group_last) begin
              state_q <= pass_q ? ENG_FLUSH : ENG_HOLD;
            end
          end
        end
        ENG_HOLD: begin
          if (reader_done) begin
            state_q <= ENG_BETA;
            row_q   <= last_row;
            chunk_q <= '0;
          end
        end
        ENG_BETA: begin
          if (issue_d.done && (TermIndexWidth'(row_q) == '0)) begin
            row_q   <= last_row;
            chunk_q <= chunk_q + 1'b1;
          end else begin
            row_q <= row_q - 1'b1;
          end
        end
        ENG_FLUSH: ;
        default:   state_q <= ENG_WAIT;
      endcase
      if (group_advance) begin
        state_q <= ENG_WAIT;
        seq_q   <= seq_q + 1'b1;
        slot_q  <= (slot_q == HSlotWidth'(HSlots - 1)) ? '0 : slot_q + 1'b1;
        if (span_pos_q == job_ctx_i.tmpl.span_length - 1'b1) begin
          span_pos_q <= '0;
          span_q     <= span_q + 1'b1;
        end else begin
          span_pos_q <= span_pos_q + 1'b1;
        end
      end
    end
  end

  logic signed [ExpSumWidth-1:0] tilde_amount;

  assign tilde_amount = -(ExpSumWidth'(info.exponent) + ExpSumWidth'(TildeScale));

  // The kept rows and the L^-1 norms belong to the span of the last group
  // that read every diagonal chunk
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_valid_q <= 1'b0;
      kept_span_q  <= '0;
    end else if (job_clear_i) begin
      kept_valid_q <= 1'b0;
      kept_span_q  <= '0;
    end else if ((state_q == ENG_WAIT) && start && !info.failed &&
                 !(kept_valid_q && (kept_span_q == span_q))) begin
      kept_valid_q <= 1'b1;
      kept_span_q  <= span_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == ENG_WAIT) && start) begin
      retries_q       <= info.retries;
      linv_exponent_q <= info.exponent;
      tilde_shift_q   <= info.failed ? '0 : clamp_amount(tilde_amount);
    end
  end

  // ===========================================================================
  // L^-1 reads and release
  // ===========================================================================

  logic [       SeqWidth-1:0] read_span_q;
  logic [LinvBufferWidth-1:0] read_buffer_q;

  // The group may advance in the cycle of its last read, so the read keeps
  // the span of its own issue
  always_ff @(posedge clk_i) begin
    if (issue_d.valid) begin
      read_span_q   <= span_q;
      read_buffer_q <= buffer;
    end
  end

  assign linv_read_en_o    = issue_q.valid && (issue_q.mode != ISSUE_PASS) && !issue_q.kept_diag;
  assign linv_read_buf_o   = read_buffer_q;
  assign linv_read_row_o   = issue_q.row;
  assign linv_read_chunk_o = issue_q.chunk;

  // The last read of the span's last group returns its data in the cycle of
  // the release, so the factor unit may refill the buffer from the next one
  logic                       release_issue_q;
  logic [LinvBufferWidth-1:0] release_buffer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_issue_q    <= 1'b0;
      release_buffer_q   <= '0;
      linv_release_o     <= 1'b0;
      linv_release_buf_o <= '0;
    end else if (job_clear_i) begin
      release_issue_q    <= 1'b0;
      release_buffer_q   <= '0;
      linv_release_o     <= 1'b0;
      linv_release_buf_o <= '0;
    end else begin
      release_issue_q <= issue_d.valid && issue_d.group_last && span_end &&
                         (issue_d.mode != ISSUE_TILDE);
      release_buffer_q <= buffer;
      linv_release_o <= release_issue_q;
      linv_release_buf_o <= release_buffer_q;
    end
  end

  // ===========================================================================
  // Issue pipeline up to the cells
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < TagStages; s++) begin
        tag_q[s] <= '0;
      end
    end else if (job_clear_i) begin
      for (int s = 0; s < TagStages; s++) begin
        tag_q[s] <= '0;
      end
    end else begin
      tag_q[0] <= issue_q;
      for (int s = 1; s < TagStages; s++) begin
        tag_q[s] <= tag_q[s-1];
      end
    end
  end

  // ===========================================================================
  // Operands, the cycle after the reads
  // ===========================================================================

  // The reads return in the cycle after the issue and are registered before
  // the operand select, so that the select adds no delay to the path from
  // the L^-1 buffer
  logic    [Terms-1:0] term_mask;
  beat16_t             tilde_read;

  always_comb begin
    for (int t = 0; t < Terms; t++) begin
      term_mask[t] = ({tag_q[0].chunk, TermIndexWidth'(t)} <= tag_q[0].row);
    end
  end

  logic                                         cells_load;
  logic                                         cells_conj;
  logic                                         cells_unit;
  logic                                         cells_from_window;
  logic          [    Terms-1:0]                cells_term_mask;
  logic          [MaxLayers-1:0]                cells_layer_mask;
  row18_t                                       cells_linv;
  beat16_t       [    Terms-1:0]                cells_window;
  beat16_t                                      cells_row;
  cplx_combine_t [    Terms-1:0][MaxLayers-1:0] combine;
  linv_mark_t                                   linv_mark;

  mtn_whiten_operands #(
      .MaxN(MaxN)
  ) u_operands (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (job_clear_i),
      .tag_i        (tag_q[0]),
      .linv_i       (linv_read_data_i),
      .tilde_i      (tilde_read),
      .copy_i       (copy_q),
      .layers_i     (layers),
      .load_o       (cells_load),
      .conj_o       (cells_conj),
      .unit_o       (cells_unit),
      .from_window_o(cells_from_window),
      .term_mask_o  (cells_term_mask),
      .layer_mask_o (cells_layer_mask),
      .linv_o       (cells_linv),
      .window_o     (cells_window),
      .row_o        (cells_row)
  );

  assign linv_mark = '{
          chunk: tag_q[0].chunk,
          row_done: tag_q[0].done,
          group_first: tag_q[0].group_first,
          group_last: tag_q[0].group_last
      };

  mtn_whiten_cells u_cells (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (cells_load),
      .conj_i       (cells_conj),
      .unit_i       (cells_unit),
      .from_window_i(cells_from_window),
      .term_mask_i  (cells_term_mask),
      .layer_mask_i (cells_layer_mask),
      .linv_i       (cells_linv),
      .window_i     (cells_window),
      .row_i        (cells_row),
      .combine_o    (combine)
  );

  // ===========================================================================
  // H~ rows and B rows
  // ===========================================================================

  logic    tree_valid;
  issue_t  tree_tag;
  beat16_t tree_row;
  logic    acc_valid;
  issue_t  acc_tag;
  beat16_t acc_row;

  mtn_whiten_tree u_tree (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (job_clear_i),
      .tag_i    (tag_q[4]),
      .combine_i(combine),
      .shift_i  (tilde_shift_q),
      .valid_o  (tree_valid),
      .tag_o    (tree_tag),
      .row_o    (tree_row)
  );

  mtn_whiten_acc u_acc (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (job_clear_i),
      .tag_i    (tag_q[4]),
      .combine_i(combine),
      .shift_i  (norms_shift),
      .valid_o  (acc_valid),
      .tag_o    (acc_tag),
      .row_o    (acc_row)
  );

  mtn_whiten_norms #(
      .MaxN(MaxN)
  ) u_norms (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (job_clear_i),
      .linv_valid_i   (tag_q[0].valid && (tag_q[0].mode == ISSUE_TILDE) && !tag_q[0].kept),
      .linv_mark_i    (linv_mark),
      .linv_mask_i    (term_mask),
      .linv_i         (linv_read_data_i),
      .tilde_valid_i  (tree_valid && (tree_tag.mode == ISSUE_TILDE)),
      .tilde_first_i  (tree_tag.group_first),
      .tilde_last_i   (tree_tag.group_last),
      .tilde_i        (tree_row),
      .linv_exponent_i(linv_exponent_q),
      .ready_o        (norms_ready),
      .shift_o        (norms_shift),
      .exponent_o     (norms_exponent),
      .norm_shift_o   (norms_growth)
  );

  // ===========================================================================
  // H~ store and stream to the Gram array
  // ===========================================================================

  logic                                tilde_read_en;
  logic        [     CopyRowWidth-1:0] tilde_read_row;
  logic        [             MaxN-1:0] written_q;
  logic                                reader_issue;
  logic                                reader_inflight_q;
  logic        [         SeqWidth-1:0] reader_seq_q;
  logic        [AntennaIndexWidth-1:0] reader_row_q;
  logic                                reader_last_q;
  irc_status_t                         reader_status_q;
  logic        [    OutCountWidth-1:0] out_count;
  logic                                out_in_valid;
  est_beat_t                           out_in_data;
  irc_status_t                         group_status;
  logic                                beta_read;

  assign beta_read = issue_q.valid && (issue_q.mode == ISSUE_BETA);
  assign reader_issue = irc && !beta_read && !reader_done && written_q[CopyRowWidth'(reader_ptr_q)] &&
                        ((OutCountWidth + 1)'(out_count) + (OutCountWidth + 1)'(reader_inflight_q) <
                         (OutCountWidth + 1)'(OutDepth));
  assign tilde_read_en = beta_read || reader_issue;
  assign tilde_read_row = beta_read ? CopyRowWidth'(issue_q.row) : CopyRowWidth'(reader_ptr_q);

  mtn_ram_1r1w #(
      .Width($bits(beat16_t)),
      .Depth(MaxN)
  ) u_tilde_rows (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_en_i  (tree_valid),
      .write_addr_i(CopyRowWidth'(tree_tag.row)),
      .write_data_i(tree_row),
      .read_en_i   (tilde_read_en),
      .read_addr_i (tilde_read_row),
      .read_data_o (tilde_read)
  );

  assign group_status = pass_q ?
      '{irc: 1'b0, cov_retries: retries_q, cov_failed: 1'b1} :
      '{irc: 1'b1, cov_retries: retries_q, cov_failed: 1'b0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q         <= '0;
      reader_ptr_q      <= '0;
      reader_inflight_q <= 1'b0;
    end else if (job_clear_i) begin
      written_q         <= '0;
      reader_ptr_q      <= '0;
      reader_inflight_q <= 1'b0;
    end else begin
      reader_inflight_q <= reader_issue;
      if (group_advance) begin
        written_q    <= '0;
        reader_ptr_q <= '0;
      end else begin
        if (tree_valid) begin
          written_q[CopyRowWidth'(tree_tag.row)] <= 1'b1;
        end
        reader_ptr_q <= reader_ptr_q + RowCountWidth'(reader_issue);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (reader_issue) begin
      reader_seq_q    <= seq_q;
      reader_row_q    <= AntennaIndexWidth'(reader_ptr_q);
      reader_last_q   <= (AntennaIndexWidth'(reader_ptr_q) == last_row);
      reader_status_q <= group_status;
    end
  end

  always_comb begin
    if (irc) begin
      out_in_valid     = reader_inflight_q;
      out_in_data.seq  = reader_seq_q;
      out_in_data.row  = reader_row_q;
      out_in_data.last = reader_last_q;
      out_in_data.irc  = reader_status_q;
      out_in_data.data = tilde_read;
    end else begin
      out_in_valid = est_valid_i;
      out_in_data  = est_i;
    end
  end

  mtn_fifo #(
      .Width($bits(est_beat_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (job_clear_i),
      .in_valid_i (out_in_valid),
      .in_ready_o (out_in_ready),
      .in_data_i  (out_in_data),
      .out_valid_o(h_valid_o),
      .out_ready_i(h_ready_i),
      .out_data_o (h_o),
      .count_o    (out_count)
  );

  // ===========================================================================
  // H slot writes and bdone
  // ===========================================================================

  logic                  pass_write;
  logic                  last_write;
  logic [HSlotWidth-1:0] write_slot_q;
  logic                  bdone_push;
  logic                  bdone_in_ready;
  logic                  closing_set;

  assign pass_write = tree_valid && (tree_tag.mode == ISSUE_PASS);
  assign hbuf_write_en_o = acc_valid || pass_write;
  assign hbuf_write_slot_o = write_slot_q;
  assign hbuf_write_row_o = acc_valid ? acc_tag.row : tree_tag.row;
  assign hbuf_write_data_o = acc_valid ? acc_row : tree_row;
  assign last_write = (acc_valid && acc_tag.group_last) || (pass_write && tree_tag.group_last);

  assign bdone_push = last_write;
  assign closing_set = issue_d.valid && issue_d.group_last && (issue_d.mode != ISSUE_TILDE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_slot_q      <= '0;
      closing_pending_q <= 1'b0;
    end else if (job_clear_i) begin
      write_slot_q      <= '0;
      closing_pending_q <= 1'b0;
    end else begin
      if (last_write) begin
        write_slot_q <= (write_slot_q == HSlotWidth'(HSlots - 1)) ? '0 : write_slot_q + 1'b1;
      end
      if (closing_set) begin
        closing_pending_q <= 1'b1;
      end else if (bdone_push) begin
        closing_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (closing_set) begin
      closing_q.seq        <= seq_q;
      closing_q.slot       <= slot_q;
      closing_q.exponent   <= pass_q ? '0 : norms_exponent;
      closing_q.norm_shift <= pass_q ? '0 : norms_growth;
    end
  end

  mtn_fifo #(
      .Width($bits(bdone_t)),
      .Depth(BdoneDepth)
  ) u_bdone (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (job_clear_i),
      .in_valid_i (bdone_push),
      .in_ready_o (bdone_in_ready),
      .in_data_i  (closing_q),
      .out_valid_o(bdone_valid_o),
      .out_ready_i(bdone_ready_i),
      .out_data_o (bdone_o),
      .count_o    (bdone_count)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MTN_ASSERT_KNOWN(whiten_est_ready_known, est_ready_o)
  `MTN_ASSERT_KNOWN(whiten_h_valid_known, h_valid_o)
  `MTN_ASSERT_KNOWN(whiten_bdone_valid_known, bdone_valid_o)
  `MTN_ASSERT_KNOWN(whiten_hbuf_write_known, hbuf_write_en_o)
  `MTN_ASSERT_KNOWN(whiten_linv_read_known, linv_read_en_o)
  `MTN_ASSERT_KNOWN(whiten_release_known, linv_release_o)
  // A clear empties the ports, so it counts as a take
  `MTN_ASSERT_HANDSHAKE(whiten_h_out, h_valid_o, h_ready_i || job_clear_i, h_o)
  `MTN_ASSERT_HANDSHAKE(whiten_bdone_out, bdone_valid_o, bdone_ready_i || job_clear_i, bdone_o)

  // Buffers are read only while valid for the span of the group, never for a
  // failed span, and released only while valid
  `MTN_ASSERT(
      whiten_read_valid_buffer,
      linv_read_en_o |-> linv_valid_i[linv_read_buf_o] && (linv_info_i[linv_read_buf_o].span == read_span_q) && !linv_info_i[linv_read_buf_o].failed)
  `MTN_ASSERT(whiten_read_buffer_of_span,
              linv_read_en_o |-> (linv_read_buf_o == LinvBufferWidth'(read_span_q)))
  `MTN_ASSERT(whiten_release_valid_buffer, linv_release_o |-> linv_valid_i[linv_release_buf_o])
  `MTN_ASSERT(
      whiten_read_row_range,
      linv_read_en_o |-> (RowCountWidth'(linv_read_row_o) < antennas) && ({linv_read_chunk_o, TermIndexWidth'(0)} <= linv_read_row_o))

  // Estimate beats
  `MTN_ASSERT(whiten_est_irc_clear, est_valid_i |-> (est_i.irc == '0))
  `MTN_ASSERT(
      whiten_rows_in_order,
      copy_take |-> (RowCountWidth'(est_i.row) == rows_in_q) && (est_i.last == (est_i.row == last_row)))
  `MTN_ASSERT(whiten_groups_in_order, (copy_take && (est_i.row == '0)) |-> (est_i.seq == in_seq_q))
  `MTN_ASSERT(
      whiten_copy_group,
      (issue_d.valid && issue_d.group_first && (issue_d.mode != ISSUE_BETA)) |-> (copy_seq_q == seq_q))
  `MTN_ASSERT(whiten_no_take_on_release, copy_release |-> !copy_take)
  `MTN_ASSERT(whiten_antennas_range, irc |-> (antennas <= RowCountWidth'(MaxN)))
  `MTN_ASSERT(whiten_plain_idle, !irc |-> !issue_q.valid && !hbuf_write_en_o && !bdone_push)

  // Pipeline and store invariants
  `MTN_ASSERT(whiten_one_hbuf_source, !(acc_valid && pass_write))
  `MTN_ASSERT(whiten_slot_of_group,
              hbuf_write_en_o |-> (write_slot_q == closing_q.slot) || !closing_pending_q)
  `MTN_ASSERT(whiten_reader_credit, (irc && out_in_valid) |-> out_in_ready)
  `MTN_ASSERT(whiten_bdone_space, bdone_push |-> bdone_in_ready && closing_pending_q)
  `MTN_ASSERT(whiten_closing_free, closing_set |-> !closing_pending_q || bdone_push)
  `MTN_ASSERT(
      whiten_bdone_slot,
      bdone_push |-> (closing_q.slot == write_slot_q) && (32'(closing_q.slot) == 32'(closing_q.seq) % HSlots))
  `MTN_ASSERT(whiten_exponent_ready,
              (tag_q[4].valid && (tag_q[4].mode == ISSUE_BETA)) |-> norms_ready)
  `MTN_ASSERT(
      whiten_kept_span,
      (issue_d.valid && issue_d.kept) |-> kept_valid_q && (kept_span_q == span_q) && !pass_q)
  `MTN_ASSERT(whiten_beta_after_stream, beta_read |-> reader_done || (written_q == '0))
  `MTN_ASSERT(
      whiten_tilde_row_once,
      tree_valid |-> !written_q[CopyRowWidth'(tree_tag.row)] && (RowCountWidth'(tree_tag.row) < antennas))

  `MTN_COVER(whiten_cover_pass_group, closing_set && pass_q)
  `MTN_COVER(whiten_cover_kept_group, closing_set && kept_q)
  `MTN_COVER(whiten_cover_pair_issue, issue_d.valid && issue_d.pair)
  `MTN_COVER(whiten_cover_release, linv_release_o)
  `MTN_COVER(whiten_cover_bdone_held, bdone_valid_o && !bdone_ready_i)
  `MTN_COVER(whiten_cover_wait_linv, (state_q == ENG_WAIT) && irc && !start && (rows_in_q != '0))

endmodule
