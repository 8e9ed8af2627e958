// =============================================================================
// mtn_gram_queue.sv
// Output row queue held in a RAM
// =============================================================================

`include "mtn_assert.svh"

module mtn_gram_queue #(
    parameter  int unsigned Width      = 64,
    parameter  int unsigned Depth      = 64,
    localparam int unsigned AddrWidth  = $clog2(Depth),
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clear_i,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [Width-1:0] in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [Width-1:0] out_data_o
);

  logic [ AddrWidth-1:0] write_ptr_q;
  logic [ AddrWidth-1:0] read_ptr_q;
  logic [ AddrWidth-1:0] head_ptr_q;
  logic [CountWidth-1:0] unread_q;
  logic                  head_valid_q;
  logic                  push;
  logic                  read;
  logic                  hold;
  logic                  ram_read;
  logic [ AddrWidth-1:0] ram_read_addr;

  function automatic logic [AddrWidth-1:0] next_ptr(logic [AddrWidth-1:0] ptr);
    return (ptr == AddrWidth'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // The RAM's read register is the head of the queue. A row is read when the
  // head is empty or leaves in the same cycle, so the queue runs at full rate.
  assign push          = in_valid_i && in_ready_o;
  assign read          = (unread_q != '0) && (!head_valid_q || out_ready_i);
  assign out_valid_o   = head_valid_q;

  // The RAM output is valid only in the cycle after a read, so a head that
  // waits is read again from its own word in every cycle. The head's word
  // therefore stays occupied until it leaves.
  assign hold          = head_valid_q && !out_ready_i;
  assign ram_read      = read || hold;
  assign ram_read_addr = hold ? head_ptr_q : read_ptr_q;
  assign in_ready_o    = (32'(unread_q) + 32'(head_valid_q) < Depth);

  // ===========================================================================
  // Pointers and counts
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q  <= '0;
      read_ptr_q   <= '0;
      head_ptr_q   <= '0;
      unread_q     <= '0;
      head_valid_q <= 1'b0;
    end else if (clear_i) begin
      write_ptr_q  <= '0;
      read_ptr_q   <= '0;
      head_ptr_q   <= '0;
      unread_q     <= '0;
      head_valid_q <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_q <= next_ptr(write_ptr_q);
      end
      if (read) begin
        read_ptr_q <= next_ptr(read_ptr_q);
        head_ptr_q <= read_ptr_q;
      end
      unread_q     <= unread_q + CountWidth'(push) - CountWidth'(read);
      head_valid_q <= read || (head_valid_q && !out_ready_i);
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================

  mtn_ram_1r1w #(
      .Width(Width),
      .Depth(Depth)
  ) u_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_en_i  (push),
      .write_addr_i(write_ptr_q),
      .write_data_i(in_data_i),
      .read_en_i   (ram_read),
      .read_addr_i (ram_read_addr),
      .read_data_o (out_data_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MTN_ASSERT(queue_no_overflow, in_valid_i |-> in_ready_o)
  `MTN_ASSERT(queue_unread_range, unread_q <= CountWidth'(Depth))
  `MTN_ASSERT(queue_known_out, out_valid_o |-> !$isunknown(out_data_o))
  `MTN_ASSERT_HANDSHAKE(queue_out, out_valid_o, out_ready_i || clear_i, out_data_o)

endmodule
