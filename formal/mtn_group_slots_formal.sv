// =============================================================================
// mtn_group_slots_formal.sv
// Proof harness of the former's group merge
// =============================================================================

module mtn_group_slots_formal
  import mtn_pkg::*;
  import mtn_former_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       clear_i,
  input  logic [LayerCountWidth-1:0] layers_i,
  input  logic                       downlink_i,
  input  logic                       assign_i,
  input  logic                       assign_inv_i,
  input  logic                       tri_row_valid_i,
  input  logic [LayerIndexWidth-1:0] tri_row_index_i,
  input  logic                       tri_layer_valid_i,
  input  logic [LayerIndexWidth-1:0] tri_layer_index_i,
  input  logic                       tri_diag_valid_i,
  input  logic [LayerIndexWidth-1:0] tri_diag_index_i,
  input  logic                       tri_commit_i,
  input  logic                       inv_valid_i,
  input  group_flags_t               flags_i,
  input  logic                       release_i,
  input  logic                       gain_ready_i
);

  typedef enum logic [1:0] {
    TRI_IDLE,
    TRI_REQUEST,
    TRI_WRITE
  } tri_state_e;

  logic                       first_cycle_q = 1'b1;
  logic [SeqWidth-1:0]        next_seq_q;
  tri_state_e                 tri_state_q;
  logic [SeqWidth-1:0]        tri_seq_q;
  logic                       inv_busy_q;
  logic [SeqWidth-1:0]        inv_seq_q;
  logic [LayerIndexWidth-1:0] inv_row_q;
  logic                       inv_held_q;
  logic                       assign_tri;
  logic                       assign_inv;

  logic                       tri_request;
  logic                       tri_grant;
  logic                       tri_row_valid;
  logic                       tri_layer_valid;
  logic                       tri_diag_valid;
  logic                       tri_commit;
  group_tag_t                 tri_commit_tag;
  logic                       inv_valid;
  inv_row_t                   inv_row;
  logic                       inv_ready;
  logic                       inv_accept;
  logic                       read_head;
  logic                       read_valid;
  cplx18_t [MaxLayers-1:0][MaxLayers-1:0] read_matrix;
  slot_meta_t                 read_meta;
  logic                       slot_release;
  logic                       gain_valid;
  gain_row_t                  gain_row;

  // ===========================================================================
  // Sources
  // ===========================================================================

  // Each source works on one group at a time, and the next sequence number
  // goes to whichever source is free. A group s changes the slots only once
  // group s - 2 has left its slot, so a source that holds a later number
  // waits in the same way as one that is idle.
  assign assign_tri = assign_i && !assign_inv_i && (tri_state_q == TRI_IDLE);
  assign assign_inv = assign_i && assign_inv_i && !inv_busy_q;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_seq_q  <= '0;
      tri_state_q <= TRI_IDLE;
      tri_seq_q   <= '0;
      inv_busy_q  <= 1'b0;
      inv_seq_q   <= '0;
      inv_row_q   <= '0;
      inv_held_q  <= 1'b0;
    end else if (clear_i) begin
      next_seq_q  <= '0;
      tri_state_q <= TRI_IDLE;
      tri_seq_q   <= '0;
      inv_busy_q  <= 1'b0;
      inv_seq_q   <= '0;
      inv_row_q   <= '0;
      inv_held_q  <= 1'b0;
    end else begin
      if (assign_tri || assign_inv) begin
        next_seq_q <= next_seq_q + 1'b1;
      end

      // Triangular stage
      if (assign_tri) begin
        tri_state_q <= TRI_REQUEST;
        tri_seq_q   <= next_seq_q;
      end else if (tri_grant) begin
        tri_state_q <= TRI_WRITE;
      end else if (tri_commit) begin
        tri_state_q <= TRI_IDLE;
      end

      // Inverse rows, held until taken
      inv_held_q <= inv_valid && !inv_ready;
      if (assign_inv) begin
        inv_busy_q <= 1'b1;
        inv_seq_q  <= next_seq_q;
        inv_row_q  <= '0;
      end else if (inv_accept) begin
        inv_row_q <= inv_row_q + 1'b1;
        if (inv_row.last) begin
          inv_busy_q <= 1'b0;
        end
      end
    end
  end

  assign tri_request     = (tri_state_q == TRI_REQUEST);
  assign tri_row_valid   = tri_row_valid_i && (tri_state_q == TRI_WRITE);
  assign tri_layer_valid = tri_layer_valid_i && (tri_state_q == TRI_WRITE);
  assign tri_diag_valid  = tri_diag_valid_i && (tri_state_q == TRI_WRITE);
  assign tri_commit      = tri_commit_i && (tri_state_q == TRI_WRITE);

  always_comb begin
    tri_commit_tag     = '0;
    tri_commit_tag.seq = tri_seq_q;
  end

  assign inv_valid  = inv_busy_q && (inv_valid_i || inv_held_q);
  assign inv_accept = inv_valid && inv_ready;

  always_comb begin
    inv_row         = '0;
    inv_row.tag.seq = inv_seq_q;
    inv_row.flags   = flags_i;
    inv_row.row     = inv_row_q;
    inv_row.last    = (LayerCountWidth'(inv_row_q) == layers_i - 1'b1);
  end

  // The product stage releases only a group it has been shown
  assign slot_release = release_i && read_valid;

  // ===========================================================================
  // Group slots
  // ===========================================================================

  mtn_group_slots u_slots (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .clear_i          (clear_i),
    .layers_i         (layers_i),
    .downlink_i       (downlink_i),
    .tri_request_i    (tri_request),
    .tri_seq_i        (tri_seq_q),
    .tri_grant_o      (tri_grant),
    .tri_row_valid_i  (tri_row_valid),
    .tri_row_index_i  (tri_row_index_i),
    .tri_y_row_i      ('0),
    .tri_k_row_i      ('0),
    .tri_diag_valid_i (tri_diag_valid),
    .tri_diag_index_i (tri_diag_index_i),
    .tri_diag_i       ('0),
    .tri_layer_valid_i(tri_layer_valid),
    .tri_layer_index_i(tri_layer_index_i),
    .tri_layer_w_exp_i('0),
    .tri_layer_shift_i('0),
    .tri_layer_noise_mant_i('0),
    .tri_layer_noise_exp_i('0),
    .tri_commit_i     (tri_commit),
    .tri_commit_tag_i (tri_commit_tag),
    .tri_commit_flags_i(flags_i),
    .inv_valid_i      (inv_valid),
    .inv_i            (inv_row),
    .inv_ready_o      (inv_ready),
    .read_head_o      (read_head),
    .read_valid_o     (read_valid),
    .read_matrix_o    (read_matrix),
    .read_meta_o      (read_meta),
    .release_i        (slot_release),
    .gain_valid_o     (gain_valid),
    .gain_o           (gain_row),
    .gain_ready_i     (gain_ready_i)
  );

  // ===========================================================================
  // Contract
  // ===========================================================================

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // One geometry per job, loaded after the clear of the last one
  layers_valid : assume property (@(posedge clk_i)
                                  layers_i != '0 && 32'(layers_i) <= MaxLayers);
  geometry_held : assume property (@(posedge clk_i) disable iff (!rst_ni)
                                   $past(clear_i) || (layers_i == $past(layers_i) &&
                                                      downlink_i == $past(downlink_i)));

  // ===========================================================================
  // Properties
  // ===========================================================================

  merge_read_in_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                         u_slots.merge_read_in_order);
  merge_read_complete : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                         u_slots.merge_read_complete);
  merge_complete_presented : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                              u_slots.merge_complete_presented);
  merge_gain_in_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                         u_slots.merge_gain_in_order);

  // ===========================================================================
  // Strengthening invariants
  // ===========================================================================

  // Induction proves these together with the merge properties. The slot of
  // the next group out holds it or, released, the group two before it.
  logic [SeqWidth-1:0] read_count;
  logic                head_slot;
  logic [SeqWidth-1:0] head_expected;
  logic [SeqWidth-1:0] next_expected;

  assign read_count    = u_slots.read_count_q;
  assign head_slot     = read_count[0];
  assign head_expected = u_slots.expected_q[head_slot];
  assign next_expected = u_slots.expected_q[!head_slot];

  inv_read_pointer : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                      u_slots.read_ptr_q == head_slot);
  inv_slot_parity : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                     !u_slots.expected_q[0][0] && u_slots.expected_q[1][0]);
  inv_head_expected : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       (head_expected == read_count &&
                                        !u_slots.read_done_q[head_slot]) ||
                                       (head_expected == read_count - 2'd2 &&
                                        u_slots.read_done_q[head_slot]));
  inv_next_expected : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       (next_expected == read_count + 1'b1 &&
                                        !u_slots.read_done_q[!head_slot]) ||
                                       (next_expected == read_count - 1'b1 &&
                                        u_slots.read_done_q[!head_slot]));
  inv_done_valid : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                    (u_slots.read_done_q & ~u_slots.valid_q) == '0 &&
                                    (u_slots.valid_q & ~u_slots.head_q) == '0);
  inv_complete : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                  u_slots.complete_q == (u_slots.valid_q & ~u_slots.read_done_q));
  inv_meta_0 : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                !u_slots.head_q[0] ||
                                u_slots.meta_q[0].tag.seq == u_slots.expected_q[0]);
  inv_meta_1 : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                !u_slots.head_q[1] ||
                                u_slots.meta_q[1].tag.seq == u_slots.expected_q[1]);
  inv_tri_owner : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   tri_state_q != TRI_WRITE ||
                                   (u_slots.tri_slot_q == tri_seq_q[0] &&
                                    u_slots.expected_q[tri_seq_q[0]] == tri_seq_q &&
                                    !u_slots.valid_q[tri_seq_q[0]] &&
                                    !u_slots.head_q[tri_seq_q[0]]));
  inv_inv_owner : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   !inv_busy_q || inv_row_q == '0 ||
                                   (u_slots.expected_q[inv_seq_q[0]] == inv_seq_q &&
                                    !u_slots.valid_q[inv_seq_q[0]] &&
                                    u_slots.meta_q[inv_seq_q[0]].tag.seq == inv_seq_q));
  inv_head_partial : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                      (u_slots.head_q & ~u_slots.valid_q) == '0 ||
                                      (inv_busy_q && inv_row_q != '0 &&
                                       (u_slots.head_q & ~u_slots.valid_q) ==
                                       YSlots'(1 << inv_seq_q[0])));
  inv_held_not_complete : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                           (!inv_busy_q ||
                                            !(u_slots.valid_q[inv_seq_q[0]] &&
                                              u_slots.expected_q[inv_seq_q[0]] == inv_seq_q)) &&
                                           (tri_state_q == TRI_IDLE ||
                                            !(u_slots.valid_q[tri_seq_q[0]] &&
                                              u_slots.expected_q[tri_seq_q[0]] == tri_seq_q)));
  inv_sources_apart : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       !inv_busy_q || tri_state_q == TRI_IDLE ||
                                       inv_seq_q != tri_seq_q);
  inv_assigned_window : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                         next_seq_q - read_count <= SeqWidth'(4));
  // Every number handed out and not yet read is held by a source or is
  // complete in its slot
  for (genvar offset = 0; offset < 4; offset++) begin : g_assigned
    logic [SeqWidth-1:0] seq;
    logic                in_slot;
    logic                at_source;

    assign seq = read_count + SeqWidth'(offset);
    assign in_slot = offset < 2 && u_slots.valid_q[seq[0]] && u_slots.expected_q[seq[0]] == seq;
    assign at_source = (tri_state_q != TRI_IDLE && tri_seq_q == seq) ||
                       (inv_busy_q && inv_seq_q == seq);

    inv_slot_assigned : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                         offset >= 2 || !u_slots.head_q[offset] ||
                                         u_slots.read_done_q[offset] ||
                                         u_slots.expected_q[offset] - read_count <
                                         next_seq_q - read_count);
    inv_assigned_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                         SeqWidth'(offset) >= next_seq_q - read_count ||
                                         in_slot || at_source);
  end

  inv_tri_state : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   tri_state_q inside {TRI_IDLE, TRI_REQUEST, TRI_WRITE});
  inv_tri_window : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                    tri_state_q == TRI_IDLE ||
                                    tri_seq_q - read_count < next_seq_q - read_count);
  inv_inv_window : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                    !inv_busy_q ||
                                    inv_seq_q - read_count < next_seq_q - read_count);
  inv_rows_in_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       !inv_busy_q || LayerCountWidth'(inv_row_q) < layers_i);

  // Gain rows, from the FIFO output back to the next K read, follow each
  // other in sequence, and the next group to read sits in its own slot
  typedef struct packed {
    logic [SeqWidth-1:0]        seq;
    logic [LayerIndexWidth-1:0] row;
  } gain_position_t;

  function automatic gain_position_t next_position(gain_position_t position,
                                                   logic [LayerIndexWidth-1:0] last);
    next_position = position;
    if (position.row == last) begin
      next_position.seq = position.seq + 1'b1;
      next_position.row = '0;
    end else begin
      next_position.row = position.row + 1'b1;
    end
  endfunction

  logic [LayerIndexWidth-1:0] last_row;
  logic [2:0]                 fifo_count;
  logic [1:0]                 fifo_read_ptr;
  gain_position_t             fifo_position [5];
  gain_position_t             pending_position;
  gain_position_t             read_position;
  logic                       gain_slot;
  logic [SeqWidth-1:0]        gain_slot_expected;
  logic [SeqWidth-1:0]        gain_other_expected;

  assign last_row      = LayerIndexWidth'(layers_i - 1'b1);
  assign fifo_count    = u_slots.u_gain_fifo.count_q;
  assign fifo_read_ptr = u_slots.u_gain_fifo.read_ptr_q;
  assign fifo_position[0] = '{seq: u_slots.gain_group_q, row: u_slots.gain_row_count_q};

  for (genvar entry = 0; entry < 4; entry++) begin : g_gain_entry
    gain_row_t stored;

    assign stored = u_slots.u_gain_fifo.storage_q[2'(fifo_read_ptr + entry)];
    assign fifo_position[entry+1] = next_position(fifo_position[entry], last_row);

    inv_entry_in_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                          fifo_count <= 3'(entry) ||
                                          (stored.tag.seq == fifo_position[entry].seq &&
                                           stored.row == fifo_position[entry].row &&
                                           stored.row <= last_row &&
                                           stored.last == (stored.row == last_row)));
  end

  assign pending_position = fifo_position[fifo_count];
  assign read_position = u_slots.gain_q.pending ?
      next_position(pending_position, last_row) : pending_position;
  assign gain_slot = u_slots.gain_q.slot;
  assign gain_slot_expected = u_slots.expected_q[gain_slot];
  assign gain_other_expected = u_slots.expected_q[!gain_slot];

  inv_fifo_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                    fifo_count + 3'(u_slots.gain_q.pending) <= 3'd4 &&
                                    u_slots.u_gain_fifo.write_ptr_q ==
                                    2'(fifo_read_ptr + fifo_count));
  inv_gain_row_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                        u_slots.gain_row_count_q <= last_row &&
                                        u_slots.gain_q.row <= last_row &&
                                        u_slots.gain_q.pending_row <= last_row);
  inv_pending_row : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                     !u_slots.gain_q.pending ||
                                     (u_slots.gain_q.pending_slot == pending_position.seq[0] &&
                                      u_slots.gain_q.pending_row == pending_position.row &&
                                      u_slots.valid_q[u_slots.gain_q.pending_slot] &&
                                      !u_slots.gain_done_q[u_slots.gain_q.pending_slot] &&
                                      u_slots.expected_q[u_slots.gain_q.pending_slot] ==
                                      pending_position.seq));
  inv_read_position : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       gain_slot == read_position.seq[0] &&
                                       u_slots.gain_q.row == read_position.row);
  inv_gain_slot : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   (gain_slot_expected == read_position.seq &&
                                    !u_slots.gain_done_q[gain_slot] &&
                                    (read_position.row == '0 || u_slots.valid_q[gain_slot])) ||
                                   (gain_slot_expected == read_position.seq - 2'd2 &&
                                    u_slots.gain_done_q[gain_slot] && read_position.row == '0));
  inv_gain_other : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                    (gain_other_expected == read_position.seq + 1'b1 &&
                                     !u_slots.gain_done_q[!gain_slot]) ||
                                    (gain_other_expected == read_position.seq - 1'b1 &&
                                     (u_slots.gain_done_q[!gain_slot] ||
                                      (u_slots.gain_q.pending &&
                                       u_slots.gain_q.pending_row == last_row))));
  inv_gain_done_valid : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                         (u_slots.gain_done_q & ~u_slots.valid_q) == '0);

  // ===========================================================================
  // Reachability
  // ===========================================================================

  // A Neumann group overtakes a Cholesky group and waits for it
  inv_overtakes : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                  u_slots.complete_inv && tri_state_q != TRI_IDLE &&
                                  tri_seq_q < inv_seq_q);
  both_complete : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                  &u_slots.complete_q);
  rows_collide : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                 inv_valid && tri_row_valid);
  third_group_out : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                    slot_release && u_slots.read_count_q == SeqWidth'(2));
  gain_after_overtake : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                        gain_valid && gain_row.last &&
                                        u_slots.gain_group_q == SeqWidth'(3));

endmodule
