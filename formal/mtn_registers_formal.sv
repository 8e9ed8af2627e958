// =============================================================================
// mtn_registers_formal.sv
// Proof harness of the completion FIFO reservation
// =============================================================================

module mtn_registers_formal
  import mtn_pkg::*;
  import mtn_regs_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    psel_i,
  input  logic                    penable_i,
  input  logic                    pwrite_i,
  input  logic [ApbAddrWidth-1:0] paddr_i,
  input  logic [ApbDataWidth-1:0] pwdata_i,
  input  logic [             3:0] pstrb_i,
  input  logic [             2:0] pprot_i,
  input  logic                    push_ready_i,
  input  logic [             5:0] jobs_outstanding_i,
  input  logic                    completion_valid_i,
  input  completion_t             completion_i,
  input  sched_status_t           status_i,
  input  events_t                 events_i,
  input  logic [             5:0] watch_i
);

  localparam int unsigned SlotWidth = $clog2(CompletionDepth);
  localparam int unsigned CountWidth = $clog2(CompletionDepth + 1);
  localparam int unsigned NumberWidth = SlotWidth + 1;

  logic                    pready;
  logic [ApbDataWidth-1:0] prdata;
  logic                    pslverr;
  logic                    push_valid;
  push_t                   push;
  ctrl_t                   ctrl;
  logic                    abort_valid;
  logic [TagWidth-1:0]     abort_tag;
  logic                    flush;
  logic                    irq;

  mtn_registers u_registers (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .psel_i             (psel_i),
    .penable_i          (penable_i),
    .pwrite_i           (pwrite_i),
    .paddr_i            (paddr_i),
    .pwdata_i           (pwdata_i),
    .pstrb_i            (pstrb_i),
    .pprot_i            (pprot_i),
    .pready_o           (pready),
    .prdata_o           (prdata),
    .pslverr_o          (pslverr),
    .push_valid_o       (push_valid),
    .push_o             (push),
    .push_ready_i       (push_ready_i),
    .jobs_outstanding_i (jobs_outstanding_i),
    .ctrl_o             (ctrl),
    .abort_valid_o      (abort_valid),
    .abort_tag_o        (abort_tag),
    .flush_o            (flush),
    .completion_valid_i (completion_valid_i),
    .completion_i       (completion_i),
    .status_i           (status_i),
    .events_i           (events_i),
    .irq_o              (irq)
  );

  // ===========================================================================
  // Environment state
  // ===========================================================================

  logic                    first_cycle_q = 1'b1;
  logic                    setup_q;
  logic                    waiting_q;
  logic                    access_due;
  logic [ApbAddrWidth-1:0] paddr_q;
  logic [ApbDataWidth-1:0] pwdata_q;
  logic                    pwrite_q;
  logic                    apb_write;
  logic [5:0]              jobs_q;
  logic [5:0]              watch_q;
  logic [TagWidth-1:0]     config_tag_q;
  logic [TagWidth-1:0]     pushed_tag_q;
  logic                    pushed_q;
  logic [NumberWidth-1:0]  written_q;
  logic [NumberWidth-1:0]  popped_q;
  completion_t             watched_q;
  logic                    pop;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
    if (first_cycle_q) begin
      watch_q <= watch_i;
    end
  end

  assign access_due = setup_q || waiting_q;
  assign apb_write  = psel_i && penable_i && pready && pwrite_i && !pslverr;
  assign pop        = u_registers.pop_request && u_registers.head_valid;

  // APB phases, software's tag and the scheduler's count of its jobs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q      <= 1'b0;
      waiting_q    <= 1'b0;
      paddr_q      <= '0;
      pwdata_q     <= '0;
      pwrite_q     <= 1'b0;
      jobs_q       <= '0;
      config_tag_q <= '0;
      pushed_tag_q <= '0;
      pushed_q     <= 1'b0;
      written_q    <= '0;
      popped_q     <= '0;
    end else begin
      setup_q   <= psel_i && !penable_i;
      waiting_q <= psel_i && penable_i && !pready;
      if (psel_i && !penable_i) begin
        paddr_q  <= paddr_i;
        pwdata_q <= pwdata_i;
        pwrite_q <= pwrite_i;
      end
      if (apb_write && paddr_i == RegPushConfig) begin
        config_tag_q <= pwdata_i[PushTagLsb+:TagWidth];
      end
      pushed_q <= apb_write && paddr_i == RegPushDescriptor;
      if (apb_write && paddr_i == RegPushDescriptor) begin
        pushed_tag_q <= config_tag_q;
      end
      jobs_q <= jobs_q + 6'(push_valid) - 6'(completion_valid_i);
      if (completion_valid_i) begin
        written_q <= written_q + 1'b1;
      end
      if (pop) begin
        popped_q <= popped_q + 1'b1;
      end
    end
  end

  // The watched record is the last one written under the watched number
  always_ff @(posedge clk_i) begin
    if (completion_valid_i && written_q == watch_q) begin
      watched_q <= completion_i;
    end
  end

  // ===========================================================================
  // Interface contract
  // ===========================================================================

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
      assume (watch_i == watch_q);
    end
  end

  // APB4 setup and access phases, with the access holding the setup's
  // address, direction and data
  apb_access_follows_setup : assume property (@(posedge clk_i)
                                              access_due == (psel_i && penable_i));
  apb_access_held : assume property (@(posedge clk_i)
                                     !access_due || (paddr_i == paddr_q &&
                                                     pwdata_i == pwdata_q &&
                                                     pwrite_i == pwrite_q));

  // The scheduler takes every push, counts its jobs without a record, and
  // writes a record only for one of them
  push_taken : assume property (@(posedge clk_i) !push_valid || push_ready_i);
  jobs_counted : assume property (@(posedge clk_i) jobs_outstanding_i == jobs_q);
  record_for_job : assume property (@(posedge clk_i) !completion_valid_i || jobs_q != '0);

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic completion_fits;
  logic record_in_order;
  logic push_carries_tag;
  logic push_after_write;

  assign completion_fits  = !completion_valid_i || u_registers.completion_ready;
  assign record_in_order  = !pop || popped_q != watch_q || u_registers.head_raw == watched_q;
  assign push_carries_tag = !push_valid || push.tag == pushed_tag_q;
  assign push_after_write = !push_valid || pushed_q;

  fifo_never_overflows : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                          completion_fits);
  records_in_write_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                            record_in_order);
  push_tag_forwarded : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                        push_carries_tag);
  push_from_descriptor_write : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                                push_after_write);

  // ===========================================================================
  // Strengthening invariants
  // ===========================================================================

  logic [CountWidth:0]    reserved;
  logic [NumberWidth-1:0] watch_offset;
  logic [SlotWidth-1:0]   watch_slot;
  logic                   inv_fifo_pointers;
  logic                   inv_numbers;
  logic                   inv_reservation;
  logic                   inv_room;
  logic                   inv_watched_entry;

  assign reserved = (CountWidth + 1)'(jobs_q) +
                    (CountWidth + 1)'(u_registers.completion_count) +
                    (CountWidth + 1)'(push_valid);
  assign watch_offset = watch_q - popped_q;
  assign watch_slot = u_registers.u_completion_fifo.read_ptr_q + SlotWidth'(watch_offset);

  assign inv_fifo_pointers = u_registers.u_completion_fifo.count_q <= CountWidth'(CompletionDepth) &&
                             u_registers.u_completion_fifo.write_ptr_q ==
                             u_registers.u_completion_fifo.read_ptr_q +
                             SlotWidth'(u_registers.u_completion_fifo.count_q);
  assign inv_numbers = written_q - popped_q == NumberWidth'(u_registers.completion_count);
  assign inv_reservation = reserved <= (CountWidth + 1)'(CompletionDepth) &&
                           u_registers.push_tag_q == config_tag_q;
  assign inv_room = !access_due ||
                    ((!u_registers.room_q || reserved < (CountWidth + 1)'(CompletionDepth)) &&
                     u_registers.sel_q == u_registers.sel_d &&
                     u_registers.write_q == pwrite_i &&
                     u_registers.decode_error_q ==
                     (pwrite_i ? !u_registers.writable : !u_registers.readable));
  assign inv_watched_entry = 32'(watch_offset) >= 32'(u_registers.completion_count) ||
                             u_registers.u_completion_fifo.storage_q[watch_slot] == watched_q;

  fifo_pointers : assert property (@(posedge clk_i) disable iff (!rst_ni) inv_fifo_pointers);
  record_numbers : assert property (@(posedge clk_i) disable iff (!rst_ni) inv_numbers);
  reservation_bound : assert property (@(posedge clk_i) disable iff (!rst_ni) inv_reservation);
  room_current : assert property (@(posedge clk_i) disable iff (!rst_ni) inv_room);
  watched_entry : assert property (@(posedge clk_i) disable iff (!rst_ni) inv_watched_entry);

  // ===========================================================================
  // Reachability
  // ===========================================================================

  // A full FIFO takes three cycles a push, about 100 steps, so CI covers
  // four entries and make formal-prove covers the full FIFO
`ifdef FORMAL_COVER_FULL
  fifo_full : cover property (@(posedge clk_i) disable iff (!rst_ni)
                              u_registers.completion_count == CountWidth'(CompletionDepth));
`else
  fifo_four : cover property (@(posedge clk_i) disable iff (!rst_ni)
                              u_registers.completion_count == CountWidth'(4));
`endif
  push_meets_record : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                      push_valid && completion_valid_i);
  pop_meets_record : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                     pop && completion_valid_i);
  watched_popped : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                   pop && popped_q == watch_q && watch_q != '0);

endmodule
