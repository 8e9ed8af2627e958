// =============================================================================
// mtn_group_slots.sv
// Group slots between both inverse sources and the product stage
// =============================================================================

`include "mtn_assert.svh"

module mtn_group_slots
  import mtn_pkg::*;
  import mtn_former_pkg::*;
  import mtn_round_pkg::*;
#(
    parameter int unsigned MaxM = MaxLayers
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         clear_i,
    input  logic         [LayerCountWidth-1:0]           layers_i,
    input  logic                                         downlink_i,
    // Triangular stage
    input  logic                                         tri_request_i,
    input  logic         [       SeqWidth-1:0]           tri_seq_i,
    output logic                                         tri_grant_o,
    input  logic                                         tri_row_valid_i,
    input  logic         [LayerIndexWidth-1:0]           tri_row_index_i,
    input  cplx18_t      [           MaxM-1:0]           tri_y_row_i,
    input  cplx18_t      [           MaxM-1:0]           tri_k_row_i,
    input  logic                                         tri_diag_valid_i,
    input  logic         [LayerIndexWidth-1:0]           tri_diag_index_i,
    input  cplx18_t                                      tri_diag_i,
    input  logic                                         tri_layer_valid_i,
    input  logic         [LayerIndexWidth-1:0]           tri_layer_index_i,
    input  logic         [     ShiftWidth-1:0]           tri_layer_w_exp_i,
    input  logic         [    AmountWidth-1:0]           tri_layer_shift_i,
    input  logic         [      MantWidth-1:0]           tri_layer_noise_mant_i,
    input  logic         [  NoiseExpWidth-1:0]           tri_layer_noise_exp_i,
    input  logic                                         tri_commit_i,
    input  group_tag_t                                   tri_commit_tag_i,
    input  group_flags_t                                 tri_commit_flags_i,
    // Inverse rows of Neumann and matched-filter groups
    input  logic                                         inv_valid_i,
    input  inv_row_t                                     inv_i,
    output logic                                         inv_ready_o,
    // Product stage
    output logic                                         read_head_o,
    output logic                                         read_valid_o,
    output cplx18_t      [           MaxM-1:0][MaxM-1:0] read_matrix_o,
    output slot_meta_t                                   read_meta_o,
    input  logic                                         release_i,
    // Gain rows
    output logic                                         gain_valid_o,
    output gain_row_t                                    gain_o,
    input  logic                                         gain_ready_i
);

  localparam int unsigned SlotWidth = $clog2(YSlots);
  localparam int unsigned RowWidth = $clog2(MaxM);
  localparam int unsigned KAddrWidth = $clog2(KStoreDepth);
  localparam int unsigned GainCountWidth = $clog2(GainDepth + 1);

  typedef logic [SlotWidth-1:0] slot_t;

  logic        [    YSlots-1:0]                     valid_q;
  logic        [    YSlots-1:0]                     head_q;
  logic        [    YSlots-1:0]                     read_done_q;
  logic        [    YSlots-1:0]                     gain_done_q;
  logic        [  SeqWidth-1:0]                     expected_q  [YSlots];
  cplx18_t     [    YSlots-1:0][MaxM-1:0][MaxM-1:0] matrix_q;
  slot_meta_t  [    YSlots-1:0]                     meta_q;
  logic signed [ShiftWidth-1:0]                     w_max_q     [YSlots];
  cplx18_t     [    YSlots-1:0][MaxM-1:0]           diag_q;
  slot_t                                            tri_slot_q;
  slot_t                                            read_ptr_q;

  // ===========================================================================
  // Slot allocation by sequence number
  // ===========================================================================

  // Group s may use slot s mod 2 once group s - 2 has left it. Both sources
  // deliver their groups in order, so the group next in sequence always
  // finds its slot, whichever source holds the other one.
  slot_t                                            tri_slot;
  slot_t                                            inv_slot;
  logic                                             inv_accept;
  logic                                             inv_first;
  logic                                             inv_head;

  assign tri_slot = slot_t'(tri_seq_i);
  assign inv_slot = slot_t'(inv_i.tag.seq);
  assign tri_grant_o = tri_request_i && !valid_q[tri_slot] && (expected_q[tri_slot] == tri_seq_i);
  // The K store has one write port, which the triangular stage keeps. Ready
  // waits for valid, because the row's sequence number picks the slot.
  assign inv_ready_o = inv_valid_i && !valid_q[inv_slot] &&
      (expected_q[inv_slot] == inv_i.tag.seq) && !tri_row_valid_i;
  assign inv_accept = inv_valid_i && inv_ready_o;
  assign inv_first = inv_accept && (inv_i.row == '0);

  // An uplink inverse group may enter the product stage once the rows of its
  // first pass are in, because its later rows arrive one per cycle and are
  // read only in the second pass
  assign inv_head = inv_accept &&
      (inv_i.last || (!downlink_i && (inv_i.row == LayerIndexWidth'(BlockLayers - 1))));

  // ===========================================================================
  // Slot state
  // ===========================================================================

  logic [YSlots-1:0] slot_leaving;
  logic              gain_last;
  typedef struct packed {
    slot_t                      slot;
    logic [LayerIndexWidth-1:0] row;
    logic                       pending;
    slot_t                      pending_slot;
    logic [LayerIndexWidth-1:0] pending_row;
  } gain_read_t;

  localparam gain_read_t GainIdle = '0;

  gain_read_t                       gain_q;
  logic       [ GainCountWidth-1:0] gain_count;
  logic                             gain_in_ready;
  logic       [ GainCountWidth-1:0] gain_credit;
  gain_row_t                        gain_row;
  logic       [LayerIndexWidth-1:0] last_row;

  always_comb begin
    for (int slot = 0; slot < YSlots; slot++) begin
      slot_leaving[slot] = valid_q[slot] && read_done_q[slot] && gain_done_q[slot];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      head_q      <= '0;
      read_done_q <= '0;
      gain_done_q <= '0;
      tri_slot_q  <= '0;
      read_ptr_q  <= '0;
      for (int slot = 0; slot < YSlots; slot++) begin
        expected_q[slot] <= SeqWidth'(slot);
      end
    end else if (clear_i) begin
      valid_q     <= '0;
      head_q      <= '0;
      read_done_q <= '0;
      gain_done_q <= '0;
      tri_slot_q  <= '0;
      read_ptr_q  <= '0;
      for (int slot = 0; slot < YSlots; slot++) begin
        expected_q[slot] <= SeqWidth'(slot);
      end
    end else begin
      for (int slot = 0; slot < YSlots; slot++) begin
        if (slot_leaving[slot]) begin
          valid_q[slot]     <= 1'b0;
          head_q[slot]      <= 1'b0;
          read_done_q[slot] <= 1'b0;
          gain_done_q[slot] <= 1'b0;
          expected_q[slot]  <= expected_q[slot] + SeqWidth'(YSlots);
        end
      end
      if (tri_grant_o) begin
        tri_slot_q <= tri_slot;
      end
      if (tri_commit_i) begin
        valid_q[tri_slot_q] <= 1'b1;
        head_q[tri_slot_q]  <= 1'b1;
      end
      if (inv_accept && inv_i.last) begin
        valid_q[inv_slot] <= 1'b1;
      end
      if (inv_head) begin
        head_q[inv_slot] <= 1'b1;
      end
      if (release_i) begin
        read_done_q[read_ptr_q] <= 1'b1;
        read_ptr_q              <= read_ptr_q + 1'b1;
      end
      if (gain_last) begin
        gain_done_q[gain_q.pending_slot] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Contents
  // ===========================================================================

  // Layer data is cleared when a group starts, so layers at or above M hand
  // over exponent zero
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= '0;
      for (int slot = 0; slot < YSlots; slot++) begin
        w_max_q[slot] <= '0;
      end
    end else begin
      if (tri_grant_o) begin
        meta_q[tri_slot].w_exp      <= '0;
        meta_q[tri_slot].shift      <= '0;
        meta_q[tri_slot].noise_mant <= '0;
        meta_q[tri_slot].noise_exp  <= '0;
      end
      if (tri_layer_valid_i) begin
        meta_q[tri_slot_q].w_exp[tri_layer_index_i]      <= tri_layer_w_exp_i;
        meta_q[tri_slot_q].shift[tri_layer_index_i]      <= tri_layer_shift_i;
        meta_q[tri_slot_q].noise_mant[tri_layer_index_i] <= tri_layer_noise_mant_i;
        meta_q[tri_slot_q].noise_exp[tri_layer_index_i]  <= tri_layer_noise_exp_i;
        if ((tri_layer_index_i == '0) || ($signed(tri_layer_w_exp_i) > w_max_q[tri_slot_q])) begin
          w_max_q[tri_slot_q] <= tri_layer_w_exp_i;
        end
      end
      if (tri_commit_i) begin
        meta_q[tri_slot_q].tag   <= tri_commit_tag_i;
        meta_q[tri_slot_q].flags <= tri_commit_flags_i;
      end
      if (inv_first) begin
        meta_q[inv_slot].w_exp      <= '0;
        meta_q[inv_slot].shift      <= '0;
        meta_q[inv_slot].noise_mant <= '0;
        meta_q[inv_slot].noise_exp  <= '0;
      end
      if (inv_accept) begin
        meta_q[inv_slot].w_exp[inv_i.row]      <= inv_i.w_exp;
        meta_q[inv_slot].shift[inv_i.row]      <= inv_i.shift;
        meta_q[inv_slot].noise_mant[inv_i.row] <= inv_i.noise_mant;
        meta_q[inv_slot].noise_exp[inv_i.row]  <= inv_i.noise_exp;
        meta_q[inv_slot].tag                   <= inv_i.tag;
        meta_q[inv_slot].flags                 <= inv_i.flags;
        if (inv_first || ($signed(inv_i.w_exp) > w_max_q[inv_slot])) begin
          w_max_q[inv_slot] <= inv_i.w_exp;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tri_row_valid_i) begin
      matrix_q[tri_slot_q][RowWidth'(tri_row_index_i)] <= tri_y_row_i;
    end
    if (inv_accept) begin
      matrix_q[inv_slot][RowWidth'(inv_i.row)] <= inv_i.y[MaxM-1:0];
    end
    if (tri_diag_valid_i) begin
      diag_q[tri_slot_q][RowWidth'(tri_diag_index_i)] <= tri_diag_i;
    end
    if (inv_accept) begin
      diag_q[inv_slot][RowWidth'(inv_i.row)] <= inv_i.k[inv_i.row];
    end
  end

  // Rows of K, one per word. The diagonal of a Cholesky group arrives after
  // its row, so it is kept beside the RAM and put in when the row is read.
  logic                     k_write;
  logic    [KAddrWidth-1:0] k_write_addr;
  cplx18_t [      MaxM-1:0] k_write_row;
  logic                     k_read;
  logic    [KAddrWidth-1:0] k_read_addr;
  cplx18_t [      MaxM-1:0] k_read_row;

  always_comb begin
    k_write      = tri_row_valid_i || inv_accept;
    k_write_addr = KAddrWidth'({tri_slot_q, tri_row_index_i});
    k_write_row  = tri_k_row_i;
    if (!tri_row_valid_i) begin
      k_write_addr = KAddrWidth'({inv_slot, inv_i.row});
      k_write_row  = inv_i.k[MaxM-1:0];
    end
  end

  mtn_ram_1r1w #(
      .Width((MaxM * $bits(cplx18_t))),
      .Depth(KStoreDepth)
  ) u_k_store (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_en_i  (k_write),
      .write_addr_i(k_write_addr),
      .write_data_i(k_write_row),
      .read_en_i   (k_read),
      .read_addr_i (k_read_addr),
      .read_data_o (k_read_row)
  );

  // ===========================================================================
  // Product stage side
  // ===========================================================================

  slot_meta_t                   stored_meta;
  logic signed [ShiftWidth-1:0] read_w_max;

  assign read_head_o   = head_q[read_ptr_q] && !read_done_q[read_ptr_q];
  assign read_valid_o  = valid_q[read_ptr_q] && !read_done_q[read_ptr_q];
  assign read_matrix_o = matrix_q[read_ptr_q];
  assign stored_meta   = meta_q[read_ptr_q];
  assign read_w_max    = w_max_q[read_ptr_q];

  // Downlink layers share the largest exponent, because the filter
  // application sums over layers
  always_comb begin
    read_meta_o = stored_meta;
    if (downlink_i) begin
      for (int layer = 0; layer < MaxM; layer++) begin
        if (layer < int'(layers_i)) begin
          read_meta_o.w_exp[layer] = read_w_max;
          read_meta_o.shift[layer] = clamp_amount(
            ExpSumWidth'($signed(
                stored_meta.shift[layer]
            )) + ExpSumWidth'(read_w_max) - ExpSumWidth'($signed(
                stored_meta.w_exp[layer]))
          );
        end
      end
    end
  end

  // ===========================================================================
  // Gain rows
  // ===========================================================================


  assign last_row = LayerIndexWidth'(layers_i - 1'b1);
  assign gain_credit = gain_count + GainCountWidth'(gain_q.pending);
  assign k_read      = valid_q[gain_q.slot] && !gain_done_q[gain_q.slot] &&
      (gain_credit < GainCountWidth'(GainDepth));
  assign k_read_addr = KAddrWidth'({gain_q.slot, gain_q.row});
  assign gain_last = gain_q.pending && (gain_q.pending_row == last_row);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_q <= GainIdle;
    end else if (clear_i) begin
      gain_q <= GainIdle;
    end else begin
      gain_q.pending <= k_read;
      if (k_read) begin
        gain_q.pending_slot <= gain_q.slot;
        gain_q.pending_row  <= gain_q.row;
        if (gain_q.row == last_row) begin
          gain_q.row  <= '0;
          gain_q.slot <= gain_q.slot + 1'b1;
        end else begin
          gain_q.row <= gain_q.row + 1'b1;
        end
      end
    end
  end

  always_comb begin
    gain_row                       = '0;
    gain_row.tag                   = meta_q[gain_q.pending_slot].tag;
    gain_row.flags                 = meta_q[gain_q.pending_slot].flags;
    gain_row.row                   = gain_q.pending_row;
    gain_row.last                  = (gain_q.pending_row == last_row);
    gain_row.k[MaxM-1:0]           = k_read_row;
    gain_row.k[gain_q.pending_row] = diag_q[gain_q.pending_slot][RowWidth'(gain_q.pending_row)];
  end

  mtn_fifo #(
      .Width($bits(gain_row_t)),
      .Depth(GainDepth)
  ) u_gain_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (gain_q.pending),
      .in_ready_o (gain_in_ready),
      .in_data_i  (gain_row),
      .out_valid_o(gain_valid_o),
      .out_ready_i(gain_ready_i),
      .out_data_o (gain_o),
      .count_o    (gain_count)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [LayerCountWidth-1:0] inv_rows_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_rows_q <= '0;
    end else if (clear_i) begin
      inv_rows_q <= '0;
    end else if (inv_accept) begin
      inv_rows_q <= inv_i.last ? '0 : inv_rows_q + 1'b1;
    end
  end
`endif

  // ===========================================================================
  // Merge order
  // ===========================================================================

  // The proof asserts these flags as they are, so each check stays a single
  // expression. A group is complete when its source has committed it or
  // handed in its last row, and it is kept by the slot of its sequence
  // number until the product stage releases it.
`ifndef SYNTHESIS
  logic  [       SeqWidth-1:0] read_count_q;
  logic  [       SeqWidth-1:0] gain_group_q;
  logic  [LayerIndexWidth-1:0] gain_row_count_q;
  logic  [         YSlots-1:0] complete_q;
  logic                        complete_tri;
  logic                        complete_inv;
  slot_t                       read_slot;
  logic                        merge_read_in_order;
  logic                        merge_read_complete;
  logic                        merge_complete_presented;
  logic                        merge_gain_in_order;

  assign complete_tri = tri_commit_i;
  assign complete_inv = inv_accept && inv_i.last;
  assign read_slot    = slot_t'(read_count_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_count_q     <= '0;
      gain_group_q     <= '0;
      gain_row_count_q <= '0;
      complete_q       <= '0;
    end else if (clear_i) begin
      read_count_q     <= '0;
      gain_group_q     <= '0;
      gain_row_count_q <= '0;
      complete_q       <= '0;
    end else begin
      if (release_i) begin
        read_count_q          <= read_count_q + 1'b1;
        complete_q[read_slot] <= 1'b0;
      end
      if (complete_tri) begin
        complete_q[slot_t'(tri_commit_tag_i.seq)] <= 1'b1;
      end
      if (complete_inv) begin
        complete_q[inv_slot] <= 1'b1;
      end
      if (gain_valid_o && gain_ready_i) begin
        gain_row_count_q <= gain_o.last ? '0 : gain_row_count_q + 1'b1;
        if (gain_o.last) begin
          gain_group_q <= gain_group_q + 1'b1;
        end
      end
    end
  end

  assign merge_read_in_order = !(read_head_o || read_valid_o) ||
      (read_meta_o.tag.seq == read_count_q);
  assign merge_read_complete = !read_valid_o || complete_q[read_slot];
  assign merge_complete_presented = !complete_q[read_slot] || read_valid_o;
  assign merge_gain_in_order = !gain_valid_o ||
      ((gain_o.tag.seq == gain_group_q) && (gain_o.row == gain_row_count_q) &&
       (gain_o.last == (gain_row_count_q == last_row)));
`endif

  `MTN_ASSERT(slots_merge_read_in_order, merge_read_in_order)
  `MTN_ASSERT(slots_merge_read_complete, merge_read_complete)
  `MTN_ASSERT(slots_merge_complete_presented, merge_complete_presented)
  `MTN_ASSERT(slots_merge_gain_in_order, merge_gain_in_order)

  `MTN_ASSERT(slots_inv_rows_in_order, inv_accept |-> (LayerCountWidth'(inv_i.row) == inv_rows_q))
  `MTN_ASSERT(slots_inv_last_row, inv_accept |-> (inv_i.last == (inv_i.row == last_row)))
  `MTN_ASSERT(slots_tri_write_owned,
              (tri_row_valid_i || tri_layer_valid_i) |-> !valid_q[tri_slot_q])
  `MTN_ASSERT(slots_tri_commit_seq,
              tri_commit_i |-> (expected_q[tri_slot_q] == tri_commit_tag_i.seq))
  `MTN_ASSERT(slots_sources_apart,
              (inv_accept && (tri_row_valid_i || tri_layer_valid_i)) |-> (inv_slot != tri_slot_q))
  `MTN_ASSERT(slots_diag_in_range,
              tri_diag_valid_i |-> ({1'b0, tri_diag_index_i} < (LayerIndexWidth + 1)'(MaxM)))
  `MTN_ASSERT(slots_release_owned, release_i |-> read_valid_o)
  `MTN_ASSERT(slots_head_before_valid, read_valid_o |-> read_head_o)
  `MTN_ASSERT(slots_gain_no_overflow, gain_q.pending |-> gain_in_ready)
  `MTN_COVER(slots_inv_after_tri, inv_accept && !valid_q[tri_slot_q] && (inv_slot != tri_slot_q))
  `MTN_COVER(slots_both_full, &valid_q)
  `MTN_COVER(slots_inv_refused_for_k, inv_valid_i && tri_row_valid_i)
  `MTN_COVER(slots_head_only, read_head_o && !read_valid_o)

endmodule
