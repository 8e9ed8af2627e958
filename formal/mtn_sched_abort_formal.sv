// =============================================================================
// mtn_sched_abort_formal.sv
// Proof harness of the scheduler's abort time
// =============================================================================

module mtn_sched_abort_formal
  import mtn_pkg::*;
  import mtn_sched_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    push_valid_i,
  input  logic                    push_tag_i,
  input  logic                    push_unaligned_i,
  input  logic                    push_flag_only_i,
  input  logic                    drain_i,
  input  logic                    quiesce_i,
  input  logic                    abort_valid_i,
  input  logic                    abort_tag_i,
  input  logic                    flush_i,
  input  logic                    desc_req_ready_i,
  input  logic                    desc_rsp_valid_i,
  input  logic [AxiDataWidth-1:0] desc_rsp_data_i,
  input  logic                    desc_rsp_error_i,
  input  logic                    dma_idle_i,
  input  logic                    abort_done_i,
  input  logic                    write_idle_i,
  input  logic                    read_error_i,
  input  logic                    write_error_i,
  input  logic                    output_done_i,
  input  logic                    group_event_valid_i,
  input  group_flags_t            group_event_flags_i,
  input  logic                    cov_retry_i
);

  logic          first_cycle_q = 1'b1;
  push_t         push;
  ctrl_t         ctrl;
  logic          push_ready;
  logic [5:0]    jobs_outstanding;
  logic          desc_req_valid;
  logic [AxiAddrWidth-1:0] desc_req_addr;
  logic          job_start;
  logic          job_active;
  logic          job_abort;
  logic          job_clear;
  job_ctx_t      job_ctx;
  logic          completion_valid;
  completion_t   completion;
  sched_status_t status;
  events_t       events;

  // ===========================================================================
  // Pushed jobs
  // ===========================================================================

  // One template that passes the checks, no deadline and a one-bit tag. The
  // other causes reach the same cause flag in the same cycle as an expiry.
  always_comb begin
    push                         = '0;
    push.tag                     = TagWidth'(push_tag_i);
    push.tmpl.antennas           = ANT_16;
    push.tmpl.layers             = LayerCountWidth'(2);
    push.tmpl.group_size         = GroupSizeWidth'(MinGroupSize);
    push.tmpl.inverse_mode       = INV_NEUMANN;
    push.tmpl.deadline_flag_only = push_flag_only_i;
    push.descriptor_addr         = push_unaligned_i ? AxiAddrWidth'(8'h41) : AxiAddrWidth'(8'h40);
  end

  always_comb begin
    ctrl         = '0;
    ctrl.drain   = drain_i;
    ctrl.quiesce = quiesce_i;
  end

  // ===========================================================================
  // Scheduler
  // ===========================================================================

  mtn_scheduler u_scheduler (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .push_valid_i       (push_valid_i && push_ready),
    .push_i             (push),
    .push_ready_o       (push_ready),
    .jobs_outstanding_o (jobs_outstanding),
    .ctrl_i             (ctrl),
    .abort_valid_i      (abort_valid_i),
    .abort_tag_i        (TagWidth'(abort_tag_i)),
    .flush_i            (flush_i),
    .desc_req_valid_o   (desc_req_valid),
    .desc_req_addr_o    (desc_req_addr),
    .desc_req_ready_i   (desc_req_ready_i),
    .desc_rsp_valid_i   (desc_rsp_valid_i),
    .desc_rsp_data_i    (desc_rsp_data_i),
    .desc_rsp_error_i   (desc_rsp_error_i),
    .job_start_o        (job_start),
    .job_active_o       (job_active),
    .job_abort_o        (job_abort),
    .job_clear_o        (job_clear),
    .job_ctx_o          (job_ctx),
    .dma_idle_i         (dma_idle_i),
    .abort_done_i       (abort_done_i),
    .write_idle_i       (write_idle_i),
    .read_error_i       (read_error_i),
    .write_error_i      (write_error_i),
    .output_done_i      (output_done_i),
    .group_event_valid_i(group_event_valid_i),
    .group_event_flags_i(group_event_flags_i),
    .cov_retry_i        (cov_retry_i),
    .completion_valid_o (completion_valid),
    .completion_o       (completion),
    .status_o           (status),
    .events_o           (events)
  );

  // ===========================================================================
  // Contract
  // ===========================================================================

  logic desc_outstanding_q;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  // One descriptor read in flight after its request is taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_outstanding_q <= 1'b0;
    end else if (desc_req_valid && desc_req_ready_i) begin
      desc_outstanding_q <= 1'b1;
    end else if (desc_rsp_valid_i) begin
      desc_outstanding_q <= 1'b0;
    end
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  desc_rsp_requested : assume property (@(posedge clk_i) disable iff (!rst_ni)
                                        !desc_rsp_valid_i || desc_outstanding_q);

  // The DMA raises errors and the datapath reports only within a running job
  errors_in_job : assume property (@(posedge clk_i) disable iff (!rst_ni)
                                   !(read_error_i || write_error_i) || job_active);
  events_in_job : assume property (@(posedge clk_i) disable iff (!rst_ni)
                                   !(output_done_i || group_event_valid_i || cov_retry_i) ||
                                   job_active || completion_valid);

  // ===========================================================================
  // Properties
  // ===========================================================================

  abort_start_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       u_scheduler.abort_starts_in_time);
  abort_record_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                        u_scheduler.abort_record_in_time);
  abort_fetch_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       u_scheduler.abort_fetch_in_time);

  // ===========================================================================
  // Reachability
  // ===========================================================================

  abort_then_fetch : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                     u_scheduler.abort_track_q && desc_req_valid &&
                                     u_scheduler.abort_cost_q == 3'd5);
  abort_then_record : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                      u_scheduler.abort_track_q && completion_valid &&
                                      u_scheduler.abort_cost_q == 3'd3);

endmodule
