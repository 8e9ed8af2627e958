// =============================================================================
// mtn_llr_packer.sv
// LLR records into aligned write beats
// =============================================================================

`include "mtn_assert.svh"

module mtn_llr_packer
  import mtn_pkg::*;
  import mtn_demap_pkg::*;
#(
    parameter int unsigned FlushAge      = 5,
    parameter int unsigned AdvanceCopies = 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Job constants
    input logic        [LayerCountWidth-1:0] layers_i,
    input modulation_e [      MaxLayers-1:0] modulation_i,
    input logic        [                7:0] record_bytes_i,

    // Demapped RE
    input  logic                           in_valid_i,
    input  layer_llr_t [    MaxLayers-1:0] in_llr_i,
    input  logic       [ AxiAddrWidth-1:0] in_addr_i,
    input  logic                           in_chunk_end_i,
    input  logic                           in_job_end_i,
    output logic       [AdvanceCopies-1:0] advance_o,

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
  // Pace state
  // ===========================================================================

  // The state that decides whether the RE pipeline advances. It is kept once
  // for the packer's control and once more for every group of registers that
  // the advance enable reaches, so that no single net carries the enable of
  // the whole pipeline. Every copy loads the same next value.
  typedef struct packed {
    logic                  window_valid;
    logic [1:0]            window_slots;
    logic                  window_full_end;
    logic                  window_chunk_end;
    logic                  window_job_end;
    logic                  open_valid;
    logic [AgeWidth-1:0]   open_age;
    logic [1:0]            done;
    logic [QueueCount-1:0] queue_count;
  } pace_t;

  localparam int unsigned RecordCopy = AdvanceCopies;
  localparam int unsigned WindowCopy = AdvanceCopies + 1;
  localparam int unsigned PaceCopies = AdvanceCopies + 2;

  function automatic logic open_old_of(logic open_valid, logic [AgeWidth-1:0] open_age);
    return open_valid && (open_age >= AgeWidth'(FlushAge));
  endfunction

  // The final slot leaves at once when it is full, ends a chunk, or has aged
  function automatic logic final_emit_of(pace_t pace);
    return pace.window_full_end || pace.window_chunk_end || pace.window_job_end ||
           ((pace.window_slots == 2'd1) && open_old_of(pace.open_valid, pace.open_age));
  endfunction

  function automatic logic [1:0] emit_total_of(pace_t pace);
    return pace.window_slots - 2'd1 + 2'(final_emit_of(pace));
  endfunction

  function automatic logic [1:0] emit_now_of(pace_t pace);
    logic [1:0] left;
    left = emit_total_of(pace) - pace.done;
    return (left > 2'd2) ? 2'd2 : left;
  endfunction

  function automatic logic emit_allowed_of(pace_t pace);
    return (QueueCount'(BeatQueueDepth) - pace.queue_count) >= QueueCount'(emit_now_of(pace));
  endfunction

  function automatic logic finishing_of(pace_t pace);
    return pace.window_valid && emit_allowed_of(pace) &&
        ((pace.done + emit_now_of(pace)) == emit_total_of(pace));
  endfunction

  function automatic logic advance_of(pace_t pace);
    return !pace.window_valid || finishing_of(pace);
  endfunction

  pace_t pace_q;
  pace_t pace_d;
  (* keep *) pace_t pace_copy_q[PaceCopies];
  logic advance;
  logic record_advance;
  logic window_advance;

  assign advance        = advance_of(pace_q);
  assign record_advance = advance_of(pace_copy_q[RecordCopy]);
  assign window_advance = advance_of(pace_copy_q[WindowCopy]);

  for (genvar copy = 0; copy < AdvanceCopies; copy++) begin : g_advance
    assign advance_o[copy] = advance_of(pace_copy_q[copy]);
  end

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
    end else if (record_advance) begin
      record_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (record_advance) begin
      record_q           <= record;
      record_addr_q      <= in_addr_i;
      record_chunk_end_q <= in_chunk_end_i;
      record_job_end_q   <= in_job_end_i;
    end
  end

  // ===========================================================================
  // Alignment into a three-beat window
  // ===========================================================================

  logic [WindowBytes*8-1:0] window_data_q;
  logic [  WindowBytes-1:0] window_strb_q;
  logic [ AxiAddrWidth-1:0] window_base_q;
  logic [  OffsetWidth-1:0] offset;
  logic [              8:0] span;

  assign offset = record_addr_q[OffsetWidth-1:0];
  assign span   = 9'(offset) + 9'(record_bytes_i);

  always_ff @(posedge clk_i) begin
    if (window_advance) begin
      window_data_q <= (WindowBytes * 8)'(record_q) << {offset, 3'b000};
      window_strb_q <= WindowBytes'(record_strb_q) << offset;
      window_base_q <= {record_addr_q[AxiAddrWidth-1:OffsetWidth], {OffsetWidth{1'b0}}};
    end
  end

  // ===========================================================================
  // Open beat and beat sequencer
  // ===========================================================================

  beat_data_t                    open_data_q;
  beat_strb_t                    open_strb_q;
  logic       [AxiAddrWidth-1:0] open_addr_q;

  beat_data_t                    slot_data    [WindowBeats];
  beat_strb_t                    slot_strb    [WindowBeats];
  wr_beat_t                      slot_beat    [WindowBeats];
  logic                          open_old;
  logic                          final_emit;
  logic       [             1:0] emit_now;
  logic       [  QueueCount-1:0] queue_space;
  logic                          emit_allowed;
  logic                          finishing;
  logic                          timeout_emit;
  logic       [             1:0] push_count;
  wr_beat_t                      push_beat    [          2];

  logic                          pop;

  assign open_old = open_old_of(pace_q.open_valid, pace_q.open_age);

  always_comb begin
    for (int j = 0; j < WindowBeats; j++) begin
      slot_data[j] = window_data_q[j*BeatBytes*8+:BeatBytes*8];
      slot_strb[j] = window_strb_q[j*BeatBytes+:BeatBytes];
    end
    if (pace_q.open_valid) begin
      slot_data[0] = slot_data[0] | open_data_q;
      slot_strb[0] = slot_strb[0] | open_strb_q;
    end
    for (int j = 0; j < WindowBeats; j++) begin
      slot_beat[j].addr = window_base_q + AxiAddrWidth'(j * BeatBytes);
      slot_beat[j].data = slot_data[j];
      slot_beat[j].strb = slot_strb[j];
      slot_beat[j].flush = !(&slot_strb[j]) ||
                           (pace_q.window_chunk_end && (2'(j + 1) == pace_q.window_slots));
      slot_beat[j].last = pace_q.window_job_end && (2'(j + 1) == pace_q.window_slots);
    end
  end

  assign final_emit   = final_emit_of(pace_q);
  assign emit_now     = emit_now_of(pace_q);
  assign queue_space  = QueueCount'(BeatQueueDepth) - pace_q.queue_count;
  assign emit_allowed = emit_allowed_of(pace_q);
  assign finishing    = finishing_of(pace_q);
  assign timeout_emit = !pace_q.window_valid && open_old && (queue_space != '0);

  always_comb begin
    push_count   = '0;
    push_beat[0] = (pace_q.done == 2'd2) ? slot_beat[2] : slot_beat[0];
    push_beat[1] = slot_beat[1];
    if (pace_q.window_valid && emit_allowed) begin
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

  // Next pace state, loaded into every copy
  always_comb begin
    pace_d = pace_q;
    if (advance) begin
      pace_d.window_valid     = record_valid_q;
      pace_d.window_slots     = 2'(span[8:OffsetWidth] + 3'(span[OffsetWidth-1:0] != '0));
      pace_d.window_full_end  = (span[OffsetWidth-1:0] == '0);
      pace_d.window_chunk_end = record_chunk_end_q;
      pace_d.window_job_end   = record_job_end_q;
    end

    if (pace_q.open_valid && !open_old) begin
      pace_d.open_age = pace_q.open_age + 1'b1;
    end
    if (finishing) begin
      pace_d.done = '0;
      if (final_emit) begin
        pace_d.open_valid = 1'b0;
      end else if (pace_q.window_slots == 2'd1) begin
        pace_d.open_valid = 1'b1;
        if (!pace_q.open_valid) begin
          pace_d.open_age = '0;
        end
      end else begin
        pace_d.open_valid = 1'b1;
        pace_d.open_age   = '0;
      end
    end else if (pace_q.window_valid && emit_allowed) begin
      pace_d.done = pace_q.done + emit_now;
    end else if (timeout_emit) begin
      pace_d.open_valid = 1'b0;
    end

    pace_d.queue_count = pace_q.queue_count + QueueCount'(push_count) - QueueCount'(pop);

    if (clear_i) begin
      pace_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pace_q <= '0;
      for (int copy = 0; copy < PaceCopies; copy++) begin
        pace_copy_q[copy] <= '0;
      end
    end else begin
      pace_q <= pace_d;
      for (int copy = 0; copy < PaceCopies; copy++) begin
        pace_copy_q[copy] <= pace_d;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (finishing && !final_emit) begin
      unique case (pace_q.window_slots)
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

  assign pop            = wr_llr_valid_o && wr_llr_ready_i;
  assign wr_llr_valid_o = (pace_q.queue_count != '0);
  assign wr_llr_o       = queue_q[read_ptr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else if (clear_i) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else begin
      write_ptr_q <= write_ptr_q + QueuePtr'(push_count);
      read_ptr_q  <= read_ptr_q + QueuePtr'(pop);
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
  `MTN_ASSERT(packer_queue_bound, pace_q.queue_count <= QueueCount'(BeatQueueDepth))
  `MTN_ASSERT(
      packer_contiguous,
      pace_q.window_valid && pace_q.open_valid && (pace_q.done == '0) |-> open_addr_q == window_base_q)
  `MTN_ASSERT(
      packer_disjoint,
      pace_q.window_valid && pace_q.open_valid && (pace_q.done == '0) |-> (open_strb_q & window_strb_q[BeatBytes-1:0]) == '0)

  // The window fields load from the unreset record address even without a
  // record, so the copies are compared with their unknown bits
  for (genvar copy = 0; copy < PaceCopies; copy++) begin : g_copy_check
    `MTN_ASSERT(packer_pace_copy, pace_copy_q[copy] === pace_q)
  end
  `MTN_ASSERT(packer_record_even, record_valid_q |-> !record_addr_q[0])
  `MTN_COVER(packer_three_beats, finishing && (emit_total_of(pace_q) == 2'd3))
  `MTN_COVER(packer_timeout, timeout_emit)

endmodule
