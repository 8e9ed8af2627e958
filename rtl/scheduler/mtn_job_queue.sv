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

  entry_info_t                     info_q    [QueueDepth];
  template_t                       template_q[QueueDepth];
  logic        [DeadlineWidth-1:0] expiry_q  [QueueDepth];
  logic        [   QueueDepth-1:0] timed_q;
  logic        [   QueueDepth-1:0] used_q;
  logic        [   QueueDepth-1:0] killed_q;
  logic        [   QueueDepth-1:0] flushed_q;
  logic        [    SlotWidth-1:0] order_q   [QueueDepth];
  logic        [   CountWidth-1:0] count_q;

  // ===========================================================================
  // Expiry and flush
  // ===========================================================================

  logic        [   QueueDepth-1:0] due;
  logic        [    SlotWidth-1:0] head_slot;

  assign head_slot = order_q[0];

  // One equality compare per slot against the free-running time base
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
  logic [ SlotWidth-1:0] remove_slot;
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
  // from it to the tail
  always_comb begin
    logic seen;
    seen        = 1'b0;
    retire_slot = '0;
    for (int position = 0; position < QueueDepth; position++) begin
      killed_at[position]  = (CountWidth'(position) < count_q) && killed_q[order_q[position]];
      first_kill[position] = killed_at[position] && !seen;
      seen                 = seen || killed_at[position];
      after_kill[position] = seen;
      retire_slot |= first_kill[position] ? order_q[position] : '0;
    end
  end

  // ===========================================================================
  // Retirement register
  // ===========================================================================

  logic                       retire_valid_q;
  logic        [TagWidth-1:0] retire_tag_q;
  job_status_e                retire_status_q;

  // A pop and a retirement never remove an entry in the same cycle
  assign retire_take = retire_valid_q && retire_ready_i;
  assign retire_load = (after_kill[QueueDepth-1]) && (!retire_valid_q || retire_take) && !pop_i;
  assign push        = push_valid_i && push_ready_o;
  assign remove      = pop_i || retire_load;
  assign remove_slot = pop_i ? head_slot : retire_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_valid_q  <= 1'b0;
      retire_tag_q    <= '0;
      retire_status_q <= JOB_OK;
    end else if (retire_load) begin
      retire_valid_q  <= 1'b1;
      retire_tag_q    <= info_q[retire_slot].tag;
      retire_status_q <= flushed_q[retire_slot] ? JOB_FLUSHED : JOB_DEADLINE_MISS;
    end else if (retire_take) begin
      retire_valid_q <= 1'b0;
    end
  end

  assign retire_valid_o  = retire_valid_q;
  assign retire_tag_o    = retire_tag_q;
  assign retire_status_o = retire_status_q;

  // ===========================================================================
  // Order list
  // ===========================================================================

  logic [ SlotWidth-1:0] order_d     [QueueDepth];
  logic [CountWidth-1:0] count_after;
  logic [QueueDepth-1:0] shift;

  // A pop removes position 0 and a retirement its first killed position.
  // Every later position moves up by one.
  assign shift = pop_i ? '1 : (retire_load ? after_kill : '0);

  always_comb begin
    for (int position = 0; position < QueueDepth - 1; position++) begin
      order_d[position] = shift[position] ? order_q[position+1] : order_q[position];
    end
    order_d[QueueDepth-1] = order_q[QueueDepth-1];
    count_after           = count_q - CountWidth'(remove);
    if (push) begin
      order_d[count_after[SlotWidth-1:0]] = free_slot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      for (int position = 0; position < QueueDepth; position++) begin
        order_q[position] <= '0;
      end
    end else begin
      count_q <= count_after + CountWidth'(push);
      order_q <= order_d;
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

      if (remove) begin
        used_q[remove_slot]   <= 1'b0;
        killed_q[remove_slot] <= 1'b0;
      end

      // A deadline of one cycle expires as the entry is written
      if (push) begin
        used_q[free_slot]    <= 1'b1;
        timed_q[free_slot]   <= (push_i.deadline != '0);
        killed_q[free_slot]  <= flush_i || (push_i.deadline == DeadlineWidth'(1));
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
      expiry_q[free_slot]               <= now_i + push_i.deadline - 1'b1;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign push_ready_o           = (count_q != CountWidth'(QueueDepth));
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

  `MTN_ASSERT(queue_used_count, used_count == count_q)
  `MTN_ASSERT(queue_no_overflow, push_valid_i |-> push_ready_o)
  `MTN_ASSERT(queue_no_underflow, pop_i |-> head_valid_o)
  `MTN_ASSERT(queue_count_range, count_q <= CountWidth'(QueueDepth))
  `MTN_ASSERT(queue_free_slot, push |-> !used_q[free_slot])
  `MTN_ASSERT(queue_killed_used, (killed_q & ~used_q) == '0)
  `MTN_ASSERT_HANDSHAKE(queue_retire, retire_valid_o, retire_ready_i, {
                        retire_tag_o, retire_status_o})
  `MTN_COVER(cover_retire_behind_head, retire_load && !killed_at[0])
  `MTN_COVER(cover_flush_full, flush_i && (count_q == CountWidth'(QueueDepth)))

endmodule
