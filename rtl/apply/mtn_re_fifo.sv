// =============================================================================
// mtn_re_fifo.sv
// Output RE FIFO with a registered head
// =============================================================================

`include "mtn_assert.svh"

module mtn_re_fifo #(
    parameter int unsigned Width = 64,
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

  localparam int unsigned RingDepth = Depth - 1;
  localparam int unsigned PtrWidth = (RingDepth > 1) ? $clog2(RingDepth) : 1;

  // The output comes from a head register. The ring behind it is packed to
  // keep synthesis from inferring a memory over the macro limit.
  logic [ RingDepth-1:0][Width-1:0] ring_q;
  logic [  PtrWidth-1:0]            write_ptr_q;
  logic [  PtrWidth-1:0]            read_ptr_q;
  logic [CountWidth-1:0]            ring_count_q;
  logic                             head_valid_q;
  logic [     Width-1:0]            head_q;
  logic [     Width-1:0]            ring_head;
  logic                             push;
  logic                             pop;
  logic                             ring_empty;
  logic                             head_load;
  logic                             ring_push;
  logic                             ring_pop;

  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;
  assign count_o     = ring_count_q + CountWidth'(head_valid_q);
  assign in_ready_o  = (count_o != CountWidth'(Depth));
  assign out_valid_o = head_valid_q;
  assign out_data_o  = head_q;

  assign ring_empty  = (ring_count_q == '0);
  assign head_load   = !head_valid_q || pop;
  assign ring_pop    = head_load && !ring_empty;
  assign ring_push   = push && !(head_load && ring_empty);

  function automatic logic [PtrWidth-1:0] next_ptr(logic [PtrWidth-1:0] ptr);
    return (ptr == PtrWidth'(RingDepth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Pointers and counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q  <= '0;
      read_ptr_q   <= '0;
      ring_count_q <= '0;
      head_valid_q <= 1'b0;
    end else if (clear_i) begin
      write_ptr_q  <= '0;
      read_ptr_q   <= '0;
      ring_count_q <= '0;
      head_valid_q <= 1'b0;
    end else begin
      if (ring_push) begin
        write_ptr_q <= next_ptr(write_ptr_q);
      end
      if (ring_pop) begin
        read_ptr_q <= next_ptr(read_ptr_q);
      end
      if (head_load) begin
        head_valid_q <= !ring_empty || push;
      end
      ring_count_q <= ring_count_q + CountWidth'(ring_push) - CountWidth'(ring_pop);
    end
  end

  // Storage
  always_comb begin
    ring_head = '0;
    for (int unsigned entry = 0; entry < RingDepth; entry++) begin
      if (read_ptr_q == PtrWidth'(entry)) begin
        ring_head = ring_q[entry];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < RingDepth; entry++) begin
      if (ring_push && write_ptr_q == PtrWidth'(entry)) begin
        ring_q[entry] <= in_data_i;
      end
    end
    if (head_load) begin
      head_q <= ring_empty ? in_data_i : ring_head;
    end
  end

  if (Depth < 2) begin : g_depth_check
    $error("the RE FIFO needs at least two entries");
  end

  `MTN_ASSERT(re_fifo_no_overflow, in_valid_i |-> in_ready_o)
  `MTN_ASSERT(re_fifo_count_range, 32'(count_o) <= Depth)
  `MTN_ASSERT(re_fifo_known_out, out_valid_o |-> !$isunknown(out_data_o))

endmodule
