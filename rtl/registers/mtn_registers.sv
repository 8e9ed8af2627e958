// =============================================================================
// mtn_registers.sv
// APB register file, push port and completion FIFO
// =============================================================================

`include "mtn_assert.svh"

module mtn_registers
  import mtn_pkg::*;
  import mtn_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [ApbAddrWidth-1:0] paddr_i,
    input  logic [ApbDataWidth-1:0] pwdata_i,
    input  logic [             3:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic                    pready_o,
    output logic [ApbDataWidth-1:0] prdata_o,
    output logic                    pslverr_o,

    // Scheduler
    output logic                         push_valid_o,
    output push_t                        push_o,
    input  logic                         push_ready_i,
    input  logic          [         5:0] jobs_outstanding_i,
    output ctrl_t                        ctrl_o,
    output logic                         abort_valid_o,
    output logic          [TagWidth-1:0] abort_tag_o,
    output logic                         flush_o,
    input  logic                         completion_valid_i,
    input  completion_t                  completion_i,
    input  sched_status_t                status_i,
    input  events_t                      events_i,

    output logic irq_o
);

  localparam int unsigned CountWidth = $clog2(CompletionDepth + 1);
  localparam int unsigned ReservedWidth = CountWidth + 1;
  localparam int unsigned CounterWidth = ApbDataWidth;
  localparam int unsigned LowWords = 32;
  localparam int unsigned LowIndexWidth = $clog2(LowWords);

  // ===========================================================================
  // APB phases
  // ===========================================================================

  logic ready_q;
  logic setup;
  logic respond;
  logic access;

  // PREADY has a flop of its own, so the port carries no internal load
  (* keep *)logic ready_port_q;

  // Every access takes one wait state. The response is formed in the first
  // access cycle and leaves flops in the second, which completes the access.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q      <= 1'b0;
      ready_port_q <= 1'b0;
    end else begin
      ready_q      <= respond;
      ready_port_q <= respond;
    end
  end

  assign pready_o = ready_port_q;
  assign setup    = psel_i && !penable_i;
  assign respond  = psel_i && penable_i && !ready_q;
  assign access   = psel_i && penable_i && ready_q;

  // ===========================================================================
  // Address decode
  // ===========================================================================

  reg_sel_e                          sel_d;
  reg_sel_e                          sel_q;
  logic     [TemplateIndexWidth-1:0] template_index_d;
  logic     [TemplateIndexWidth-1:0] template_index_q;
  logic     [ TemplateWordWidth-1:0] template_word_d;
  logic     [ TemplateWordWidth-1:0] template_word_q;
  logic     [     LowIndexWidth-1:0] low_index_q;
  logic                              low_read_q;
  logic                              readable;
  logic                              writable;
  logic                              decode_error_q;
  logic                              write_q;

  always_comb begin
    sel_d            = SEL_NONE;
    template_index_d = {paddr_i[9], paddr_i[7:6]};
    template_word_d  = paddr_i[TemplateWordWidth+1:2];

    unique case (paddr_i)
      RegId:                sel_d = SEL_ID;
      RegVersion:           sel_d = SEL_VERSION;
      RegCtrl:              sel_d = SEL_CTRL;
      RegStatus:            sel_d = SEL_STATUS;
      RegIrqEnable:         sel_d = SEL_IRQ_ENABLE;
      RegIrqStatus:         sel_d = SEL_IRQ_STATUS;
      RegSampleLead:        sel_d = SEL_SAMPLE_LEAD;
      RegEstimateLead:      sel_d = SEL_ESTIMATE_LEAD;
      RegPushConfig:        sel_d = SEL_PUSH_CONFIG;
      RegPushDeadline:      sel_d = SEL_PUSH_DEADLINE;
      RegPushDescriptor:    sel_d = SEL_PUSH_DESCRIPTOR;
      RegAbort:             sel_d = SEL_ABORT;
      RegCompletionCount:   sel_d = SEL_COMPLETION_COUNT;
      RegCompletionWord0:   sel_d = SEL_COMPLETION_WORD0;
      RegCompletionWord1:   sel_d = SEL_COMPLETION_WORD1;
      RegCompletionWord2:   sel_d = SEL_COMPLETION_WORD2;
      RegCompletionPop:     sel_d = SEL_COMPLETION_POP;
      RegJobCount:          sel_d = SEL_JOB_COUNT;
      RegErrorCount:        sel_d = SEL_ERROR_COUNT;
      RegRetryCount:        sel_d = SEL_RETRY_COUNT;
      RegFailureCount:      sel_d = SEL_FAILURE_COUNT;
      RegFallbackCount:     sel_d = SEL_FALLBACK_COUNT;
      RegDeadlineMissCount: sel_d = SEL_DEADLINE_MISS_COUNT;
      RegCovRetryCount:     sel_d = SEL_COV_RETRY_COUNT;
      RegCovFallbackCount:  sel_d = SEL_COV_FALLBACK_COUNT;
      RegIrcLead:           sel_d = SEL_IRC_LEAD;
      RegFactorLead:        sel_d = SEL_FACTOR_LEAD;
      default: begin
        // Templates occupy 0x100 to 0x2FF, 64 bytes each
        if ((paddr_i[11:10] == 2'b00) && (paddr_i[9] != paddr_i[8]) &&
            (paddr_i[1:0] == 2'b00)) begin
          if (paddr_i[5:2] < 4'(TemplateWords)) begin
            sel_d = SEL_TEMPLATE_WORD;
          end else if (paddr_i[5:2] == 4'(TemplateCommitWord)) begin
            sel_d = SEL_TEMPLATE_COMMIT;
          end
        end
      end
    endcase
  end

  always_comb begin
    readable = 1'b1;
    writable = 1'b0;
    unique case (sel_d)
      SEL_NONE: begin
        readable = 1'b0;
      end
      SEL_CTRL, SEL_IRQ_ENABLE, SEL_IRQ_STATUS, SEL_SAMPLE_LEAD,
      SEL_ESTIMATE_LEAD, SEL_PUSH_CONFIG, SEL_PUSH_DEADLINE,
      SEL_PUSH_DESCRIPTOR, SEL_IRC_LEAD, SEL_FACTOR_LEAD, SEL_TEMPLATE_WORD: begin
        writable = 1'b1;
      end
      SEL_COMPLETION_POP, SEL_TEMPLATE_COMMIT, SEL_ABORT: begin
        readable = 1'b0;
        writable = 1'b1;
      end
      default: begin
      end
    endcase
  end

  // Decode registered in the setup phase
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q            <= SEL_NONE;
      template_index_q <= '0;
      template_word_q  <= '0;
      low_index_q      <= '0;
      low_read_q       <= 1'b0;
      decode_error_q   <= 1'b0;
      write_q          <= 1'b0;
    end else if (setup) begin
      sel_q            <= sel_d;
      template_index_q <= template_index_d;
      template_word_q  <= template_word_d;
      low_index_q      <= paddr_i[LowIndexWidth+1:2];
      low_read_q       <= !pwrite_i && readable && (sel_d != SEL_TEMPLATE_WORD);
      decode_error_q   <= pwrite_i ? !writable : !readable;
      write_q          <= pwrite_i;
    end
  end

  // ===========================================================================
  // Access phase
  // ===========================================================================

  logic write;
  logic error_q;

  // The write takes effect in the cycle that completes the access, as
  // decided by the error registered in the wait state
  assign write = access && pwrite_i && !error_q;

  // PSTRB is ignored by specification and PPROT carries no protection here
  logic unused_apb;
  assign unused_apb = ^{pstrb_i, pprot_i};

  // ===========================================================================
  // Control and leads
  // ===========================================================================

  logic                 drain_q;
  logic                 quiesce_q;
  logic [LeadWidth-1:0] sample_lead_q;
  logic [LeadWidth-1:0] lead_cholesky_q;
  logic [LeadWidth-1:0] lead_neumann_q;
  logic [LeadWidth-1:0] irc_lead_cholesky_q;
  logic [LeadWidth-1:0] irc_lead_neumann_q;
  logic [LeadWidth-1:0] factor_lead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q             <= 1'b0;
      quiesce_q           <= 1'b0;
      sample_lead_q       <= SampleLeadDefault;
      lead_cholesky_q     <= EstimateLeadCholeskyDefault;
      lead_neumann_q      <= EstimateLeadNeumannDefault;
      irc_lead_cholesky_q <= IrcLeadCholeskyDefault;
      irc_lead_neumann_q  <= IrcLeadNeumannDefault;
      factor_lead_q       <= FactorLeadDefault;
    end else if (write) begin
      if (sel_q == SEL_CTRL) begin
        drain_q   <= pwdata_i[CtrlDrainBit];
        quiesce_q <= pwdata_i[CtrlQuiesceBit];
      end
      if (sel_q == SEL_SAMPLE_LEAD) begin
        sample_lead_q <= pwdata_i[LeadWidth-1:0];
      end
      if (sel_q == SEL_ESTIMATE_LEAD) begin
        lead_cholesky_q <= pwdata_i[LeadWidth-1:0];
        lead_neumann_q  <= pwdata_i[LeadNeumannLsb+:LeadWidth];
      end
      if (sel_q == SEL_IRC_LEAD) begin
        irc_lead_cholesky_q <= pwdata_i[LeadWidth-1:0];
        irc_lead_neumann_q  <= pwdata_i[LeadNeumannLsb+:LeadWidth];
      end
      if (sel_q == SEL_FACTOR_LEAD) begin
        factor_lead_q <= pwdata_i[LeadWidth-1:0];
      end
    end
  end

  always_comb begin
    ctrl_o                        = '0;
    ctrl_o.sample_lead            = sample_lead_q;
    ctrl_o.estimate_lead_cholesky = lead_cholesky_q;
    ctrl_o.estimate_lead_neumann  = lead_neumann_q;
    ctrl_o.irc_lead_cholesky      = irc_lead_cholesky_q;
    ctrl_o.irc_lead_neumann       = irc_lead_neumann_q;
    ctrl_o.factor_lead            = factor_lead_q;
    ctrl_o.drain                  = drain_q;
    ctrl_o.quiesce                = quiesce_q;
  end

  // Abort and flush reach the scheduler one cycle after the access
  logic                abort_valid_q;
  logic [TagWidth-1:0] abort_tag_q;
  logic                flush_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_valid_q <= 1'b0;
      abort_tag_q   <= '0;
      flush_q       <= 1'b0;
    end else begin
      abort_valid_q <= write && (sel_q == SEL_ABORT);
      flush_q       <= write && (sel_q == SEL_CTRL) && pwdata_i[CtrlFlushBit];
      if (write && (sel_q == SEL_ABORT)) begin
        abort_tag_q <= pwdata_i[TagWidth-1:0];
      end
    end
  end

  assign abort_valid_o = abort_valid_q;
  assign abort_tag_o   = abort_tag_q;
  assign flush_o       = flush_q;

  // ===========================================================================
  // Templates
  // ===========================================================================

  logic      [      ApbDataWidth-1:0] template_read_data;
  template_t                          live_template;
  logic      [TemplateIndexWidth-1:0] push_template_q;

  mtn_template_bank u_template_bank (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .write_en_i    (write && (sel_q == SEL_TEMPLATE_WORD)),
      .write_index_i (template_index_q),
      .write_word_i  (template_word_q),
      .write_data_i  (pwdata_i),
      .commit_en_i   (write && (sel_q == SEL_TEMPLATE_COMMIT)),
      .commit_index_i(template_index_q),
      .read_index_i  (template_index_q),
      .read_word_i   (template_word_q),
      .read_data_o   (template_read_data),
      .live_index_i  (push_template_q),
      .live_o        (live_template)
  );

  // ===========================================================================
  // Completion FIFO
  // ===========================================================================

  logic                         completion_ready;
  logic                         head_valid;
  completion_t                  head_raw;
  completion_t                  head;
  logic        [CountWidth-1:0] completion_count;
  logic                         pop_selected;
  logic                         pop_request;
  logic                         pop_refuse;

  assign pop_selected = write_q && !decode_error_q && (sel_q == SEL_COMPLETION_POP);
  assign pop_request  = access && pop_selected && !error_q;
  assign pop_refuse   = access && pop_selected && error_q;

  mtn_fifo #(
      .Width($bits(completion_t)),
      .Depth(CompletionDepth)
  ) u_completion_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (completion_valid_i),
      .in_ready_o (completion_ready),
      .in_data_i  (completion_i),
      .out_valid_o(head_valid),
      .out_ready_i(pop_request),
      .out_data_o (head_raw),
      .count_o    (completion_count)
  );

  assign head = head_valid ? head_raw : '0;

  // ===========================================================================
  // Push
  // ===========================================================================

  logic  [     TagWidth-1:0] push_tag_q;
  logic  [DeadlineWidth-1:0] push_deadline_q;
  logic  [ AxiAddrWidth-1:0] push_descriptor_q;
  logic                      push_valid_q;
  push_t                     push_q;
  logic  [ReservedWidth-1:0] reserved;
  logic                      push_selected;
  logic                      push_allowed;
  logic                      push_request;
  logic                      push_accept;
  logic                      push_refuse;

  // A push in flight to the queue already holds its reservation
  assign reserved = ReservedWidth'(jobs_outstanding_i) +
                    ReservedWidth'(completion_count) +
                    ReservedWidth'(push_valid_q);

  // The reservation is compared in the setup phase to keep the adders off
  // PSLVERR. Only a push or a pop changes the reserved count, and both are
  // APB accesses, so the result still holds in the access phase.
  logic room_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= 1'b0;
    end else if (setup) begin
      room_q <= (reserved < ReservedWidth'(CompletionDepth));
    end
  end

  // A refused push ends with PSLVERR, so it never reaches the write strobe.
  // The queue only fills through pushes and drain only changes by a write,
  // so a ready seen in the wait state still holds when the push is sent.
  assign push_selected = write_q && !decode_error_q && (sel_q == SEL_PUSH_DESCRIPTOR);
  assign push_allowed  = push_ready_i && room_q;
  assign push_request  = access && push_selected;
  assign push_accept   = push_request && !error_q;
  assign push_refuse   = push_request && error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_template_q   <= '0;
      push_tag_q        <= '0;
      push_deadline_q   <= '0;
      push_descriptor_q <= '0;
    end else if (write) begin
      if (sel_q == SEL_PUSH_CONFIG) begin
        push_template_q <= pwdata_i[TemplateIndexWidth-1:0];
        push_tag_q      <= pwdata_i[PushTagLsb+:TagWidth];
      end
      if (sel_q == SEL_PUSH_DEADLINE) begin
        push_deadline_q <= pwdata_i;
      end
      if (push_accept) begin
        push_descriptor_q <= pwdata_i;
      end
    end
  end

  // The queue takes the push one cycle after the access. The next access is
  // at least two cycles later, so it sees the queue with this job in it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_valid_q <= 1'b0;
    end else begin
      push_valid_q <= push_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_accept) begin
      push_q.tag             <= push_tag_q;
      push_q.template_index  <= push_template_q;
      push_q.tmpl            <= live_template;
      push_q.deadline        <= push_deadline_q;
      push_q.descriptor_addr <= pwdata_i;
    end
  end

  assign push_valid_o = push_valid_q;
  assign push_o       = push_q;

  // ===========================================================================
  // Interrupts
  // ===========================================================================

  logic [IrqBits-1:0] irq_enable_q;
  logic [IrqBits-1:0] irq_status_q;
  logic [IrqBits-1:0] irq_enable_d;
  logic [IrqBits-1:0] irq_status_d;
  logic               irq_q;
  logic [IrqBits-1:0] irq_event;
  logic [IrqBits-1:0] irq_set;
  logic [IrqBits-1:0] irq_clear;
  logic               drained_q;
  logic               quiesced_q;

  always_comb begin
    irq_event                  = '0;
    irq_event[IrqJobDone]      = events_i.job_done;
    irq_event[IrqJobError]     = events_i.job_error;
    irq_event[IrqDescError]    = events_i.desc_error;
    irq_event[IrqReadError]    = events_i.read_error;
    irq_event[IrqWriteError]   = events_i.write_error;
    irq_event[IrqDrained]      = status_i.drained && !drained_q;
    irq_event[IrqQuiesced]     = status_i.quiesced && !quiesced_q;
    irq_event[IrqAbortIgnored] = events_i.abort_ignored;
    irq_event[IrqDeadlineMiss] = events_i.deadline_miss;
  end

  assign irq_set = irq_event | (IrqBits'(push_refuse) << IrqPushRefused);

  assign irq_clear = (write && (sel_q == SEL_IRQ_STATUS)) ? pwdata_i[IrqBits-1:0] : '0;

  // A new event wins over a clear in the same cycle
  assign irq_enable_d = (write && (sel_q == SEL_IRQ_ENABLE)) ? pwdata_i[IrqBits-1:0] : irq_enable_q;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_set;

  // The line leaves its own flop, loaded from the next status and enable, so
  // that it follows them in the same cycle with no gate before the port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= '0;
      irq_status_q <= '0;
      irq_q        <= 1'b0;
      drained_q    <= 1'b0;
      quiesced_q   <= 1'b0;
    end else begin
      irq_enable_q <= irq_enable_d;
      irq_status_q <= irq_status_d;
      irq_q        <= |(irq_status_d & irq_enable_d);
      drained_q    <= status_i.drained;
      quiesced_q   <= status_i.quiesced;
    end
  end

  assign irq_o = irq_q;

  // The FIFO ready is never low by construction and only feeds the check
  // below. Retries and failures are counted from the record instead.
  logic unused_events;
  assign unused_events = ^{completion_ready, events_i.retry, events_i.failure,
                           status_i.outstanding, status_i.running_tag};

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic [CounterWidth-1:0] job_count_q;
  logic [CounterWidth-1:0] error_count_q;
  logic [CounterWidth-1:0] retry_count_q;
  logic [CounterWidth-1:0] failure_count_q;
  logic [CounterWidth-1:0] fallback_count_q;
  logic [CounterWidth-1:0] deadline_miss_count_q;
  logic [CounterWidth-1:0] cov_retry_count_q;
  logic [CounterWidth-1:0] cov_fallback_count_q;

  function automatic logic [CounterWidth-1:0] saturate_add(logic [CounterWidth-1:0] count,
                                                           logic [15:0] step);
    logic [CounterWidth:0] sum;
    sum = {1'b0, count} + (CounterWidth + 1)'(step);
    return sum[CounterWidth] ? '1 : sum[CounterWidth-1:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_count_q     <= '0;
      error_count_q   <= '0;
      retry_count_q   <= '0;
      failure_count_q <= '0;
    end else if (completion_valid_i) begin
      job_count_q     <= saturate_add(job_count_q, 16'd1);
      error_count_q   <= saturate_add(error_count_q, 16'(completion_i.status != JOB_OK));
      retry_count_q   <= saturate_add(retry_count_q, completion_i.retries);
      failure_count_q <= saturate_add(failure_count_q, completion_i.failures);
    end
  end

  // Group fallbacks and covariance events arrive apart from the records
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fallback_count_q      <= '0;
      deadline_miss_count_q <= '0;
      cov_retry_count_q     <= '0;
      cov_fallback_count_q  <= '0;
    end else begin
      fallback_count_q      <= saturate_add(fallback_count_q, 16'(events_i.fallback));
      deadline_miss_count_q <= saturate_add(deadline_miss_count_q, 16'(events_i.deadline_miss));
      cov_retry_count_q     <= saturate_add(cov_retry_count_q, 16'(events_i.cov_retry));
      cov_fallback_count_q  <= saturate_add(cov_fallback_count_q, 16'(events_i.cov_fallback));
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  // A read returns the state of its wait state, decoded from the address
  // registered in the setup phase. QUEUED also counts a push on its way to
  // the queue, so it never depends on the spacing of accesses. IRQ_STATUS
  // reads with the events of the wait state already set, which is its value
  // in the completing cycle.
  logic [ApbDataWidth-1:0] low_words   [LowWords];
  logic [ApbDataWidth-1:0] read_word;
  logic                    error_d;
  logic [ApbDataWidth-1:0] read_data_q;
  logic [             4:0] queued;

  assign queued = 5'(status_i.queue_count) + 5'(push_valid_q);

  // Registers below 0x080, indexed by the word address
  always_comb begin
    for (int word = 0; word < LowWords; word++) begin
      low_words[word] = '0;
    end

    low_words[RegId[6:2]] = IdValue;
    low_words[RegVersion[6:2]] = VersionValue;

    low_words[RegCtrl[6:2]][CtrlDrainBit] = drain_q;
    low_words[RegCtrl[6:2]][CtrlQuiesceBit] = quiesce_q;

    low_words[RegStatus[6:2]][StatusBusyBit] = status_i.busy;
    low_words[RegStatus[6:2]][StatusDrainedBit] = status_i.drained;
    low_words[RegStatus[6:2]][StatusQuiescedBit] = status_i.quiesced;
    low_words[RegStatus[6:2]][StatusQueuedLsb+:$bits(queued)] = queued;
    low_words[RegStatus[6:2]][StatusReservedLsb+:ReservedWidth] = reserved;

    low_words[RegIrqEnable[6:2]] = ApbDataWidth'(irq_enable_q);
    low_words[RegIrqStatus[6:2]] = ApbDataWidth'(irq_status_q | irq_event);
    low_words[RegSampleLead[6:2]] = ApbDataWidth'(sample_lead_q);
    low_words[RegEstimateLead[6:2]] = {lead_neumann_q, lead_cholesky_q};

    low_words[RegPushConfig[6:2]][TemplateIndexWidth-1:0] = push_template_q;
    low_words[RegPushConfig[6:2]][PushTagLsb+:TagWidth] = push_tag_q;
    low_words[RegPushDeadline[6:2]] = push_deadline_q;
    low_words[RegPushDescriptor[6:2]] = push_descriptor_q;

    low_words[RegCompletionCount[6:2]] = ApbDataWidth'(completion_count);
    low_words[RegCompletionWord0[6:2]] = {head.flags, head.status, head.tag};
    low_words[RegCompletionWord1[6:2]] = ApbDataWidth'(head.groups);
    low_words[RegCompletionWord2[6:2]] = {head.failures, head.retries};

    low_words[RegJobCount[6:2]] = job_count_q;
    low_words[RegErrorCount[6:2]] = error_count_q;
    low_words[RegRetryCount[6:2]] = retry_count_q;
    low_words[RegFailureCount[6:2]] = failure_count_q;
    low_words[RegFallbackCount[6:2]] = fallback_count_q;
    low_words[RegDeadlineMissCount[6:2]] = deadline_miss_count_q;
    low_words[RegCovRetryCount[6:2]] = cov_retry_count_q;
    low_words[RegCovFallbackCount[6:2]] = cov_fallback_count_q;

    low_words[RegIrcLead[6:2]] = {irc_lead_neumann_q, irc_lead_cholesky_q};
    low_words[RegFactorLead[6:2]] = ApbDataWidth'(factor_lead_q);
  end

  // Write-only and unmapped words are kept out by the setup-phase decode
  always_comb begin
    read_word = '0;
    if (low_read_q) begin
      read_word = low_words[low_index_q];
    end else if (!write_q && (sel_q == SEL_TEMPLATE_WORD)) begin
      read_word = template_read_data;
    end
  end

  assign error_d = decode_error_q || (push_selected && !push_allowed) ||
                   (pop_selected && !head_valid);

  // PSLVERR is low outside the completing cycle. PRDATA is loaded in the
  // wait state of every access, and is zero after a write or a refused read.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q     <= 1'b0;
      read_data_q <= '0;
    end else begin
      error_q <= respond && error_d;
      if (respond) begin
        read_data_q <= read_word;
      end
    end
  end

  assign prdata_o  = read_data_q;
  assign pslverr_o = error_q;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `MTN_ASSERT(completion_never_full, completion_valid_i |-> completion_ready)
  `MTN_ASSERT(reserved_in_range, reserved <= ReservedWidth'(CompletionDepth))
  `MTN_ASSERT(reserved_steady, (respond || access) |-> (reserved == $past(reserved)))
  `MTN_ASSERT(push_taken, push_valid_o |-> push_ready_i)
  `MTN_ASSERT(apb_enable_after_setup, (psel_i && penable_i) |-> $past(psel_i))
  `MTN_ASSERT_HANDSHAKE(push, push_valid_o, push_ready_i, push_o)
  `MTN_ASSERT(pwrite_held, (psel_i && penable_i) |-> (pwrite_i == write_q))
  `MTN_ASSERT(refusal_flagged, (push_refuse || pop_refuse) |-> pslverr_o)
  `MTN_ASSERT(pop_not_empty, pop_request |-> head_valid)
  `MTN_ASSERT(pready_after_wait, pready_o |-> $past(respond))
  `MTN_ASSERT(one_wait_state, respond |=> pready_o)
  `MTN_ASSERT(access_addr_held, (psel_i && penable_i && ready_q) |-> $stable(paddr_i))
  `MTN_ASSERT(access_data_held, (psel_i && penable_i && ready_q) |-> $stable(pwdata_i))
  `MTN_ASSERT(push_ready_held, access && push_selected && !error_q |-> push_ready_i)
  `MTN_ASSERT_KNOWN(pslverr_known, pslverr_o)
  `MTN_ASSERT_KNOWN(prdata_known, prdata_o)
  `MTN_ASSERT_KNOWN(irq_known, irq_o)
  `MTN_COVER(cover_push_refused, push_refuse)
  `MTN_COVER(cover_pop_empty, pop_refuse)
  `MTN_ASSERT(deadline_miss_with_record, events_i.deadline_miss |-> completion_valid_i)
  `MTN_COVER(cover_reserved_full, reserved == ReservedWidth'(CompletionDepth))
  `MTN_COVER(cover_abort_ignored, events_i.abort_ignored)
  `MTN_COVER(cover_flush, flush_o)

  // ===========================================================================
  // Record order and push forwarding
  // ===========================================================================

  // The proof asserts the same rules on a watched record, so each is also a
  // single expression here.
`ifndef SYNTHESIS
  localparam int unsigned SlotWidth = $clog2(CompletionDepth);

  logic        [CountWidth-1:0] record_written_q;
  logic        [CountWidth-1:0] record_popped_q;
  completion_t                  record_copy_q    [CompletionDepth];
  logic                         record_pop;
  logic                         record_in_order;
  logic        [  TagWidth-1:0] accepted_tag_q;

  assign record_pop = pop_request && head_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_written_q <= '0;
      record_popped_q  <= '0;
      accepted_tag_q   <= '0;
    end else begin
      if (completion_valid_i) begin
        record_written_q <= record_written_q + 1'b1;
      end
      if (record_pop) begin
        record_popped_q <= record_popped_q + 1'b1;
      end
      if (push_accept) begin
        accepted_tag_q <= push_tag_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (completion_valid_i) begin
      record_copy_q[record_written_q[SlotWidth-1:0]] <= completion_i;
    end
  end

  assign record_in_order = !record_pop || head_raw == record_copy_q[record_popped_q[SlotWidth-1:0]];
`endif

  // Records leave in the order they were written, each once
  `MTN_ASSERT(completion_in_order, record_in_order)
  `MTN_ASSERT(completion_pops_written, record_pop |-> record_written_q != record_popped_q)

  // A push reaches the scheduler once, after its accepted access, with its tag
  `MTN_ASSERT(push_after_accept, push_valid_o |-> $past(push_accept))
  `MTN_ASSERT(push_tag_kept, push_valid_o |-> push_o.tag == accepted_tag_q)

endmodule
