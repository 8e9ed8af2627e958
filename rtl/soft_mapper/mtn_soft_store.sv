// =============================================================================
// mtn_soft_store.sv
// Group-constant store, ten groups by sequence number
// =============================================================================

`include "mtn_assert.svh"

module mtn_soft_store
  import mtn_pkg::*;
  import mtn_soft_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                clear_i,
    input  logic          [       SeqWidth-1:0] group_count_i,
    input  logic          [LayerCountWidth-1:0] layers_i,
    input  logic                                reserve_i,
    output logic                                store_ok_o,
    output logic          [       SeqWidth-1:0] reserve_seq_o,
    output logic          [StoreCountWidth-1:0] count_o,
    input  logic                                free_i,
    input  logic          [       SeqWidth-1:0] free_seq_i,
    input  logic                                write_valid_i,
    input  logic          [       SeqWidth-1:0] write_seq_i,
    input  logic          [LayerIndexWidth-1:0] write_layer_i,
    input  logic                                write_last_i,
    input  logic          [     ScaleWidth-1:0] write_scale_i,
    input  inv_const_t                          write_inv_i,
    input  ratio_const_t                        write_ratio_i,
    output logic                                done_o,
    output logic          [       SeqWidth-1:0] done_seq_o,
    input  logic                                scale_read_en_i,
    input  logic          [       SeqWidth-1:0] scale_read_seq_i,
    output logic                                scale_valid_o,
    output scale_consts_t                       scale_o,
    input  logic                                inv_read_en_i,
    input  logic          [       SeqWidth-1:0] inv_read_seq_i,
    output logic                                inv_valid_o,
    output inv_consts_t                         inv_o,
    input  logic                                ratio_read_en_i,
    input  logic          [       SeqWidth-1:0] ratio_read_seq_i,
    output logic                                ratio_valid_o,
    output ratio_consts_t                       ratio_o
);

  localparam int unsigned SlotSumWidth = StoreSlotWidth + 1;

  logic          [       SeqWidth-1:0] oldest_seq_q;
  logic          [ StoreSlotWidth-1:0] oldest_slot_q;
  logic          [StoreCountWidth-1:0] count_q;
  logic          [   StoreEntries-1:0] complete_q;

  scale_consts_t                       scale_q       [StoreEntries];
  inv_consts_t                         inv_q         [StoreEntries];
  ratio_consts_t                       ratio_q       [StoreEntries];

  // ===========================================================================
  // Slot of a group: groups are reserved in order from the oldest
  // ===========================================================================

  function automatic logic [StoreSlotWidth-1:0] slot_of(logic [SeqWidth-1:0] seq,
                                                        logic [SeqWidth-1:0] oldest_seq,
                                                        logic [StoreSlotWidth-1:0] oldest_slot);
    logic [StoreSlotWidth-1:0] distance;
    logic [  SlotSumWidth-1:0] slot;
    distance = StoreSlotWidth'(seq - oldest_seq);
    slot     = SlotSumWidth'(oldest_slot) + SlotSumWidth'(distance);
    if (slot >= SlotSumWidth'(StoreEntries)) begin
      slot = slot - SlotSumWidth'(StoreEntries);
    end
    return StoreSlotWidth'(slot);
  endfunction

  function automatic logic reserved(logic [SeqWidth-1:0] seq, logic [SeqWidth-1:0] oldest_seq,
                                    logic [StoreCountWidth-1:0] count);
    logic [SeqWidth-1:0] distance;
    distance = seq - oldest_seq;
    return distance < SeqWidth'(count);
  endfunction

  assign reserve_seq_o = oldest_seq_q + SeqWidth'(count_q);
  assign count_o = count_q;
  assign store_ok_o = (count_q < StoreCountWidth'(StoreEntries)) && (reserve_seq_o < group_count_i);

  // ===========================================================================
  // Reservations and frees
  // ===========================================================================

  logic [StoreSlotWidth-1:0] write_slot;
  logic [StoreSlotWidth-1:0] next_oldest;

  assign write_slot = slot_of(write_seq_i, oldest_seq_q, oldest_slot_q);
  assign next_oldest = (oldest_slot_q == StoreSlotWidth'(StoreEntries - 1)) ? '0 :
      oldest_slot_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oldest_seq_q  <= '0;
      oldest_slot_q <= '0;
      count_q       <= '0;
      complete_q    <= '0;
      done_o        <= 1'b0;
      done_seq_o    <= '0;
    end else if (clear_i) begin
      oldest_seq_q  <= '0;
      oldest_slot_q <= '0;
      count_q       <= '0;
      complete_q    <= '0;
      done_o        <= 1'b0;
      done_seq_o    <= '0;
    end else begin
      count_q <= count_q + StoreCountWidth'(reserve_i) - StoreCountWidth'(free_i);
      if (free_i) begin
        oldest_seq_q              <= oldest_seq_q + 1'b1;
        oldest_slot_q             <= next_oldest;
        complete_q[oldest_slot_q] <= 1'b0;
      end
      if (write_valid_i && write_last_i) begin
        complete_q[write_slot] <= 1'b1;
      end
      done_o     <= write_valid_i && write_last_i;
      done_seq_o <= write_seq_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_valid_i) begin
      scale_q[write_slot][write_layer_i] <= write_scale_i;
      inv_q[write_slot][write_layer_i]   <= write_inv_i;
      ratio_q[write_slot][write_layer_i] <= write_ratio_i;
    end
  end

  // ===========================================================================
  // Read ports, layers outside the job read as exactly one
  // ===========================================================================

  logic [StoreSlotWidth-1:0] scale_slot;
  logic [StoreSlotWidth-1:0] inv_slot;
  logic [StoreSlotWidth-1:0] ratio_slot;

  assign scale_slot = slot_of(scale_read_seq_i, oldest_seq_q, oldest_slot_q);
  assign inv_slot   = slot_of(inv_read_seq_i, oldest_seq_q, oldest_slot_q);
  assign ratio_slot = slot_of(ratio_read_seq_i, oldest_seq_q, oldest_slot_q);

  logic          scale_complete;
  logic          inv_complete;
  logic          ratio_complete;
  scale_consts_t scale_entry;
  inv_consts_t   inv_entry;
  ratio_consts_t ratio_entry;

  // Ten-way selects, so that no read indexes past the last slot
  always_comb begin
    scale_complete = 1'b0;
    inv_complete   = 1'b0;
    ratio_complete = 1'b0;
    scale_entry    = '0;
    inv_entry      = '0;
    ratio_entry    = '0;
    for (int e = 0; e < StoreEntries; e++) begin
      if (scale_slot == StoreSlotWidth'(e)) begin
        scale_complete = complete_q[e];
        scale_entry    = scale_q[e];
      end
      if (inv_slot == StoreSlotWidth'(e)) begin
        inv_complete = complete_q[e];
        inv_entry    = inv_q[e];
      end
      if (ratio_slot == StoreSlotWidth'(e)) begin
        ratio_complete = complete_q[e];
        ratio_entry    = ratio_q[e];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_valid_o <= 1'b0;
      inv_valid_o   <= 1'b0;
      ratio_valid_o <= 1'b0;
    end else if (clear_i) begin
      scale_valid_o <= 1'b0;
      inv_valid_o   <= 1'b0;
      ratio_valid_o <= 1'b0;
    end else begin
      scale_valid_o <= scale_read_en_i && reserved(
          scale_read_seq_i, oldest_seq_q, count_q
      ) && scale_complete;
      inv_valid_o <= inv_read_en_i && reserved(
          inv_read_seq_i, oldest_seq_q, count_q
      ) && inv_complete;
      ratio_valid_o <= ratio_read_en_i && reserved(
          ratio_read_seq_i, oldest_seq_q, count_q
      ) && ratio_complete;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int m = 0; m < MaxLayers; m++) begin
      if (LayerCountWidth'(m) < layers_i) begin
        if (scale_read_en_i) begin
          scale_o[m] <= scale_entry[m];
        end
        if (inv_read_en_i) begin
          inv_o[m] <= inv_entry[m];
        end
        if (ratio_read_en_i) begin
          ratio_o[m] <= ratio_entry[m];
        end
      end else begin
        scale_o[m] <= ConstOne;
        inv_o[m]   <= InvOne;
        ratio_o[m] <= RatioOne;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MTN_ASSERT(store_reserve_room, reserve_i |-> store_ok_o)
  `MTN_ASSERT(store_count_range, count_q <= StoreCountWidth'(StoreEntries))
  `MTN_ASSERT(store_free_oldest, free_i |-> (count_q != '0) && (free_seq_i == oldest_seq_q))
  `MTN_ASSERT(store_free_complete, free_i |-> complete_q[oldest_slot_q])
  `MTN_ASSERT(store_write_reserved, write_valid_i |-> reserved(write_seq_i, oldest_seq_q, count_q
                                    ) && (LayerCountWidth'(write_layer_i) < layers_i))
  `MTN_ASSERT(store_write_once, write_valid_i |-> !complete_q[write_slot])
  `MTN_ASSERT(store_scale_reserved, scale_read_en_i |-> reserved(scale_read_seq_i, oldest_seq_q,
                                                                 count_q))
  `MTN_ASSERT(store_inv_reserved, inv_read_en_i |-> reserved(inv_read_seq_i, oldest_seq_q, count_q))
  `MTN_ASSERT(store_ratio_reserved, ratio_read_en_i |-> reserved(ratio_read_seq_i, oldest_seq_q,
                                                                 count_q))
  `MTN_ASSERT_KNOWN(store_reserve_known, reserve_i)
  `MTN_ASSERT_KNOWN(store_free_known, free_i)

endmodule
