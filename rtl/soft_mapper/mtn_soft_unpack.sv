// =============================================================================
// mtn_soft_unpack.sv
// Prior records cut from the beats
// =============================================================================

`include "mtn_assert.svh"

module mtn_soft_unpack
  import mtn_pkg::*;
  import mtn_soft_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             clear_i,
    // Only some fields of the job are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  soft_job_t                        job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             enable_i,
    input  logic        [ SeqWidth-1:0]      reserve_seq_i,
    input  logic                             prior_valid_i,
    input  prior_beat_t                      prior_i,
    output logic                             prior_ready_o,
    input  logic                             credit_return_i,
    output logic                             slice_valid_o,
    output logic        [BeatBytes-1:0][7:0] slice_o,
    output logic                             slice_half_o,
    output logic                             slice_end_o,
    output soft_tag_t                        slice_tag_o
);

  localparam int unsigned LengthWidth = ByteIndexWidth + 2;
  localparam int unsigned CreditWidth = $clog2(SumGroups + 1);

  // ===========================================================================
  // Window of two beats
  // ===========================================================================

  logic [               1:0] occupied_q;
  logic [  AxiDataWidth-1:0] beat_q      [2];
  logic [ByteIndexWidth-1:0] start_q     [2];
  logic                      first_q     [2];
  logic                      last_q      [2];
  logic [      SeqWidth-1:0] beat_seq_q  [2];
  logic [ByteIndexWidth-1:0] head_q;

  // ===========================================================================
  // Position in the group
  // ===========================================================================

  logic                      half_q;
  logic [GroupSizeWidth-1:0] record_q;
  logic [   SymbolWidth-1:0] symbol_q;
  logic [      SeqWidth-1:0] seq_q;
  logic [   CreditWidth-1:0] credits_q;

  logic [GroupSizeWidth-1:0] records;
  logic [   LengthWidth-1:0] length;
  logic [   LengthWidth-1:0] reach;
  logic                      two_beats;
  logic                      group_start;
  logic                      data_ok;
  logic                      emit;
  logic                      record_end;
  logic                      chunk_end;
  logic                      group_end;
  logic [               1:0] drop;
  logic [               1:0] rest;
  logic                      load;
  logic [ByteIndexWidth-1:0] load_start;

  assign records = (seq_q == job_i.last_group) ? job_i.last_group_size : job_i.group_size;

  // Bytes of this slice, and where they end relative to the first beat
  always_comb begin
    if (half_q) begin
      length = LengthWidth'(job_i.record_bytes) - LengthWidth'(BeatBytes);
    end else if (job_i.record_bytes > RecordWidth'(BeatBytes)) begin
      length = LengthWidth'(BeatBytes);
    end else begin
      length = LengthWidth'(job_i.record_bytes);
    end
  end

  assign reach       = LengthWidth'(head_q) + length;
  assign two_beats   = reach > LengthWidth'(BeatBytes);
  assign group_start = !half_q && (record_q == '0) && (symbol_q == '0);
  assign data_ok     = (occupied_q != 2'd0) && (!two_beats || (occupied_q == 2'd2));
  assign emit        = enable_i && data_ok && (!group_start || (credits_q != '0));

  assign record_end  = half_q || (job_i.record_bytes <= RecordWidth'(BeatBytes));
  assign chunk_end   = record_end && (record_q == records - 1'b1);
  assign group_end   = chunk_end && (symbol_q == job_i.symbols - 1'b1);

  // Beats leaving the window: the chunk's last beats at its end, the first
  // beat once it is used up
  always_comb begin
    drop = 2'd0;
    if (emit) begin
      if (chunk_end) begin
        drop = two_beats ? 2'd2 : 2'd1;
      end else if (reach >= LengthWidth'(BeatBytes)) begin
        drop = 2'd1;
      end
    end
  end

  assign rest          = occupied_q - drop;
  assign prior_ready_o = enable_i && (rest != 2'd2);
  assign load          = prior_valid_i && prior_ready_o;
  assign load_start    = prior_i.first ? prior_i.offset : '0;

  // ===========================================================================
  // Window update
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupied_q <= '0;
      head_q     <= '0;
    end else if (clear_i) begin
      occupied_q <= '0;
      head_q     <= '0;
    end else begin
      occupied_q <= rest + 2'(load);
      if (rest == 2'd0) begin
        if (load) begin
          head_q <= load_start;
        end
      end else if (emit && chunk_end) begin
        head_q <= start_q[1];
      end else if (emit) begin
        head_q <= reach[ByteIndexWidth-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (drop == 2'd1) begin
      beat_q[0]     <= beat_q[1];
      start_q[0]    <= start_q[1];
      first_q[0]    <= first_q[1];
      last_q[0]     <= last_q[1];
      beat_seq_q[0] <= beat_seq_q[1];
    end
    if (load) begin
      beat_q[rest[0]]     <= prior_i.data;
      start_q[rest[0]]    <= load_start;
      first_q[rest[0]]    <= prior_i.first;
      last_q[rest[0]]     <= prior_i.last;
      beat_seq_q[rest[0]] <= prior_i.seq;
    end
  end

  // ===========================================================================
  // Record position and credits
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_q    <= 1'b0;
      record_q  <= '0;
      symbol_q  <= '0;
      seq_q     <= '0;
      credits_q <= CreditWidth'(SumGroups);
    end else if (clear_i) begin
      half_q    <= 1'b0;
      record_q  <= '0;
      symbol_q  <= '0;
      seq_q     <= '0;
      credits_q <= CreditWidth'(SumGroups);
    end else begin
      if (emit) begin
        half_q <= !record_end;
        if (group_end) begin
          record_q <= '0;
          symbol_q <= '0;
          seq_q    <= seq_q + 1'b1;
        end else if (chunk_end) begin
          record_q <= '0;
          symbol_q <= symbol_q + 1'b1;
        end else if (record_end) begin
          record_q <= record_q + 1'b1;
        end
      end
      credits_q <= credits_q - CreditWidth'(emit && group_start) + CreditWidth'(credit_return_i);
    end
  end

  // ===========================================================================
  // Slice
  // ===========================================================================

  logic [2*AxiDataWidth-1:0] window;
  logic [2*AxiDataWidth-1:0] shifted;

  assign window  = {beat_q[1], beat_q[0]};
  assign shifted = window >> {head_q, 3'b000};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slice_valid_o <= 1'b0;
    end else if (clear_i) begin
      slice_valid_o <= 1'b0;
    end else begin
      slice_valid_o <= emit;
    end
  end

  // Bytes past the slice are zero, so stale window bytes never reach the lanes
  always_ff @(posedge clk_i) begin
    if (emit) begin
      for (int b = 0; b < BeatBytes; b++) begin
        slice_o[b] <= (LengthWidth'(b) < length) ? shifted[8*b+:8] : 8'h00;
      end
      slice_half_o              <= half_q;
      slice_end_o               <= record_end;
      slice_tag_o.seq           <= seq_q;
      slice_tag_o.last_of_group <= group_end;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MTN_ASSERT_HANDSHAKE(unpack_prior, prior_valid_i, prior_ready_o || clear_i, prior_i)
  `MTN_ASSERT(unpack_prior_reserved, prior_valid_i |-> (prior_i.seq < reserve_seq_i))
  `MTN_ASSERT(unpack_offset_only_first, prior_valid_i && !prior_i.first |-> (prior_i.offset == '0))
  `MTN_ASSERT(unpack_occupancy, occupied_q <= 2'd2)
  `MTN_ASSERT(unpack_credits, credits_q <= CreditWidth'(SumGroups))
  `MTN_ASSERT(unpack_credit_taken, credit_return_i |-> (credits_q != CreditWidth'(SumGroups)))
  `MTN_ASSERT(
      unpack_record_size,
      enable_i |-> (job_i.record_bytes != '0) && (job_i.record_bytes <= RecordWidth'(RecordMaxBytes)))

  // A chunk starts on a first beat of its group at the head
  `MTN_ASSERT(
      unpack_chunk_first,
      emit && !half_q && (record_q == '0) |-> first_q[0] && (beat_seq_q[0] == seq_q) && (head_q == start_q[0]))
  `MTN_ASSERT(unpack_group_order, emit |-> (beat_seq_q[0] == seq_q))
  `MTN_ASSERT(unpack_continuation, emit && two_beats |-> !first_q[1] && (beat_seq_q[1] == seq_q))

  // Beats leave at a chunk end exactly when they are its last
  `MTN_ASSERT(unpack_last_at_end, emit && chunk_end |-> (two_beats ? last_q[1] : last_q[0]))
  `MTN_ASSERT(unpack_last_inside, emit && !chunk_end && (drop != 2'd0) |-> !last_q[0])
  `MTN_ASSERT(unpack_last_after, emit && chunk_end && two_beats |-> !last_q[0])

  `MTN_ASSERT_KNOWN(unpack_ready_known, prior_ready_o)
  `MTN_ASSERT_KNOWN(unpack_valid_known, slice_valid_o)

endmodule
