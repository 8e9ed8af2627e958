// =============================================================================
// mtn_llr_packer.sv
// LLR records into aligned write beats
// =============================================================================

`include "mtn_assert.svh"

module mtn_llr_packer
  import mtn_pkg::*;
  import mtn_demap_pkg::*;
#(
  parameter int unsigned FlushAge = 5
) (
  input logic clk_i,
  input logic rst_ni,
  input logic clear_i,

  // Job constants
  input logic        [LayerCountWidth-1:0] layers_i,
  input modulation_e [      MaxLayers-1:0] modulation_i,
  input logic        [                7:0] record_bytes_i,

  // Demapped RE
  input  logic                          in_valid_i,
  input  layer_llr_t [   MaxLayers-1:0] in_llr_i,
  input  logic       [AxiAddrWidth-1:0] in_addr_i,
  input  logic                          in_chunk_end_i,
  input  logic                          in_job_end_i,
  output logic                          advance_o,

  // Write beats
  output logic     wr_llr_valid_o,
  output wr_beat_t wr_llr_o,
  input  logic     wr_llr_ready_i
);

  localparam int unsigned Pairs = RecordBytes / 2;
  localparam int unsigned PairWidth = $clog2(Pairs);
  localparam int unsigned Quads = MaxLayers / 4;
  localparam int unsigned BeatQueueDepth = 4;
  localparam int unsigned QueuePtr = $clog2(BeatQueueDepth);
  localparam int unsigned QueueCount = $clog2(BeatQueueDepth + 1);
  localparam int unsigned AgeWidth = $clog2(FlushAge + 1);
  localparam int unsigned OffsetWidth = $clog2(BeatBytes);

  typedef logic [BeatBytes*8-1:0] beat_data_t;
  typedef logic [BeatBytes-1:0] beat_strb_t;

  // ===========================================================================
  // Record layout
  // ===========================================================================

  logic [  MaxLayers-1:0][        2:0] order;
  logic [  MaxLayers-1:0][PairWidth:0] in_quad_q;
  logic [      Quads-1:0][PairWidth:0] quad_total_q;
  logic [  MaxLayers-1:0][PairWidth:0] pair_offset_q;
  logic [RecordBytes-1:0]              record_strb_q;

  for (genvar i = 0; i < MaxLayers; i++) begin : g_order
    assign order[i] = 3'($unsigned(modulation_i[i])) + 3'd1;
  end

  logic [MaxLayers-1:0][PairWidth:0] in_quad;
  logic [    Quads-1:0][PairWidth:0] quad_total;
  logic [MaxLayers-1:0][PairWidth:0] pair_offset;

  // Pair offsets in two steps, inside and across quads of layers
  always_comb begin
    for (int i = 0; i < MaxLayers; i++) begin
      in_quad[i] = '0;
      for (int m = 4 * (i / 4); m < i; m++) begin
        in_quad[i] = in_quad[i] + (PairWidth + 1)'(order[m]);
      end
    end
    for (int g = 0; g < Quads; g++) begin
      quad_total[g] = '0;
      for (int m = 4 * g; m < 4 * g + 4; m++) begin
        quad_total[g] = quad_total[g] + (PairWidth + 1)'(order[m]);
      end
    end
    for (int i = 0; i < MaxLayers; i++) begin
      pair_offset[i] = in_quad_q[i];
      for (int g = 0; g < i / 4; g++) begin
        pair_offset[i] = pair_offset[i] + quad_total_q[g];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    in_quad_q     <= in_quad;
    quad_total_q  <= quad_total;
    pair_offset_q <= pair_offset;
    for (int b = 0; b < RecordBytes; b++) begin
      record_strb_q[b] <= (b < int'(record_bytes_i));
    end
  end

  // ===========================================================================
  // Record assembly
  // ===========================================================================

  logic                     record_valid_q;
  logic [RecordBytes*8-1:0] record_q;
  logic [ AxiAddrWidth-1:0] record_addr_q;
  logic                     record_chunk_end_q;
  logic                     record_job_end_q;
  logic [RecordBytes*8-1:0] record;

  always_comb begin
    record = '0;
    for (int pair = 0; pair < Pairs; pair++) begin
      for (int i = 0; i < MaxLayers; i++) begin
        logic [PairWidth:0] distance;
        distance = (PairWidth + 1)'(pair) - pair_offset_q[i];
        if ((i < int'(layers_i)) && (pair >= int'(pair_offset_q[i])) &&
            (distance < (PairWidth + 1)'(order[i]))) begin
          record[pair*16+:16] = record[pair*16+:16] |
                                {in_llr_i[i][2*distance[1:0]+1], in_llr_i[i][2*distance[1:0]]};
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_q <= 1'b0;
    end else if (clear_i) begin
      record_valid_q <= 1'b0;
    end else if (advance_o) begin
      record_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_o) begin
      record_q           <= record;
      record_addr_q      <= in_addr_i;
      record_chunk_end_q <= in_chunk_end_i;
      record_job_end_q   <= in_job_end_i;
    end
  end

  // ===========================================================================
  // Alignment into a three-beat window
  // ===========================================================================

  logic                     window_valid_q;
  logic [WindowBytes*8-1:0] window_data_q;
  logic [  WindowBytes-1:0] window_strb_q;
  logic [ AxiAddrWidth-1:0] window_base_q;
  logic [              1:0] window_slots_q;
  logic                     window_full_end_q;
  logic                     window_chunk_end_q;
  logic                     window_job_end_q;
  logic [  OffsetWidth-1:0] offset;
  logic [              8:0] span;

  assign offset = record_addr_q[OffsetWidth-1:0];
  assign span   = 9'(offset) + 9'(record_bytes_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_valid_q <= 1'b0;
    end else if (clear_i) begin
      window_valid_q <= 1'b0;
    end else if (advance_o) begin
      window_valid_q <= record_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_o) begin
      window_data_q      <= (WindowBytes * 8)'(record_q) << {offset, 3'b000};
      window_strb_q      <= WindowBytes'(record_strb_q) << offset;
      window_base_q      <= {record_addr_q[AxiAddrWidth-1:OffsetWidth], {OffsetWidth{1'b0}}};
      window_slots_q     <= 2'(span[8:OffsetWidth] + 3'(span[OffsetWidth-1:0] != '0));
      window_full_end_q  <= (span[OffsetWidth-1:0] == '0);
      window_chunk_end_q <= record_chunk_end_q;
      window_job_end_q   <= record_job_end_q;
    end
  end

  // ===========================================================================
  // Open beat and beat sequencer
  // ===========================================================================

  logic                          open_valid_q;
  beat_data_t                    open_data_q;
  beat_strb_t                    open_strb_q;
  logic       [AxiAddrWidth-1:0] open_addr_q;
  logic       [    AgeWidth-1:0] open_age_q;
  logic       [             1:0] done_q;
  logic       [  QueueCount-1:0] queue_count_q;

  beat_data_t                    slot_data     [WindowBeats];
  beat_strb_t                    slot_strb     [WindowBeats];
  wr_beat_t                      slot_beat     [WindowBeats];
  logic                          open_old;
  logic                          final_emit;
  logic       [             1:0] emit_total;
  logic       [             1:0] emit_now;
  logic       [  QueueCount-1:0] queue_space;
  logic                          emit_allowed;
  logic                          finishing;
  logic                          timeout_emit;
  logic       [             1:0] push_count;
  wr_beat_t                      push_beat     [          2];

  assign open_old = open_valid_q && (open_age_q >= AgeWidth'(FlushAge));

  always_comb begin
    for (int j = 0; j < WindowBeats; j++) begin
      slot_data[j] = window_data_q[j*BeatBytes*8+:BeatBytes*8];
      slot_strb[j] = window_strb_q[j*BeatBytes+:BeatBytes];
    end
    if (open_valid_q) begin
      slot_data[0] = slot_data[0] | open_data_q;
      slot_strb[0] = slot_strb[0] | open_strb_q;
    end
    for (int j = 0; j < WindowBeats; j++) begin
      slot_beat[j].addr = window_base_q + AxiAddrWidth'(j * BeatBytes);
      slot_beat[j].data = slot_data[j];
      slot_beat[j].strb = slot_strb[j];
      slot_beat[j].flush = !(&slot_strb[j]) ||
                           (window_chunk_end_q && (2'(j + 1) == window_slots_q));
      slot_beat[j].last = window_job_end_q && (2'(j + 1) == window_slots_q);
    end
  end

  // The final slot leaves at once when it is full, ends a chunk, or has aged
  assign final_emit   = window_full_end_q || window_chunk_end_q || window_job_end_q ||
                        ((window_slots_q == 2'd1) && open_old);
  assign emit_total = window_slots_q - 2'd1 + 2'(final_emit);
  assign emit_now = ((emit_total - done_q) > 2'd2) ? 2'd2 : (emit_total - done_q);
  assign queue_space = QueueCount'(BeatQueueDepth) - queue_count_q;
  assign emit_allowed = (queue_space >= QueueCount'(emit_now));
  assign finishing = window_valid_q && emit_allowed && ((done_q + emit_now) == emit_total);
  assign timeout_emit = !window_valid_q && open_old && (queue_space != '0);
  assign advance_o = !window_valid_q || finishing;

  always_comb begin
    push_count   = '0;
    push_beat[0] = (done_q == 2'd2) ? slot_beat[2] : slot_beat[0];
    push_beat[1] = slot_beat[1];
    if (window_valid_q && emit_allowed) begin
      push_count = emit_now;
    end else if (timeout_emit) begin
      push_count         = 2'd1;
      push_beat[0].addr  = open_addr_q;
      push_beat[0].data  = open_data_q;
      push_beat[0].strb  = open_strb_q;
      push_beat[0].flush = 1'b1;
      push_beat[0].last  = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_valid_q <= 1'b0;
      open_age_q   <= '0;
      done_q       <= '0;
    end else if (clear_i) begin
      open_valid_q <= 1'b0;
      open_age_q   <= '0;
      done_q       <= '0;
    end else begin
      if (open_valid_q && !open_old) begin
        open_age_q <= open_age_q + 1'b1;
      end
      if (finishing) begin
        done_q <= '0;
        if (final_emit) begin
          open_valid_q <= 1'b0;
        end else if (window_slots_q == 2'd1) begin
          open_valid_q <= 1'b1;
          if (!open_valid_q) begin
            open_age_q <= '0;
          end
        end else begin
          open_valid_q <= 1'b1;
          open_age_q   <= '0;
        end
      end else if (window_valid_q && emit_allowed) begin
        done_q <= done_q + emit_now;
      end else if (timeout_emit) begin
        open_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (finishing && !final_emit) begin
      unique case (window_slots_q)
        2'd3: begin
          open_addr_q <= slot_beat[2].addr;
          open_data_q <= slot_data[2];
          open_strb_q <= slot_strb[2];
        end
        2'd2: begin
          open_addr_q <= slot_beat[1].addr;
          open_data_q <= slot_data[1];
          open_strb_q <= slot_strb[1];
        end
        default: begin
          open_addr_q <= slot_beat[0].addr;
          open_data_q <= slot_data[0];
          open_strb_q <= slot_strb[0];
        end
      endcase
    end
  end

  // ===========================================================================
  // Beat queue, two pushes and one pop per cycle
  // ===========================================================================

  wr_beat_t                queue_q     [BeatQueueDepth];
  logic     [QueuePtr-1:0] write_ptr_q;
  logic     [QueuePtr-1:0] read_ptr_q;
  logic                    pop;

  assign pop            = wr_llr_valid_o && wr_llr_ready_i;
  assign wr_llr_valid_o = (queue_count_q != '0);
  assign wr_llr_o       = queue_q[read_ptr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q   <= '0;
      read_ptr_q    <= '0;
      queue_count_q <= '0;
    end else if (clear_i) begin
      write_ptr_q   <= '0;
      read_ptr_q    <= '0;
      queue_count_q <= '0;
    end else begin
      write_ptr_q   <= write_ptr_q + QueuePtr'(push_count);
      read_ptr_q    <= read_ptr_q + QueuePtr'(pop);
      queue_count_q <= queue_count_q + QueueCount'(push_count) - QueueCount'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_count != '0) begin
      queue_q[write_ptr_q] <= push_beat[0];
    end
    if (push_count == 2'd2) begin
      queue_q[QueuePtr'(write_ptr_q+1'b1)] <= push_beat[1];
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `MTN_ASSERT_HANDSHAKE(llr_out, wr_llr_valid_o, wr_llr_ready_i, wr_llr_o)
  `MTN_ASSERT_KNOWN(llr_valid_known, wr_llr_valid_o)
  `MTN_ASSERT(packer_queue_bound, queue_count_q <= QueueCount'(BeatQueueDepth))
  `MTN_ASSERT(packer_contiguous,
              window_valid_q && open_valid_q && (done_q == '0) |-> open_addr_q == window_base_q)
  `MTN_ASSERT(
    packer_disjoint,
    window_valid_q && open_valid_q && (done_q == '0) |-> (open_strb_q & window_strb_q[BeatBytes-1:0]) == '0)
  `MTN_ASSERT(packer_record_even, record_valid_q |-> !record_addr_q[0])
  `MTN_COVER(packer_three_beats, finishing && (emit_total == 2'd3))
  `MTN_COVER(packer_timeout, timeout_emit)

endmodule
