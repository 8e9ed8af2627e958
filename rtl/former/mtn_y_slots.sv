// =============================================================================
// mtn_y_slots.sv
// Two-entry buffer of Y between the two stages
// =============================================================================

`include "mtn_assert.svh"

module mtn_y_slots
  import mtn_pkg::*;
  import mtn_former_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               clear_i,
    // Triangular stage side
    output logic                               write_free_o,
    input  logic                               row_write_i,
    input  logic         [LayerIndexWidth-1:0] row_index_i,
    input  row18_t                             row_data_i,
    input  logic                               layer_write_i,
    input  logic         [LayerIndexWidth-1:0] layer_index_i,
    input  logic         [     ShiftWidth-1:0] layer_w_exp_i,
    input  logic         [    AmountWidth-1:0] layer_shift_i,
    input  logic                               commit_i,
    input  group_tag_t                         commit_tag_i,
    input  group_flags_t                       commit_flags_i,
    output matrix18_t                          write_matrix_o,
    // Product stage side
    output logic                               read_valid_o,
    output matrix18_t                          read_matrix_o,
    output slot_meta_t                         read_meta_o,
    input  logic                               release_i
);

  logic       [YSlots-1:0] valid_q;
  logic                    write_ptr_q;
  logic                    read_ptr_q;
  matrix18_t  [YSlots-1:0] matrix_q;
  slot_meta_t [YSlots-1:0] meta_q;

  assign write_free_o   = !valid_q[write_ptr_q];
  assign write_matrix_o = matrix_q[write_ptr_q];
  assign read_valid_o   = valid_q[read_ptr_q];
  assign read_matrix_o  = matrix_q[read_ptr_q];
  assign read_meta_o    = meta_q[read_ptr_q];

  // ===========================================================================
  // Ownership
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      write_ptr_q <= 1'b0;
      read_ptr_q  <= 1'b0;
    end else if (clear_i) begin
      valid_q     <= '0;
      write_ptr_q <= 1'b0;
      read_ptr_q  <= 1'b0;
    end else begin
      if (commit_i) begin
        valid_q[write_ptr_q] <= 1'b1;
        write_ptr_q          <= !write_ptr_q;
      end
      if (release_i) begin
        valid_q[read_ptr_q] <= 1'b0;
        read_ptr_q          <= !read_ptr_q;
      end
    end
  end

  // ===========================================================================
  // Contents
  // ===========================================================================

  // Layers are reset to exponent zero at the first row, so layers at or above
  // M hand over zero.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= '0;
    end else begin
      if (row_write_i && (row_index_i == '0)) begin
        meta_q[write_ptr_q].w_exp <= '0;
        meta_q[write_ptr_q].shift <= '0;
      end
      if (layer_write_i) begin
        meta_q[write_ptr_q].w_exp[layer_index_i] <= layer_w_exp_i;
        meta_q[write_ptr_q].shift[layer_index_i] <= layer_shift_i;
      end
      if (commit_i) begin
        meta_q[write_ptr_q].tag   <= commit_tag_i;
        meta_q[write_ptr_q].flags <= commit_flags_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_write_i) begin
      matrix_q[write_ptr_q][row_index_i] <= row_data_i;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MTN_ASSERT(slots_write_free, (row_write_i || layer_write_i || commit_i) |-> write_free_o)
  `MTN_ASSERT(slots_release_owned, release_i |-> read_valid_o)
  `MTN_ASSERT(slots_no_write_to_read, (row_write_i && read_valid_o) |-> (write_ptr_q != read_ptr_q))
  `MTN_COVER(slots_both_full, &valid_q)

endmodule
