// =============================================================================
// mtn_linv_owner_check.sv
// L^-1 buffer ownership at the covariance unit's ports
// =============================================================================

`include "mtn_assert.svh"

// A buffer is held from the cycle it shows valid until the cycle after a
// release names it. The flags compare the unit's buffers with that record.
// The covariance proof asserts them, and the whitening proof assumes all but
// the two write flags, which it ties off.
module mtn_linv_owner_check
  import mtn_pkg::*;
(
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  logic                             job_clear_i,
  input  logic       [    LinvBuffers-1:0] linv_valid_i,
  input  linv_info_t [    LinvBuffers-1:0] linv_info_i,
  input  logic                             linv_release_i,
  input  logic       [LinvBufferWidth-1:0] linv_release_buf_i,
  input  logic       [    LinvBuffers-1:0] write_i,
  output logic       [    LinvBuffers-1:0] held_o,
  output logic       [       SeqWidth-1:0] published_o,
  output logic                             write_free_o,
  output logic                             write_in_span_buffer_o,
  output logic                             held_kept_o,
  output logic                             released_freed_o,
  output logic                             published_in_order_o
);

  // ===========================================================================
  // Port record
  // ===========================================================================

  logic       [LinvBuffers-1:0] held_q;
  logic       [LinvBuffers-1:0] freed_q;
  linv_info_t [LinvBuffers-1:0] info_q;
  logic       [   SeqWidth-1:0] published_q;
  logic       [LinvBuffers-1:0] shown;
  logic       [LinvBuffers-1:0] rising;
  logic       [LinvBuffers-1:0] released;

  always_comb begin
    for (int b = 0; b < LinvBuffers; b++) begin
      shown[b]    = linv_valid_i[b] || held_q[b];
      rising[b]   = linv_valid_i[b] && !held_q[b];
      released[b] = linv_release_i && (linv_release_buf_i == LinvBufferWidth'(b));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q      <= '0;
      freed_q     <= '0;
      info_q      <= '0;
      published_q <= '0;
    end else if (job_clear_i) begin
      held_q      <= '0;
      freed_q     <= '1;
      info_q      <= '0;
      published_q <= '0;
    end else begin
      for (int b = 0; b < LinvBuffers; b++) begin
        held_q[b]  <= shown[b] && !released[b];
        freed_q[b] <= released[b];
        if (rising[b]) begin
          info_q[b] <= linv_info_i[b];
        end
      end
      published_q <= published_q + SeqWidth'(rising[0]) + SeqWidth'(rising[1]);
    end
  end

  assign held_o      = held_q;
  assign published_o = published_q;

  // ===========================================================================
  // Flags
  // ===========================================================================

  always_comb begin
    write_free_o           = 1'b1;
    write_in_span_buffer_o = 1'b1;
    held_kept_o            = 1'b1;
    released_freed_o       = 1'b1;
    published_in_order_o   = 1'b1;
    for (int b = 0; b < LinvBuffers; b++) begin
      if (write_i[b] && shown[b]) begin
        write_free_o = 1'b0;
      end
      if (write_i[b] && (LinvBufferWidth'(b) != LinvBufferWidth'(published_q))) begin
        write_in_span_buffer_o = 1'b0;
      end
      if (held_q[b] && (!linv_valid_i[b] || (linv_info_i[b] != info_q[b]))) begin
        held_kept_o = 1'b0;
      end
      if (freed_q[b] && linv_valid_i[b]) begin
        released_freed_o = 1'b0;
      end
      if (rising[b] && ((linv_info_i[b].span != published_q) ||
                        (LinvBufferWidth'(b) != LinvBufferWidth'(published_q)))) begin
        published_in_order_o = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MTN_ASSERT(linv_owner_write_free, write_free_o)
  `MTN_ASSERT(linv_owner_write_in_span_buffer, write_in_span_buffer_o)
  `MTN_ASSERT(linv_owner_held_kept, held_kept_o)
  `MTN_ASSERT(linv_owner_released_freed, released_freed_o)
  `MTN_ASSERT(linv_owner_published_in_order, published_in_order_o)

endmodule
