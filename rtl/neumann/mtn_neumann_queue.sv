// =============================================================================
// mtn_neumann_queue.sv
// Output row queue with a bypass when empty
// =============================================================================

`include "mtn_assert.svh"

module mtn_neumann_queue
  import mtn_pkg::*;
#(
    parameter int unsigned Depth = 32,
    localparam int unsigned AddrWidth = $clog2(Depth),
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic     push_i,
    input inv_row_t row_i,

    output logic     out_valid_o,
    output inv_row_t out_o,
    input  logic     out_ready_i
);

  localparam int unsigned BufferDepth = 2;
  localparam int unsigned BufferCountWidth = $clog2(BufferDepth + 1);

  // Pointers and count, reset and cleared to PointersIdle
  typedef struct packed {
    logic [AddrWidth-1:0]  write_ptr;
    logic [AddrWidth-1:0]  read_ptr;
    logic [CountWidth-1:0] stored;
  } pointers_t;

  localparam pointers_t PointersIdle = '0;

  pointers_t                        pointers_q;
  logic                             read_q;
  logic                             read_en;
  logic                             bypass;
  logic                             direct;
  logic                             buffer_valid;
  inv_row_t                         buffer_head;
  logic                             ram_write;
  logic      [BufferCountWidth-1:0] buffer_count;
  logic                             buffer_push;
  logic                             buffer_ready;
  inv_row_t                         ram_row;
  inv_row_t                         buffer_in;

  // A row goes straight to the output buffer when nothing is queued before it,
  // and straight to the output when the buffer is empty as well
  assign bypass    = push_i && (pointers_q.stored == '0) && !read_q &&
                     (buffer_count < BufferCountWidth'(BufferDepth));
  assign direct = bypass && (buffer_count == '0);
  assign ram_write = push_i && !bypass;
  assign read_en = (pointers_q.stored != '0) && (32'(buffer_count) + 32'(read_q) < BufferDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointers_q <= PointersIdle;
      read_q     <= 1'b0;
    end else begin
      read_q <= read_en && !clear_i;
      if (clear_i) begin
        pointers_q <= PointersIdle;
      end else begin
        if (ram_write) begin
          pointers_q.write_ptr <= pointers_q.write_ptr + AddrWidth'(1);
        end
        if (read_en) begin
          pointers_q.read_ptr <= pointers_q.read_ptr + AddrWidth'(1);
        end
        pointers_q.stored <= pointers_q.stored + CountWidth'(ram_write) - CountWidth'(read_en);
      end
    end
  end

  mtn_ram_1r1w #(
      .Width($bits(inv_row_t)),
      .Depth(Depth)
  ) u_rows (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_en_i  (ram_write),
      .write_addr_i(pointers_q.write_ptr),
      .write_data_i(row_i),
      .read_en_i   (read_en),
      .read_addr_i (pointers_q.read_ptr),
      .read_data_o (ram_row)
  );

  assign buffer_push = read_q || (bypass && !(direct && out_ready_i));
  assign buffer_in   = read_q ? ram_row : row_i;

  mtn_fifo #(
      .Width($bits(inv_row_t)),
      .Depth(BufferDepth)
  ) u_buffer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (buffer_push),
      .in_ready_o (buffer_ready),
      .in_data_i  (buffer_in),
      .out_valid_o(buffer_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (buffer_head),
      .count_o    (buffer_count)
  );

  assign out_valid_o = buffer_valid || direct;
  assign out_o       = buffer_valid ? buffer_head : row_i;

  `MTN_ASSERT(queue_no_overflow, ram_write |-> (pointers_q.stored < CountWidth'(Depth)))
  `MTN_ASSERT(queue_buffer_room, buffer_push |-> buffer_ready)
  `MTN_ASSERT(queue_one_source, !(read_q && bypass))

endmodule
