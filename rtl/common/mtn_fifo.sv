// =============================================================================
// mtn_fifo.sv
// Synchronous flop FIFO with valid and ready
// =============================================================================

`include "mtn_assert.svh"

module mtn_fifo #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clear_i,
    input  logic                  in_valid_i,
    output logic                  in_ready_o,
    input  logic [     Width-1:0] in_data_i,
    output logic                  out_valid_o,
    input  logic                  out_ready_i,
    output logic [     Width-1:0] out_data_o,
    output logic [CountWidth-1:0] count_o
);

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  logic [     Width-1:0] storage_q   [Depth];
  logic [  PtrWidth-1:0] write_ptr_q;
  logic [  PtrWidth-1:0] read_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic                  push;
  logic                  pop;

  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;
  assign in_ready_o  = (count_q != CountWidth'(Depth));
  assign out_valid_o = (count_q != '0);
  assign out_data_o  = storage_q[read_ptr_q];
  assign count_o     = count_q;

  function automatic logic [PtrWidth-1:0] next_ptr(logic [PtrWidth-1:0] ptr);
    return (ptr == PtrWidth'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else if (clear_i) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= next_ptr(write_ptr_q);
      end
      if (pop) begin
        read_ptr_q <= next_ptr(read_ptr_q);
      end
      count_q <= count_q + CountWidth'(push) - CountWidth'(pop);
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      storage_q[write_ptr_q] <= in_data_i;
    end
  end

  `MTN_ASSERT(fifo_no_overflow, !(in_valid_i && !in_ready_o && clear_i))
  `MTN_ASSERT(fifo_count_range, count_q <= CountWidth'(Depth))
  `MTN_ASSERT(fifo_known_out, out_valid_o |-> !$isunknown(out_data_o))

endmodule
