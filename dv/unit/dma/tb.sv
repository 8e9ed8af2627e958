// =============================================================================
// tb.sv
// DMA unit testbench
// =============================================================================

module tb;

  import mtn_pkg::*;
  import dma_tb_pkg::*;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  always #1 clk_i = !clk_i;

  logic                         job_start = 1'b0;
  logic                         job_active = 1'b0;
  logic                         job_abort = 1'b0;
  logic                         job_clear = 1'b0;
  job_ctx_t                     job_ctx = '0;
  ctrl_t                        ctrl = '0;

  axi_ax_t                      rd0_ar;
  logic                         rd0_arvalid;
  logic                         rd0_arready;
  axi_r_t                       rd0_r;
  logic                         rd0_rvalid;
  logic                         rd0_rready;
  axi_ax_t                      rd1_ar;
  logic                         rd1_arvalid;
  logic                         rd1_arready;
  axi_r_t                       rd1_r;
  logic                         rd1_rvalid;
  logic                         rd1_rready;
  axi_ax_t                      wr_aw;
  logic                         wr_awvalid;
  logic                         wr_awready;
  axi_w_t                       wr_w;
  logic                         wr_wvalid;
  logic                         wr_wready;
  axi_b_t                       wr_b;
  logic                         wr_bvalid;
  logic                         wr_bready;

  logic                         desc_req_valid = 1'b0;
  bit                           desc_start = 1'b0;
  logic      [AxiAddrWidth-1:0] desc_req_addr = '0;
  logic                         desc_req_ready;
  logic                         desc_rsp_valid;
  logic      [AxiDataWidth-1:0] desc_rsp_data;
  logic                         desc_rsp_error;

  logic                         est_valid;
  est_beat_t                    est;
  logic                         est_ready = 1'b0;
  logic                         hslot_release = 1'b0;
  logic                         smp_valid;
  logic      [AxiDataWidth-1:0] smp_data;
  logic                         smp_ready = 1'b0;
  pace_t                        pace;
  logic      [            23:0] pace_position = '0;
  logic      [      SeqWidth:0] pace_committed = '0;
  logic      [      SeqWidth:0] pace_finished = '0;

  logic                              cov_valid;
  cov_beat_t                         cov;
  logic                              cov_ready = 1'b0;
  logic      [           SeqWidth:0] cov_taken = '0;
  logic      [           SeqWidth:0] linv_ready = '0;
  logic      [CovRemainingWidth-1:0] factor_remaining = '1;

  assign pace.beat_position    = pace_position;
  assign pace.committed_groups = pace_committed;
  assign pace.finished_groups  = pace_finished;

  logic     wr_llr_valid = 1'b0;
  wr_beat_t wr_llr = '0;
  logic     wr_llr_ready;
  logic     wr_rep_valid = 1'b0;
  wr_beat_t wr_rep = '0;
  logic     wr_rep_ready;

  logic     dma_idle;
  logic     write_idle;
  logic     abort_done;
  logic     read_error;
  logic     write_error;

  mtn_dma u_dma (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .job_start_i     (job_start),
    .job_active_i    (job_active),
    .job_abort_i     (job_abort),
    .job_clear_i     (job_clear),
    .job_ctx_i       (job_ctx),
    .ctrl_i          (ctrl),
    .rd0_ar_o        (rd0_ar),
    .rd0_arvalid_o   (rd0_arvalid),
    .rd0_arready_i   (rd0_arready),
    .rd0_r_i         (rd0_r),
    .rd0_rvalid_i    (rd0_rvalid),
    .rd0_rready_o    (rd0_rready),
    .rd1_ar_o        (rd1_ar),
    .rd1_arvalid_o   (rd1_arvalid),
    .rd1_arready_i   (rd1_arready),
    .rd1_r_i         (rd1_r),
    .rd1_rvalid_i    (rd1_rvalid),
    .rd1_rready_o    (rd1_rready),
    .wr_aw_o         (wr_aw),
    .wr_awvalid_o    (wr_awvalid),
    .wr_awready_i    (wr_awready),
    .wr_w_o          (wr_w),
    .wr_wvalid_o     (wr_wvalid),
    .wr_wready_i     (wr_wready),
    .wr_b_i          (wr_b),
    .wr_bvalid_i     (wr_bvalid),
    .wr_bready_o     (wr_bready),
    .desc_req_valid_i(desc_req_valid),
    .desc_req_addr_i (desc_req_addr),
    .desc_req_ready_o(desc_req_ready),
    .desc_rsp_valid_o(desc_rsp_valid),
    .desc_rsp_data_o (desc_rsp_data),
    .desc_rsp_error_o(desc_rsp_error),
    .est_valid_o     (est_valid),
    .est_o           (est),
    .est_ready_i     (est_ready),
    .hslot_release_i (hslot_release),
    .cov_valid_o     (cov_valid),
    .cov_o           (cov),
    .cov_ready_i     (cov_ready),
    .cov_taken_i     (cov_taken),
    .linv_ready_i    (linv_ready),
    .factor_remaining_i(factor_remaining),
    .smp_valid_o     (smp_valid),
    .smp_data_o      (smp_data),
    .smp_ready_i     (smp_ready),
    .pace_i          (pace),
    .wr_llr_valid_i  (wr_llr_valid),
    .wr_llr_i        (wr_llr),
    .wr_llr_ready_o  (wr_llr_ready),
    .wr_rep_valid_i  (wr_rep_valid),
    .wr_rep_i        (wr_rep),
    .wr_rep_ready_o  (wr_rep_ready),
    .idle_o          (dma_idle),
    .write_idle_o    (write_idle),
    .abort_done_o    (abort_done),
    .read_error_o    (read_error),
    .write_error_o   (write_error)
  );

  dma_axi_read_slave u_rd0 (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .ar_i     (rd0_ar),
    .arvalid_i(rd0_arvalid),
    .arready_o(rd0_arready),
    .r_o      (rd0_r),
    .rvalid_o (rd0_rvalid),
    .rready_i (rd0_rready)
  );

  dma_axi_read_slave u_rd1 (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .ar_i     (rd1_ar),
    .arvalid_i(rd1_arvalid),
    .arready_o(rd1_arready),
    .r_o      (rd1_r),
    .rvalid_o (rd1_rvalid),
    .rready_i (rd1_rready)
  );

  dma_axi_write_slave u_wr (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .aw_i     (wr_aw),
    .awvalid_i(wr_awvalid),
    .awready_o(wr_awready),
    .w_i      (wr_w),
    .wvalid_i (wr_wvalid),
    .wready_o (wr_wready),
    .b_o      (wr_b),
    .bvalid_o (wr_bvalid),
    .bready_i (wr_bready)
  );

  // ===========================================================================
  // Scoreboard state
  // ===========================================================================

  longint             cycle = 0;
  int unsigned        failures = 0;
  int unsigned        read_error_pulses = 0;
  int unsigned        write_error_pulses = 0;
  int unsigned        expected_read_errors = 0;

  logic        [31:0] sample_addr_q            [$];
  int unsigned        sample_beat_of           [logic [31:0]];
  int unsigned        group_end_q              [$];
  int unsigned        group_count;
  int unsigned        finished_groups;
  int unsigned        committed_groups;

  wr_beat_t           llr_beats_q              [$];
  int unsigned        group_last_beat_q        [$];
  bit                 expected_bytes           [longint];
  longint             handshake_time           [longint];

  longint             sample_first;
  longint             sample_last;
  longint             estimate_first;
  longint             estimate_last;
  int unsigned        estimate_beats;

  // Coverage of the job list
  bit                 seen_antennas            [int unsigned];
  bit                 seen_group_size          [int unsigned];
  bit                 seen_symbols             [int unsigned];
  int unsigned        short_groups = 0;
  int unsigned        read_page_splits = 0;
  int unsigned        write_page_splits = 0;
  int unsigned        write_chunk_splits = 0;

  // W beats of the current job
  int unsigned        w_rate_beats;
  longint             w_rate_first;
  longint             w_rate_cycles;

  always @(posedge clk_i) begin
    if (rst_ni && wr_wvalid && wr_wready) begin
      if (w_rate_beats == 0) w_rate_first = cycle;
      w_rate_beats++;
      w_rate_cycles = cycle - w_rate_first + 1;
    end
  end

  always @(posedge clk_i) begin
    cycle++;
    if (cycle > Watchdog) begin
      $error("watchdog: %0d cycles", cycle);
      $finish;
    end
    if (rst_ni && read_error) read_error_pulses++;
    if (rst_ni && write_error) write_error_pulses++;
    if (rst_ni && wr_awvalid && wr_awready &&
        ((int'(wr_aw.addr[11:0]) + 64 * (int'(wr_aw.len) + 1)) == 4096)) begin
      write_page_splits++;
    end
  end

  // Bursts in flight on each read master, AR handshakes less last R beats,
  // and the most seen in the current job
  int unsigned        rd0_bursts_open = 0;
  int unsigned        rd1_bursts_open = 0;
  int unsigned        rd0_bursts_max = 0;
  int unsigned        rd1_bursts_max = 0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      rd0_bursts_open = 0;
      rd1_bursts_open = 0;
    end else begin
      if (rd0_arvalid && rd0_arready) rd0_bursts_open++;
      if (rd0_rvalid && rd0_rready && rd0_r.last) rd0_bursts_open--;
      if (rd1_arvalid && rd1_arready) rd1_bursts_open++;
      if (rd1_rvalid && rd1_rready && rd1_r.last) rd1_bursts_open--;
      if (rd0_bursts_open > rd0_bursts_max) rd0_bursts_max = rd0_bursts_open;
      if (rd1_bursts_open > rd1_bursts_max) rd1_bursts_max = rd1_bursts_open;
    end
  end

  function automatic void fail(string text);
    failures++;
    $error("%s", text);
  endfunction

  // Error window of the read models, set with the job
  logic [31:0] error_low = '0;
  logic [31:0] error_high = '1;

  function automatic bit read_fails(logic [31:0] addr);
    return error_within(addr, cfg_now.error_salt, error_low, error_high);
  endfunction

  function automatic longint beat_key(logic [31:0] addr, logic [AxiStrbWidth-1:0] strb);
    int unsigned first;
    first = 0;
    for (int lane = AxiStrbWidth - 1; lane >= 0; lane--) begin
      if (strb[lane]) first = lane;
    end
    return (longint'(addr) << 8) | longint'(first);
  endfunction

  // ===========================================================================
  // Expected streams
  // ===========================================================================

  function automatic int unsigned size_of_group(job_cfg_t cfg, int unsigned group);
    int unsigned rest;
    rest = cfg.subcarriers - group * cfg.group_size;
    return (rest < cfg.group_size) ? rest : cfg.group_size;
  endfunction

  function automatic void plan_samples(job_cfg_t cfg);
    int unsigned beats_per_re;
    sample_addr_q.delete();
    sample_beat_of.delete();
    group_end_q.delete();
    beats_per_re = cfg.antennas / 16;
    for (int unsigned group = 0; group < group_count; group++) begin
      for (int unsigned symbol = 0; symbol < cfg.symbols; symbol++) begin
        logic        [31:0] chunk;
        int unsigned        chunk_beats;
        chunk = cfg.sample_base + symbol * cfg.sample_stride
              + group * cfg.group_size * 4 * cfg.antennas;
        chunk_beats = size_of_group(cfg, group) * beats_per_re;
        if ((int'(chunk[11:0]) + 64 * chunk_beats) > 4096) read_page_splits++;
        for (int unsigned beat = 0; beat < chunk_beats; beat++) begin
          sample_beat_of[chunk+64*beat] = sample_addr_q.size();
          sample_addr_q.push_back(chunk + 64 * beat);
        end
      end
      group_end_q.push_back(sample_addr_q.size());
    end
  endfunction

  function automatic void emit(ref wr_beat_t beat, input bit flush);
    if (beat.strb == '0) return;
    beat.flush = flush;
    llr_beats_q.push_back(beat);
    beat.strb = '0;
    beat.data = '0;
  endfunction

  function automatic void plan_writes(job_cfg_t cfg);
    wr_beat_t beat;
    llr_beats_q.delete();
    group_last_beat_q.delete();
    expected_bytes.delete();
    beat = '0;
    for (int unsigned group = 0; group < group_count; group++) begin
      int unsigned records;
      records = size_of_group(cfg, group);
      for (int unsigned symbol = 0; symbol < cfg.symbols; symbol++) begin
        logic [31:0] chunk;
        chunk = cfg.output_base + symbol * cfg.output_stride
              + group * cfg.group_size * cfg.record_bytes;
        if ((int'(chunk[11:0]) + records * cfg.record_bytes) > 4096) write_chunk_splits++;
        for (int unsigned record = 0; record < records; record++) begin
          for (int unsigned index = 0; index < cfg.record_bytes; index++) begin
            logic [31:0] addr;
            addr = chunk + record * cfg.record_bytes + index;
            if ((beat.strb != '0) && (beat.addr != {addr[31:6], 6'd0})) emit(beat, 1'b0);
            beat.addr                      = {addr[31:6], 6'd0};
            beat.strb[addr[5:0]]           = 1'b1;
            beat.data[addr[5:0]*8+:8]      = pattern_byte(addr);
            expected_bytes[longint'(addr)] = 1'b1;
          end
          if ($urandom_range(0, 99) < cfg.flush_pct) emit(beat, 1'b1);
        end
        emit(beat, 1'b1);
      end
      group_last_beat_q.push_back(llr_beats_q.size());
      if (cfg.report_base != 0) begin
        for (int unsigned index = 0; index < 64; index++) begin
          logic [31:0] addr;
          addr                           = cfg.report_base + 32'(64 * group + index);
          expected_bytes[longint'(addr)] = 1'b1;
        end
      end
    end
    llr_beats_q[llr_beats_q.size()-1].last = 1'b1;
  endfunction

  // ===========================================================================
  // Application side
  // ===========================================================================

  // Every driver is a clocked process, so it sees the DUT outputs of the
  // cycle that ends at this edge.
  bit          job_running = 1'b0;
  job_cfg_t    cfg_now;
  int unsigned sample_index;
  int unsigned estimate_group;
  int unsigned estimate_row;
  int unsigned released_groups;
  int unsigned commit_wait;
  int unsigned release_wait;

  always @(posedge clk_i) begin
    if (smp_valid && smp_ready) begin
      if (sample_index >= sample_addr_q.size()) begin
        fail("sample beat beyond the job");
      end else begin
        if (smp_data !== pattern_beat(sample_addr_q[sample_index])) begin
          fail(
            $sformatf(
            "sample beat %0d (address %h) has wrong data", sample_index, sample_addr_q[sample_index]
            ));
        end
        if (read_fails(sample_addr_q[sample_index])) expected_read_errors++;
        if (sample_index == 0) sample_first = cycle;
        sample_last = cycle;
        sample_index++;
        if (sample_index == group_end_q[finished_groups]) finished_groups++;
        pace_position <= 24'(sample_index);
        pace_finished <= (SeqWidth + 1)'(finished_groups);
      end
    end
    if (job_start) begin
      pace_position <= '0;
      pace_finished <= '0;
    end
    smp_ready <= (job_running || job_abort) && ($urandom_range(0, 99) < cfg_now.consume_pct);
  end

  always @(posedge clk_i) begin
    if (est_valid && est_ready) begin
      logic [31:0] addr;
      addr = cfg_now.estimate_base + estimate_group * cfg_now.group_stride + 64 * estimate_row;
      if (estimate_group >= group_count) begin
        fail("estimate beat beyond the job");
      end else begin
        if ((est.seq != SeqWidth'(estimate_group)) || (est.row != AntennaIndexWidth'(estimate_row)) ||
            (est.last != (estimate_row == cfg_now.antennas - 1))) begin
          fail($sformatf(
               "estimate tag seq %0d row %0d last %0b, expected group %0d row %0d",
               est.seq,
               est.row,
               est.last,
               estimate_group,
               estimate_row
               ));
        end
        if (est.data !== beat16_t'(pattern_beat(addr))) begin
          fail($sformatf("estimate group %0d row %0d has wrong data", estimate_group, estimate_row
               ));
        end
        if (read_fails(addr)) expected_read_errors++;
        if (estimate_beats == 0) estimate_first = cycle;
        estimate_last = cycle;
        estimate_beats++;
        estimate_row++;
        if (estimate_row == cfg_now.antennas) begin
          estimate_row = 0;
          estimate_group++;
        end
      end
    end
    est_ready <= (job_running || job_abort) && ($urandom_range(0, 99) < cfg_now.consume_pct) &&
                 whitening_ready();
  end

  // Filter commits need the group's estimates and one of three banks, and
  // H slots come back in group order some time after the commit.
  always @(posedge clk_i) begin
    hslot_release <= 1'b0;
    if (job_running) begin
      if ((committed_groups < group_count) && (estimate_group > committed_groups) &&
          (committed_groups < finished_groups + 3)) begin
        if (commit_wait == 0) begin
          committed_groups++;
          pace_committed <= (SeqWidth + 1)'(committed_groups);
          commit_wait = cfg_now.strict ? 0 : $urandom_range(0, 40);
        end else begin
          commit_wait--;
        end
      end
      if (released_groups < committed_groups) begin
        if (release_wait == 0) begin
          hslot_release <= 1'b1;
          released_groups++;
          release_wait = cfg_now.strict ? 0 : $urandom_range(0, 60);
        end else begin
          release_wait--;
        end
      end
    end
    if (job_start) pace_committed <= '0;
  end

  // ===========================================================================
  // Covariance unit model
  // ===========================================================================

  // Coverage of the IRC jobs
  int unsigned        cov_page_splits = 0;
  int unsigned        cov_errors = 0;
  int unsigned        cov_retries = 0;
  int unsigned        groups_at_gate = 0;
  int unsigned        groups_in_factor_lead = 0;
  int unsigned        restarts_holding = 0;
  int unsigned        restart_starts_max = 0;
  int unsigned        cov_interleaved = 0;
  int unsigned        aborts_cov_owed = 0;

  // Covariance plan of the job, from the layout of the specification
  int unsigned        span_count;
  int unsigned        span_beats;
  logic        [31:0] cov_addr_q                [$];
  logic        [31:0] cov_burst_addr_q          [$];
  int unsigned        cov_burst_beats_q         [$];
  int unsigned        cov_burst_span_q          [$];
  int unsigned        span_burst_end_q          [$];

  function automatic void plan_covariance(job_cfg_t cfg);
    cov_addr_q.delete();
    cov_burst_addr_q.delete();
    cov_burst_beats_q.delete();
    cov_burst_span_q.delete();
    span_burst_end_q.delete();
    span_count = 0;
    span_beats = covariance_beats(cfg.antennas);
    if (!cfg.irc) return;
    span_count = (group_count + cfg.span_length - 1) / cfg.span_length;
    for (int unsigned span = 0; span < span_count; span++) begin
      logic        [31:0] addr;
      int unsigned        rest;
      addr = cfg.covariance_base + span * cfg.span_stride;
      rest = span_beats;
      for (int unsigned beat = 0; beat < span_beats; beat++) begin
        cov_addr_q.push_back(addr + 64 * beat);
      end
      while (rest != 0) begin
        int unsigned beats;
        int unsigned page_rest;
        page_rest = (4096 - int'(addr[11:0])) / 64;
        beats = (rest < 16) ? rest : 16;
        if (page_rest < beats) beats = page_rest;
        if ((beats < 16) && (beats < rest)) cov_page_splits++;
        cov_burst_addr_q.push_back(addr);
        cov_burst_beats_q.push_back(beats);
        cov_burst_span_q.push_back(span);
        addr += 64 * beats;
        rest -= beats;
      end
      span_burst_end_q.push_back(cov_burst_addr_q.size());
    end
  endfunction

  // Model state. The unit keeps one span in its R buffer, factors one span
  // at a time into one of two L^-1 buffers, and frees the R buffer some
  // cycles before the span's L^-1 is ready.
  bit                 irc_active = 1'b0;
  int unsigned        cov_index;
  int unsigned        taken_count;
  int unsigned        linv_count;
  bit                 r_full;
  int unsigned        r_span;
  bit                 factoring;
  bit                 retried;
  int unsigned        countdown;
  int unsigned        factor_full;
  int unsigned        take_lag;
  int unsigned        factor_slack;
  int unsigned        retry_at;
  int unsigned        retry_delay;
  int unsigned        gate_marked;
  int unsigned        taken_marked;
  longint             gate_time                 [int unsigned];
  longint             taken_time                [int unsigned];
  int unsigned        cov_ar_index;
  bit                 last_ar_estimate;

  // From a restart until the span's gate opens again, only the group starts
  // already on their way to AR may appear
  int unsigned        groups_started;
  bit                 hold_active;
  int unsigned        hold_span;
  longint             hold_time;
  int unsigned        hold_starts;

  // The whitening array takes a group's estimates once its span's L^-1 is
  // ready
  function automatic bit whitening_ready();
    return !cfg_now.irc || (estimate_group / cfg_now.span_length < linv_count);
  endfunction

  // L^-1 buffer of span s, free once every group of span s-2 is whitened
  function automatic bit linv_buffer_free(int unsigned span);
    return (span < 2) || (estimate_group >= (span - 1) * cfg_now.span_length);
  endfunction

  function automatic void reset_covariance_model();
    cov_index    = 0;
    taken_count  = 0;
    linv_count   = 0;
    r_full       = 1'b0;
    r_span       = 0;
    factoring    = 1'b0;
    retried      = 1'b0;
    countdown    = 0;
    gate_marked  = 0;
    taken_marked = 0;
    cov_ar_index = 0;
    last_ar_estimate = 1'b0;
    groups_started = 0;
    hold_active = 1'b0;
    hold_starts = 0;
    gate_time.delete();
    taken_time.delete();
  endfunction

  function automatic bit factor_due();
    return (factor_remaining != '1) &&
           (factor_remaining <= CovRemainingWidth'(cfg_now.factor_lead));
  endfunction

  function automatic int unsigned span_groups_left(int unsigned span);
    int unsigned first;
    int unsigned last;
    first = span * cfg_now.span_length;
    last  = first + cfg_now.span_length;
    if (last > group_count) last = group_count;
    if (groups_started > first) first = groups_started;
    return (last > first) ? last - first : 0;
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni || job_clear) irc_active = 1'b0;
    if (irc_active) begin
      // Gate and release times, from the values of the cycle ending here
      while (gate_marked < int'(linv_ready)) begin
        if (!gate_time.exists(gate_marked)) gate_time[gate_marked] = $time;
        gate_marked++;
      end
      if ((int'(linv_ready) < span_count) && factor_due() &&
          !gate_time.exists(int'(linv_ready))) begin
        gate_time[int'(linv_ready)] = $time;
      end
      if (hold_active && ((int'(linv_ready) > hold_span) || factor_due())) begin
        if (hold_starts > restart_starts_max) restart_starts_max = hold_starts;
        hold_active = 1'b0;
      end
      while ((taken_marked <= int'(cov_taken)) && (taken_marked < span_count)) begin
        taken_time[taken_marked] = $time;
        taken_marked++;
      end

      // Covariance beats in memory order, into a free R buffer
      if (cov_valid && cov_ready) begin
        if (cov_index >= cov_addr_q.size()) begin
          fail("covariance beat beyond the job");
        end else begin
          int unsigned span;
          int unsigned beat;
          span = cov_index / span_beats;
          beat = cov_index % span_beats;
          if ((cov.span != SeqWidth'(span)) || (cov.last != (beat == span_beats - 1))) begin
            fail($sformatf("covariance tag span %0d last %0b, expected span %0d beat %0d",
                           cov.span, cov.last, span, beat));
          end
          if (cov.data !== beat16_t'(pattern_beat(cov_addr_q[cov_index]))) begin
            fail($sformatf("covariance span %0d beat %0d (address %h) has wrong data", span, beat,
                           cov_addr_q[cov_index]));
          end
          if (span > taken_count) begin
            fail($sformatf("covariance of span %0d arrived before span %0d left the R buffer",
                           span, span - 1));
          end
          if (read_fails(cov_addr_q[cov_index])) begin
            expected_read_errors++;
            cov_errors++;
          end
          cov_index++;
          if (beat == span_beats - 1) begin
            r_full = 1'b1;
            r_span = span;
          end
        end
      end

      // Factorization, with at most one restart per span. A restart in the
      // gate comes 4 to 40 cycles after the gate opened and one group
      // spacing passed, while most of the span's groups have still to start.
      // ARREADY can be held low from 8 cycles before the gate opens, so that
      // group starts are still in the read engine and on the walker's
      // handshake when the restart comes.
      if (!factoring && r_full && (r_span == linv_count) && linv_buffer_free(r_span)) begin
        factoring    = 1'b1;
        retried      = 1'b0;
        factor_full  = $urandom_range(cfg_now.factor_min, cfg_now.factor_max);
        take_lag     = $urandom_range(0, 24);
        factor_slack = $urandom_range(0, 16);
        countdown    = factor_full + take_lag;
        retry_at     = 0;
        retry_delay  = group_spacing(cfg_now.antennas, cfg_now.layers, cfg_now.irc) +
            $urandom_range(4, 40);
        if (cfg_now.retry_in_gate && (cfg_now.factor_lead > factor_slack + retry_delay)) begin
          retry_at = cfg_now.factor_lead - factor_slack - retry_delay;
        end
      end else if (factoring) begin
        if (cfg_now.hold_ar_in_gate && !retried && (retry_at > take_lag + 1) &&
            (countdown == retry_at + retry_delay + 8)) begin
          u_rd1.ar_hold = 1'b1;
        end
        if (cfg_now.hold_ar_in_gate && retried && (countdown == factor_full + take_lag - 24)) begin
          u_rd1.ar_hold = 1'b0;
        end
        if (!retried && (countdown > take_lag + 1) &&
            ((countdown == retry_at) || ($urandom_range(0, 999) < cfg_now.retry_per_mille))) begin
          retried   = 1'b1;
          countdown = factor_full + take_lag;
          cov_retries++;
          if (gate_time.exists(linv_count) && (span_groups_left(linv_count) > RestartStarts)) begin
            restarts_holding++;
          end
          hold_active = 1'b1;
          hold_span   = linv_count;
          hold_time   = $time;
          hold_starts = 0;
        end
        countdown--;
        if (countdown == take_lag) begin
          taken_count++;
          r_full = 1'b0;
        end
        if (countdown == 0) begin
          linv_count++;
          factoring = 1'b0;
        end
      end

      cov_ready        <= ($urandom_range(0, 99) < cfg_now.cov_ready_pct);
      cov_taken        <= (SeqWidth + 1)'(taken_count);
      linv_ready       <= (SeqWidth + 1)'(linv_count);
      factor_remaining <= factoring ? CovRemainingWidth'(countdown + factor_slack) : '1;
    end else begin
      if (rst_ni && cov_valid && (job_running || job_abort)) fail("covariance beat in a job without IRC");
      cov_ready        <= 1'b0;
      cov_taken        <= '0;
      linv_ready       <= '0;
      factor_remaining <= '1;
    end
  end

  // ===========================================================================
  // Read requests on master 1
  // ===========================================================================

  // Each new AR on master 1 is a descriptor, an estimate burst of the job or
  // the next covariance burst of the plan. Estimate bursts of an IRC job
  // must follow their span's covariance, the span's gate and the IRC lead,
  // and with ARREADY high no estimate burst passes a covariance burst that
  // has been due for DueCycles.
  bit rd1_ar_waiting = 1'b0;
  bit check_priority = 1'b0;

  always @(posedge clk_i) begin
    if (rst_ni && job_running && rd1_arvalid && !rd1_ar_waiting) begin
      check_read_request(rd1_ar.addr, int'(rd1_ar.len) + 1);
    end
    rd1_ar_waiting = rd1_arvalid && !rd1_arready;
  end

  function automatic void check_read_request(logic [31:0] addr, int unsigned beats);
    logic [31:0] cov_end;
    logic [31:0] estimate_end;
    cov_end      = cfg_now.covariance_base + span_count * cfg_now.span_stride;
    estimate_end = cfg_now.estimate_base + group_count * cfg_now.group_stride;
    if (addr[31:24] inside {8'h08, 8'h09, 8'h0a}) return;
    if (cfg_now.irc && (addr >= cfg_now.covariance_base) && (addr < cov_end)) begin
      check_covariance_request(addr, beats);
    end else if ((addr >= cfg_now.estimate_base) && (addr < estimate_end)) begin
      if (cfg_now.irc) check_estimate_request(addr);
    end else begin
      fail($sformatf("%s: read burst at %h outside the job", cfg_now.name, addr));
    end
  endfunction

  function automatic void check_covariance_request(logic [31:0] addr, int unsigned beats);
    int unsigned span;
    if (cov_ar_index >= cov_burst_addr_q.size()) begin
      fail($sformatf("%s: covariance burst at %h beyond the job", cfg_now.name, addr));
      return;
    end
    span = cov_burst_span_q[cov_ar_index];
    if ((addr != cov_burst_addr_q[cov_ar_index]) || (beats != cov_burst_beats_q[cov_ar_index])) begin
      fail($sformatf("%s: covariance burst %0d at %h of %0d beats, expected %h of %0d beats",
                     cfg_now.name, cov_ar_index, addr, beats, cov_burst_addr_q[cov_ar_index],
                     cov_burst_beats_q[cov_ar_index]));
    end
    if ((span == 0) || (cov_burst_span_q[cov_ar_index-1] != span)) begin
      if (!taken_time.exists(span) || (taken_time[span] >= $time)) begin
        fail($sformatf("%s: covariance of span %0d requested before span %0d was taken",
                       cfg_now.name, span, span - 1));
      end
    end
    if (last_ar_estimate) cov_interleaved++;
    last_ar_estimate = 1'b0;
    cov_ar_index++;
  endfunction

  function automatic void check_estimate_request(logic [31:0] addr);
    int unsigned group;
    int unsigned span;
    int unsigned first_beat;
    group = (addr - cfg_now.estimate_base) / cfg_now.group_stride;
    span  = group / cfg_now.span_length;
    last_ar_estimate = 1'b1;

    // Every estimate burst yields to a covariance burst that is due
    if (check_priority && (cov_ar_index < cov_burst_addr_q.size())) begin
      int unsigned next_span;
      next_span = cov_burst_span_q[cov_ar_index];
      if (taken_time.exists(next_span) &&
          ($time - taken_time[next_span] >= longint'(DueCycles * ClockPeriod))) begin
        fail($sformatf("%s: estimate burst at %h passed covariance burst %0d of span %0d",
                       cfg_now.name, addr, cov_ar_index, next_span));
      end
    end
    if (addr != cfg_now.estimate_base + group * cfg_now.group_stride) return;

    // The first burst of a group
    groups_started++;
    if (hold_active && (span == hold_span) && ($time > hold_time)) begin
      hold_starts++;
      if (hold_starts > RestartStarts) begin
        fail($sformatf("%s: group %0d started %0d cycles after span %0d restarted, before its gate",
                       cfg_now.name, group, ($time - hold_time) / ClockPeriod, span));
      end
    end
    if (cov_ar_index < span_burst_end_q[span]) begin
      fail($sformatf("%s: group %0d issued before the covariance of span %0d", cfg_now.name,
                     group, span));
    end
    if (!gate_time.exists(span) || (gate_time[span] >= $time)) begin
      fail($sformatf("%s: group %0d issued before span %0d was factored or within the lead",
                     cfg_now.name, group, span));
    end else begin
      if ($time - gate_time[span] <= longint'(8 * ClockPeriod)) groups_at_gate++;
      if (int'(linv_ready) <= span) groups_in_factor_lead++;
    end
    first_beat = (group == 0) ? 0 : group_end_q[group-1];
    if (first_beat >= pace_position + lead_beats(cfg_now.irc_lead)) begin
      fail($sformatf("%s: group %0d issued at beat %0d, beyond position %0d and IRC lead %0d",
                     cfg_now.name, group, first_beat, pace_position, cfg_now.irc_lead));
    end
  endfunction

  // ===========================================================================
  // Group spacing
  // ===========================================================================

  // Group starts are timed at the walker's handshake, because the read
  // engine can pass two of them to AR back to back behind a held ARREADY
  int unsigned group_starts_spaced = 0;
  int unsigned irc_starts_whiten_spaced = 0;
  int unsigned irc_starts_layer_spaced = 0;
  bit          group_start_seen;
  longint      group_start_time;

  function automatic bit estimate_group_start(logic [31:0] addr);
    return (addr >= cfg_now.estimate_base) &&
           ((addr - cfg_now.estimate_base) % cfg_now.group_stride == 0);
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni || job_start) begin
      group_start_seen = 1'b0;
    end else if (u_dma.estimate_req_valid && u_dma.estimate_req_ready &&
                 estimate_group_start(u_dma.estimate_req.addr)) begin
      if (group_start_seen) begin
        int unsigned gap;
        int unsigned spacing;
        gap     = int'(($time - group_start_time) / ClockPeriod);
        spacing = group_spacing(cfg_now.antennas, cfg_now.layers, cfg_now.irc);
        if (gap < spacing) begin
          fail($sformatf("%s: group at %h started %0d cycles after the one before, spacing %0d",
                         cfg_now.name, u_dma.estimate_req.addr, gap, spacing));
        end
        if (gap <= spacing + 1) begin
          group_starts_spaced++;
          if (cfg_now.irc && (spacing > 16 * cfg_now.layers)) irc_starts_whiten_spaced++;
          if (cfg_now.irc && (spacing == 16 * cfg_now.layers)) irc_starts_layer_spaced++;
        end
      end
      group_start_seen = 1'b1;
      group_start_time = $time;
    end
  end

  // ===========================================================================
  // Leads at the walkers' handshakes
  // ===========================================================================

  // A sample burst and the first burst of an estimate group are taken only
  // while their first beat lies less than the lead ahead of the position,
  // a lead of zero counting as one. The walkers compare with a position at
  // least one cycle old, and the position only rises, so the check against
  // the current one holds as well.
  int unsigned sample_lead_checks = 0;
  int unsigned estimate_lead_checks = 0;

  function automatic int unsigned estimate_lead_of(job_cfg_t cfg);
    bit neumann;
    neumann = !cfg.fallback && ((cfg.mode == INV_NEUMANN) || (cfg.mode == INV_MATCHED));
    if (cfg.irc) return int'(LeadWidth'(cfg.irc_lead));
    return neumann ? int'(LeadWidth'(cfg.estimate_lead / 2)) : int'(LeadWidth'(cfg.estimate_lead));
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && job_running && u_dma.sample_req_valid && u_dma.sample_req_ready) begin
      if (!sample_beat_of.exists(u_dma.sample_req.addr)) begin
        fail($sformatf("%s: sample burst at %h outside the job", cfg_now.name,
                       u_dma.sample_req.addr));
      end else begin
        sample_lead_checks++;
        if (sample_beat_of[u_dma.sample_req.addr] >=
            pace_position + lead_beats(int'(LeadWidth'(cfg_now.sample_lead)))) begin
          fail($sformatf("%s: sample burst at beat %0d, beyond position %0d and lead %0d",
                         cfg_now.name, sample_beat_of[u_dma.sample_req.addr], pace_position,
                         cfg_now.sample_lead));
        end
      end
    end
    if (rst_ni && job_running && u_dma.estimate_req_valid && u_dma.estimate_req_ready &&
        estimate_group_start(u_dma.estimate_req.addr)) begin
      int unsigned group;
      int unsigned first_beat;
      group      = (u_dma.estimate_req.addr - cfg_now.estimate_base) / cfg_now.group_stride;
      first_beat = (group == 0) ? 0 : group_end_q[group-1];
      estimate_lead_checks++;
      if (first_beat >= pace_position + lead_beats(estimate_lead_of(cfg_now))) begin
        fail($sformatf("%s: group %0d taken at beat %0d, beyond position %0d and lead %0d",
                       cfg_now.name, group, first_beat, pace_position, estimate_lead_of(cfg_now)));
      end
    end
  end

  // ===========================================================================
  // Demapper side
  // ===========================================================================

  int unsigned llr_index;
  int unsigned report_index;
  int unsigned report_wait;
  bit          beats_at_clear = 1'b0;

  always @(posedge clk_i) begin
    if (wr_llr_valid && wr_llr_ready) begin
      handshake_time[beat_key(wr_llr.addr, wr_llr.strb)] = longint'($time);
      llr_index++;
    end
    // The demapper goes on writing through an abort, as the datapath does,
    // and drops its beat with the clear
    if (!rst_ni || job_clear) begin
      wr_llr_valid <= 1'b0;
    end else if (!wr_llr_valid || wr_llr_ready) begin
      if (beats_at_clear) begin
        wr_llr_valid <= 1'b1;
        wr_llr       <= llr_beats_q[0];
      end else if ((job_running || job_abort) && (llr_index < llr_beats_q.size()) && ($urandom_range(
          0, 99
        ) < cfg_now.write_pct)) begin
        wr_llr_valid <= 1'b1;
        wr_llr       <= llr_beats_q[llr_index];
      end else begin
        wr_llr_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk_i) begin
    if (wr_rep_valid && wr_rep_ready) begin
      handshake_time[beat_key(wr_rep.addr, wr_rep.strb)] = longint'($time);
      report_index++;
      report_wait = $urandom_range(0, 12);
    end
    if (!rst_ni || job_clear) begin
      wr_rep_valid <= 1'b0;
    end else if (!wr_rep_valid || wr_rep_ready) begin
      wr_rep_valid <= 1'b0;
      if (beats_at_clear) begin
        wr_rep_valid <= 1'b1;
        wr_rep       <= '{addr: cfg_now.report_base, strb: '1, flush: 1'b1, default: '0};
      end else if ((job_running || job_abort) && (cfg_now.report_base != 0) && (report_index < group_count) &&
          (llr_index >= group_last_beat_q[report_index])) begin
        if (report_wait == 0) begin
          wr_beat_t beat;
          beat       = '0;
          beat.addr  = cfg_now.report_base + 64 * report_index;
          beat.strb  = '1;
          beat.flush = 1'b1;
          for (int unsigned index = 0; index < 64; index++) begin
            beat.data[index*8+:8] = pattern_byte(beat.addr + index);
          end
          wr_rep_valid <= 1'b1;
          wr_rep       <= beat;
        end else begin
          report_wait--;
        end
      end
    end
  end

  function automatic bit job_streams_done();
    return (sample_index == sample_addr_q.size()) && (estimate_group == group_count) &&
           (released_groups == group_count) && (llr_index == llr_beats_q.size()) &&
           ((cfg_now.report_base == 0) || (report_index == group_count)) &&
           (!cfg_now.irc || ((cov_index == cov_addr_q.size()) && (linv_count == span_count)));
  endfunction

  // ===========================================================================
  // Descriptor fetch
  // ===========================================================================

  bit                 desc_busy = 1'b0;
  bit                 desc_waiting = 1'b0;
  logic        [31:0] desc_addr;
  int unsigned        desc_salt;
  int unsigned        desc_wait;

  always @(posedge clk_i) begin
    if (!rst_ni && !desc_busy) begin
      desc_req_valid <= 1'b0;
      desc_waiting = 1'b0;
    end
    if (desc_start) begin
      desc_start = 1'b0;
      desc_req_valid <= 1'b1;
      desc_req_addr  <= desc_addr;
    end
    if (desc_req_valid && desc_req_ready) begin
      desc_req_valid <= 1'b0;
      desc_waiting = 1'b1;
    end
    if (rst_ni && desc_rsp_valid) begin
      if (!desc_waiting) begin
        fail("descriptor beat without a request");
      end else begin
        if (desc_rsp_data !== pattern_beat(desc_addr)) begin
          fail($sformatf("descriptor at %h has wrong data", desc_addr));
        end
        if (desc_rsp_error !== error_within(desc_addr, desc_salt, error_low, error_high)) begin
          fail($sformatf("descriptor at %h error flag", desc_addr));
        end
      end
      desc_waiting = 1'b0;
      desc_busy    = 1'b0;
    end
    if (desc_start || !desc_busy) begin
      desc_wait = 0;
    end else begin
      desc_wait++;
      if (desc_wait > 4000) begin
        fail($sformatf("descriptor at %h never returned", desc_addr));
        desc_waiting = 1'b0;
        desc_busy    = 1'b0;
      end
    end
  end

  task automatic fetch_descriptor(logic [31:0] addr, int unsigned salt);
    @(posedge clk_i);
    desc_addr  = addr;
    desc_salt  = salt;
    desc_busy  = 1'b1;
    desc_start = 1'b1;
  endtask

  // ===========================================================================
  // One job
  // ===========================================================================

  function automatic job_ctx_t make_ctx(job_cfg_t cfg);
    job_ctx_t ctx;
    ctx = '0;
    unique case (cfg.antennas)
      32:      ctx.tmpl.antennas = ANT_32;
      64:      ctx.tmpl.antennas = ANT_64;
      default: ctx.tmpl.antennas = ANT_16;
    endcase
    ctx.tmpl.group_size       = GroupSizeWidth'(cfg.group_size);
    ctx.tmpl.layers           = LayerCountWidth'(cfg.layers);
    ctx.tmpl.inverse_mode     = cfg.mode;
    ctx.tmpl.fallback_enable  = cfg.fallback;
    ctx.desc.symbol_count     = SymbolWidth'(cfg.symbols);
    ctx.desc.subcarrier_count = SubcarrierWidth'(cfg.subcarriers);
    ctx.desc.sample_base      = cfg.sample_base;
    ctx.desc.sample_stride    = cfg.sample_stride;
    ctx.desc.estimate_base    = cfg.estimate_base;
    ctx.desc.group_stride     = cfg.group_stride;
    ctx.desc.output_base      = cfg.output_base;
    ctx.desc.output_stride    = cfg.output_stride;
    ctx.desc.report_base      = cfg.report_base;
    ctx.tmpl.irc_enable       = cfg.irc;
    ctx.tmpl.span_length      = SpanLengthWidth'(cfg.span_length);
    ctx.desc.covariance_base  = cfg.covariance_base;
    ctx.desc.span_stride      = cfg.span_stride;
    ctx.antenna_count         = (AntennaIndexWidth + 1)'(cfg.antennas);
    ctx.group_count           = SeqWidth'(group_count);
    ctx.last_group_size       = GroupSizeWidth'(size_of_group(cfg, group_count - 1));
    ctx.record_bytes          = 8'(cfg.record_bytes);
    return ctx;
  endfunction

  function automatic void set_error_window(job_cfg_t cfg);
    u_rd0.error_low  = cfg.error_low;
    u_rd0.error_high = cfg.error_high;
    u_rd1.error_low  = cfg.error_low;
    u_rd1.error_high = cfg.error_high;
    error_low        = cfg.error_low;
    error_high       = cfg.error_high;
  endfunction

  function automatic int unsigned stream_progress();
    return sample_index + estimate_beats + cov_index + released_groups + llr_index + report_index;
  endfunction

  task automatic end_hung_job(job_cfg_t cfg);
    int unsigned waited;
    job_abort <= 1'b1;
    @(posedge clk_i);
    job_running = 1'b0;
    waited = 0;
    while (!abort_done && (waited < 5000)) begin
      @(posedge clk_i);
      waited++;
    end
    if (!abort_done) fail($sformatf("%s: bus not quiet after the abort of the hung job", cfg.name));
    job_abort  <= 1'b0;
    job_active <= 1'b0;
    job_clear  <= 1'b1;
    @(posedge clk_i);
    job_clear <= 1'b0;
    repeat (2) @(posedge clk_i);
  endtask

  task automatic run_job(job_cfg_t cfg);
    longint      start;
    int unsigned wait_cycles;
    int unsigned read_errors_before;
    int unsigned write_errors_before;
    int unsigned slave_write_errors_before;
    longint      hold_max;
    int unsigned progress;
    int unsigned idle_count;

    seen_antennas[cfg.antennas]     = 1'b1;
    seen_group_size[cfg.group_size] = 1'b1;
    seen_symbols[cfg.symbols]       = 1'b1;
    if ((cfg.subcarriers % cfg.group_size) != 0) short_groups++;

    u_rd0.ready_pct    = cfg.ready_pct;
    u_rd0.valid_pct    = cfg.ready_pct;
    u_rd0.reorder      = cfg.reorder;
    u_rd0.error_salt   = cfg.error_salt;
    u_rd1.ready_pct    = cfg.ready_pct;
    u_rd1.valid_pct    = cfg.ready_pct;
    u_rd1.reorder      = cfg.reorder;
    u_rd1.error_salt   = cfg.error_salt;
    set_error_window(cfg);
    u_wr.ready_pct     = cfg.strict ? 100 : cfg.ready_pct;
    u_wr.reorder       = cfg.reorder;
    u_wr.error_one_in  = cfg.write_error ? 23 : 0;
    u_wr.written.delete();
    u_wr.beat_shown.delete();
    u_wr.max_pending = 0;
    handshake_time.delete();
    rd0_bursts_max = 0;
    rd1_bursts_max = 0;

    expected_read_errors      = 0;
    read_errors_before        = read_error_pulses;
    write_errors_before       = write_error_pulses;
    slave_write_errors_before = u_wr.errors;

    // Descriptor fetch ahead of the job
    fetch_descriptor(32'h0800_0000 + 64 * $urandom_range(0, 1023), cfg.error_salt);
    while (desc_busy) @(posedge clk_i);

    start_job(cfg);
    start = cycle;

    // One more descriptor fetch while estimates flow
    repeat ($urandom_range(50, 400)) @(posedge clk_i);
    fetch_descriptor(32'h0900_0000 + 64 * $urandom_range(0, 1023), cfg.error_salt);

    // A job whose streams stand still for StallCycles has hung. It fails and
    // is ended by an abort, so that a run with a raised error limit goes on
    // to the jobs after it.
    progress   = stream_progress();
    idle_count = 0;
    while ((!job_streams_done() || desc_busy) && (idle_count < StallCycles)) begin
      @(posedge clk_i);
      if (stream_progress() != progress) begin
        progress   = stream_progress();
        idle_count = 0;
      end else begin
        idle_count++;
      end
    end
    if (idle_count >= StallCycles) begin
      fail($sformatf("%s: no beat for %0d cycles, %0d of %0d sample beats, %0d of %0d groups' estimates",
                     cfg.name, StallCycles, sample_index, sample_addr_q.size(), estimate_group,
                     group_count));
      end_hung_job(cfg);
      return;
    end
    job_running = 1'b0;

    wait_cycles = 0;
    while (!(dma_idle && write_idle) && (wait_cycles < 5000)) begin
      @(posedge clk_i);
      wait_cycles++;
    end
    if (!(dma_idle && write_idle)) fail($sformatf("%s: DMA not idle after the job", cfg.name));
    repeat (2) @(posedge clk_i);

    job_active <= 1'b0;
    job_clear  <= 1'b1;
    @(posedge clk_i);
    job_clear <= 1'b0;
    @(posedge clk_i);

    // Every planned byte exactly once and nothing else
    foreach (u_wr.written[addr]) begin
      if (!expected_bytes.exists(addr)) begin
        fail($sformatf("%s: byte %h written outside the records", cfg.name, addr));
        break;
      end else if (u_wr.written[addr] != 1) begin
        fail($sformatf("%s: byte %h written %0d times", cfg.name, addr, u_wr.written[addr]));
        break;
      end
    end
    foreach (expected_bytes[addr]) begin
      if (!u_wr.written.exists(addr)) begin
        fail($sformatf("%s: byte %h never written", cfg.name, addr));
        break;
      end
    end
    if (u_wr.bad_bytes != 0)
      fail($sformatf("%s: %0d bytes with wrong data", cfg.name, u_wr.bad_bytes));
    u_wr.bad_bytes = 0;

    // Error pulses
    if ((read_error_pulses - read_errors_before) != expected_read_errors) begin
      fail($sformatf(
           "%s: %0d read error pulses, expected %0d",
           cfg.name,
           read_error_pulses - read_errors_before,
           expected_read_errors
           ));
    end
    if ((write_error_pulses - write_errors_before) != (u_wr.errors - slave_write_errors_before)) begin
      fail($sformatf(
           "%s: %0d write error pulses, expected %0d",
           cfg.name,
           write_error_pulses - write_errors_before,
           u_wr.errors - slave_write_errors_before
           ));
    end

    // Hold time from the beat handshake to its burst's AW
    hold_max = 0;
    foreach (handshake_time[key]) begin
      if (!u_wr.beat_shown.exists(key)) begin
        fail($sformatf("%s: beat %h never written", cfg.name, key));
        break;
      end else if ((u_wr.beat_shown[key] - handshake_time[key]) / 2 > hold_max) begin
        hold_max = (u_wr.beat_shown[key] - handshake_time[key]) / 2;
      end
    end
    if (cfg.strict && (cfg.consume_pct == 100) &&
        ((sample_last - sample_first + 1) > longint'(sample_addr_q.size()) + 16)) begin
      fail($sformatf(
           "%s: %0d sample beats took %0d cycles",
           cfg.name,
           sample_addr_q.size(),
           sample_last - sample_first + 1
           ));
    end
    if (cfg.strict && (hold_max > longint'(HoldLimit))) begin
      foreach (handshake_time[key]) begin
        if ((u_wr.beat_shown[key] - handshake_time[key]) / 2 > longint'(HoldLimit)) begin
          $display("late beat at %h, lane %0d, taken at %0t, AW at %0t", key >> 8, key[7:0],
                   handshake_time[key], u_wr.beat_shown[key]);
        end
      end
      fail($sformatf("%s: a beat waited %0d cycles for its AW", cfg.name, hold_max));
    end

    $display(
      "%s N=%0d S=%0d T=%0d K=%0d R=%0d: %0d cycles, sample %0d beats in %0d cycles, estimate %0d beats in %0d cycles, in flight rd0 %0d rd1 %0d, B pending %0d, hold %0d",
      cfg.name, cfg.antennas, cfg.group_size, cfg.symbols, cfg.subcarriers, cfg.record_bytes,
      cycle - start, sample_addr_q.size(), sample_last - sample_first + 1, estimate_beats,
      estimate_last - estimate_first + 1, rd0_bursts_max, rd1_bursts_max, u_wr.max_pending,
      hold_max);
    if (cfg.irc) begin
      if (cov_ar_index != cov_burst_addr_q.size()) begin
        fail($sformatf("%s: %0d covariance bursts, expected %0d", cfg.name, cov_ar_index,
                       cov_burst_addr_q.size()));
      end
      $display("%s: %0d spans of %0d groups, %0d covariance beats in %0d bursts", cfg.name,
               span_count, cfg.span_length, cov_index, cov_ar_index);
    end
  endtask

  // ===========================================================================
  // Reset in mid-traffic
  // ===========================================================================

  // While in reset every valid is low and no port takes a transfer
  always @(posedge clk_i) begin
    if (!rst_ni && (cycle > 4)) begin
      if (rd0_arvalid || rd1_arvalid || wr_awvalid || wr_wvalid || smp_valid || est_valid ||
          desc_rsp_valid || read_error || write_error) begin
        fail("a valid is asserted in reset");
      end
      if (rd0_rready || rd1_rready || wr_bready || desc_req_ready || wr_llr_ready || wr_rep_ready) begin
        fail("a ready is asserted in reset");
      end
    end
  end

  task automatic start_job(job_cfg_t cfg);
    group_count = (cfg.subcarriers + cfg.group_size - 1) / cfg.group_size;
    plan_samples(cfg);
    plan_writes(cfg);
    plan_covariance(cfg);
    reset_covariance_model();
    cfg_now          = cfg;
    sample_index     = 0;
    estimate_group   = 0;
    estimate_row     = 0;
    released_groups  = 0;
    commit_wait      = $urandom_range(0, 40);
    release_wait     = $urandom_range(0, 60);
    llr_index        = 0;
    report_index     = 0;
    report_wait      = 0;
    finished_groups  = 0;
    committed_groups = 0;
    estimate_beats   = 0;
    w_rate_beats     = 0;
    w_rate_cycles    = 0;
    ctrl.sample_lead            <= LeadWidth'(cfg.sample_lead);
    ctrl.estimate_lead_cholesky <= LeadWidth'(cfg.estimate_lead);
    ctrl.estimate_lead_neumann  <= LeadWidth'(cfg.estimate_lead / 2);
    set_irc_leads(cfg);
    check_priority = cfg.irc && (cfg.ready_pct == 100);
    @(posedge clk_i);
    irc_active = cfg.irc;
    job_start  <= 1'b1;
    job_active <= 1'b1;
    job_ctx    <= make_ctx(cfg);
    @(posedge clk_i);
    job_start <= 1'b0;
    job_running = 1'b1;
  endtask

  // An IRC job gets the lead of its own mode, and every other lead is large
  // so that a wrong choice issues too early. A plain job gets IRC leads of
  // one beat, which would slow it down if they were used.
  task automatic set_irc_leads(job_cfg_t cfg);
    bit neumann;
    neumann = !cfg.fallback && ((cfg.mode == INV_NEUMANN) || (cfg.mode == INV_MATCHED));
    if (cfg.irc) begin
      ctrl.irc_lead_cholesky <= neumann ? 16'hffff : LeadWidth'(cfg.irc_lead);
      ctrl.irc_lead_neumann  <= neumann ? LeadWidth'(cfg.irc_lead) : 16'hffff;
    end else begin
      ctrl.irc_lead_cholesky <= 16'd1;
      ctrl.irc_lead_neumann  <= 16'd1;
    end
    ctrl.factor_lead <= LeadWidth'(cfg.factor_lead);
  endtask

  // Reset lands while every port is busy, and a descriptor request is
  // already waiting in the first cycle after it
  task automatic run_reset(job_cfg_t cfg);
    start_job(cfg);
    repeat ($urandom_range(300, 700)) @(posedge clk_i);
    rst_ni     <= 1'b0;
    job_active <= 1'b0;
    @(posedge clk_i);
    job_running = 1'b0;
    repeat (4) @(posedge clk_i);
    desc_addr  = 32'h0a00_0000 + 64 * $urandom_range(0, 1023);
    desc_salt  = cfg.error_salt;
    desc_busy  = 1'b1;
    desc_start = 1'b1;
    repeat (2) @(posedge clk_i);
    rst_ni <= 1'b1;
    @(posedge clk_i);
    if (!desc_req_valid) fail("no descriptor request in the first cycle after reset");
    while (desc_busy) @(posedge clk_i);
    $display("%s: reset after %0d sample beats, descriptor fetched after reset", cfg.name,
             sample_index);
  endtask

  // ===========================================================================
  // Abort sequence
  // ===========================================================================

  // Transfers seen while job_abort is high. An AR, AW or W that was already
  // presented when the abort began may complete, nothing may start.
  bit          abort_prev = 1'b0;
  bit          rd0_ar_held = 1'b0;
  bit          rd1_ar_held = 1'b0;
  bit          aw_held = 1'b0;
  bit          w_held = 1'b0;
  int unsigned abort_new_ar;
  int unsigned abort_new_aw;
  int unsigned abort_strobed_w;
  int unsigned abort_rd0_beats;
  int unsigned abort_rd1_beats;
  int unsigned abort_w_beats;
  int unsigned abort_b_responses;
  int unsigned abort_ready_low;
  int unsigned aborts_all_ports = 0;

  always @(posedge clk_i) begin
    if (rst_ni && job_abort) begin
      if (abort_prev) begin
        if (rd0_arvalid && !rd0_ar_held) abort_new_ar++;
        if (rd1_arvalid && !rd1_ar_held) abort_new_ar++;
        if (wr_awvalid && !aw_held) abort_new_aw++;
        if (wr_wvalid && !w_held && (wr_w.strb != '0)) abort_strobed_w++;
      end
      if (rd0_rvalid && rd0_rready) abort_rd0_beats++;
      if (rd1_rvalid && rd1_rready) abort_rd1_beats++;
      if (wr_wvalid && wr_wready) abort_w_beats++;
      if (wr_bvalid && wr_bready) abort_b_responses++;
      if ((rd0_arvalid && !rd0_arready) || (rd1_arvalid && !rd1_arready) ||
          (wr_awvalid && !wr_awready)) begin
        abort_ready_low++;
      end
    end
    abort_prev  = rst_ni && job_abort;
    rd0_ar_held = rd0_arvalid && !rd0_arready;
    rd1_ar_held = rd1_arvalid && !rd1_arready;
    aw_held     = wr_awvalid && !wr_awready;
    w_held      = wr_wvalid && !wr_wready;
  end

  // Skid entries dropped by an abort
  int unsigned sample_skid_drops = 0;
  int unsigned estimate_skid_drops = 0;
  int unsigned write_skid_drops = 0;

  always @(posedge clk_i) begin
    if (rst_ni && u_dma.u_sample_engine.ar_drop) sample_skid_drops++;
    if (rst_ni && u_dma.u_estimate_engine.ar_drop) estimate_skid_drops++;
    if (rst_ni && u_dma.u_write_engine.abort_i && u_dma.u_write_engine.aw_skid_valid_q) begin
      write_skid_drops++;
    end
  end

  function automatic bit skids_full(skid_set_t skids);
    return (!skids.sample || u_dma.u_sample_engine.ar_skid_valid_q) &&
           (!skids.estimate || u_dma.u_estimate_engine.ar_skid_valid_q) &&
           (!skids.write || u_dma.u_write_engine.aw_skid_valid_q);
  endfunction

  // Hold ARREADY or AWREADY low until every chosen skid entry holds a burst.
  // A walker can run dry behind the holds, because sample bursts wait for
  // commits and estimate groups for H slots, which a held sample AR stops.
  // The holds are then released for a while and set again.
  task automatic fill_skids(job_cfg_t cfg, skid_set_t skids, output int unsigned waited);
    int unsigned held;
    check_priority = 1'b0;
    waited         = 0;
    for (int attempt = 0; (attempt < SkidAttempts) && !skids_full(skids); attempt++) begin
      u_rd0.ar_hold = skids.sample;
      u_rd1.ar_hold = skids.estimate;
      u_wr.aw_hold  = skids.write;
      held          = 0;
      while (!skids_full(skids) && (held < SkidWait)) begin
        @(posedge clk_i);
        held++;
        waited++;
      end
      if (!skids_full(skids)) begin
        release_skids();
        repeat ($urandom_range(20, 100)) begin
          @(posedge clk_i);
          waited++;
        end
      end
    end
    if (!skids_full(skids)) fail($sformatf("%s: skid entries %b never filled", cfg.name, skids));
  endtask

  task automatic release_skids();
    u_rd0.ar_hold = 1'b0;
    u_rd1.ar_hold = 1'b0;
    u_wr.aw_hold  = 1'b0;
  endtask

  // Abort a job in mid-traffic, check that every burst completes and that
  // the bus is quiet within the bound of the specification. With skids
  // set, the abort comes while the chosen readies are held low and the
  // skid entries behind AR or AW are full.
  task automatic run_abort(job_cfg_t cfg, int unsigned abort_after, skid_set_t skids = '0,
                           bit cov_owed = 1'b0);
    longint      abort_start;
    longint      quiet;
    int unsigned owed;
    int unsigned bound;
    int unsigned sample_drops_before;
    int unsigned estimate_drops_before;
    int unsigned write_drops_before;
    int unsigned skid_wait;
    int unsigned cov_beats_owed;

    u_rd0.ready_pct    = cfg.ready_pct;
    u_rd0.valid_pct    = cfg.ready_pct;
    u_rd0.reorder      = cfg.reorder;
    u_rd0.error_salt   = cfg.error_salt;
    u_rd1.ready_pct    = cfg.ready_pct;
    u_rd1.valid_pct    = cfg.ready_pct;
    u_rd1.reorder      = cfg.reorder;
    u_rd1.error_salt   = cfg.error_salt;
    set_error_window(cfg);
    u_wr.ready_pct     = cfg.ready_pct;
    u_wr.reorder       = cfg.reorder;
    u_wr.error_one_in  = 0;
    u_wr.written.delete();
    u_wr.beat_shown.delete();
    u_wr.bad_bytes = 0;

    start_job(cfg);
    repeat (abort_after) @(posedge clk_i);
    skid_wait = 0;
    if (skids != '0) fill_skids(cfg, skids, skid_wait);

    abort_new_ar          = 0;
    abort_new_aw          = 0;
    abort_strobed_w       = 0;
    abort_rd0_beats       = 0;
    abort_rd1_beats       = 0;
    abort_w_beats         = 0;
    abort_b_responses     = 0;
    abort_ready_low       = 0;
    sample_drops_before   = sample_skid_drops;
    estimate_drops_before = estimate_skid_drops;
    write_drops_before    = write_skid_drops;

    // Covariance beats still due from memory
    cov_beats_owed        = 0;
    foreach (u_rd1.table_q[id]) begin
      if (cfg.irc && (u_rd1.table_q[id].addr >= cfg.covariance_base) &&
          (u_rd1.table_q[id].addr < cfg.covariance_base + span_count * cfg.span_stride)) begin
        cov_beats_owed += u_rd1.table_q[id].beats - u_rd1.table_q[id].sent;
      end
    end
    if (cov_beats_owed != 0) aborts_cov_owed++;
    if (cov_owed && (cov_beats_owed == 0))
      fail($sformatf("%s: no covariance beat owed at the abort", cfg.name));
    job_abort <= 1'b1;
    @(posedge clk_i);
    abort_start = cycle;
    job_running = 1'b0;

    // The readies stay low for a few cycles into the abort
    if (skids != '0) begin
      repeat ($urandom_range(1, 4)) @(posedge clk_i);
      release_skids();
    end

    while (!abort_done && (cycle - abort_start < 5000)) @(posedge clk_i);
    quiet = cycle;
    if (!abort_done) fail($sformatf("%s: bus not quiet after the abort", cfg.name));

    // An LLR beat and a report enter the skids in the last cycle of the
    // abort, so the clear finds both skids full
    @(negedge clk_i);
    beats_at_clear = 1'b1;
    @(posedge clk_i);
    @(negedge clk_i);
    beats_at_clear = 1'b0;
    @(posedge clk_i);

    // Every burst complete: reads drained, writes finished and answered
    if ((u_rd0.table_q.num() != 0) || (u_rd1.table_q.num() != 0))
      fail($sformatf("%s: read bursts outstanding at the end of the abort", cfg.name));
    if ((u_wr.aw_q.size() != 0) || (u_wr.b_q.size() != 0))
      fail($sformatf("%s: write bursts open or unanswered after the abort", cfg.name));
    if (abort_new_ar != 0) fail($sformatf("%s: %0d new AR in the abort", cfg.name, abort_new_ar));
    if (abort_new_aw != 0) fail($sformatf("%s: %0d new AW in the abort", cfg.name, abort_new_aw));
    if (abort_strobed_w != 0)
      fail($sformatf("%s: %0d W beats with strobes in the abort", cfg.name, abort_strobed_w));

    // Bound of the specification, less the 7 cycles that the scheduler adds
    // before the sequence starts and after the bus is quiet. Cycles with
    // ARREADY or AWREADY low are added, as for any memory that lowers a
    // ready.
    owed  = abort_rd0_beats;
    if (abort_rd1_beats > owed) owed = abort_rd1_beats;
    if (abort_w_beats > owed) owed = abort_w_beats;
    bound = Latency + owed + AbortSlack + abort_ready_low;
    if (cfg.strict && (quiet - abort_start > longint'(bound))) begin
      fail($sformatf("%s: quiet %0d cycles after the abort, bound %0d", cfg.name,
                     quiet - abort_start, bound));
    end
    if ((abort_rd0_beats != 0) && (abort_rd1_beats != 0) && (abort_w_beats != 0) &&
        (abort_b_responses > 1)) begin
      aborts_all_ports++;
    end

    // Each chosen skid entry was dropped by this abort
    if (skids.sample && (sample_skid_drops == sample_drops_before))
      fail($sformatf("%s: the sample engine dropped no AR skid entry", cfg.name));
    if (skids.estimate && (estimate_skid_drops == estimate_drops_before))
      fail($sformatf("%s: the estimate engine dropped no AR skid entry", cfg.name));
    if (skids.write && (write_skid_drops == write_drops_before))
      fail($sformatf("%s: the write engine dropped no AW skid entry", cfg.name));

    job_abort  <= 1'b0;
    job_active <= 1'b0;
    job_clear  <= 1'b1;
    @(posedge clk_i);
    job_clear <= 1'b0;
    @(posedge clk_i);
    @(posedge clk_i);
    if (!(dma_idle && write_idle)) fail($sformatf("%s: DMA not idle after the clear", cfg.name));

    // Bytes written before the abort are correct and inside the records
    foreach (u_wr.written[addr]) begin
      if (!expected_bytes.exists(addr)) begin
        fail($sformatf("%s: byte %h written outside the records", cfg.name, addr));
        break;
      end else if (u_wr.written[addr] != 1) begin
        fail($sformatf("%s: byte %h written %0d times", cfg.name, addr, u_wr.written[addr]));
        break;
      end
    end
    if (u_wr.bad_bytes != 0)
      fail($sformatf("%s: %0d bytes with wrong data", cfg.name, u_wr.bad_bytes));
    u_wr.bad_bytes = 0;

    $display(
      "%s: abort after %0d cycles, quiet after %0d, owed rd0 %0d rd1 %0d W %0d, B %0d, ready low %0d, %0d bytes written",
      cfg.name, abort_after + skid_wait, quiet - abort_start, abort_rd0_beats, abort_rd1_beats,
      abort_w_beats, abort_b_responses, abort_ready_low, u_wr.written.num());
    if (cfg.irc) $display("%s: %0d covariance beats owed at the abort", cfg.name, cov_beats_owed);
  endtask

  // ===========================================================================
  // Job list
  // ===========================================================================

  function automatic job_cfg_t base_cfg(string name, int unsigned antennas, int unsigned group_size,
                                        int unsigned symbols, int unsigned subcarriers);
    job_cfg_t        cfg;
    logic     [31:0] re_bytes;
    cfg.name = name;
    cfg.antennas = antennas;
    cfg.group_size = group_size;
    cfg.layers = 0;
    cfg.symbols = symbols;
    cfg.subcarriers = subcarriers;
    cfg.record_bytes = $urandom_range(2, 128);
    re_bytes = 4 * antennas * subcarriers;
    cfg.sample_base = 32'h1000_0000 + 64 * $urandom_range(0, 4095);
    cfg.sample_stride = ((re_bytes + 63) & ~32'd63) + 64 * $urandom_range(0, 80);
    cfg.estimate_base = 32'h2000_0000 + 64 * $urandom_range(0, 4095);
    cfg.group_stride = 64 * antennas + 64 * $urandom_range(0, 40);
    cfg.output_base = 32'h3000_0000 + 64 * $urandom_range(0, 4095);
    cfg.output_stride = ((subcarriers * cfg.record_bytes + 63) & ~32'd63) +
      64 * $urandom_range(0, 8);
    cfg.report_base = 32'h4000_0000 + 64 * $urandom_range(0, 4095);
    cfg.sample_lead = int'(SampleLeadDefault);
    cfg.estimate_lead = int'(EstimateLeadCholeskyDefault);
    cfg.mode = INV_CHOLESKY;
    cfg.fallback = 1'b0;
    cfg.reorder = 1'b1;
    cfg.ready_pct = 75;
    cfg.consume_pct = 70;
    cfg.write_pct = 50;
    cfg.flush_pct = 15;
    cfg.error_salt = 0;
    cfg.write_error = 1'b0;
    cfg.strict = 1'b0;
    cfg.error_low = '0;
    cfg.error_high = '1;
    cfg.irc = 1'b0;
    cfg.span_length = 1;
    cfg.covariance_base = '0;
    cfg.span_stride = '0;
    cfg.irc_lead = 0;
    cfg.factor_lead = 0;
    cfg.factor_min = 0;
    cfg.factor_max = 0;
    cfg.retry_per_mille = 0;
    cfg.retry_in_gate = 1'b0;
    cfg.hold_ar_in_gate = 1'b0;
    cfg.cov_ready_pct = 0;
    return cfg;
  endfunction

  // IRC settings. The covariance region lies apart from every other region
  // of the job, so that each burst on master 1 can be told by its address.
  function automatic void irc_settings(ref job_cfg_t cfg, input int unsigned span_length);
    cfg.irc             = 1'b1;
    cfg.span_length     = span_length;
    cfg.covariance_base = 32'h5000_0000 + 64 * $urandom_range(0, 4095);
    cfg.span_stride     = 64 * covariance_beats(cfg.antennas) + 64 * $urandom_range(0, 40);
    cfg.estimate_lead   = 32'hffff;
    cfg.irc_lead        = $urandom_range(150, 1500);
    cfg.factor_lead     = $urandom_range(0, 300);
    cfg.factor_min      = 80;
    cfg.factor_max      = 900;
    cfg.retry_per_mille = 1;
    cfg.cov_ready_pct   = 80;
  endfunction

  // In-order memory at full rate with deep prefetch, so that bursts are owed
  // on every port when the abort comes and the quiet bound is checked
  function automatic void strict_abort(ref job_cfg_t cfg);
    cfg.reorder       = 1'b0;
    cfg.ready_pct     = 100;
    cfg.consume_pct   = 100;
    cfg.write_pct     = 100;
    cfg.sample_lead   = 4000;
    cfg.estimate_lead = 32'hffff;
    cfg.strict        = 1'b1;
  endfunction

  initial begin
    job_cfg_t cfg;

    // Reset falls at time 0, so every flop sees its asynchronous reset
    rst_ni = 1'b0;
    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (5) @(posedge clk_i);

    // Small groups, one symbol, short last group
    cfg = base_cfg("n16_s2_t1", 16, 2, 1, 7);
    run_job(cfg);

    cfg      = base_cfg("n32_s5_t14", 32, 5, 14, 23);
    cfg.mode = INV_NEUMANN;
    run_job(cfg);

    // Chunks of 48 beats with 4 KB splits
    cfg             = base_cfg("n64_s12_t3", 64, 12, 3, 30);
    cfg.sample_base = 32'h1000_0f00;
    run_job(cfg);

    cfg             = base_cfg("n16_s12_t14", 16, 12, 14, 24);
    cfg.report_base = 0;
    cfg.flush_pct   = 60;
    run_job(cfg);

    // Error responses on reads and writes
    cfg             = base_cfg("errors", 32, 2, 2, 9);
    cfg.error_salt  = 32'h00c0_ffee;
    cfg.write_error = 1'b1;
    run_job(cfg);

    // Back-to-back jobs of other sizes
    for (int job = 0; job < 4; job++) begin
      int unsigned antennas;
      int unsigned group_size;
      int unsigned symbols;
      int unsigned subcarriers;
      antennas = 16 << $urandom_range(0, 2);
      group_size = $urandom_range(2, 12);
      symbols = $urandom_range(1, 14);
      subcarriers = $urandom_range(2, 40);
      cfg = base_cfg($sformatf("random%0d", job), antennas, group_size, symbols, subcarriers);
      cfg.consume_pct = $urandom_range(20, 100);
      cfg.ready_pct = $urandom_range(30, 100);
      cfg.write_pct = $urandom_range(20, 100);
      run_job(cfg);
    end

    // Throughput: memory in order at a fixed latency, every ready high
    cfg               = base_cfg("rate", 64, 6, 14, 48);
    cfg.reorder       = 1'b0;
    cfg.ready_pct     = 100;
    cfg.consume_pct   = 100;
    cfg.flush_pct     = 2;
    cfg.write_pct     = 10 + (100 * cfg.record_bytes) / 256;
    cfg.sample_lead   = 4000;
    cfg.estimate_lead = 32'hffff;
    cfg.strict        = 1'b1;
    run_job(cfg);

    // The same with the default sample lead
    cfg             = base_cfg("rate_lead", 64, 6, 14, 48);
    cfg.reorder     = 1'b0;
    cfg.ready_pct   = 100;
    cfg.consume_pct = 100;
    cfg.flush_pct   = 2;
    cfg.write_pct   = 10 + (100 * cfg.record_bytes) / 256;
    cfg.strict      = 1'b1;
    run_job(cfg);

    // Each lead register at zero, which must act as a lead of one beat. The
    // Neumann job gets an ESTIMATE_LEAD of one, so that only the half it
    // uses is zero.
    for (int job = 0; job < 5; job++) begin
      string names[5];
      names = '{"sample", "estimate_cholesky", "estimate_neumann", "irc_cholesky", "irc_neumann"};
      cfg             = base_cfg($sformatf("lead_zero_%s", names[job]), 64, 6, 2, 24);
      if (job >= 3) irc_settings(cfg, 2);
      cfg.layers      = 4;
      cfg.reorder     = 1'b0;
      cfg.ready_pct   = 100;
      cfg.consume_pct = 100;
      cfg.write_pct   = 100;
      cfg.mode        = (job == 2 || job == 4) ? INV_NEUMANN : INV_CHOLESKY;
      case (job)
        0:       cfg.sample_lead = 0;
        1:       cfg.estimate_lead = 0;
        2:       cfg.estimate_lead = 1;
        default: cfg.irc_lead = 0;
      endcase
      if (cfg.irc) cfg.cov_ready_pct = 100;
      run_job(cfg);
    end

    // Reset in mid-traffic, then a full job
    cfg = base_cfg("reset", 32, 4, 6, 20);
    run_reset(cfg);
    cfg = base_cfg("after_reset", 16, 5, 3, 11);
    run_job(cfg);

    // Hold time of small records with every write ready high
    cfg               = base_cfg("hold", 16, 12, 4, 36);
    cfg.record_bytes  = 3;
    cfg.output_stride = ((36 * 3 + 63) & ~32'd63);
    cfg.strict        = 1'b1;
    cfg.write_pct     = 30;
    run_job(cfg);

    // Aborts with bursts in flight on every port, then a full job
    for (int job = 0; job < 3; job++) begin
      cfg               = base_cfg($sformatf("abort%0d", job), 64, 6, 14, 48);
      strict_abort(cfg);
      run_abort(cfg, $urandom_range(250, 700));
    end

    // Slow memory fills the staging buffer, so the clear that ends the abort
    // meets beats that cannot be staged
    cfg           = base_cfg("abort_stage_full", 16, 4, 6, 30);
    cfg.ready_pct = 15;
    cfg.write_pct = 100;
    cfg.flush_pct = 0;
    run_abort(cfg, 600);
    for (int job = 0; job < 8; job++) begin
      cfg = base_cfg($sformatf("abort_random%0d", job), 16 << $urandom_range(0, 2), 4, 6, 30);
      cfg.ready_pct = $urandom_range(30, 100);
      cfg.consume_pct = $urandom_range(20, 100);
      cfg.write_pct = (job % 2 == 0) ? 100 : $urandom_range(20, 100);
      run_abort(cfg, $urandom_range(200, 2000));
    end
    if (aborts_all_ports == 0) fail("no abort with bursts owed on every port");
    cfg = base_cfg("after_abort", 32, 7, 5, 19);
    run_job(cfg);

    // Aborts that meet a full AR or AW skid entry behind a held ready, one
    // engine at a time and all three at once, each followed by a short job
    for (int round = 0; round < 2; round++) begin
      skid_set_t skid_sets[4];
      skid_sets = '{'{1'b1, 1'b0, 1'b0}, '{1'b0, 1'b1, 1'b0}, '{1'b0, 1'b0, 1'b1},
                    '{1'b1, 1'b1, 1'b1}};
      foreach (skid_sets[index]) begin
        cfg = base_cfg($sformatf("abort_skid%0d", 4 * round + index), 16 << $urandom_range(0, 2),
                       6, 14, 96);
        strict_abort(cfg);
        run_abort(cfg, $urandom_range(20, 600), skid_sets[index]);
        cfg = base_cfg($sformatf("after_skid%0d", 4 * round + index), 16 << $urandom_range(0, 1),
                       $urandom_range(2, 6), $urandom_range(1, 3), $urandom_range(4, 16));
        run_job(cfg);
      end
    end
    // Writes at one beat per cycle with many bursts awaiting B
    cfg              = base_cfg("write_rate", 64, 12, 14, 48);
    cfg.record_bytes = 128;
    cfg.output_stride = 48 * 128;
    cfg.reorder      = 1'b0;
    cfg.ready_pct    = 100;
    cfg.consume_pct  = 100;
    cfg.write_pct    = 100;
    cfg.flush_pct    = 0;
    cfg.report_base  = 0;
    cfg.sample_lead  = 4000;
    cfg.strict       = 1'b1;
    run_job(cfg);
    if (w_rate_beats * 100 < 97 * w_rate_cycles)
      fail($sformatf("write rate %0d beats in %0d cycles", w_rate_beats, w_rate_cycles));
    if (u_wr.max_pending < 16) fail($sformatf("only %0d write bursts in flight", u_wr.max_pending));
    $display("write rate: %0d W beats in %0d cycles, %0d bursts in flight", w_rate_beats,
             w_rate_cycles, u_wr.max_pending);

    // Estimate-bound jobs against the fixed latency with every lead open,
    // at T = 1 for N = 16, 32 and 64 and an IRC job of one-group spans, and
    // at T = 7. A T = 1 job has 12 sample bursts in all, and at N = 16 and
    // 32 the six H slots hold master 1 to 96 and 192 estimate beats, so
    // master 1 is judged at N = 64 and both masters at T = 7. The IRC count
    // depends on how covariance and estimate bursts overlap, and is printed.
    for (int job = 0; job < 5; job++) begin
      int unsigned antennas;
      int unsigned symbols;
      antennas = (job >= 3) ? 64 : (16 << job);
      symbols  = (job == 4) ? 7 : 1;
      cfg = base_cfg((job == 3) ? "inflight_irc_n64" : $sformatf("inflight_n%0d_t%0d", antennas,
                     symbols), antennas, 2, symbols, 24);
      if (job == 3) begin
        irc_settings(cfg, 1);
        cfg.irc_lead      = 16'hffff;
        cfg.cov_ready_pct = 100;
      end
      cfg.layers        = 1;
      cfg.reorder       = 1'b0;
      cfg.ready_pct     = 100;
      cfg.consume_pct   = 100;
      cfg.write_pct     = 100;
      cfg.sample_lead   = 16'hffff;
      cfg.estimate_lead = 32'hffff;
      run_job(cfg);
      $display("%s: most bursts in flight, master 0 %0d, master 1 %0d", cfg.name, rd0_bursts_max,
               rd1_bursts_max);
      if ((job == 2) && (rd1_bursts_max < MinBurstsInFlight)) begin
        fail($sformatf("%s: %0d bursts in flight on master 1, expected %0d", cfg.name,
                       rd1_bursts_max, MinBurstsInFlight));
      end
      if ((job == 4) &&
          ((rd0_bursts_max < MinBurstsInFlight) || (rd1_bursts_max < MinBurstsInFlight))) begin
        fail($sformatf("%s: %0d bursts in flight on master 0 and %0d on master 1, expected %0d",
                       cfg.name, rd0_bursts_max, rd1_bursts_max, MinBurstsInFlight));
      end
    end

    // Write IDs and responses out of ID order
    if (u_wr.ids_seen.num() < 2) fail("one write ID only");
    if (u_wr.overtaking == 0) fail("no write response overtook another");
    $display("write IDs %0d, overtaking responses %0d", u_wr.ids_seen.num(), u_wr.overtaking);

    // IRC jobs, each covariance span ahead of its groups' estimates
    cfg = base_cfg("irc_n64_s6", 64, 6, 14, 96);
    irc_settings(cfg, 4);
    run_job(cfg);

    // Short last span, and spans of 17 beats apart that cross 4 KB pages
    cfg                 = base_cfg("irc_n16_short", 16, 2, 2, 21);
    irc_settings(cfg, 3);
    cfg.covariance_base = 32'h5000_0e00;
    cfg.span_stride     = 17 * 64;
    run_job(cfg);

    // One span for the whole job, with the Neumann lead
    cfg      = base_cfg("irc_n32_one_span", 32, 5, 3, 40);
    cfg.mode = INV_NEUMANN;
    irc_settings(cfg, 16);
    run_job(cfg);

    // A span per group and frequent restarts
    cfg                 = base_cfg("irc_span1", 32, 4, 4, 48);
    irc_settings(cfg, 1);
    cfg.retry_per_mille = 4;
    run_job(cfg);

    // Memory in order with ARREADY high, so that covariance bursts falling
    // due while estimates flow must go first
    cfg               = base_cfg("irc_priority", 64, 4, 6, 64);
    irc_settings(cfg, 2);
    cfg.reorder       = 1'b0;
    cfg.ready_pct     = 100;
    cfg.consume_pct   = 100;
    cfg.cov_ready_pct = 100;
    cfg.sample_lead   = 4000;
    cfg.irc_lead      = 4000;
    cfg.factor_min    = 40;
    cfg.factor_max    = 200;
    run_job(cfg);

    // FACTOR_LEAD at zero and at all ones
    cfg             = base_cfg("irc_factor_lead_zero", 32, 3, 2, 30);
    irc_settings(cfg, 2);
    cfg.factor_lead = 0;
    run_job(cfg);
    cfg             = base_cfg("irc_factor_lead_max", 64, 6, 3, 60);
    irc_settings(cfg, 3);
    cfg.factor_lead = 32'hffff;
    run_job(cfg);

    // Read errors on covariance beats only
    cfg            = base_cfg("irc_cov_errors", 64, 6, 2, 72);
    irc_settings(cfg, 2);
    cfg.error_salt = 32'h0bad_c0de;
    cfg.error_low  = cfg.covariance_base;
    cfg.error_high = cfg.covariance_base + 32'h00ff_ffff;
    run_job(cfg);

    for (int job = 0; job < 4; job++) begin
      cfg = base_cfg($sformatf("irc_random%0d", job), 16 << $urandom_range(0, 2),
                     $urandom_range(2, 12), $urandom_range(1, 6), $urandom_range(2, 60));
      irc_settings(cfg, $urandom_range(1, 16));
      cfg.mode          = inverse_mode_e'($urandom_range(0, 2));
      cfg.fallback      = $urandom_range(0, 1);
      cfg.consume_pct   = $urandom_range(20, 100);
      cfg.ready_pct     = $urandom_range(30, 100);
      cfg.write_pct     = $urandom_range(20, 100);
      cfg.cov_ready_pct = $urandom_range(20, 100);
      run_job(cfg);
    end

    // Aborts with covariance beats owed, then one with a covariance burst
    // in the AR skid entry, and a clean IRC job after them
    for (int job = 0; job < 2; job++) begin
      cfg = base_cfg($sformatf("irc_abort%0d", job), 64, 6, 14, 96);
      irc_settings(cfg, 4);
      strict_abort(cfg);
      run_abort(cfg, $urandom_range(5, 120), '0, 1'b1);
    end
    cfg = base_cfg("irc_abort_late", 32, 4, 6, 60);
    irc_settings(cfg, 2);
    run_abort(cfg, $urandom_range(800, 2500));
    cfg = base_cfg("irc_abort_skid", 64, 6, 14, 96);
    irc_settings(cfg, 4);
    strict_abort(cfg);
    run_abort(cfg, 0, '{1'b0, 1'b1, 1'b0});
    cfg = base_cfg("irc_after_abort", 16, 4, 3, 40);
    irc_settings(cfg, 5);
    run_job(cfg);

    // Every span restarts soon after its gate opened. The lead is long, so
    // only the gate can hold the span's other groups. Group starts are
    // spaced, or come back to back behind a held ARREADY.
    for (int job = 0; job < 3; job++) begin
      cfg = base_cfg($sformatf("irc_restart_hold%0d", job), (job == 1) ? 32 : 16, 2, 1, 48);
      irc_settings(cfg, 8);
      cfg.layers          = (job == 2) ? 0 : 4;
      cfg.hold_ar_in_gate = (job == 2);
      cfg.irc_lead        = 4000;
      cfg.factor_lead     = 500;
      cfg.factor_min      = 900;
      cfg.factor_max      = 1300;
      cfg.retry_per_mille = 0;
      cfg.retry_in_gate   = 1'b1;
      cfg.mode            = (job == 0) ? INV_CHOLESKY : INV_NEUMANN;
      run_job(cfg);
    end

    // Group starts held by the whitening interval at N = 64 and 16 layers,
    // and by 16M where that is the longer
    cfg = base_cfg("irc_spacing_n64", 64, 6, 2, 96);
    irc_settings(cfg, 16);
    cfg.layers      = 16;
    cfg.irc_lead    = 4000;
    cfg.factor_lead = 32'hffff;
    run_job(cfg);
    cfg = base_cfg("irc_spacing_n16", 16, 2, 2, 40);
    irc_settings(cfg, 16);
    cfg.layers      = 4;
    cfg.irc_lead    = 4000;
    cfg.factor_lead = 32'hffff;
    run_job(cfg);

    // Coverage of the job list
    if ((sample_lead_checks == 0) || (estimate_lead_checks == 0)) fail("no lead checked");
    $display("lead checks: %0d sample bursts, %0d estimate groups", sample_lead_checks,
             estimate_lead_checks);
    foreach (seen_antennas[value]) $display("covered N = %0d", value);
    if (!(seen_antennas.exists(16) && seen_antennas.exists(32) && seen_antennas.exists(64)))
      fail("N not covered");
    if (!(seen_group_size.exists(2) && seen_group_size.exists(5) && seen_group_size.exists(12)))
      fail("group sizes not covered");
    if (!(seen_symbols.exists(1) && seen_symbols.exists(14))) fail("symbol counts not covered");
    if (short_groups == 0) fail("no short last group");
    if (read_page_splits == 0 || u_rd0.page_splits == 0) fail("no 4 KB split on reads");
    if (write_chunk_splits == 0 || write_page_splits == 0) fail("no 4 KB split on writes");
    $display("4 KB splits: read chunks %0d, read bursts %0d, write chunks %0d, write bursts %0d",
             read_page_splits, u_rd0.page_splits, write_chunk_splits, write_page_splits);
    if (sample_skid_drops == 0) fail("the sample engine never dropped its AR skid entry");
    if (estimate_skid_drops == 0) fail("the estimate engine never dropped its AR skid entry");
    if (write_skid_drops == 0) fail("the write engine never dropped its AW skid entry");
    $display("skid entries dropped: sample %0d, estimate %0d, write %0d", sample_skid_drops,
             estimate_skid_drops, write_skid_drops);
    if (cov_page_splits == 0) fail("no covariance span split at 4 KB");
    if (cov_errors == 0) fail("no covariance read error");
    if (cov_retries == 0) fail("no factor restart");
    if (groups_at_gate == 0) fail("no group waited for its span's factor");
    if (groups_in_factor_lead == 0) fail("no group issued within the factor lead");
    if (restarts_holding == 0) fail("no restart while groups of an open span were still to start");
    if (restart_starts_max == 0) fail("no group start on its way to AR at a restart");
    if (cov_interleaved == 0) fail("no covariance burst between estimate bursts");
    if (aborts_cov_owed == 0) fail("no abort with covariance beats owed");
    if (irc_starts_whiten_spaced == 0) fail("no IRC group start held by the whitening interval");
    if (irc_starts_layer_spaced == 0) fail("no IRC group start held by 16M");
    $display(
      "IRC: %0d covariance splits, %0d errors, %0d restarts, groups at the gate %0d, in the factor lead %0d, covariance after estimates %0d, aborts with covariance owed %0d",
      cov_page_splits, cov_errors, cov_retries, groups_at_gate, groups_in_factor_lead,
      cov_interleaved, aborts_cov_owed);
    $display("IRC restarts with groups to hold %0d, most group starts after a restart %0d",
             restarts_holding, restart_starts_max);
    $display("group starts at the spacing %0d, IRC at the whitening interval %0d, IRC at 16M %0d",
             group_starts_spaced, irc_starts_whiten_spaced, irc_starts_layer_spaced);

    if (failures == 0) begin
      $display("PASS: DMA unit test, %0d cycles", cycle);
    end else begin
      $error("FAIL: %0d checks failed", failures);
    end
    $finish;
  end

endmodule
