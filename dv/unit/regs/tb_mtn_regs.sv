// =============================================================================
// tb_mtn_regs.sv
// Register file and scheduler unit testbench
// =============================================================================

module tb;

  import mtn_pkg::*;

  localparam realtime ClockPeriod = 2ns;
  localparam int Timeout = 2_000_000;

  // ===========================================================================
  // Register offsets, written out again to check the map
  // ===========================================================================

  localparam bit [11:0] AddrId = 12'h000;
  localparam bit [11:0] AddrVersion = 12'h004;
  localparam bit [11:0] AddrCtrl = 12'h008;
  localparam bit [11:0] AddrStatus = 12'h00C;
  localparam bit [11:0] AddrIrqEnable = 12'h010;
  localparam bit [11:0] AddrIrqStatus = 12'h014;
  localparam bit [11:0] AddrSampleLead = 12'h018;
  localparam bit [11:0] AddrEstLead = 12'h01C;
  localparam bit [11:0] AddrPushConfig = 12'h020;
  localparam bit [11:0] AddrPushDead = 12'h024;
  localparam bit [11:0] AddrPushDesc = 12'h028;
  localparam bit [11:0] AddrAbort = 12'h02C;
  localparam bit [11:0] AddrCplCount = 12'h030;
  localparam bit [11:0] AddrCplWord0 = 12'h034;
  localparam bit [11:0] AddrCplWord1 = 12'h038;
  localparam bit [11:0] AddrCplWord2 = 12'h03C;
  localparam bit [11:0] AddrCplPop = 12'h040;
  localparam bit [11:0] AddrJobCount = 12'h044;
  localparam bit [11:0] AddrErrorCount = 12'h048;
  localparam bit [11:0] AddrRetryCount = 12'h04C;
  localparam bit [11:0] AddrFailCount = 12'h050;
  localparam bit [11:0] AddrFallbackCount = 12'h054;
  localparam bit [11:0] AddrDeadlineCount = 12'h058;
  localparam bit [11:0] AddrCovRetryCount = 12'h05C;
  localparam bit [11:0] AddrCovFallbackCount = 12'h060;
  localparam bit [11:0] AddrIrcLead = 12'h064;
  localparam bit [11:0] AddrFactorLead = 12'h068;

  localparam int IrqJobDone = 0;
  localparam int IrqJobError = 1;
  localparam int IrqPushRefused = 2;
  localparam int IrqDescError = 3;
  localparam int IrqReadError = 4;
  localparam int IrqWriteError = 5;
  localparam int IrqDrained = 6;
  localparam int IrqQuiesced = 7;
  localparam int IrqAbortIgnored = 8;
  localparam int IrqDeadlineMiss = 9;
  localparam bit [31:0] IrqAll = 32'h3FF;

  localparam bit [3:0] StatusOk = 4'd0;
  localparam bit [3:0] StatusDescError = 4'd1;
  localparam bit [3:0] StatusBusError = 4'd2;
  localparam bit [3:0] StatusAborted = 4'd3;
  localparam bit [3:0] StatusDeadline = 4'd4;
  localparam bit [3:0] StatusFlushed = 4'd5;
  localparam int RetireBound = 20;

  localparam int TemplateWords = 9;

  typedef bit [TemplateWords-1:0][31:0] words_t;

  typedef struct {
    bit [11:0] first;
    bit [11:0] count;
    bit [3:0]  symbols;
    bit [31:0] sample_base;
    bit [31:0] sample_stride;
    bit [31:0] estimate_base;
    bit [31:0] group_stride;
    bit [31:0] output_base;
    bit [31:0] output_stride;
    bit [31:0] report_base;
    bit [31:0] covariance_base;
    bit [31:0] span_stride;
  } desc_fields_t;

  // A record may have any status in allowed. runs is checked unless
  // runs_any is set, and late_flag is the expected flag 5.
  typedef struct {
    bit [15:0]    tag;
    bit [15:0]    allowed;
    bit           runs;
    bit           runs_any;
    bit           late_flag;
    bit [31:0]    deadline;
    longint       push_cycle;
    words_t       tmpl;
    desc_fields_t desc;
  } expect_t;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n;

  always #(ClockPeriod / 2) clk = ~clk;

  logic                             psel = 1'b0;
  logic                             penable = 1'b0;
  logic                             pwrite = 1'b0;
  logic          [            11:0] paddr = '0;
  logic          [            31:0] pwdata = '0;
  logic                             pready;
  logic          [            31:0] prdata;
  logic                             pslverr;

  logic                             push_valid;
  push_t                            push;
  logic                             push_ready;
  logic          [             5:0] jobs_outstanding;
  ctrl_t                            ctrl;
  logic                             abort_valid;
  logic          [    TagWidth-1:0] abort_tag;
  logic                             flush;
  logic                             completion_valid;
  completion_t                      completion;
  sched_status_t                    sched_status;
  events_t                          events;
  logic                             irq;

  logic                             desc_req_valid;
  logic          [AxiAddrWidth-1:0] desc_req_addr;
  logic                             desc_req_ready;
  logic                             desc_rsp_valid;
  logic          [AxiDataWidth-1:0] desc_rsp_data;
  logic                             desc_rsp_error;
  logic                             job_start;
  logic                             job_active;
  logic                             job_abort;
  logic                             job_clear;
  job_ctx_t                         job_ctx;
  logic                             dma_idle;
  logic                             abort_done;
  logic                             write_idle;
  logic                             read_error;
  logic                             write_error;
  logic                             output_done;
  logic                             group_event_valid;
  group_flags_t                     group_event_flags;
  logic                             cov_retry;

  mtn_registers u_registers (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .psel_i            (psel),
      .penable_i         (penable),
      .pwrite_i          (pwrite),
      .paddr_i           (paddr),
      .pwdata_i          (pwdata),
      .pstrb_i           (4'hF),
      .pprot_i           (3'b000),
      .pready_o          (pready),
      .prdata_o          (prdata),
      .pslverr_o         (pslverr),
      .push_valid_o      (push_valid),
      .push_o            (push),
      .push_ready_i      (push_ready),
      .jobs_outstanding_i(jobs_outstanding),
      .ctrl_o            (ctrl),
      .abort_valid_o     (abort_valid),
      .abort_tag_o       (abort_tag),
      .flush_o           (flush),
      .completion_valid_i(completion_valid),
      .completion_i      (completion),
      .status_i          (sched_status),
      .events_i          (events),
      .irq_o             (irq)
  );

  mtn_scheduler u_scheduler (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .push_valid_i       (push_valid),
      .push_i             (push),
      .push_ready_o       (push_ready),
      .jobs_outstanding_o (jobs_outstanding),
      .ctrl_i             (ctrl),
      .abort_valid_i      (abort_valid),
      .abort_tag_i        (abort_tag),
      .flush_i            (flush),
      .desc_req_valid_o   (desc_req_valid),
      .desc_req_addr_o    (desc_req_addr),
      .desc_req_ready_i   (desc_req_ready),
      .desc_rsp_valid_i   (desc_rsp_valid),
      .desc_rsp_data_i    (desc_rsp_data),
      .desc_rsp_error_i   (desc_rsp_error),
      .job_start_o        (job_start),
      .job_active_o       (job_active),
      .job_abort_o        (job_abort),
      .job_clear_o        (job_clear),
      .job_ctx_o          (job_ctx),
      .dma_idle_i         (dma_idle),
      .abort_done_i       (abort_done),
      .write_idle_i       (write_idle),
      .read_error_i       (read_error),
      .write_error_i      (write_error),
      .output_done_i      (output_done),
      .group_event_valid_i(group_event_valid),
      .group_event_flags_i(group_event_flags),
      .cov_retry_i        (cov_retry),
      .completion_valid_o (completion_valid),
      .completion_o       (completion),
      .status_o           (sched_status),
      .events_o           (events)
  );

  // ===========================================================================
  // Error count
  // ===========================================================================

  int errors = 0;

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      $error("check failed: %s", message);
    end
  endtask

  // ===========================================================================
  // APB BFM
  // ===========================================================================

  task automatic apb_access(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                            output bit [31:0] rdata, output bit error);
    int waits;
    waits = 0;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    while (!pready) begin
      waits++;
      @(posedge clk);
    end
    rdata = prdata;
    error = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
    check(waits == 1, $sformatf("one wait state at 0x%03h, got %0d", addr, waits));
  endtask

  task automatic apb_write(input bit [11:0] addr, input bit [31:0] data,
                           input bit expect_error = 1'b0);
    bit [31:0] rdata;
    bit        error;
    apb_access(1'b1, addr, data, rdata, error);
    check(error == expect_error, $sformatf(
          "write 0x%03h pslverr %0d, expected %0d", addr, error, expect_error));
  endtask

  task automatic apb_read(input bit [11:0] addr, output bit [31:0] data,
                          input bit expect_error = 1'b0);
    bit error;
    apb_access(1'b0, addr, 32'h0, data, error);
    check(error == expect_error, $sformatf(
          "read 0x%03h pslverr %0d, expected %0d", addr, error, expect_error));
  endtask

  task automatic apb_expect(input bit [11:0] addr, input bit [31:0] expected,
                            input bit [31:0] mask = 32'hFFFF_FFFF);
    bit [31:0] data;
    apb_read(addr, data);
    check((data & mask) == (expected & mask), $sformatf(
          "read 0x%03h = 0x%08h, expected 0x%08h", addr, data & mask, expected & mask));
  endtask

  // ===========================================================================
  // Descriptor port stub
  // ===========================================================================

  bit [511:0] desc_mem              [bit [31:0]];
  bit         desc_bad              [bit [31:0]];
  int         desc_fetches = 0;
  bit [ 31:0] desc_last_addr;
  bit         desc_pending;
  int         desc_delay;
  bit         force_dma_busy = 1'b0;
  bit         desc_hold = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_req_ready <= 1'b0;
      desc_rsp_valid <= 1'b0;
      desc_rsp_data  <= '0;
      desc_rsp_error <= 1'b0;
      desc_pending   <= 1'b0;
      desc_delay     <= 0;
    end else begin
      desc_rsp_valid <= 1'b0;
      desc_rsp_error <= 1'b0;
      desc_req_ready <= !desc_pending && !desc_hold && ($urandom_range(0, 3) != 0);
      if (desc_req_valid && desc_req_ready) begin
        desc_pending   <= 1'b1;
        desc_req_ready <= 1'b0;
        desc_delay     <= $urandom_range(2, 8);
        desc_last_addr <= desc_req_addr;
        desc_fetches   <= desc_fetches + 1;
      end else if (desc_pending) begin
        if (desc_delay == 0) begin
          desc_pending   <= 1'b0;
          desc_rsp_valid <= 1'b1;
          desc_rsp_data  <= desc_mem.exists(desc_last_addr) ? desc_mem[desc_last_addr] : '0;
          desc_rsp_error <= desc_bad.exists(desc_last_addr);
        end else begin
          desc_delay <= desc_delay - 1;
        end
      end
    end
  end

  // ===========================================================================
  // Datapath stub
  // ===========================================================================

  bit        hold_jobs = 1'b0;
  bit [15:0] read_error_tag;
  bit [15:0] write_error_tag;
  bit        read_error_armed = 1'b0;
  bit        write_error_armed = 1'b0;
  bit        running;
  int        groups_sent;
  int        tail;
  bit        done_sent;
  bit        aborting;
  int        abort_wait;
  int        abort_delay_max = 40;

  // The bus is quiet once the job has stopped, and an abort takes a random
  // time to collect its outstanding bursts
  assign abort_done = !running;

  function automatic group_flags_t group_pattern(int group);
    group_flags_t flags;
    flags           = '0;
    flags.mode      = INV_CHOLESKY;
    flags.retries   = (group % 5 == 2) ? 2'd1 : ((group % 7 == 3) ? 2'd2 : 2'd0);
    flags.failed    = (group % 13 == 12);
    flags.divergent = (group % 17 == 16);
    flags.fallback  = (group % 19 == 18);
    return flags;
  endfunction

  // Covariance flags of an IRC job's group, by span. Tag bit 0 lets odd
  // spans be retried and tag bit 1 lets every third span fail, so the
  // tests choose the flags of a job by its tag.
  function automatic group_flags_t irc_pattern(int group, job_ctx_t ctx);
    group_flags_t flags;
    int           span;
    flags = group_pattern(group);
    if (ctx.tmpl.irc_enable) begin
      span              = group / ((ctx.tmpl.span_length == 0) ? 1 : int'(ctx.tmpl.span_length));
      flags.cov_retried = ctx.tag[0] && (span % 2 == 1);
      flags.cov_failed  = ctx.tag[1] && (span % 3 == 2);
    end
    return flags;
  endfunction

  // Covariance retry pulses at random while an IRC job runs or aborts,
  // back to back at times
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cov_retry <= 1'b0;
    end else begin
      cov_retry <= running && job_ctx.tmpl.irc_enable && ($urandom_range(0, 3) == 0);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running           <= 1'b0;
      groups_sent       <= 0;
      tail              <= 0;
      done_sent         <= 1'b0;
      group_event_valid <= 1'b0;
      group_event_flags <= '0;
      output_done       <= 1'b0;
      write_idle        <= 1'b1;
      dma_idle          <= 1'b1;
      read_error        <= 1'b0;
      write_error       <= 1'b0;
      aborting          <= 1'b0;
      abort_wait        <= 0;
    end else begin
      group_event_valid <= 1'b0;
      output_done <= 1'b0;
      read_error <= 1'b0;
      write_error <= 1'b0;
      dma_idle          <= !running && !desc_pending && !force_dma_busy &&
                           !(desc_req_valid && desc_req_ready);
      if (job_start) begin
        running     <= 1'b1;
        groups_sent <= 0;
        done_sent   <= 1'b0;
        tail        <= 4;
        write_idle  <= 1'b0;
        dma_idle    <= 1'b0;
      end else if (running && job_abort) begin
        dma_idle <= 1'b0;
        if (!aborting) begin
          aborting   <= 1'b1;
          abort_wait <= $urandom_range(0, abort_delay_max);
        end else if (abort_wait == 0) begin
          aborting   <= 1'b0;
          running    <= 1'b0;
          write_idle <= 1'b1;
        end else begin
          abort_wait <= abort_wait - 1;
        end
      end else if (running) begin
        dma_idle <= 1'b0;
        if (groups_sent < int'(job_ctx.group_count)) begin
          group_event_valid <= 1'b1;
          group_event_flags <= irc_pattern(groups_sent, job_ctx);
          groups_sent       <= groups_sent + 1;
          if (groups_sent == 1 && read_error_armed && job_ctx.tag == read_error_tag) begin
            read_error <= 1'b1;
          end
          if (groups_sent == 2 && write_error_armed && job_ctx.tag == write_error_tag) begin
            write_error <= 1'b1;
          end
        end else if (!done_sent && !hold_jobs) begin
          output_done <= 1'b1;
          done_sent   <= 1'b1;
        end else if (done_sent) begin
          if (tail == 0) begin
            write_idle <= 1'b1;
            running    <= 1'b0;
          end else begin
            tail <= tail - 1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Encoding helpers
  // ===========================================================================

  function automatic bit [31:0] word0(bit direction, bit [1:0] antennas, bit [4:0] layers,
                                      bit [3:0] group_size, bit [2:0] mode, bit [1:0] terms = 2'd2,
                                      bit fallback = 1'b0, bit flag_only = 1'b0);
    return {13'd0, flag_only, fallback, terms, mode, group_size, layers, antennas, direction};
  endfunction

  function automatic words_t make_template(bit [1:0] antennas, bit [4:0] layers,
                                           bit [3:0] group_size, bit [31:0] modulation, int seed);
    words_t words;
    words[0] = word0(1'b0, antennas, layers, group_size, 3'd2, 2'd3, seed[0], seed[1]);
    words[1] = modulation;
    words[2] = 32'h0000_4000 + 32'(seed);
    words[3] = 32'h0012_3400 + 32'(seed * 7);
    words[4] = {16'h0800 + 16'(seed), 16'h0100 + 16'(seed)};
    words[5] = {16'h2000 + 16'(seed), 16'h0180 + 16'(seed)};
    words[6] = 32'h0000_0100 + 32'(seed * 3);
    words[7] = 32'hA500_0000 + 32'(seed);
    // IRC off, with the other bits of word 8 set, which must be ignored
    words[8] = {16'h3000 + 16'(seed), 3'(seed), 5'(seed), 7'(seed * 3), 1'b0};
    return words;
  endfunction

  function automatic words_t irc_template(words_t words, bit [4:0] span_length,
                                          bit [15:0] cov_load_step);
    words[8] = {cov_load_step, 3'd0, span_length, 7'd0, 1'b1};
    return words;
  endfunction

  function automatic desc_fields_t make_desc(bit [11:0] first, bit [11:0] count, bit [3:0] symbols,
                                             int seed);
    desc_fields_t desc;
    desc.first         = first;
    desc.count         = count;
    desc.symbols       = symbols;
    desc.sample_base   = 32'h1000_0000 + 32'(seed) * 32'h1_0000;
    desc.sample_stride = 32'h0003_3CC0;
    desc.estimate_base = 32'h2000_0000 + 32'(seed) * 32'h1_0000;
    desc.group_stride  = 32'h0000_1000;
    desc.output_base   = 32'h3000_0000 + 32'(seed) * 32'h1_0000;
    desc.output_stride = 32'h0001_9980;
    desc.report_base   = 32'h4000_0000 + 32'(seed) * 32'h1_0000;
    // Ten 1,024-byte spans of N = 16 apart
    desc.covariance_base = 32'h5000_0000 + 32'(seed) * 32'h1_0000;
    desc.span_stride     = 32'h0000_2800;
    return desc;
  endfunction

  function automatic bit [511:0] desc_beat(desc_fields_t desc);
    bit [511:0] beat;
    beat          = '0;
    beat[31:0]    = {4'h0, desc.count, 4'h0, desc.first};
    beat[63:32]   = {28'h0, desc.symbols};
    beat[95:64]   = desc.sample_base;
    beat[127:96]  = desc.sample_stride;
    beat[159:128] = desc.estimate_base;
    beat[191:160] = desc.group_stride;
    beat[223:192] = desc.output_base;
    beat[255:224] = desc.output_stride;
    beat[287:256] = desc.report_base;
    beat[319:288] = desc.covariance_base;
    beat[351:320] = desc.span_stride;
    // Reserved words carry junk, which must be ignored
    beat[511:352] = {5{32'hDEAD_BEEF}};
    return beat;
  endfunction

  // Status that the interface specification gives for a job
  function automatic bit [3:0] expected_status(words_t tmpl, desc_fields_t desc,
                                               bit [31:0] desc_addr, bit [15:0] tag);
    int antennas;
    int layers;
    int group_size;
    int mode;
    int span_length;
    bit desc_ok;
    bit irc_ok;
    antennas   = int'(tmpl[0][2:1]);
    layers     = int'(tmpl[0][7:3]);
    group_size = int'(tmpl[0][11:8]);
    mode       = int'(tmpl[0][14:12]);
    span_length = int'(tmpl[8][12:8]);
    if (desc_addr[5:0] != 0) return 4'd1;
    if (desc_bad.exists(desc_addr)) return 4'd2;
    desc_ok = (desc.count >= 1) && (int'(desc.first) + int'(desc.count) <= 3276) &&
              (desc.symbols >= 1) && (desc.symbols <= 14) &&
              (desc.sample_base[5:0] == 0) && (desc.sample_stride[5:0] == 0) &&
              (desc.estimate_base[5:0] == 0) && (desc.group_stride[5:0] == 0) &&
              (desc.output_base[5:0] == 0) && (desc.output_stride[5:0] == 0) &&
              (desc.report_base[5:0] == 0) &&
              (antennas <= 2) && (layers >= 1) && (layers <= 16) &&
              (layers <= (16 << antennas)) && (group_size >= 2) && (group_size <= 12) &&
              (mode <= 3);
    irc_ok = !tmpl[8][0] ||
             ((tmpl[0][0] == 1'b0) && (span_length >= 1) && (span_length <= 16) &&
              (desc.covariance_base[5:0] == 0) && (desc.span_stride[5:0] == 0));
    if (!desc_ok || !irc_ok) return 4'd1;
    if ((read_error_armed && tag == read_error_tag) ||
        (write_error_armed && tag == write_error_tag)) begin
      return 4'd2;
    end
    return 4'd0;
  endfunction

  // ===========================================================================
  // Job monitor and scoreboard
  // ===========================================================================

  expect_t        expect_q                    [ $];
  job_ctx_t       last_ctx;
  bit             started_since_record = 1'b0;
  int             starts = 0;
  int             records = 0;
  bit       [7:0] last_job_id;
  bit             have_job_id = 1'b0;
  longint         model_jobs = 0;
  longint         model_errors = 0;
  longint         model_retries = 0;
  longint         model_failures = 0;
  longint         model_fallbacks = 0;
  longint         model_deadline_misses = 0;
  longint         model_cov_retries = 0;
  longint         model_cov_fallbacks = 0;
  longint         cycle = 0;
  longint         abort_access_cycle = -1;
  longint         abort_start_cycle = -1;
  longint         abort_done_cycle = -1;
  longint         last_fetch_cycle = -1;
  int             status_seen                 [16];
  longint         flush_access_cycle = -1;
  longint         fetch_request_cycle = -1;
  longint         record_cycle                [bit  [15:0]];
  bit       [3:0] record_status               [bit  [15:0]];
  bit             taken                       [bit  [15:0]];

  // Group events seen for the running job
  int             seen_groups;
  int             seen_retries;
  int             seen_failures;
  bit       [7:0] seen_flags;

  task automatic check_ctx(expect_t exp, job_ctx_t ctx);
    int groups;
    int last;
    int bytes;
    int layers;
    int size;
    layers = int'(exp.tmpl[0][7:3]);
    size   = int'(exp.tmpl[0][11:8]);
    groups = (int'(exp.desc.count) + size - 1) / size;
    last   = int'(exp.desc.count) - (groups - 1) * size;
    bytes  = 0;
    for (int m = 0; m < layers; m++) begin
      bytes += 2 * int'(exp.tmpl[1][2*m+:2]) + 2;
    end
    check(ctx.tag == exp.tag, $sformatf("ctx tag %h exp %h", ctx.tag, exp.tag));
    check(ctx.tmpl.direction == exp.tmpl[0][0], "ctx direction");
    check(ctx.tmpl.antennas == exp.tmpl[0][2:1], "ctx antennas");
    check(ctx.tmpl.layers == exp.tmpl[0][7:3], "ctx layers");
    check(ctx.tmpl.group_size == exp.tmpl[0][11:8], "ctx group size");
    check(ctx.tmpl.inverse_mode == exp.tmpl[0][14:12], "ctx inverse mode");
    check(ctx.tmpl.neumann_terms == exp.tmpl[0][16:15], "ctx neumann terms");
    check(ctx.tmpl.fallback_enable == exp.tmpl[0][17], "ctx fallback");
    check(ctx.tmpl.deadline_flag_only == exp.tmpl[0][18], "ctx flag only");
    for (int m = 0; m < 16; m++) begin
      check(ctx.tmpl.modulation[m] == exp.tmpl[1][2*m+:2], "ctx modulation");
    end
    // Downlink jobs run with Es = 1.0 whatever word 2 holds
    check(ctx.tmpl.es == (exp.tmpl[0][0] ? 16'h8000 : exp.tmpl[2][15:0]), "ctx es");
    check(ctx.tmpl.noise == exp.tmpl[3], "ctx noise");
    check(ctx.tmpl.load_step == exp.tmpl[4][15:0], "ctx load step");
    check(ctx.tmpl.mu_min == exp.tmpl[4][31:16], "ctx mu min");
    check(ctx.tmpl.neumann_level == exp.tmpl[5][15:0], "ctx neumann level");
    check(ctx.tmpl.neumann_tau == exp.tmpl[5][31:16], "ctx neumann tau");
    check(ctx.tmpl.llr_scale == exp.tmpl[6][15:0], "ctx llr scale");
    check(ctx.tmpl.power_target == exp.tmpl[7], "ctx power target");
    check(ctx.tmpl.irc_enable == exp.tmpl[8][0], "ctx irc enable");
    check(ctx.tmpl.span_length == exp.tmpl[8][12:8], "ctx span length");
    check(ctx.tmpl.cov_load_step == exp.tmpl[8][31:16], "ctx covariance load step");
    check(ctx.desc.first_subcarrier == exp.desc.first, "ctx first subcarrier");
    check(ctx.desc.subcarrier_count == exp.desc.count, "ctx subcarrier count");
    check(ctx.desc.symbol_count == exp.desc.symbols, "ctx symbols");
    check(ctx.desc.sample_base == exp.desc.sample_base, "ctx sample base");
    check(ctx.desc.sample_stride == exp.desc.sample_stride, "ctx sample stride");
    check(ctx.desc.estimate_base == exp.desc.estimate_base, "ctx estimate base");
    check(ctx.desc.group_stride == exp.desc.group_stride, "ctx group stride");
    check(ctx.desc.output_base == exp.desc.output_base, "ctx output base");
    check(ctx.desc.output_stride == exp.desc.output_stride, "ctx output stride");
    check(ctx.desc.report_base == exp.desc.report_base, "ctx report base");
    check(ctx.desc.covariance_base == exp.desc.covariance_base, "ctx covariance base");
    check(ctx.desc.span_stride == exp.desc.span_stride, "ctx span stride");
    check(int'(ctx.antenna_count) == (16 << int'(exp.tmpl[0][2:1])), "ctx antenna count");
    check(int'(ctx.group_count) == groups, $sformatf(
          "ctx group count %0d exp %0d (K %0d S %0d)", ctx.group_count, groups, exp.desc.count, size
          ));
    check(
        int'(ctx.last_group_size) == last, $sformatf(
        "ctx last group %0d exp %0d (K %0d S %0d)", ctx.last_group_size, last, exp.desc.count, size
        ));
    check(int'(ctx.record_bytes) == bytes, $sformatf(
          "ctx record bytes %0d exp %0d", ctx.record_bytes, bytes));
  endtask

  longint push_cycles[bit [15:0]];

  function automatic longint expect_push_cycle(bit [15:0] tag);
    return push_cycles.exists(tag) ? push_cycles[tag] : -1;
  endfunction

  function automatic int find_expect(bit [15:0] tag);
    foreach (expect_q[i]) begin
      if (expect_q[i].tag == tag) return i;
    end
    return -1;
  endfunction

  // Cycles are counted at the rising edge that samples them
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      // Push and abort accesses
      if (psel && penable && pready && pwrite && !pslverr && (paddr == AddrPushDesc)) begin
        if (expect_q.size() != 0) begin
          expect_q[$].push_cycle       = cycle;
          push_cycles[expect_q[$].tag] = cycle;
        end
      end
      if (psel && penable && pready && pwrite && (paddr == AddrAbort)) abort_access_cycle = cycle;
      if (job_abort && (abort_start_cycle < abort_access_cycle)) abort_start_cycle = cycle;
      if (job_abort && abort_done) abort_done_cycle = cycle;
      if (desc_req_valid && desc_req_ready) last_fetch_cycle = cycle;
      if (psel && penable && pready && pwrite && (paddr == AddrCtrl) && pwdata[2]) begin
        flush_access_cycle = cycle;
      end
      if (desc_req_valid && (fetch_request_cycle < abort_done_cycle)) fetch_request_cycle = cycle;
      if (sched_status.busy) taken[sched_status.running_tag] = 1'b1;

      if (job_start) begin
        starts++;
        started_since_record = 1'b1;
        seen_groups          = 0;
        seen_retries         = 0;
        seen_failures        = 0;
        seen_flags           = '0;
        check(desc_last_addr[5:0] == 0, "job started after a fetch");
        if (have_job_id) begin
          check(job_ctx.job_id == last_job_id + 8'd1, "job id increments");
        end
        last_job_id = job_ctx.job_id;
        have_job_id = 1'b1;
        last_ctx    = job_ctx;
      end
      if (group_event_valid) begin
        seen_groups++;
        seen_retries += int'(group_event_flags.retries);
        seen_failures += int'(group_event_flags.failed);
        seen_flags[0] |= (group_event_flags.retries != 0);
        seen_flags[1] |= group_event_flags.failed;
        seen_flags[2] |= group_event_flags.failed;
        seen_flags[3] |= group_event_flags.divergent;
        seen_flags[4] |= group_event_flags.fallback;
        seen_flags[6] |= group_event_flags.cov_retried;
        seen_flags[7] |= group_event_flags.cov_failed;
        model_fallbacks += longint'(group_event_flags.fallback);
        model_cov_fallbacks += longint'(group_event_flags.cov_failed);
      end
      if (cov_retry) model_cov_retries++;
      if (completion_valid) begin
        expect_t        exp;
        int             index;
        int             groups;
        int             retries;
        int             failures;
        bit             own;
        bit      [11:0] flags;
        records++;
        status_seen[completion.status]++;
        record_cycle[completion.tag]  = cycle;
        record_status[completion.tag] = completion.status;
        index                         = find_expect(completion.tag);
        check(index >= 0, $sformatf("record with tag %h without an expected job", completion.tag));
        // The running job's record comes with its clear, a queue retirement never
        own = started_since_record && (completion.tag == last_ctx.tag) && job_clear;
        if (index >= 0) begin
          exp = expect_q[index];
          expect_q.delete(index);
          check(exp.allowed[completion.status], $sformatf(
                "tag %h status %0d, allowed %b", exp.tag, completion.status, exp.allowed));
          if (!exp.runs_any) begin
            check(own == exp.runs, $sformatf("tag %h started %0d exp %0d", exp.tag, own, exp.runs));
          end
          groups   = 0;
          retries  = 0;
          failures = 0;
          flags    = '0;
          if (own) begin
            check_ctx(exp, last_ctx);
            groups   = seen_groups;
            retries  = seen_retries;
            failures = seen_failures;
            flags    = 12'(seen_flags);
            if (completion.status == StatusOk || completion.flags[5]) begin
              check(groups == int'(last_ctx.group_count), $sformatf(
                    "tag %h completed with %0d of %0d groups", exp.tag, groups, last_ctx.group_count
                    ));
            end
          end else begin
            check(!job_clear, $sformatf("tag %h cleared without a start", exp.tag));
          end
          flags[5] = exp.late_flag;
          check(int'(completion.groups) == groups, "record groups");
          check(int'(completion.retries) == retries, "record retries");
          check(int'(completion.failures) == failures, "record failures");
          check(completion.flags == flags, $sformatf(
                "tag %h record flags %h exp %h", exp.tag, completion.flags, flags));

          // Deadline rules, counted from the access phase of the push
          if (exp.deadline != 0) begin
            longint age;
            age = cycle - exp.push_cycle;
            if (completion.status == StatusOk) begin
              check(age <= longint'(exp.deadline), $sformatf(
                    "tag %h OK %0d cycles after its push, deadline %0d", exp.tag, age, exp.deadline
                    ));
            end
            if (completion.status == StatusDeadline || completion.flags[5]) begin
              check(age > longint'(exp.deadline), $sformatf(
                    "tag %h late after %0d cycles, deadline %0d", exp.tag, age, exp.deadline));
            end
            if (completion.status == StatusDeadline && !taken.exists(exp.tag)) begin
              check(age <= longint'(exp.deadline) + RetireBound, $sformatf(
                    "tag %h retired %0d cycles after its push, deadline %0d",
                    exp.tag,
                    age,
                    exp.deadline
                    ));
            end
          end
          if (completion.status == StatusFlushed && !taken.exists(exp.tag)) begin
            check(cycle - flush_access_cycle <= RetireBound, $sformatf(
                  "tag %h flushed %0d cycles after the flush", exp.tag, cycle - flush_access_cycle
                  ));
          end
          model_jobs++;
          model_errors += (completion.status != StatusOk);
          model_retries += longint'(retries);
          model_failures += longint'(failures);
          model_deadline_misses += longint'((completion.status == StatusDeadline) ||
                                            completion.flags[5]);
        end
        if (own) started_since_record = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Software helpers
  // ===========================================================================

  words_t templates[8];

  task automatic write_template(input int index, input words_t words, input bit commit = 1'b1);
    for (int w = 0; w < TemplateWords; w++) begin
      apb_write(12'(32'h100 + 64 * index + 4 * w), words[w]);
    end
    if (commit) begin
      apb_write(12'(32'h100 + 64 * index + 60), 32'h0);
      templates[index] = words;
    end
  endtask

  // Push a job, predict its record and check the refusal. A deadline of -1
  // stands for a long one that no test reaches. runs is 0 for a job that
  // never starts, 1 for one that does, 2 for either, and -1 to predict it.
  task automatic push_job(input int index, input bit [15:0] tag, input desc_fields_t desc,
                          input bit [31:0] desc_addr, input bit expect_refuse = 1'b0,
                          input longint deadline = -1, input bit [15:0] allowed = '0,
                          input int runs = -1, input bit late_flag = 1'b0);
    expect_t exp;
    bit [3:0] status;
    desc_mem[desc_addr] = desc_beat(desc);
    apb_write(AddrPushConfig, {tag, 13'd0, 3'(index)});
    exp.deadline = (deadline < 0) ? 32'd100_000 + 32'(tag) : 32'(deadline);
    apb_write(AddrPushDead, exp.deadline);
    status      = expected_status(templates[index], desc, desc_addr, tag);
    exp.tag     = tag;
    exp.tmpl    = templates[index];
    exp.desc    = desc;
    exp.allowed = (allowed != 0) ? allowed : 16'(1 << status);
    exp.runs    = (status == StatusOk) || (status == StatusBusError && !desc_bad.exists(desc_addr));
    if (runs >= 0) exp.runs = (runs == 1);
    exp.runs_any   = (runs == 2);
    exp.late_flag  = late_flag;
    exp.push_cycle = -1;
    if (!expect_refuse) begin
      expect_q.push_back(exp);
    end
    apb_write(AddrPushDesc, desc_addr, expect_refuse);
  endtask

  task automatic wait_idle();
    bit [31:0] status;
    int        polls;
    polls = 0;
    do begin
      repeat (20) @(posedge clk);
      apb_read(AddrStatus, status);
      polls++;
    end while ((status[0] || status[12:8] != 0) && polls < 20_000);
    check(polls < 20_000, "jobs finish");
  endtask

  task automatic pop_record(output bit [31:0] w0, output bit [31:0] w1, output bit [31:0] w2);
    apb_read(AddrCplWord0, w0);
    apb_read(AddrCplWord1, w1);
    apb_read(AddrCplWord2, w2);
    apb_write(AddrCplPop, 32'h0);
  endtask

  task automatic pop_all(input int expected_count);
    bit [31:0] count;
    bit [31:0] w0;
    bit [31:0] w1;
    bit [31:0] w2;
    apb_read(AddrCplCount, count);
    check(count == 32'(expected_count), $sformatf(
          "completion count %0d exp %0d", count, expected_count));
    for (int i = 0; i < int'(count); i++) begin
      pop_record(w0, w1, w2);
    end
    apb_expect(AddrCplCount, 32'd0);
  endtask

  task automatic check_counters();
    apb_expect(AddrJobCount, 32'(model_jobs));
    apb_expect(AddrErrorCount, 32'(model_errors));
    apb_expect(AddrRetryCount, 32'(model_retries));
    apb_expect(AddrFailCount, 32'(model_failures));
    apb_expect(AddrFallbackCount, 32'(model_fallbacks));
    apb_expect(AddrDeadlineCount, 32'(model_deadline_misses));
    apb_expect(AddrCovRetryCount, 32'(model_cov_retries));
    apb_expect(AddrCovFallbackCount, 32'(model_cov_fallbacks));
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  bit [31:0] addr_next = 32'h0000_8000;

  function automatic bit [31:0] next_desc_addr();
    addr_next += 32'h40;
    return addr_next;
  endfunction

  task automatic test_first_access();
    bit [31:0] data;
    // PREADY held low through reset
    rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk);
      check(pready === 1'b0 && pslverr === 1'b0 && prdata === '0, "APB outputs low in reset");
    end
    // Setup phase in the first cycle after the release
    @(negedge clk);
    rst_n   = 1'b1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = AddrId;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    check(pready === 1'b0 && pslverr === 1'b0, "first access starts with a wait state");
    @(posedge clk);
    check(pready === 1'b1, "first access completes after one wait state");
    data = prdata;
    check(data == 32'h4D54_4E31, $sformatf("first access reads ID, got %h", data));
    check(pslverr === 1'b0, "first access without error");
    psel    <= 1'b0;
    penable <= 1'b0;
    $display("[%0t] first access after reset done", $time);
  endtask

  task automatic test_reset_values();
    apb_expect(AddrId, 32'h4D54_4E31);
    apb_expect(AddrVersion, 32'h0001_0001);
    apb_expect(AddrCtrl, 32'h0);
    apb_expect(AddrStatus, 32'h0);
    apb_expect(AddrIrqEnable, 32'h0);
    apb_expect(AddrIrqStatus, 32'h0);
    apb_expect(AddrSampleLead, 32'd208);
    apb_expect(AddrEstLead, {16'd736, 16'd1400});
    apb_expect(AddrPushConfig, 32'h0);
    apb_expect(AddrPushDead, 32'h0);
    apb_expect(AddrPushDesc, 32'h0);
    apb_expect(AddrCplCount, 32'h0);
    apb_expect(AddrCplWord0, 32'h0);
    apb_expect(AddrCplWord1, 32'h0);
    apb_expect(AddrCplWord2, 32'h0);
    apb_expect(AddrJobCount, 32'h0);
    apb_expect(AddrErrorCount, 32'h0);
    apb_expect(AddrRetryCount, 32'h0);
    apb_expect(AddrFailCount, 32'h0);
    apb_expect(AddrFallbackCount, 32'h0);
    apb_expect(AddrDeadlineCount, 32'h0);
    apb_expect(AddrCovRetryCount, 32'h0);
    apb_expect(AddrCovFallbackCount, 32'h0);
    apb_expect(AddrIrcLead, {16'd936, 16'd1600});
    apb_expect(AddrFactorLead, 32'd192);
    for (int t = 0; t < 8; t++) begin
      for (int w = 0; w < TemplateWords; w++) begin
        apb_expect(12'(32'h100 + 64 * t + 4 * w), 32'h0);
      end
    end
    check(
        ctrl.sample_lead == 16'd208 && ctrl.estimate_lead_cholesky == 16'd1400 &&
          ctrl.estimate_lead_neumann == 16'd736 && ctrl.irc_lead_cholesky == 16'd1600 &&
          ctrl.irc_lead_neumann == 16'd936 && ctrl.factor_lead == 16'd192 && !ctrl.drain &&
          !ctrl.quiesce,
        "ctrl reset values");
    check(!irq, "irq low after reset");
    $display("[%0t] reset values done", $time);
  endtask

  task automatic test_register_access();
    bit [31:0] data;
    bit [11:0] read_only[] = '{
        AddrId,
        AddrVersion,
        AddrStatus,
        AddrCplCount,
        AddrCplWord0,
        AddrCplWord1,
        AddrCplWord2,
        AddrJobCount,
        AddrErrorCount,
        AddrRetryCount,
        AddrFailCount,
        AddrFallbackCount,
        AddrDeadlineCount,
        AddrCovRetryCount,
        AddrCovFallbackCount
    };
    bit [11:0] unmapped[] = '{
        12'h06C,
        12'h070,
        12'h07C,
        12'h080,
        12'h0FC,
        12'h001,
        12'h00A,
        12'h066,
        12'h102,
        12'h122,
        12'h124,
        12'h138,
        12'h2E4,
        12'h2F8,
        12'h300,
        12'h3C0,
        12'h400,
        12'h7FC,
        12'hFFC
    };

    // Read-write registers
    apb_write(AddrSampleLead, 32'h1234_ABCD);
    apb_expect(AddrSampleLead, 32'h0000_ABCD);
    check(ctrl.sample_lead == 16'hABCD, "sample lead reaches ctrl");
    apb_write(AddrEstLead, 32'h0BCD_0123);
    apb_expect(AddrEstLead, 32'h0BCD_0123);
    check(ctrl.estimate_lead_cholesky == 16'h0123 && ctrl.estimate_lead_neumann == 16'h0BCD,
          "estimate leads reach ctrl");
    apb_write(AddrIrcLead, 32'hFEDC_0BA9);
    apb_expect(AddrIrcLead, 32'hFEDC_0BA9);
    check(ctrl.irc_lead_cholesky == 16'h0BA9 && ctrl.irc_lead_neumann == 16'hFEDC,
          "IRC leads reach ctrl");
    apb_write(AddrFactorLead, 32'h8765_4321);
    apb_expect(AddrFactorLead, 32'h0000_4321);
    check(ctrl.factor_lead == 16'h4321, "factor lead reaches ctrl");
    check(ctrl.sample_lead == 16'hABCD && ctrl.estimate_lead_cholesky == 16'h0123 &&
          ctrl.estimate_lead_neumann == 16'h0BCD, "other leads kept");
    apb_write(AddrSampleLead, 32'd208);
    apb_write(AddrEstLead, {16'd736, 16'd1400});
    apb_write(AddrIrcLead, {16'd936, 16'd1600});
    apb_write(AddrFactorLead, 32'd192);
    apb_expect(AddrIrcLead, {16'd936, 16'd1600});
    apb_expect(AddrFactorLead, 32'd192);
    check(ctrl.irc_lead_cholesky == 16'd1600 && ctrl.irc_lead_neumann == 16'd936 &&
          ctrl.factor_lead == 16'd192, "IRC and factor leads restored");
    apb_write(AddrPushConfig, 32'hFFFF_FFFF);
    apb_expect(AddrPushConfig, 32'hFFFF_0007);
    apb_write(AddrPushConfig, 32'hBEEF_0005);
    apb_expect(AddrPushConfig, 32'hBEEF_0005);
    apb_write(AddrPushDead, 32'hCAFE_F00D);
    apb_expect(AddrPushDead, 32'hCAFE_F00D);
    apb_write(AddrIrqEnable, 32'hFFFF_FFFF);
    apb_expect(AddrIrqEnable, IrqAll);
    apb_write(AddrIrqEnable, 32'h0);
    apb_write(AddrCtrl, 32'hFFFF_FFFC);
    apb_expect(AddrCtrl, 32'h0);
    apb_write(AddrCtrl, 32'h2);
    apb_expect(AddrCtrl, 32'h2);
    check(ctrl.quiesce && !ctrl.drain, "quiesce reaches ctrl");
    apb_write(AddrCtrl, 32'h0);
    apb_write(AddrIrqStatus, IrqAll);

    // Read-only registers refuse writes
    foreach (read_only[i]) begin
      apb_write(read_only[i], 32'hFFFF_FFFF, 1'b1);
    end
    apb_expect(AddrId, 32'h4D54_4E31);
    apb_expect(AddrVersion, 32'h0001_0001);
    apb_expect(AddrCplCount, 32'h0);
    apb_expect(AddrJobCount, 32'h0);
    apb_expect(AddrCovRetryCount, 32'h0);
    apb_expect(AddrCovFallbackCount, 32'h0);

    // Write-only registers refuse reads
    apb_read(AddrCplPop, data, 1'b1);
    check(data == 0, "refused read returns zero");
    apb_read(AddrAbort, data, 1'b1);
    check(data == 0, "refused read of ABORT returns zero");
    for (int t = 0; t < 8; t++) begin
      apb_read(12'(32'h100 + 64 * t + 60), data, 1'b1);
    end

    // Unmapped addresses
    foreach (unmapped[i]) begin
      apb_write(unmapped[i], 32'h5A5A_5A5A, 1'b1);
      apb_read(unmapped[i], data, 1'b1);
      check(data == 0, "unmapped read returns zero");
    end
    apb_expect(12'h100, 32'h0);
    apb_expect(12'h11C, 32'h0);
    apb_expect(12'h120, 32'h0);
    apb_expect(12'h2E0, 32'h0);

    // Pop of an empty FIFO
    apb_write(AddrCplPop, 32'h0, 1'b1);
    apb_expect(AddrIrqStatus, 32'h0);

    // Staging words read back as written
    for (int t = 0; t < 8; t++) begin
      for (int w = 0; w < TemplateWords; w++) begin
        apb_write(12'(32'h100 + 64 * t + 4 * w), {8'(t), 8'(w), 16'hA55A ^ 16'(t * 16 + w)});
      end
    end
    for (int t = 0; t < 8; t++) begin
      for (int w = 0; w < TemplateWords; w++) begin
        apb_expect(12'(32'h100 + 64 * t + 4 * w), {8'(t), 8'(w), 16'hA55A ^ 16'(t * 16 + w)});
      end
      apb_write(12'(32'h100 + 64 * t + 32), 32'hFFFF_FFFF);
      apb_expect(12'(32'h100 + 64 * t + 32), 32'hFFFF_FFFF);
    end
    $display("[%0t] register access done", $time);
  endtask

  task automatic test_irq();
    bit [31:0] addr;
    addr = next_desc_addr();
    // Drain refuses the push and raises DRAINED on an empty queue
    apb_write(AddrCtrl, 32'h1);
    apb_expect(AddrStatus, 32'h2, 32'h7);
    apb_expect(AddrIrqStatus, 32'h1 << IrqDrained);
    push_job(0, 16'h0BAD, make_desc(0, 12, 1, 0), addr, 1'b1);
    apb_expect(AddrIrqStatus, (32'h1 << IrqDrained) | (32'h1 << IrqPushRefused));
    check(!irq, "irq masked");
    apb_write(AddrIrqEnable, 32'h1 << IrqPushRefused);
    repeat (2) @(posedge clk);
    check(irq, "irq follows enable");
    apb_write(AddrIrqStatus, 32'h1 << IrqDrained);
    apb_expect(AddrIrqStatus, 32'h1 << IrqPushRefused);
    check(irq, "irq stays with push refused");
    apb_write(AddrIrqStatus, 32'h0);
    apb_expect(AddrIrqStatus, 32'h1 << IrqPushRefused);
    apb_write(AddrIrqStatus, 32'h1 << IrqPushRefused);
    apb_expect(AddrIrqStatus, 32'h0);
    repeat (2) @(posedge clk);
    check(!irq, "irq falls after clear");
    apb_write(AddrCtrl, 32'h0);
    apb_expect(AddrStatus, 32'h0, 32'h7);
    apb_write(AddrIrqEnable, IrqAll);
    $display("[%0t] interrupts done", $time);
  endtask

  task automatic test_basic_job();
    bit [31:0] w0;
    bit [31:0] w1;
    bit [31:0] w2;
    bit [31:0] addr;
    int        groups;
    int        retries;
    int        failures;
    write_template(0, make_template(2'd2, 5'd16, 4'd12, 32'hE4E4_1B1B, 1));
    addr = next_desc_addr();
    push_job(0, 16'h1111, make_desc(0, 3276, 14, 1), addr);
    wait_idle();
    apb_expect(AddrIrqStatus, 32'h1 << IrqJobDone, 32'h1 << IrqJobDone);
    check(irq, "irq on job done");
    apb_expect(AddrCplCount, 32'd1);
    pop_record(w0, w1, w2);
    groups   = 273;
    retries  = 0;
    failures = 0;
    for (int g = 0; g < groups; g++) begin
      retries += int'(group_pattern(g).retries);
      failures += int'(group_pattern(g).failed);
    end
    check(w0 == 32'h01F0_1111, $sformatf("word0 %h", w0));
    check(w1 == 32'(groups), $sformatf("word1 %h", w1));
    check(w2 == {16'(failures), 16'(retries)} && retries != 0 && failures != 0, $sformatf(
          "word2 %h", w2));
    apb_expect(AddrCplCount, 32'd0);
    check_counters();
    apb_write(AddrIrqStatus, IrqAll);
    $display("[%0t] basic job done", $time);
  endtask

  task automatic test_template_snapshot();
    words_t x;
    words_t y;
    words_t z;
    x = make_template(2'd2, 5'd16, 4'd12, 32'hFFFF_FFFF, 10);
    y = make_template(2'd1, 5'd7, 4'd3, 32'h0000_1B39, 20);
    z = make_template(2'd0, 5'd2, 4'd5, 32'h0000_0006, 30);
    write_template(1, x);
    hold_jobs = 1'b1;
    push_job(1, 16'h2001, make_desc(5, 100, 2, 2), next_desc_addr());
    wait (job_start === 1'b1);
    @(posedge clk);
    push_job(1, 16'h2002, make_desc(7, 90, 3, 3), next_desc_addr());
    write_template(1, y);
    push_job(1, 16'h2003, make_desc(9, 80, 4, 4), next_desc_addr());
    // Staging written without a commit stays out of the live copy
    write_template(1, z, 1'b0);
    push_job(1, 16'h2004, make_desc(11, 70, 5, 5), next_desc_addr());
    apb_expect(12'h140, z[0]);
    repeat (50) @(posedge clk);
    check(job_active && job_ctx.tag == 16'h2001, "first job still running");
    hold_jobs = 1'b0;
    wait_idle();
    pop_all(4);
    check_counters();
    $display("[%0t] template snapshot done", $time);
  endtask

  task automatic test_full_queue();
    bit [31:0] last_addr;
    bit [31:0] w0;
    bit [31:0] w1;
    bit [31:0] w2;
    apb_write(AddrIrqStatus, IrqAll);
    apb_write(AddrCtrl, 32'h2);
    apb_expect(AddrStatus, 32'h4, 32'h7);
    apb_expect(AddrIrqStatus, 32'h1 << IrqQuiesced);
    write_template(2, make_template(2'd1, 5'd4, 4'd6, 32'h0000_00E4, 40));
    for (int i = 0; i < 16; i++) begin
      last_addr = next_desc_addr();
      push_job(2, 16'(16'h3000 + i), make_desc(12'(i), 12'(100 + i), 1, 40 + i), last_addr);
      apb_expect(AddrStatus, {10'd0, 6'(i + 1), 3'd0, 5'(i + 1), 8'h04});
    end
    apb_write(AddrIrqStatus, IrqAll);
    push_job(2, 16'h30FF, make_desc(0, 10, 1, 99), next_desc_addr(), 1'b1);
    apb_expect(AddrIrqStatus, 32'h1 << IrqPushRefused);
    apb_expect(AddrStatus, {10'd0, 6'd16, 3'd0, 5'd16, 8'h04});
    apb_expect(AddrPushDesc, last_addr);
    check(!push_ready, "push_ready low with a full queue");
    check(starts == 0 || !job_active, "no job starts while quiesced");
    apb_write(AddrCtrl, 32'h0);
    wait_idle();
    for (int i = 0; i < 16; i++) begin
      pop_record(w0, w1, w2);
      check(w0[15:0] == 16'(16'h3000 + i), $sformatf("record order %0d: %h", i, w0));
    end
    apb_write(AddrIrqStatus, IrqAll);
    $display("[%0t] full queue done", $time);
  endtask

  task automatic test_reservation();
    bit [31:0] w0;
    bit [31:0] w1;
    bit [31:0] w2;
    write_template(3, make_template(2'd0, 5'd1, 4'd2, 32'h0, 50));
    for (int i = 0; i < 20; i++) begin
      push_job(3, 16'(16'h4000 + i), make_desc(0, 8, 1, i), next_desc_addr());
      if (i == 15) wait_idle();
    end
    wait_idle();
    apb_expect(AddrCplCount, 32'd20);
    apb_expect(AddrStatus, {10'd0, 6'd20, 16'd0});
    apb_write(AddrCtrl, 32'h2);
    for (int i = 0; i < 12; i++) begin
      push_job(3, 16'(16'h4100 + i), make_desc(0, 8, 1, i), next_desc_addr());
    end
    apb_expect(AddrStatus, {10'd0, 6'd32, 3'd0, 5'd12, 8'h04});
    check(push_ready, "queue has room");
    push_job(3, 16'h41FF, make_desc(0, 8, 1, 0), next_desc_addr(), 1'b1);
    apb_expect(AddrIrqStatus, 32'h1 << IrqPushRefused, 32'h1 << IrqPushRefused);
    pop_record(w0, w1, w2);
    check(w0[15:0] == 16'h4000, "oldest record first");
    apb_expect(AddrStatus, {10'd0, 6'd31, 3'd0, 5'd12, 8'h04});
    push_job(3, 16'h410C, make_desc(0, 8, 1, 0), next_desc_addr());
    apb_expect(AddrStatus, {10'd0, 6'd32, 3'd0, 5'd13, 8'h04});
    apb_write(AddrCtrl, 32'h0);
    wait_idle();
    apb_expect(AddrCplCount, 32'd32);
    for (int i = 1; i < 20; i++) begin
      pop_record(w0, w1, w2);
      check(w0[15:0] == 16'(16'h4000 + i), "record order");
    end
    for (int i = 0; i < 13; i++) begin
      pop_record(w0, w1, w2);
      check(w0[15:0] == 16'(16'h4100 + i), "record order after refusal");
    end
    apb_expect(AddrCplCount, 32'd0);
    apb_write(AddrIrqStatus, IrqAll);
    check_counters();
    $display("[%0t] reservation done", $time);
  endtask

  task automatic test_desc_checks();
    desc_fields_t        base;
    desc_fields_t        desc;
    words_t              good;
    words_t              bad;
    bit           [31:0] addr;
    int                  fetches;
    int                  tag;
    tag  = 32'h5000;
    good = make_template(2'd2, 5'd8, 4'd4, 32'h0000_E4E4, 60);
    write_template(4, good);
    base = make_desc(100, 200, 7, 60);

    // Descriptor fields
    for (int c = 0; c < 14; c++) begin
      desc = base;
      unique case (c)
        0: begin
          desc.first = 1;
          desc.count = 3276;
        end
        1:  desc.count = 0;
        2:  desc.symbols = 0;
        3:  desc.symbols = 15;
        4:  desc.sample_base[5] = 1'b1;
        5:  desc.sample_stride[0] = 1'b1;
        6:  desc.estimate_base[3] = 1'b1;
        7:  desc.group_stride[4] = 1'b1;
        8:  desc.output_base[1] = 1'b1;
        9:  desc.output_stride[2] = 1'b1;
        10: desc.report_base[5] = 1'b1;
        11: begin
          desc.first = 1;
          desc.count = 3275;
        end
        12: desc.report_base = 0;
        13: begin
          desc.first   = 3275;
          desc.count   = 1;
          desc.symbols = 14;
        end
      endcase
      push_job(4, 16'(tag++), desc, next_desc_addr());
    end
    wait_idle();

    // Template fields
    for (int c = 0; c < 15; c++) begin
      bad = good;
      unique case (c)
        0:  bad[0][2:1] = 2'd3;
        1:  bad[0][7:3] = 5'd0;
        2:  bad[0][7:3] = 5'd17;
        3:  bad[0][7:3] = 5'd31;
        4:  bad[0][11:8] = 4'd0;
        5:  bad[0][11:8] = 4'd1;
        6:  bad[0][11:8] = 4'd13;
        7:  bad[0][14:12] = 3'd4;
        8:  bad[0][14:12] = 3'd7;
        9:  bad[0][0] = 1'b1;
        10: bad[0][14:12] = 3'd0;
        11: bad[0][14:12] = 3'd1;
        12: bad[0][14:12] = 3'd3;
        13: begin
          bad[0][0]    = 1'b1;
          bad[0][11:8] = 4'd1;
        end
        14: begin
          bad[0][7:3] = 5'd16;
          bad[0][2:1] = 2'd0;
        end
      endcase
      write_template(5, bad);
      push_job(5, 16'(tag++), base, next_desc_addr());
    end
    wait_idle();

    // Read error on the descriptor
    addr           = next_desc_addr();
    desc_bad[addr] = 1'b1;
    push_job(4, 16'(tag++), base, addr);
    wait_idle();
    apb_expect(AddrIrqStatus, 32'h1 << IrqReadError, 32'h1 << IrqReadError);

    // Unaligned descriptor address is never fetched
    fetches = desc_fetches;
    push_job(4, 16'(tag++), base, next_desc_addr() + 32'h20);
    wait_idle();
    check(desc_fetches == fetches, "no fetch of an unaligned descriptor");
    apb_expect(AddrIrqStatus, (32'h1 << IrqDescError) | (32'h1 << IrqJobError),
               (32'h1 << IrqDescError) | (32'h1 << IrqJobError));
    apb_expect(AddrCplCount, 32'(tag - 32'h5000));
    pop_all(tag - 32'h5000);
    apb_write(AddrIrqStatus, IrqAll);
    check_counters();
    $display("[%0t] descriptor checks done", $time);
  endtask

  // Template word 8, the IRC checks of descriptor words 9 and 10, the
  // covariance flags of the record and the covariance counters
  task automatic test_irc();
    desc_fields_t        base;
    desc_fields_t        desc;
    words_t              plain;
    words_t              good;
    words_t              bad;
    int                  tag;
    int                  combos    [4];
    bit           [31:0] w0;
    bit           [31:0] w1;
    bit           [31:0] w2;
    tag   = 32'hF000;
    plain = make_template(2'd0, 5'd4, 4'd3, 32'h0000_00E4, 150);
    good  = irc_template(plain, 5'd8, 16'h1234);
    base  = make_desc(10, 60, 2, 150);
    write_template(4, good);
    apb_expect(12'h220, {16'h1234, 3'd0, 5'd8, 7'd0, 1'b1});
    apb_write(AddrIrqStatus, IrqAll);

    // Descriptor and template fields of IRC, each failing alone, and limits
    // that pass
    for (int c = 0; c < 12; c++) begin
      desc = base;
      bad  = good;
      unique case (c)
        0:  bad[8][12:8] = 5'd0;
        1:  bad[8][12:8] = 5'd17;
        2:  bad[8][12:8] = 5'd31;
        3:  bad[0][0] = 1'b1;
        4:  desc.covariance_base[5] = 1'b1;
        5:  desc.covariance_base[0] = 1'b1;
        6:  desc.span_stride[3] = 1'b1;
        7:  desc.span_stride[5] = 1'b1;
        8:  bad[8][12:8] = 5'd1;
        9:  bad[8][12:8] = 5'd16;
        10: begin
          desc.covariance_base = 32'h0;
          desc.span_stride     = 32'h0;
        end
        11: begin
          desc.covariance_base = 32'hFFFF_FFC0;
          desc.span_stride     = 32'hFFFF_FFC0;
        end
      endcase
      write_template(5, bad);
      push_job(5, 16'(tag++), desc, next_desc_addr());
    end
    wait_idle();
    check(record_status[16'hF000] == StatusDescError && record_status[16'hF003] == StatusDescError &&
          record_status[16'hF004] == StatusDescError && record_status[16'hF008] == StatusOk &&
          record_status[16'hF009] == StatusOk, "IRC checks");
    apb_expect(AddrIrqStatus, (32'h1 << IrqDescError) | (32'h1 << IrqJobError),
               (32'h1 << IrqDescError) | (32'h1 << IrqJobError));
    pop_all(12);

    // With IRC off the same faults are ignored
    for (int c = 0; c < 4; c++) begin
      desc = base;
      bad  = plain;
      unique case (c)
        0: bad[8][12:8] = 5'd0;
        1: bad[8][12:8] = 5'd31;
        2: begin
          bad[0][0]            = 1'b1;
          desc.covariance_base = 32'h0000_0021;
        end
        3: begin
          desc.covariance_base = 32'h1234_5678;
          desc.span_stride     = 32'h0000_0004;
        end
      endcase
      write_template(5, bad);
      push_job(5, 16'(tag++), desc, next_desc_addr());
    end

    // An IRC job runs in every inverse mode and still fails the checks of
    // the plain job
    for (int mode = 0; mode < 4; mode++) begin
      bad          = good;
      bad[0][14:12] = 3'(mode);
      write_template(5, bad);
      push_job(5, 16'(tag++), base, next_desc_addr());
    end
    bad          = good;
    bad[0][11:8] = 4'd13;
    write_template(5, bad);
    push_job(5, 16'(tag++), base, next_desc_addr());
    desc                = base;
    desc.sample_base[4] = 1'b1;
    push_job(4, 16'(tag++), desc, next_desc_addr());
    wait_idle();
    pop_all(10);

    // Record flags 6 and 7 by the tag's choice of retried and failed spans,
    // with spans of one, three and sixteen groups
    apb_write(AddrIrqStatus, IrqAll);
    combos = '{default: 0};
    for (int length = 0; length < 3; length++) begin
      bit [4:0] span_length;
      span_length = (length == 0) ? 5'd1 : ((length == 1) ? 5'd3 : 5'd16);
      write_template(6, irc_template(plain, span_length, 16'(length)));
      for (int choice = 0; choice < 4; choice++) begin
        push_job(6, 16'(16'hF100 + 16 * length + choice), make_desc(0, 12'(60 + 30 * length), 1,
                                                                    151), next_desc_addr());
      end
    end
    // A plain job beside them never carries the flags
    write_template(5, plain);
    push_job(5, 16'hF1F3, base, next_desc_addr());
    wait_idle();
    for (int i = 0; i < 13; i++) begin
      pop_record(w0, w1, w2);
      if (w0[15:0] != 16'hF1F3) begin
        combos[w0[27:26]]++;
      end
      check(w0[19:16] == StatusOk, $sformatf("tag %h status %0d", w0[15:0], w0[19:16]));
      if (w0[1:0] == 2'b00 || w0[15:0] == 16'hF1F3) begin
        check(w0[27:26] == 2'b00, $sformatf("tag %h without covariance flags", w0[15:0]));
      end
    end
    foreach (combos[i]) begin
      check(combos[i] > 0, $sformatf("record with covariance flags %02b seen", i));
    end
    check_counters();
    check(model_cov_retries > 0 && model_cov_fallbacks > 0, "covariance counters moved");

    // Retries keep counting while an IRC job is aborted, and its record
    // keeps the flags of its groups
    hold_jobs = 1'b1;
    write_template(6, irc_template(plain, 5'd2, 16'h0001));
    push_job(6, 16'hF203, make_desc(0, 60, 1, 152), next_desc_addr(), 1'b0, 0, allow(
             StatusAborted));
    wait_running(16'hF203);
    wait (groups_sent == int'(job_ctx.group_count));
    repeat (30) @(posedge clk);
    apb_write(AddrAbort, 32'h0000_F203);
    hold_jobs = 1'b0;
    wait_idle();
    pop_record(w0, w1, w2);
    check(w0[19:16] == StatusAborted && w0[27:26] == 2'b11, $sformatf("aborted IRC record %h", w0));
    apb_write(AddrIrqStatus, IrqAll);
    check_counters();
    $display("[%0t] IRC fields and counters done, %0d retry pulses, %0d failed-span groups", $time,
             model_cov_retries, model_cov_fallbacks);
  endtask

  task automatic test_geometry();
    int tag;
    int sizes[] = '{2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12};
    tag = 32'h6000;
    foreach (sizes[i]) begin
      write_template(6, make_template(2'(i % 3), 5'(1 + i), 4'(sizes[i]), $urandom(), 70 + i));
      push_job(6, 16'(tag++), make_desc(0, 3276, 14, i), next_desc_addr());
      push_job(6, 16'(tag++), make_desc(1, 3275, 1, i), next_desc_addr());
      push_job(6, 16'(tag++), make_desc(3000, 12'(sizes[i] + 1), 2, i), next_desc_addr());
      push_job(6, 16'(tag++), make_desc(0, 12'(sizes[i]), 3, i), next_desc_addr());
      push_job(6, 16'(tag++), make_desc(3275, 1, 4, i), next_desc_addr());
      push_job(6, 16'(tag++), make_desc(
               12'($urandom_range(0, 1000)), 12'($urandom_range(1, 2276)), 5, i), next_desc_addr());
      wait_idle();
      pop_all(6);
    end
    check_counters();
    $display("[%0t] geometry done", $time);
  endtask

  task automatic test_bus_errors();
    write_template(7, make_template(2'd2, 5'd3, 4'd8, 32'h0000_0039, 80));
    read_error_tag    = 16'h7001;
    write_error_tag   = 16'h7002;
    read_error_armed  = 1'b1;
    write_error_armed = 1'b1;
    push_job(7, 16'h7001, make_desc(0, 300, 2, 80), next_desc_addr());
    push_job(7, 16'h7002, make_desc(0, 300, 2, 81), next_desc_addr());
    push_job(7, 16'h7003, make_desc(0, 300, 2, 82), next_desc_addr());
    wait_idle();
    read_error_armed  = 1'b0;
    write_error_armed = 1'b0;
    apb_expect(AddrIrqStatus,
               (32'h1 << IrqReadError) | (32'h1 << IrqWriteError) | (32'h1 << IrqJobError) |
               (32'h1 << IrqJobDone),
               32'h3F);
    pop_all(3);
    apb_write(AddrIrqStatus, IrqAll);
    check_counters();
    $display("[%0t] bus errors done", $time);
  endtask

  task automatic test_quiesce_drain();
    // Quiesce while a job runs
    hold_jobs = 1'b1;
    push_job(7, 16'h8001, make_desc(0, 64, 1, 90), next_desc_addr());
    push_job(7, 16'h8002, make_desc(0, 64, 1, 91), next_desc_addr());
    wait (job_start === 1'b1);
    apb_write(AddrCtrl, 32'h2);
    apb_expect(AddrStatus, {10'd0, 6'd2, 3'd0, 5'd1, 8'h01});
    hold_jobs = 1'b0;
    wait (completion_valid === 1'b1);
    repeat (40) @(posedge clk);
    apb_expect(AddrStatus, {10'd0, 6'd2, 3'd0, 5'd1, 8'h04});
    check(starts > 0 && !job_active, "second job held by quiesce");
    // QUIESCED waits for the DMA
    force_dma_busy = 1'b1;
    repeat (4) @(posedge clk);
    apb_expect(AddrStatus, 32'h0, 32'h7);
    force_dma_busy = 1'b0;
    repeat (4) @(posedge clk);
    apb_expect(AddrStatus, 32'h4, 32'h7);

    // Drain runs the queued job and then refuses pushes
    apb_write(AddrIrqStatus, IrqAll);
    apb_write(AddrCtrl, 32'h3);
    apb_expect(AddrStatus, 32'h4, 32'h7);
    push_job(7, 16'h80FF, make_desc(0, 64, 1, 92), next_desc_addr(), 1'b1);
    apb_write(AddrCtrl, 32'h1);
    wait_idle();
    apb_expect(AddrStatus, {10'd0, 6'd2, 16'h0002});
    apb_expect(AddrIrqStatus,
               (32'h1 << IrqDrained) | (32'h1 << IrqPushRefused) | (32'h1 << IrqJobDone));
    push_job(7, 16'h80FE, make_desc(0, 64, 1, 93), next_desc_addr(), 1'b1);
    apb_write(AddrCtrl, 32'h0);
    push_job(7, 16'h8003, make_desc(0, 64, 1, 94), next_desc_addr());
    wait_idle();
    pop_all(3);
    apb_write(AddrIrqStatus, IrqAll);
    check_counters();
    $display("[%0t] quiesce and drain done", $time);
  endtask

  task automatic wait_running(input bit [15:0] tag);
    int waited;
    waited = 0;
    while (!(job_active && (job_ctx.tag == tag) && !job_abort) && waited < 20_000) begin
      @(posedge clk);
      waited++;
    end
    check(waited < 20_000, $sformatf("tag %h starts", tag));
  endtask

  function automatic bit [15:0] allow(bit [3:0] first, bit [3:0] second = first);
    return 16'((1 << first) | (1 << second));
  endfunction

  task automatic test_abort();
    bit [31:0] irq_status;
    write_template(0, make_template(2'd2, 5'd16, 4'd12, 32'hE4E4_1B1B, 1));
    // Seed 48 leaves deadline_flag_only clear
    write_template(3, make_template(2'd0, 5'd1, 4'd2, 32'h0, 48));
    apb_write(AddrIrqStatus, IrqAll);

    // Nothing runs
    apb_write(AddrAbort, 32'h0000_A000);
    apb_expect(AddrIrqStatus, 32'h1 << IrqAbortIgnored);
    apb_write(AddrIrqStatus, IrqAll);

    // A wrong tag and a queued job's tag leave the running job alone
    hold_jobs = 1'b1;
    push_job(0, 16'hA001, make_desc(0, 3276, 14, 100), next_desc_addr(), 1'b0, 0, allow(
             StatusAborted));
    push_job(3, 16'hA002, make_desc(0, 8, 1, 101), next_desc_addr(), 1'b0, 0);
    wait_running(16'hA001);
    repeat (10) @(posedge clk);
    apb_write(AddrAbort, 32'h0000_A0FF);
    apb_expect(AddrIrqStatus, 32'h1 << IrqAbortIgnored);
    apb_write(AddrIrqStatus, IrqAll);
    apb_write(AddrAbort, 32'h0000_A002);
    apb_expect(AddrIrqStatus, 32'h1 << IrqAbortIgnored);
    apb_write(AddrIrqStatus, IrqAll);
    check(job_active && !job_abort && (job_ctx.tag == 16'hA001), "running job survives");

    // The matching tag ends it, bits 31:16 ignored, and the next job starts
    // within three cycles of a quiet bus
    abort_delay_max = 60;
    apb_write(AddrAbort, 32'hFFFF_A001);
    repeat (4) @(posedge clk);
    check(job_abort, "abort sequence under way");
    check(abort_start_cycle - abort_access_cycle <= 3, $sformatf(
          "abort starts %0d cycles after the access", abort_start_cycle - abort_access_cycle));
    hold_jobs = 1'b0;
    wait_idle();
    check(fetch_request_cycle > abort_done_cycle && fetch_request_cycle - abort_done_cycle <= 3,
          $sformatf(
          "next fetch %0d cycles after the quiet bus", fetch_request_cycle - abort_done_cycle));
    check(record_cycle[16'hA001] > abort_done_cycle - 1, "record after the quiet bus");
    apb_expect(AddrIrqStatus, 32'h0, 32'h1 << IrqAbortIgnored);
    pop_all(2);

    // An abort during the descriptor read ends the job before it starts
    desc_hold = 1'b1;
    push_job(3, 16'hA003, make_desc(0, 8, 1, 102), next_desc_addr(), 1'b0, 0, allow(StatusAborted),
             0);
    push_job(3, 16'hA004, make_desc(0, 8, 1, 103), next_desc_addr(), 1'b0, 0);
    wait (desc_req_valid === 1'b1);
    apb_write(AddrAbort, 32'h0000_A003);
    repeat (20) @(posedge clk);
    desc_hold = 1'b0;
    wait_idle();
    check(record_status[16'hA003] == StatusAborted && record_status[16'hA004] == StatusOk,
          "abort before the start");
    pop_all(2);

    // An abort that meets the completion of its job never ends the next one
    for (int offset = 0; offset < 16; offset++) begin
      bit [15:0] tag;
      tag       = 16'(16'hA100 + 2 * offset);
      hold_jobs = 1'b1;
      push_job(3, tag, make_desc(0, 8, 1, 104), next_desc_addr(), 1'b0, 0, allow(
               StatusOk, StatusAborted));
      push_job(3, tag + 16'd1, make_desc(0, 8, 1, 105), next_desc_addr(), 1'b0, 0);
      wait_running(tag);
      wait (groups_sent == int'(job_ctx.group_count));
      @(negedge clk);
      apb_write(AddrIrqStatus, IrqAll);
      hold_jobs = 1'b0;
      repeat (offset) @(posedge clk);
      apb_write(AddrAbort, 32'(tag));
      wait_idle();
      apb_read(AddrIrqStatus, irq_status);
      check(record_status[tag+16'd1] == StatusOk, $sformatf("offset %0d next job OK", offset));
      check(irq_status[IrqAbortIgnored] == (record_status[tag] == StatusOk), $sformatf(
            "offset %0d ignored %0d status %0d",
            offset,
            irq_status[IrqAbortIgnored],
            record_status[tag]
            ));
      pop_all(2);
    end
    check(status_seen[StatusAborted] >= 4, "aborts seen in the race sweep");
    apb_write(AddrIrqStatus, IrqAll);
    abort_delay_max = 40;
    check_counters();
    $display("[%0t] abort done", $time);
  endtask

  task automatic test_flush();
    int        flushed;
    bit [31:0] data;

    // Unread records hold their entries through the flush
    for (int i = 0; i < 12; i++) begin
      push_job(3, 16'(16'hB000 + i), make_desc(0, 8, 1, 110), next_desc_addr());
    end
    wait_idle();
    flushed   = status_seen[StatusFlushed];
    hold_jobs = 1'b1;
    push_job(0, 16'hB100, make_desc(0, 3276, 14, 111), next_desc_addr(), 1'b0, 0, allow(
             StatusFlushed));
    for (int i = 1; i < 16; i++) begin
      push_job(3, 16'(16'hB100 + i), make_desc(0, 8, 1, 112), next_desc_addr(), 1'b0, 0, allow(
               StatusFlushed), 0);
    end
    wait_running(16'hB100);
    apb_expect(AddrStatus, {10'd0, 6'd28, 3'd0, 5'd15, 8'h01});

    // QUIESCE and DRAIN follow the same write, FLUSH reads as zero
    apb_write(AddrCtrl, 32'h6);
    apb_expect(AddrCtrl, 32'h2);
    push_job(3, 16'hB1FF, make_desc(0, 8, 1, 113), next_desc_addr(), 1'b0, 0);
    hold_jobs = 1'b0;
    repeat (200) @(posedge clk);
    check(status_seen[StatusFlushed] - flushed == 16, $sformatf(
          "flushed %0d", status_seen[StatusFlushed] - flushed));
    apb_expect(AddrStatus, {10'd0, 6'd29, 3'd0, 5'd1, 8'h04});
    apb_write(AddrCtrl, 32'h0);
    wait_idle();
    apb_expect(AddrCplCount, 32'd29);
    apb_read(AddrCplWord0, data);
    check(data[15:0] == 16'hB000, "oldest unread record kept");
    pop_all(29);

    // A flush swept across the end of the running job never lets the next
    // job escape, whether it is queued, being popped or running
    for (int offset = 0; offset < 16; offset++) begin
      bit [15:0] tag;
      tag       = 16'(16'hB300 + 2 * offset);
      hold_jobs = 1'b1;
      push_job(3, tag, make_desc(0, 8, 1, 115), next_desc_addr(), 1'b0, 0, allow(
               StatusOk, StatusFlushed), 2);
      push_job(3, tag + 16'd1, make_desc(0, 8, 1, 116), next_desc_addr(), 1'b0, 0, allow(
               StatusFlushed), 2);
      wait_running(tag);
      wait (groups_sent == int'(job_ctx.group_count));
      @(negedge clk);
      hold_jobs = 1'b0;
      repeat (offset) @(posedge clk);
      apb_write(AddrCtrl, 32'h4);
      wait_idle();
      pop_all(2);
    end

    // A flush with nothing running retires only the queue
    apb_write(AddrCtrl, 32'h2);
    for (int i = 0; i < 3; i++) begin
      push_job(3, 16'(16'hB200 + i), make_desc(0, 8, 1, 114), next_desc_addr(), 1'b0, 0, allow(
               StatusFlushed), 0);
    end
    apb_write(AddrCtrl, 32'h6);
    repeat (30) @(posedge clk);
    apb_expect(AddrStatus, {10'd0, 6'd3, 16'h0004});
    apb_write(AddrCtrl, 32'h0);
    pop_all(3);
    apb_write(AddrIrqStatus, IrqAll);
    check_counters();
    $display("[%0t] flush done", $time);
  endtask

  task automatic test_deadlines();
    words_t flag_only;
    int     duration;
    int     outcomes  [16];
    flag_only        = make_template(2'd2, 5'd16, 4'd12, 32'hE4E4_1B1B, 1);
    flag_only[0][18] = 1'b1;
    write_template(1, flag_only);
    apb_write(AddrIrqStatus, IrqAll);

    // A queued job expires behind the running one and its record comes first
    hold_jobs = 1'b1;
    push_job(0, 16'hC001, make_desc(0, 3276, 14, 120), next_desc_addr(), 1'b0, 0);
    push_job(3, 16'hC002, make_desc(0, 8, 1, 121), next_desc_addr(), 1'b0, 300, allow(StatusDeadline
             ), 0);
    push_job(3, 16'hC003, make_desc(0, 8, 1, 122), next_desc_addr(), 1'b0, 0);
    push_job(3, 16'hC004, make_desc(0, 8, 1, 123), next_desc_addr(), 1'b0, 1, allow(StatusDeadline),
             0);
    repeat (400) @(posedge clk);
    check(record_cycle.exists(16'hC002) && record_cycle.exists(16'hC004), "queued jobs expired");
    check(job_active && job_ctx.tag == 16'hC001, "running job untouched");
    apb_expect(AddrIrqStatus, 32'h1 << IrqDeadlineMiss, 32'h1 << IrqDeadlineMiss);
    hold_jobs = 1'b0;
    wait_idle();
    pop_all(4);

    // A running job is aborted at expiry
    hold_jobs = 1'b1;
    push_job(0, 16'hC005, make_desc(0, 3276, 14, 124), next_desc_addr(), 1'b0, 500, allow(
             StatusDeadline));
    push_job(3, 16'hC006, make_desc(0, 8, 1, 125), next_desc_addr(), 1'b0, 0);
    repeat (600) @(posedge clk);
    hold_jobs = 1'b0;
    wait_idle();
    check(starts > 0 && record_status[16'hC006] == StatusOk, "next job after a deadline abort");

    // A job under deadline_flag_only runs on and is flagged
    hold_jobs = 1'b1;
    push_job(1, 16'hC007, make_desc(0, 3276, 14, 126), next_desc_addr(), 1'b0, 500, allow(
             StatusDeadline), -1, 1'b1);
    repeat (700) @(posedge clk);
    check(job_active && !job_abort && job_ctx.tag == 16'hC007, "flagged job runs on");
    hold_jobs = 1'b0;
    wait_idle();

    // Expiry during the descriptor read
    desc_hold = 1'b1;
    push_job(3, 16'hC008, make_desc(0, 8, 1, 127), next_desc_addr(), 1'b0, 40, allow(StatusDeadline
             ), 0);
    repeat (80) @(posedge clk);
    desc_hold = 1'b0;
    wait_idle();
    pop_all(4);

    // Deadlines around the job's own duration, each record OK only within it
    push_job(3, 16'hC100, make_desc(0, 8, 1, 128), next_desc_addr(), 1'b0, 0);
    wait_idle();
    duration = int'(record_cycle[16'hC100] - expect_push_cycle(16'hC100));
    outcomes = '{default: 0};
    for (int delta = -8; delta <= 8; delta++) begin
      bit [15:0] tag;
      tag = 16'(16'hC110 + delta + 8);
      push_job(3, tag, make_desc(0, 8, 1, 129), next_desc_addr(), 1'b0, duration + delta, allow(
               StatusOk, StatusDeadline), 2);
      wait_idle();
      outcomes[record_status[tag]]++;
    end
    check(outcomes[StatusOk] > 0 && outcomes[StatusDeadline] > 0, $sformatf(
          "boundary sweep, %0d OK and %0d late", outcomes[StatusOk], outcomes[StatusDeadline]));
    pop_all(18);
    apb_write(AddrIrqStatus, IrqAll);
    check_counters();
    $display("[%0t] deadlines done, job of %0d cycles", $time, duration);
  endtask

  // Deadlines that expire across the carry into the upper half of the time
  // base, reached by waiting
  task automatic test_time_carry();
    int unsigned low;
    low = int'(u_scheduler.now_low_q);
    repeat ((65536 + 65536 - 250 - low) % 65536) @(posedge clk);
    hold_jobs = 1'b1;
    push_job(0, 16'hD001, make_desc(0, 3276, 14, 140), next_desc_addr(), 1'b0, 600, allow(
             StatusDeadline));
    push_job(3, 16'hD002, make_desc(0, 8, 1, 141), next_desc_addr(), 1'b0, 300, allow(StatusDeadline
             ), 0);
    repeat (800) @(posedge clk);
    hold_jobs = 1'b0;
    wait_idle();
    check(record_status.exists(16'hD001) && record_status.exists(16'hD002),
          "jobs expired across the carry");
    pop_all(2);
    apb_write(AddrIrqStatus, IrqAll);
    check_counters();
    $display("[%0t] time base carry done", $time);
  endtask

  task automatic test_saturation();
    force u_registers.job_count_q = 32'hFFFF_FFFE;
    force u_registers.error_count_q = 32'hFFFF_FFFE;
    force u_registers.retry_count_q = 32'hFFFF_FFF0;
    force u_registers.failure_count_q = 32'hFFFF_FFF0;
    force u_registers.fallback_count_q = 32'hFFFF_FFFE;
    force u_registers.deadline_miss_count_q = 32'hFFFF_FFFE;
    force u_registers.cov_retry_count_q = 32'hFFFF_FFF0;
    force u_registers.cov_fallback_count_q = 32'hFFFF_FFFE;
    @(posedge clk);
    release u_registers.job_count_q;
    release u_registers.error_count_q;
    release u_registers.retry_count_q;
    release u_registers.failure_count_q;
    release u_registers.fallback_count_q;
    release u_registers.deadline_miss_count_q;
    release u_registers.cov_retry_count_q;
    release u_registers.cov_fallback_count_q;
    write_template(2, irc_template(make_template(2'd0, 5'd2, 4'd2, 32'h0, 133), 5'd1, 16'h0040));
    push_job(2, 16'hE033, make_desc(0, 3276, 1, 133), next_desc_addr());
    for (int i = 0; i < 3; i++) begin
      push_job(0, 16'(16'hE000 + i), make_desc(0, 3276, 14, 130), next_desc_addr());
      push_job(3, 16'(16'hE010 + i), make_desc(0, 8, 1, 131), next_desc_addr() + 32'h20);
      push_job(3, 16'(16'hE020 + i), make_desc(0, 8, 1, 132), next_desc_addr(), 1'b0, 1, allow(
               StatusDeadline), 0);
    end
    wait_idle();
    pop_all(10);
    apb_expect(AddrJobCount, 32'hFFFF_FFFF);
    apb_expect(AddrErrorCount, 32'hFFFF_FFFF);
    apb_expect(AddrRetryCount, 32'hFFFF_FFFF);
    apb_expect(AddrFailCount, 32'hFFFF_FFFF);
    apb_expect(AddrFallbackCount, 32'hFFFF_FFFF);
    apb_expect(AddrDeadlineCount, 32'hFFFF_FFFF);
    apb_expect(AddrCovRetryCount, 32'hFFFF_FFFF);
    apb_expect(AddrCovFallbackCount, 32'hFFFF_FFFF);
    apb_write(AddrIrqStatus, IrqAll);
    $display("[%0t] counter saturation done", $time);
  endtask

  task automatic test_reset_mid_job();
    hold_jobs = 1'b1;
    push_job(0, 16'h9001, make_desc(0, 500, 2, 95), next_desc_addr());
    push_job(0, 16'h9002, make_desc(0, 500, 2, 96), next_desc_addr());
    apb_write(AddrIrqEnable, IrqAll);
    apb_write(AddrSampleLead, 32'd99);
    wait (job_start === 1'b1);
    repeat (30) @(posedge clk);
    #(ClockPeriod / 4);
    rst_n = 1'b0;
    #(ClockPeriod / 4);
    check(!job_active && !pready && !irq, $sformatf(
          "outputs drop in reset: active %b pready %b irq %b", job_active, pready, irq));
    expect_q.delete();
    started_since_record  = 1'b0;
    have_job_id           = 1'b0;
    model_jobs            = 0;
    model_errors          = 0;
    model_retries         = 0;
    model_failures        = 0;
    model_fallbacks       = 0;
    model_deadline_misses = 0;
    model_cov_retries     = 0;
    model_cov_fallbacks   = 0;
    hold_jobs             = 1'b0;
    foreach (templates[t]) templates[t] = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    test_reset_values();
    write_template(0, make_template(2'd2, 5'd16, 4'd12, 32'hE4E4_1B1B, 1));
    push_job(0, 16'h9003, make_desc(0, 500, 2, 97), next_desc_addr());
    wait_idle();
    pop_all(1);
    check(job_ctx.job_id == 8'd0, "job id restarts after reset");
    check_counters();
    $display("[%0t] reset during a job done", $time);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    test_first_access();
    test_reset_values();
    test_register_access();
    test_irq();
    test_basic_job();
    test_template_snapshot();
    test_full_queue();
    test_reservation();
    test_desc_checks();
    test_irc();
    test_geometry();
    test_bus_errors();
    test_quiesce_drain();
    test_abort();
    test_flush();
    test_deadlines();
    test_time_carry();
    test_saturation();
    test_reset_mid_job();
    repeat (10) @(posedge clk);
    check(expect_q.size() == 0, "every expected record written");
    $display("jobs started %0d, records %0d", starts, records);
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

  initial begin
    repeat (Timeout) @(posedge clk);
    $fatal(1, "FAIL: timeout");
  end

endmodule
