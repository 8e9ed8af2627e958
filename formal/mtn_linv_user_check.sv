// =============================================================================
// mtn_linv_user_check.sv
// L^-1 reads and releases at the whitening array's ports
// =============================================================================

`include "mtn_assert.svh"

// Spans are whitened in order, so the span in use is the number of releases
// since the clear. The record counts the H beats taken and the L^-1 reads of
// every group. The first whitened group of a span reads chunk c in N - 16c
// rows for H~ and again for B, which is 2N reads at N <= 16. The later
// groups of the span take rows 0 to 6 of each diagonal block from the
// array's own copy, so their H~ reads 16c + 9 row chunks in block c, and
// they make N + 9 reads per block. The array keeps those rows only where N
// is a multiple of 16.
module mtn_linv_user_check
  import mtn_pkg::*;
#(
  localparam int unsigned ReadWidth = AntennaIndexWidth + 4
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,
  // Only the antenna, group and span counts are used
  /* verilator lint_off UNUSEDSIGNAL */
  input  job_ctx_t                           job_ctx_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                               job_clear_i,
  input  logic                               est_valid_i,
  input  logic                               est_ready_i,
  input  logic                               est_last_i,
  input  logic       [      LinvBuffers-1:0] linv_valid_i,
  input  linv_info_t [      LinvBuffers-1:0] linv_info_i,
  input  logic                               linv_release_i,
  input  logic       [  LinvBufferWidth-1:0] linv_release_buf_i,
  input  logic                               linv_read_en_i,
  input  logic       [  LinvBufferWidth-1:0] linv_read_buf_i,
  output logic       [         SeqWidth-1:0] span_o,
  output logic       [           SeqWidth:0] arrived_o,
  output logic       [           SeqWidth:0] span_first_o,
  output logic       [        ReadWidth-1:0] reads_o,
  output logic       [  SpanLengthWidth-1:0] groups_read_o,
  output logic                               read_in_span_o,
  output logic                               release_in_order_o,
  output logic                               release_after_last_o
);

  // ===========================================================================
  // Port record
  // ===========================================================================

  logic [       SeqWidth-1:0] span_q;
  logic [         SeqWidth:0] arrived_q;
  logic [         SeqWidth:0] span_first_q;
  logic [      ReadWidth-1:0] reads_q;
  logic [SpanLengthWidth-1:0] groups_read_q;
  logic [      ReadWidth-1:0] group_reads;
  logic [      ReadWidth-1:0] first_reads;
  logic [      ReadWidth-1:0] kept_reads;
  logic [         SeqWidth:0] span_end;
  logic [         SeqWidth:0] span_groups;
  logic                       group_read;

  always_comb begin
    first_reads = '0;
    kept_reads  = '0;
    for (int c = 0; c < LinvChunks; c++) begin
      if (ReadWidth'(job_ctx_i.antenna_count) > ReadWidth'(Lanes * c)) begin
        first_reads = first_reads +
                      ((ReadWidth'(job_ctx_i.antenna_count) - ReadWidth'(Lanes * c)) << 1);
        kept_reads = kept_reads + ReadWidth'(job_ctx_i.antenna_count) + ReadWidth'(9);
      end
    end
    group_reads = ((groups_read_q == '0) || (job_ctx_i.antenna_count[3:0] != '0)) ?
                  first_reads : kept_reads;
  end

  assign group_read  = linv_read_en_i && (reads_q == group_reads - 1'b1);
  assign span_end    = ((span_first_q + (SeqWidth + 1)'(job_ctx_i.tmpl.span_length)) <
                        (SeqWidth + 1)'(job_ctx_i.group_count)) ?
                       span_first_q + (SeqWidth + 1)'(job_ctx_i.tmpl.span_length) :
                       (SeqWidth + 1)'(job_ctx_i.group_count);
  assign span_groups = span_end - span_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      span_q        <= '0;
      arrived_q     <= '0;
      span_first_q  <= '0;
      reads_q       <= '0;
      groups_read_q <= '0;
    end else if (job_clear_i) begin
      span_q        <= '0;
      arrived_q     <= '0;
      span_first_q  <= '0;
      reads_q       <= '0;
      groups_read_q <= '0;
    end else begin
      if (est_valid_i && est_ready_i && est_last_i) begin
        arrived_q <= arrived_q + 1'b1;
      end
      if (linv_release_i) begin
        span_q        <= span_q + 1'b1;
        span_first_q  <= span_end;
        groups_read_q <= '0;
      end else if (group_read) begin
        groups_read_q <= groups_read_q + 1'b1;
      end
      if (group_read) begin
        reads_q <= '0;
      end else if (linv_read_en_i) begin
        reads_q <= reads_q + 1'b1;
      end
    end
  end

  assign span_o        = span_q;
  assign arrived_o     = arrived_q;
  assign span_first_o  = span_first_q;
  assign reads_o       = reads_q;
  assign groups_read_o = groups_read_q;

  // ===========================================================================
  // Flags
  // ===========================================================================

  // Only the span and failed fields are checked
  /* verilator lint_off UNUSEDSIGNAL */
  linv_info_t read_info;
  linv_info_t release_info;
  /* verilator lint_on UNUSEDSIGNAL */

  assign read_info    = linv_info_i[linv_read_buf_i];
  assign release_info = linv_info_i[linv_release_buf_i];

  // A read names the buffer of the span in use while it is valid for that
  // span, not failed, and not released in the same cycle
  assign read_in_span_o = !linv_read_en_i ||
                          (linv_read_buf_i == LinvBufferWidth'(span_q) &&
                           linv_valid_i[linv_read_buf_i] && read_info.span == span_q &&
                           !read_info.failed &&
                           !(linv_release_i && linv_release_buf_i == linv_read_buf_i));

  // Each span is released once, in order, while valid
  assign release_in_order_o = !linv_release_i ||
                              (linv_release_buf_i == LinvBufferWidth'(span_q) &&
                               linv_valid_i[linv_release_buf_i] && release_info.span == span_q);

  // Every group of the span has been taken and, unless the span failed, has
  // made all its reads
  assign release_after_last_o = !linv_release_i ||
                                (arrived_q >= span_end && reads_q == '0 &&
                                 (SeqWidth + 1)'(groups_read_q) ==
                                 (release_info.failed ? '0 : span_groups));

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MTN_ASSERT(linv_user_read_in_span, read_in_span_o)
  `MTN_ASSERT(linv_user_release_in_order, release_in_order_o)
  `MTN_ASSERT(linv_user_release_after_last, release_after_last_o)

endmodule
