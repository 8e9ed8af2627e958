// =============================================================================
// mtn_job_queue.sv
// Sixteen-entry job queue in push order
// =============================================================================

`include "mtn_assert.svh"

module mtn_job_queue
  import mtn_pkg::*;
#(
    localparam int unsigned CountWidth = $clog2(QueueDepth + 1)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   push_valid_i,
    input  push_t                  push_i,
    output logic                   push_ready_o,
    input  logic                   pop_i,
    output logic                   head_valid_o,
    output push_t                  head_o,
    output logic  [CountWidth-1:0] count_o
);

  // The entry is kept in two FIFOs because one array of 16 entries would
  // exceed the 4,096-bit limit that synthesis puts on flop memories.
  typedef struct packed {
    logic [TagWidth-1:0]           tag;
    logic [TemplateIndexWidth-1:0] template_index;
    logic [DeadlineWidth-1:0]      deadline;
    logic [AxiAddrWidth-1:0]       descriptor_addr;
  } entry_info_t;

  entry_info_t                  push_info;
  entry_info_t                  head_info;
  template_t                    head_template;
  logic                         info_ready;
  logic                         template_ready;
  logic                         info_valid;
  logic                         template_valid;
  logic        [CountWidth-1:0] info_count;
  logic        [CountWidth-1:0] template_count;

  assign push_info.tag             = push_i.tag;
  assign push_info.template_index  = push_i.template_index;
  assign push_info.deadline        = push_i.deadline;
  assign push_info.descriptor_addr = push_i.descriptor_addr;

  // Job fields
  mtn_fifo #(
      .Width($bits(entry_info_t)),
      .Depth(QueueDepth)
  ) u_info_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (push_valid_i),
      .in_ready_o (info_ready),
      .in_data_i  (push_info),
      .out_valid_o(info_valid),
      .out_ready_i(pop_i),
      .out_data_o (head_info),
      .count_o    (info_count)
  );

  // Template snapshots
  mtn_fifo #(
      .Width($bits(template_t)),
      .Depth(QueueDepth)
  ) u_template_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (push_valid_i),
      .in_ready_o (template_ready),
      .in_data_i  (push_i.tmpl),
      .out_valid_o(template_valid),
      .out_ready_i(pop_i),
      .out_data_o (head_template),
      .count_o    (template_count)
  );

  assign push_ready_o           = info_ready;
  assign head_valid_o           = info_valid;
  assign count_o                = info_count;
  assign head_o.tag             = head_info.tag;
  assign head_o.template_index  = head_info.template_index;
  assign head_o.tmpl            = head_template;
  assign head_o.deadline        = head_info.deadline;
  assign head_o.descriptor_addr = head_info.descriptor_addr;

  // The template FIFO moves in step with the job FIFO, so its flags only
  // feed the checks
  logic unused_template_flags;
  assign unused_template_flags = ^{template_ready, template_valid, template_count};

  `MTN_ASSERT(queue_halves_count, info_count == template_count)
  `MTN_ASSERT(queue_halves_flags, {info_ready, info_valid} == {template_ready, template_valid})
  `MTN_ASSERT(queue_no_overflow, push_valid_i |-> push_ready_o)
  `MTN_ASSERT(queue_no_underflow, pop_i |-> head_valid_o)
  `MTN_ASSERT(queue_count_range, count_o <= CountWidth'(QueueDepth))

endmodule
