// =============================================================================
// mtn_job_queue.sv
// Job queue with deadlines and out-of-order retirement
// =============================================================================

`include "mtn_assert.svh"

module mtn_job_queue
  import mtn_pkg::*;
#(
    localparam int unsigned CountWidth = $clog2(QueueDepth + 1)
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic [DeadlineWidth-1:0] now_i,

    // Push and head
    input  logic                      push_valid_i,
    input  push_t                     push_i,
    output logic                      push_ready_o,
    input  logic                      pop_i,
    output logic                      head_valid_o,
    output push_t                     head_o,
    output logic                      head_timed_o,
    output logic  [DeadlineWidth-1:0] head_expiry_o,
    output logic                      head_due_o,
    output logic  [   CountWidth-1:0] count_o,

    // Retirement
    input  logic                       flush_i,
    output logic                       retire_valid_o,
    output logic        [TagWidth-1:0] retire_tag_o,
    output job_status_e                retire_status_o,
    input  logic                       retire_ready_i
);

  localparam int unsigned SlotWidth = $clog2(QueueDepth);

  // Slots hold the entries, and the order list names the slots in push
  // order. The template snapshots and the other fields are kept in separate
  // arrays to stay under the 4,096-bit limit for flop memories. The pushed
  // deadline is kept only as its expiry time, so head_o.deadline is zero.
  typedef struct packed {
    logic [TagWidth-1:0]           tag;
    logic [TemplateIndexWidth-1:0] template_index;
    logic [AxiAddrWidth-1:0]       descriptor_addr;
  } entry_info_t;

  entry_info_t                     info_q     [QueueDepth];
  template_t                       template_q [QueueDepth];
  logic        [DeadlineWidth-1:0] expiry_q   [QueueDepth];
  logic        [   QueueDepth-1:0] timed_q;
  logic        [   QueueDepth-1:0] used_q;
  logic        [   QueueDepth-1:0] killed_q;
  logic        [   QueueDepth-1:0] flushed_q;
  logic        [    SlotWidth-1:0] order_q    [QueueDepth];
  logic        [   CountWidth-1:0] count_q;
  logic        [   QueueDepth-1:0] occupied_q;

  // ===========================================================================
  // Expiry and flush
  // ===========================================================================

  logic        [   QueueDepth-1:0] due;
  logic        [    SlotWidth-1:0] head_slot;

  assign head_slot = order_q[0];

  // One equality compare per slot against the free-running time base. The
  // expiry time is the job's first late cycle.
  always_comb begin
    for (int slot = 0; slot < QueueDepth; slot++) begin
      due[slot] = used_q[slot] && timed_q[slot] && !killed_q[slot] && (now_i == expiry_q[slot]);
    end
  end

  // ===========================================================================
  // Slot choice
  // ===========================================================================

  logic [ SlotWidth-1:0] free_slot;
  logic [QueueDepth-1:0] killed_at;
  logic [QueueDepth-1:0] after_kill;
  logic [QueueDepth-1:0] first_kill;
  logic [ SlotWidth-1:0] retire_slot;
  logic                  retire_take;
  logic                  retire_load;
  logic                  remove;
  logic                  push;

  always_comb begin
    free_slot = '0;
    for (int slot = QueueDepth - 1; slot >= 0; slot--) begin
      if (!used_q[slot]) begin
        free_slot = SlotWidth'(slot);
      end
    end
  end

  // Killed entries by queue position, the first of them and the positions
  // from it to the tail. Each prefix is a reduction of its own, so the
  // search is a tree rather than a chain.
  always_comb begin
    retire_slot = '0;
    for (int position = 0; position < QueueDepth; position++) begin
      killed_at[position] = occupied_q[position] && killed_q[order_q[position]];
    end
    for (int position = 0; position < QueueDepth; position++) begin
      after_kill[position] = |(killed_at & QueueDepth'((2 ** (position + 1)) - 1));
      first_kill[position] = killed_at[position] &&
                             !(|(killed_at & QueueDepth'((2 ** position) - 1)));
      retire_slot |= first_kill[position] ? order_q[position] : '0;
    end
  end

  // ===========================================================================
  // Retirement register
  // ===========================================================================

  logic                 retire_valid_q;
  logic [SlotWidth-1:0] retire_slot_q;

  // The chosen entry leaves the order list at once but keeps its slot until
  // the record is taken, so the tag is read after the register and the
  // choice and the tag multiplexer fall in different cycles. A pop and a
  // retirement never leave the order list in the same cycle.
  assign retire_take = retire_valid_q && retire_ready_i;
  assign retire_load = (after_kill[QueueDepth-1]) && (!retire_valid_q || retire_take) && !pop_i;
  assign push        = push_valid_i && push_ready_o;
  assign remove      = pop_i || retire_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_valid_q <= 1'b0;
      retire_slot_q  <= '0;
    end else if (retire_load) begin
      retire_valid_q <= 1'b1;
      retire_slot_q  <= retire_slot;
    end else if (retire_take) begin
      retire_valid_q <= 1'b0;
    end
  end

  assign retire_valid_o  = retire_valid_q;
  assign retire_tag_o    = info_q[retire_slot_q].tag;
  assign retire_status_o = flushed_q[retire_slot_q] ? JOB_FLUSHED : JOB_DEADLINE_MISS;

  // ===========================================================================
  // Order list
  // ===========================================================================

  logic [ SlotWidth-1:0] appended   [QueueDepth+1];
  logic [ SlotWidth-1:0] order_d    [  QueueDepth];
  logic [QueueDepth-1:0] occupied_d;
  logic [QueueDepth-1:0] tail;
  logic [QueueDepth-1:0] shift;

  // A push is appended at the old tail first, and a pop or a retirement then
  // moves every position from the removed one up by one. The push does not
  // wait for the search this way.
  assign shift = pop_i ? '1 : (retire_load ? after_kill : '0);

  assign tail  = occupied_q ^ {occupied_q[QueueDepth-2:0], 1'b1};

  always_comb begin
    for (int position = 0; position < QueueDepth; position++) begin
      appended[position] = (push && tail[position]) ? free_slot : order_q[position];
    end
    appended[QueueDepth] = free_slot;
    for (int position = 0; position < QueueDepth; position++) begin
      order_d[position] = shift[position] ? appended[position+1] : appended[position];
    end
    occupied_d = push ? {occupied_q[QueueDepth-2:0], 1'b1} : occupied_q;
    if (remove) begin
      occupied_d = occupied_d >> 1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q    <= '0;
      occupied_q <= '0;
      for (int position = 0; position < QueueDepth; position++) begin
        order_q[position] <= '0;
      end
    end else begin
      count_q    <= count_q + CountWidth'(push) - CountWidth'(remove);
      occupied_q <= occupied_d;
      order_q    <= order_d;
    end
  end

  // ===========================================================================
  // Slot state
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q    <= '0;
      killed_q  <= '0;
      flushed_q <= '0;
      timed_q   <= '0;
    end else begin
      // Expiry and flush, a flush ranking above a deadline in the same cycle
      for (int slot = 0; slot < QueueDepth; slot++) begin
        if (used_q[slot] && !killed_q[slot] && (flush_i || due[slot])) begin
          killed_q[slot]  <= 1'b1;
          flushed_q[slot] <= flush_i;
        end
      end

      if (pop_i) begin
        used_q[head_slot]   <= 1'b0;
        killed_q[head_slot] <= 1'b0;
      end
      if (retire_take) begin
        used_q[retire_slot_q]   <= 1'b0;
        killed_q[retire_slot_q] <= 1'b0;
      end

      if (push) begin
        used_q[free_slot]    <= 1'b1;
        timed_q[free_slot]   <= (push_i.deadline != '0);
        killed_q[free_slot]  <= flush_i;
        flushed_q[free_slot] <= flush_i;
      end
    end
  end

  // Payload
  always_ff @(posedge clk_i) begin
    if (push) begin
      info_q[free_slot].tag             <= push_i.tag;
      info_q[free_slot].template_index  <= push_i.template_index;
      info_q[free_slot].descriptor_addr <= push_i.descriptor_addr;
      template_q[free_slot]             <= push_i.tmpl;
      expiry_q[free_slot]               <= now_i + push_i.deadline;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign push_ready_o           = !(&used_q);
  assign head_valid_o           = (count_q != '0) && !killed_q[head_slot];
  assign head_o.tag             = info_q[head_slot].tag;
  assign head_o.template_index  = info_q[head_slot].template_index;
  assign head_o.tmpl            = template_q[head_slot];
  assign head_o.deadline        = '0;
  assign head_o.descriptor_addr = info_q[head_slot].descriptor_addr;
  assign head_timed_o           = timed_q[head_slot];
  assign head_expiry_o          = expiry_q[head_slot];
  assign head_due_o             = due[head_slot];
  assign count_o                = count_q;

  // ===========================================================================
  // Checks
  // ===========================================================================

  logic [CountWidth-1:0] used_count;

  always_comb begin
    used_count = '0;
    for (int slot = 0; slot < QueueDepth; slot++) begin
      used_count += CountWidth'(used_q[slot]);
    end
  end

  `MTN_ASSERT(queue_used_count, used_count == count_q + CountWidth'(retire_valid_q))
  `MTN_ASSERT(queue_retire_killed,
              retire_valid_q |-> used_q[retire_slot_q] && killed_q[retire_slot_q])
  `MTN_ASSERT(queue_no_overflow, push_valid_i |-> push_ready_o)
  `MTN_ASSERT(queue_no_underflow, pop_i |-> head_valid_o)
  `MTN_ASSERT(queue_count_range, count_q <= CountWidth'(QueueDepth))
  `MTN_ASSERT(queue_occupied, $countones(occupied_q) == 32'(count_q))
  `MTN_ASSERT(queue_occupied_packed, (occupied_q & (occupied_q + 1'b1)) == '0)
  `MTN_ASSERT(queue_free_slot, push |-> !used_q[free_slot])
  `MTN_ASSERT(queue_killed_used, (killed_q & ~used_q) == '0)
  `MTN_ASSERT_HANDSHAKE(queue_retire, retire_valid_o, retire_ready_i, {
                        retire_tag_o, retire_status_o})
  `MTN_COVER(cover_retire_behind_head, retire_load && !killed_at[0])
  `MTN_COVER(cover_flush_full, flush_i && (count_q == CountWidth'(QueueDepth)))

endmodule
