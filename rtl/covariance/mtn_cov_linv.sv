// =============================================================================
// mtn_cov_linv.sv
// Two L^-1 buffers, chunk banked, with their span information
// =============================================================================

`include "mtn_assert.svh"

module mtn_cov_linv
  import mtn_pkg::*;
  import mtn_cov_pkg::*;
#(
    parameter int unsigned MaxN = MaxAntennas,
    localparam int unsigned Chunks = MaxN / Lanes,
    localparam int unsigned ChunkSelWidth = (Chunks > 1) ? $clog2(Chunks) : 1

) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               clear_i,
    input  logic       [       CountWidth-1:0] count_i,
    // Row writes of the copy-out
    input  logic                               write_i,
    input  logic       [  LinvBufferWidth-1:0] write_buf_i,
    input  logic       [        StepWidth-1:0] write_row_i,
    input  row18_t     [           Chunks-1:0] write_data_i,
    // Publication and release
    input  logic                               set_i,
    input  logic       [  LinvBufferWidth-1:0] set_buf_i,
    input  linv_info_t                         set_info_i,
    input  logic                               release_i,
    input  logic       [  LinvBufferWidth-1:0] release_buf_i,
    output logic       [      LinvBuffers-1:0] valid_o,
    output linv_info_t [      LinvBuffers-1:0] info_o,
    // Read port
    input  logic                               read_en_i,
    input  logic       [  LinvBufferWidth-1:0] read_buf_i,
    input  logic       [AntennaIndexWidth-1:0] read_row_i,
    input  logic       [   LinvChunkWidth-1:0] read_chunk_i,
    output row18_t                             read_data_o
);

  // ===========================================================================
  // Buffer state
  // ===========================================================================

  logic       [LinvBuffers-1:0] valid_q;
  linv_info_t [LinvBuffers-1:0] info_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      info_q  <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
      info_q  <= '0;
    end else begin
      for (int b = 0; b < LinvBuffers; b++) begin
        if (set_i && (set_buf_i == LinvBufferWidth'(b))) begin
          valid_q[b] <= 1'b1;
          info_q[b]  <= set_info_i;
        end else if (release_i && (release_buf_i == LinvBufferWidth'(b))) begin
          valid_q[b] <= 1'b0;
        end
      end
    end
  end

  assign valid_o = valid_q;
  assign info_o  = info_q;

  // ===========================================================================
  // Chunk RAMs
  // ===========================================================================

  // Chunk c holds rows 16c and up, so the part above the diagonal is not kept
  logic                         read_zero;
  logic                         read_zero_q;
  logic   [LinvBufferWidth-1:0] read_buf_q;
  logic   [  ChunkSelWidth-1:0] read_chunk_q;
  row18_t                       read_word    [LinvBuffers][2**ChunkSelWidth];


  assign read_zero = ({read_chunk_i, 4'b0000} > AntennaIndexWidth'(read_row_i)) ||
                     (CountWidth'(read_row_i) >= count_i) ||

                     (32'(read_chunk_i) >= Chunks) || !valid_q[read_buf_i] ||
                     info_q[read_buf_i].failed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_zero_q  <= 1'b1;
      read_buf_q   <= '0;
      read_chunk_q <= '0;
    end else if (read_en_i) begin
      read_zero_q  <= read_zero;
      read_buf_q   <= read_buf_i;
      read_chunk_q <= ChunkSelWidth'(read_chunk_i);
    end
  end

  for (genvar b = 0; b < LinvBuffers; b++) begin : g_buffer
    for (genvar c = 0; c < Chunks; c++) begin : g_chunk
      localparam int unsigned Depth = MaxN - Lanes * c;
      localparam int unsigned AddrWidth = $clog2(Depth);
      localparam int unsigned First = Lanes * c;

      logic write;
      logic read;

      assign write = write_i && (write_buf_i == LinvBufferWidth'(b)) && (32'(write_row_i) >= First);
      assign read  = read_en_i && !read_zero && (read_buf_i == LinvBufferWidth'(b)) &&
                     (read_chunk_i == LinvChunkWidth'(c));

      mtn_ram_1r1w #(
          .Width($bits(row18_t)),
          .Depth(Depth)
      ) u_ram (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .write_en_i  (write),
          .write_addr_i(AddrWidth'(32'(write_row_i) - First)),
          .write_data_i(write_data_i[c]),
          .read_en_i   (read),
          .read_addr_i (AddrWidth'(32'(read_row_i) - First)),
          .read_data_o (read_word[b][c])
      );
    end
  end

  // A unit with one chunk pads the read mux to a power of two
  for (genvar b = 0; b < LinvBuffers; b++) begin : g_pad
    for (genvar c = Chunks; c < 2 ** ChunkSelWidth; c++) begin : g_chunk
      assign read_word[b][c] = '0;
    end
  end

  assign read_data_o = read_zero_q ? '0 : read_word[read_buf_q][read_chunk_q];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MTN_ASSERT(linv_release_valid, release_i |-> valid_q[release_buf_i])
  `MTN_ASSERT(linv_set_free, set_i |-> !valid_q[set_buf_i])
  `MTN_ASSERT(linv_write_free, write_i |-> !valid_q[write_buf_i])
  `MTN_ASSERT(linv_set_or_release, !(set_i && release_i && (set_buf_i == release_buf_i)))
  `MTN_ASSERT_KNOWN(linv_valid_known, valid_o)
  `MTN_ASSERT(linv_read_known, $past(read_en_i) |-> !$isunknown(read_data_o))

endmodule
