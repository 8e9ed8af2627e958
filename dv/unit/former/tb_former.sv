// =============================================================================
// tb_former.sv
// Filter former unit testbench
// =============================================================================

module tb_former
  import mtn_pkg::*;
#(
    parameter int MaxM = MaxLayers
);

  // ===========================================================================
  // Reference model
  // ===========================================================================

  import "DPI-C" function int former_make_group(
    input int slot,
    input int seed,
    input int n,
    input int m,
    input int es,
    input int kind,
    input int noise,
    input int irc,
    input int b_exp,
    input int b_norm
  );
  import "DPI-C" function int former_h(
    input int slot,
    input int n,
    input int m,
    input int part
  );
  import "DPI-C" function int former_g(
    input int slot,
    input int i,
    input int j,
    input int part
  );
  import "DPI-C" function int former_g_exp(input int slot);
  import "DPI-C" function int former_l(
    input int slot,
    input int i,
    input int j,
    input int part
  );
  import "DPI-C" function int former_rinv_mant(
    input int slot,
    input int i
  );
  import "DPI-C" function int former_rinv_exp(
    input int slot,
    input int i
  );
  import "DPI-C" function int former_retries(input int slot);
  import "DPI-C" function int former_failed(input int slot);
  import "DPI-C" function int former_k(
    input int slot,
    input int i,
    input int j,
    input int part
  );
  import "DPI-C" function int former_wm(
    input int slot,
    input int i,
    input int n,
    input int part
  );
  import "DPI-C" function int former_w_exp(
    input int slot,
    input int i
  );
  import "DPI-C" function longint former_w_norm(
    input int slot,
    input int i
  );
  import "DPI-C" function int former_y(
    input int slot,
    input int i,
    input int j,
    input int part
  );
  import "DPI-C" function int former_shift(
    input int slot,
    input int i
  );
  import "DPI-C" function int former_inv_w_exp(
    input int slot,
    input int i
  );
  import "DPI-C" function int former_noise_mant(
    input int slot,
    input int i
  );
  import "DPI-C" function int former_noise_exp(
    input int slot,
    input int i
  );
  import "DPI-C" function void former_set_downlink(input int on);
  import "DPI-C" function void former_set_irc_job(input int on);
  import "DPI-C" function void former_double_check(input int slot);
  import "DPI-C" function real former_w_error();
  import "DPI-C" function real former_k_error();
  import "DPI-C" function real former_noise_error();

  localparam int MaxGroups = 8;
  localparam int Timeout = 40000;
  localparam int KindNormal = 0;
  localparam int KindFailed = 1;
  localparam int KindRetry = 2;
  localparam int KindZero = 3;
  localparam int LoadStep = 16;
  localparam int SourceTri = 0;
  localparam int SourceInv = 1;
  localparam int FirstPassRows = mtn_former_pkg::BlockLayers;

  // Double-precision tolerances, applied where N >= 2M
  localparam real Tolerance = 1.0 / 256.0;
  localparam real ZeroTolerance = 1.0 / 32.0;
  localparam real NoiseTolerance = 1.0 / 256.0;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #1 clk_i = !clk_i;

  job_ctx_t                             job_ctx;
  logic                                 job_clear;
  logic                                 l_valid;
  chol_row_t                            l_row;
  logic                                 l_ready;
  logic                                 g_valid;
  gram_row_t                            g_row;
  logic                                 g_ready;
  logic                                 inv_valid;
  inv_row_t                             inv_row;
  logic                                 inv_ready;
  logic                                 hbuf_read_en;
  logic         [       HSlotWidth-1:0] hbuf_read_slot;
  logic         [AntennaIndexWidth-1:0] hbuf_read_row;
  beat16_t                              hbuf_read_data;
  logic                                 hslot_release;
  logic                                 bdone_valid;
  bdone_t                               bdone;
  logic                                 bdone_ready;
  logic                                 free_bank_valid;
  logic         [        BankWidth-1:0] free_bank;
  logic                                 bank_claim;
  logic                                 coef_write_valid;
  coef_write_t                          coef_write;
  logic                                 gain_valid;
  gain_row_t                            gain;
  logic                                 gain_ready;
  logic                                 info_valid;
  filter_info_t                         info;
  logic                                 info_ready;

  mtn_former #(
      .MaxM(MaxM)
  ) dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_ctx_i         (job_ctx),
      .job_clear_i       (job_clear),
      .l_valid_i         (l_valid),
      .l_i               (l_row),
      .l_ready_o         (l_ready),
      .g_valid_i         (g_valid),
      .g_i               (g_row),
      .g_ready_o         (g_ready),
      .inv_valid_i       (inv_valid),
      .inv_i             (inv_row),
      .inv_ready_o       (inv_ready),
      .hbuf_read_en_o    (hbuf_read_en),
      .hbuf_read_slot_o  (hbuf_read_slot),
      .hbuf_read_row_o   (hbuf_read_row),
      .hbuf_read_data_i  (hbuf_read_data),
      .hslot_release_o   (hslot_release),
      .bdone_valid_i     (bdone_valid),
      .bdone_i           (bdone),
      .bdone_ready_o     (bdone_ready),
      .free_bank_valid_i (free_bank_valid),
      .free_bank_i       (free_bank),
      .bank_claim_o      (bank_claim),
      .coef_write_valid_o(coef_write_valid),
      .coef_write_o      (coef_write),
      .gain_valid_o      (gain_valid),
      .gain_o            (gain),
      .gain_ready_i      (gain_ready),
      .info_valid_o      (info_valid),
      .info_o            (info),
      .info_ready_i      (info_ready)
  );

  // ===========================================================================
  // Job state
  // ===========================================================================

  int  errors;
  int  cycle = 0;
  int  job_n;
  int  job_m;
  int  job_groups;
  int  job_base;
  int  job_kind [MaxGroups];
  int  job_source [MaxGroups];
  bit  job_downlink;
  int  inv_last_cycle [MaxGroups];
  int  inv_head_cycle [MaxGroups];
  int  inv_gap;
  int  overtakes;
  int  group_exponent [MaxGroups];
  bit  backpressure;
  int  gains_seen;
  int  infos_seen;
  int  released;
  int  claims;
  int  h_written;
  bit  job_irc;
  int  group_irc [MaxGroups];
  int  group_b_exp [MaxGroups];
  int  group_b_norm [MaxGroups];
  int  bdone_cycle [MaxGroups];
  int  bdone_waits;
  int  shrink_checked;
  real worst_noise_error;
  int  l_last_cycle [MaxGroups];
  int  claim_cycle  [MaxGroups];
  int  info_cycle   [MaxGroups];
  int  checked_double;
  real worst_w_error;
  real worst_k_error;
  real worst_zero_error;

  always @(posedge clk_i) cycle <= cycle + 1;

  function automatic int slot_of(int group);
    return job_base + group;
  endfunction

  // Layer counts of the jobs, cut to the unit's own size
  function automatic int clamp_layers(int m);
    return (m < MaxM) ? m : MaxM;
  endfunction

  // ===========================================================================
  // H buffer model
  // ===========================================================================

  beat16_t hmem[HSlots][MaxAntennas];

  always @(posedge clk_i) begin
    if (rst_ni && hbuf_read_en) begin
      hbuf_read_data <= hmem[hbuf_read_slot][hbuf_read_row];
      if (int'(hbuf_read_slot) != (released % HSlots)) begin
        $error("H read from slot %0d, expected %0d", hbuf_read_slot, released % HSlots);
        errors++;
      end
      if (int'(hbuf_read_row) >= job_n) begin
        $error("H read of row %0d beyond N = %0d", hbuf_read_row, job_n);
        errors++;
      end
    end
    if (job_clear) begin
      released <= 0;
    end else if (rst_ni && hslot_release) begin
      released <= released + 1;
    end
  end

  task automatic write_h(int group);
    while (released < group - (int'(HSlots) - 1)) begin
      @(posedge clk_i);
    end
    for (int n = 0; n < MaxAntennas; n++) begin
      for (int m = 0; m < Lanes; m++) begin
        hmem[group%HSlots][n][m].i = SampleWidth'(former_h(slot_of(group), n, m, 0));
        hmem[group%HSlots][n][m].q = SampleWidth'(former_h(slot_of(group), n, m, 1));
      end
    end
    h_written = group + 1;
  endtask

  // ===========================================================================
  // Filter bank model
  // ===========================================================================

  logic    [FilterBanks-1:0] bank_free;
  int                        bank_of_group[  MaxGroups];
  int                        release_at   [FilterBanks];
  cplx16_t                   bank_mem     [FilterBanks] [BankCoefs];
  bit                        bank_written [FilterBanks] [BankCoefs];
  bit                        hold_bank;

  always_comb begin
    free_bank_valid = 1'b0;
    free_bank       = '0;
    for (int bank = FilterBanks - 1; bank >= 0; bank--) begin
      if (bank_free[bank] && !hold_bank) begin
        free_bank_valid = 1'b1;
        free_bank       = BankWidth'(bank);
      end
    end
  end

  always @(posedge clk_i) begin
    hold_bank <= backpressure && ($urandom_range(0, 3) == 0);
    if (job_clear) begin
      claims    <= 0;
      bank_free <= '1;
      for (int bank = 0; bank < FilterBanks; bank++) begin
        release_at[bank] <= -1;
      end
    end
    for (int bank = 0; bank < FilterBanks; bank++) begin
      if (release_at[bank] >= 0 && cycle >= release_at[bank]) begin
        bank_free[bank]  <= 1'b1;
        release_at[bank] <= -1;
      end
    end
    // A claim in the cycle of a job clear is dropped, as the filter banks drop it
    if (rst_ni && bank_claim && !job_clear) begin
      if (!free_bank_valid) begin
        $error("bank claimed while none is published");
        errors++;
      end
      bank_free[free_bank] <= 1'b0;
      bank_of_group[claims] = int'(free_bank);
      claim_cycle[claims]   = cycle;
      for (int c = 0; c < BankCoefs; c++) begin
        bank_written[free_bank][c] = 1'b0;
      end
      claims <= claims + 1;
    end
    if (rst_ni && coef_write_valid) begin
      if (bank_free[coef_write.bank] || claims == 0 ||
          int'(coef_write.bank) != bank_of_group[claims-1]) begin
        $error("coefficient write to bank %0d, which is not claimed by the current group",
               coef_write.bank);
        errors++;
      end
      for (int j = 0; j < CoefPerWrite; j++) begin
        int c;
        c = int'(coef_write.addr) * CoefPerWrite + j;
        if (bank_written[coef_write.bank][c]) begin
          $error("coefficient %0d written twice", c);
          errors++;
        end
        bank_written[coef_write.bank][c] = 1'b1;
        bank_mem[coef_write.bank][c]     = coef_write.data[j];
      end
    end
  end

  // ===========================================================================
  // Output checks
  // ===========================================================================

  always @(posedge clk_i) begin
    gain_ready <= !backpressure || ($urandom_range(0, 2) != 0);
    info_ready <= !backpressure || ($urandom_range(0, 4) == 0);
  end

  // Gain rows
  always @(posedge clk_i) begin
    if (rst_ni && gain_valid && gain_ready) begin
      int group;
      int row;
      group = gains_seen / job_m;
      row   = gains_seen % job_m;
      if (int'(gain.row) != row || gain.last != (row == job_m - 1) ||
          int'(gain.tag.seq) != group || gain.flags.failed != (former_failed(
              slot_of(group)
          ) != 0)) begin
        $error("gain row header: group %0d row %0d got row %0d last %0d seq %0d", group, row,
               gain.row, gain.last, gain.tag.seq);
        errors++;
      end
      for (int j = 0; j < Lanes; j++) begin
        int exp_i;
        int exp_q;
        exp_i = (j < job_m) ? former_k(slot_of(group), row, j, 0) : 0;
        exp_q = (j < job_m) ? former_k(slot_of(group), row, j, 1) : 0;
        if (int'(gain.k[j].i) != exp_i || int'(gain.k[j].q) != exp_q) begin
          $error("K[%0d][%0d] group %0d: got %0d %0d expected %0d %0d", row, j, group, gain.k[j].i,
                 gain.k[j].q, exp_i, exp_q);
          errors++;
        end
      end
      gains_seen <= gains_seen + 1;
    end
    if (job_clear) begin
      gains_seen <= 0;
    end
  end

  // Filter information and coefficients
  always @(posedge clk_i) begin
    if (rst_ni && info_valid && info_ready) begin
      int group;
      int slot;
      int bank;
      int mismatches;
      group             = infos_seen;
      slot              = slot_of(group);
      bank              = bank_of_group[group];
      mismatches        = 0;
      info_cycle[group] = cycle;
      if (int'(info.bank) != bank || int'(info.tag.seq) != group ||
          info.flags.failed != (former_failed(
              slot
          ) != 0) || int'(info.flags.retries) != former_retries(
              slot
          )) begin
        $error("info header of group %0d: bank %0d seq %0d", group, info.bank, info.tag.seq);
        errors++;
      end
      for (int i = 0; i < MaxLayers; i++) begin
        int     exp_w;
        longint exp_norm;
        exp_w    = (i < job_m) ? former_w_exp(slot, i) : 0;
        exp_norm = (i < job_m) ? former_w_norm(slot, i) : 0;
        if (int'($signed(info.w_exp[i])) != exp_w || longint'(info.w_norm[i]) != exp_norm) begin
          $error("layer %0d of group %0d: w_exp %0d norm %0d, expected %0d %0d", i, group,
                 $signed(info.w_exp[i]), info.w_norm[i], exp_w, exp_norm);
          errors++;
        end
      end
      for (int i = 0; i < MaxLayers; i++) begin
        int exp_mant;
        int exp_exp;
        exp_mant = (i < job_m) ? former_noise_mant(slot, i) : 0;
        exp_exp  = (i < job_m) ? former_noise_exp(slot, i) : 0;
        if (int'(info.noise_mant[i]) != exp_mant || int'($signed(info.noise_exp[i])) != exp_exp) begin
          $error("noise term of layer %0d of group %0d: %0d * 2^%0d, expected %0d * 2^%0d", i, group,
                 info.noise_mant[i], $signed(info.noise_exp[i]), exp_mant, exp_exp);
          errors++;
        end
      end
      if (int'(info.tag.irc.irc) != group_irc[group]) begin
        $error("group %0d: tag irc %0d, expected %0d", group, info.tag.irc.irc, group_irc[group]);
        errors++;
      end
      if (job_irc && claim_cycle[group] < bdone_cycle[group]) begin
        $error("group %0d claimed its bank in cycle %0d before its slot message in cycle %0d", group,
               claim_cycle[group], bdone_cycle[group]);
        errors++;
      end
      for (int i = 0; i < MaxLayers; i++) begin
        for (int n = 0; n < MaxAntennas; n++) begin
          int c;
          bit want;
          c    = i * MaxAntennas + n;
          want = (n < job_n) && (i < ((job_m + 7) / 8) * 8);
          if (bank_written[bank][c] != want) begin
            mismatches++;
          end else if (want) begin
            int exp_i;
            int exp_q;
            exp_i = (i < job_m) ? former_wm(slot, i, n, 0) : 0;
            exp_q = (i < job_m) ? former_wm(slot, i, n, 1) : 0;
            if (int'(bank_mem[bank][c].i) != exp_i || int'(bank_mem[bank][c].q) != exp_q) begin
              if (mismatches < 4) begin
                $error("W[%0d][%0d] group %0d: got %0d %0d expected %0d %0d", i, n, group,
                       bank_mem[bank][c].i, bank_mem[bank][c].q, exp_i, exp_q);
              end
              mismatches++;
            end
          end
        end
      end
      if (mismatches != 0) begin
        $error("group %0d: %0d coefficient mismatches or missing writes", group, mismatches);
        errors++;
      end

      // Accuracy against double precision
      former_double_check(slot);
      if (former_failed(slot) == 0) begin
        real limit;
        limit = (job_kind[group] == KindZero) ? ZeroTolerance : Tolerance;
        if (job_downlink) begin
          // One exponent for every layer costs the weaker layers precision,
          // so downlink groups are checked bit for bit only
        end else if (job_n >= 2 * job_m) begin
          checked_double++;
          if (job_kind[group] == KindZero) begin
            if (former_w_error() > worst_zero_error) worst_zero_error = former_w_error();
            if (former_k_error() > worst_zero_error) worst_zero_error = former_k_error();
          end else begin
            if (former_w_error() > worst_w_error) worst_w_error = former_w_error();
            if (former_k_error() > worst_k_error) worst_k_error = former_k_error();
          end
          if (former_w_error() > limit || former_k_error() > limit) begin
            $error("group %0d (kind %0d, n_b %0d) N %0d M %0d: W error %g K error %g beyond tolerance",
                   group, job_kind[group], group_b_norm[group], job_n, job_m, former_w_error(),
                   former_k_error());
            errors++;
          end
          if (group_irc[group] != 0 && job_kind[group] != KindZero) begin
            if (group_b_norm[group] < 0) shrink_checked++;
            if (former_noise_error() > worst_noise_error) worst_noise_error = former_noise_error();
            if (former_noise_error() > NoiseTolerance) begin
              $error("group %0d N %0d M %0d: noise term error %g beyond tolerance", group, job_n,
                     job_m, former_noise_error());
              errors++;
            end
          end
        end else begin
          $display("  info: N %0d M %0d group %0d W error %g K error %g (not checked, N < 2M)",
                   job_n, job_m, group, former_w_error(), former_k_error());
        end
      end

      // An inverse group that was complete before an older group started
      // has overtaken it
      if (job_source[group] == SourceInv && group > 0 &&
          inv_last_cycle[group] < claim_cycle[group-1]) begin
        overtakes++;
      end

      release_at[bank] <= cycle + (backpressure ? $urandom_range(1, 60) : 1);
      infos_seen       <= infos_seen + 1;
    end
    if (job_clear) begin
      infos_seen <= 0;
    end
  end

  // ===========================================================================
  // Drivers
  // ===========================================================================

  task automatic drive_g();
    for (int group = 0; group < job_groups; group++) begin
      if (job_source[group] != SourceTri) continue;
      for (int row = 0; row < job_m; row++) begin
        gram_row_t beat;
        beat              = '0;
        beat.tag.seq      = SeqWidth'(group);
        beat.tag.exponent = ExponentWidth'(former_make_group_exponent(group));
        beat.g_exponent   = ExponentWidth'(former_g_exp(slot_of(group)));
        beat.row          = LayerIndexWidth'(row);
        beat.last         = (row == job_m - 1);
        for (int j = 0; j < Lanes; j++) begin
          beat.a[j].i = MantWidth'($urandom);
          beat.a[j].q = MantWidth'($urandom);
          if (j < job_m) begin
            beat.g[j].i = MantWidth'(former_g(slot_of(group), row, j, 0));
            beat.g[j].q = MantWidth'(former_g(slot_of(group), row, j, 1));
          end
        end
        while (backpressure && $urandom_range(
            0, 3
        ) == 0) begin
          g_valid <= 1'b0;
          @(posedge clk_i);
        end
        g_valid <= 1'b1;
        g_row   <= beat;
        @(posedge clk_i);
        while (!g_ready) @(posedge clk_i);
      end
    end
    g_valid <= 1'b0;
  endtask

  function automatic int former_make_group_exponent(int group);
    return group_exponent[group];
  endfunction

  task automatic drive_h();
    for (int group = 0; group < job_groups; group++) begin
      write_h(group);
    end
  endtask

  task automatic drive_l();
    for (int group = 0; group < job_groups; group++) begin
      if (job_source[group] != SourceTri) continue;
      l_valid <= 1'b0;
      while (h_written <= group) @(posedge clk_i);
      for (int row = 0; row < job_m; row++) begin
        chol_row_t beat;
        beat                = '0;
        beat.tag.seq        = SeqWidth'(group);
        beat.tag.exponent   = ExponentWidth'(group_exponent[group]);
        beat.tag.last_group = (group == job_groups - 1);
        beat.tag.irc.irc    = group_irc[group][0];
        beat.flags.mode     = INV_CHOLESKY;
        beat.flags.failed   = (former_failed(slot_of(group)) != 0);
        beat.flags.retries  = 2'(former_retries(slot_of(group)));
        beat.row            = LayerIndexWidth'(row);
        beat.last           = (row == job_m - 1);
        beat.rinv_mant      = RinvWidth'(former_rinv_mant(slot_of(group), row));
        beat.rinv_exp       = ShiftWidth'(former_rinv_exp(slot_of(group), row));
        for (int j = 0; j <= row; j++) begin
          beat.l[j].i = MantWidth'(former_l(slot_of(group), row, j, 0));
          beat.l[j].q = MantWidth'(former_l(slot_of(group), row, j, 1));
        end
        while (backpressure && $urandom_range(
            0, 2
        ) == 0) begin
          l_valid <= 1'b0;
          @(posedge clk_i);
        end
        l_valid <= 1'b1;
        l_row   <= beat;
        @(posedge clk_i);
        while (!l_ready) @(posedge clk_i);
        if (row == job_m - 1) begin
          l_last_cycle[group] = cycle;
        end
      end
    end
    l_valid <= 1'b0;
  endtask

  // Stub of the Neumann unit: the rows of Y, K and the layer data that the
  // triangular stage would form for the same group, sent as soon as the
  // group's H rows are in place, so they overtake older Cholesky groups
  task automatic drive_inv();
    for (int group = 0; group < job_groups; group++) begin
      if (job_source[group] != SourceInv) continue;
      inv_valid <= 1'b0;
      while (h_written <= group) @(posedge clk_i);
      for (int row = 0; row < job_m; row++) begin
        inv_row_t beat;
        beat                = '0;
        beat.tag.seq        = SeqWidth'(group);
        beat.tag.exponent   = ExponentWidth'(group_exponent[group]);
        beat.tag.last_group = (group == job_groups - 1);
        beat.tag.irc.irc    = group_irc[group][0];
        beat.flags.mode     = INV_NEUMANN;
        beat.flags.failed   = (former_failed(slot_of(group)) != 0);
        beat.flags.retries  = 2'(former_retries(slot_of(group)));
        beat.row            = LayerIndexWidth'(row);
        beat.last           = (row == job_m - 1);
        beat.w_exp          = ShiftWidth'(former_inv_w_exp(slot_of(group), row));
        beat.shift          = LayerShiftWidth'(former_shift(slot_of(group), row));
        beat.noise_mant     = MantWidth'(former_noise_mant(slot_of(group), row));
        beat.noise_exp      = NoiseExpWidth'(former_noise_exp(slot_of(group), row));
        for (int j = 0; j < job_m; j++) begin
          beat.y[j].i = MantWidth'(former_y(slot_of(group), row, j, 0));
          beat.y[j].q = MantWidth'(former_y(slot_of(group), row, j, 1));
          beat.k[j].i = MantWidth'(former_k(slot_of(group), row, j, 0));
          beat.k[j].q = MantWidth'(former_k(slot_of(group), row, j, 1));
        end
        while (backpressure && $urandom_range(
            0, 2
        ) == 0) begin
          inv_valid <= 1'b0;
          @(posedge clk_i);
        end
        // A gap after the first pass's rows holds the second pass back
        if (row == FirstPassRows) begin
          inv_valid <= 1'b0;
          repeat (inv_gap) @(posedge clk_i);
        end
        inv_valid <= 1'b1;
        inv_row   <= beat;
        @(posedge clk_i);
        while (!inv_ready) @(posedge clk_i);
        if (row == ((job_m < FirstPassRows) ? job_m : FirstPassRows) - 1) begin
          inv_head_cycle[group] = cycle;
        end
        if (row == job_m - 1) begin
          inv_last_cycle[group] = cycle;
        end
      end
    end
    inv_valid <= 1'b0;
  endtask

  // Whitening array: one slot message per group of an IRC job, in group
  // order, once the group's H slot is written
  task automatic drive_bdone();
    if (!job_irc) return;
    for (int group = 0; group < job_groups; group++) begin
      bdone_t message;
      bdone_valid <= 1'b0;
      while (h_written <= group) @(posedge clk_i);
      if (backpressure) begin
        repeat ($urandom_range(0, 80)) @(posedge clk_i);
      end
      message            = '0;
      message.seq        = SeqWidth'(group);
      message.slot       = HSlotWidth'(group % HSlots);
      message.exponent   = ExponentWidth'(group_b_exp[group]);
      message.norm_shift = ExponentWidth'(group_b_norm[group]);
      bdone_valid <= 1'b1;
      bdone       <= message;
      @(posedge clk_i);
      while (!bdone_ready) @(posedge clk_i);
      bdone_cycle[group] = cycle;
    end
    bdone_valid <= 1'b0;
  endtask

  // A group whose slot message is still missing while its Y slot and a bank
  // are ready waits for it
  always @(posedge clk_i) begin
    if (rst_ni && job_irc && dut.u_product_stage.group_q.state == 0 &&
        dut.u_product_stage.slot_head_i && dut.u_product_stage.free_bank_valid_i &&
        !dut.u_product_stage.bdone_head_valid) begin
      bdone_waits <= bdone_waits + 1;
    end
  end

  // ===========================================================================
  // Jobs
  // ===========================================================================

  task automatic clear_job();
    @(posedge clk_i);
    job_clear <= 1'b1;
    @(posedge clk_i);
    job_clear <= 1'b0;
    repeat (2) @(posedge clk_i);
  endtask

  // Noise for an SNR of 0 to 35 dB at a channel amplitude of 2^10, Q24.8
  function automatic longint noise_field(int es);
    real snr_db;
    snr_db = 35.0 * $urandom_range(0, 1000) / 1000.0;
    return longint'(2.0 * 1048576.0 * (es / 32768.0) * (10.0 ** (-snr_db / 10.0)) * 256.0);
  endfunction

  task automatic prepare_job(int n, int m, int groups, int es, int seed, bit pressure,
                             int forced_kind, int inv_share = 0, bit downlink = 1'b0,
                             bit irc = 1'b0);
    job_n                     = n;
    job_m                     = m;
    job_groups                = groups;
    backpressure              = pressure;
    job_base                  = (job_base + MaxGroups) % 16;
    job_ctx                   = '0;
    job_ctx.antenna_count     = (AntennaIndexWidth + 1)'(n);
    job_ctx.tmpl.layers       = LayerCountWidth'(m);
    job_ctx.tmpl.es           = 16'(es);
    job_ctx.tmpl.inverse_mode = (inv_share == 0) ? INV_CHOLESKY : INV_AUTO;
    job_ctx.tmpl.direction    = downlink ? DIR_DOWNLINK : DIR_UPLINK;
    job_downlink              = downlink;
    job_irc                   = irc;
    job_ctx.tmpl.irc_enable   = irc;
    h_written                 = 0;
    former_set_downlink(int'(downlink));
    former_set_irc_job(int'(irc));
    job_ctx.tmpl.noise     = 32'(noise_field(es));
    job_ctx.tmpl.load_step = 16'(LoadStep);
    job_ctx.group_count    = SeqWidth'(groups);
    for (int group = 0; group < groups; group++) begin
      int kind;
      int roll;
      roll = $urandom_range(0, 9);
      kind = (roll == 0) ? KindFailed : (roll == 1) ? KindRetry : (roll == 2) ? KindZero :
             KindNormal;
      if (forced_kind >= 0) kind = forced_kind;
      job_kind[group]   = kind;
      job_source[group] = ($urandom_range(1, 4) <= inv_share) ? SourceInv : SourceTri;
      // A retried group can only come from the Cholesky array
      if (kind == KindRetry) job_source[group] = SourceTri;
      // In an IRC job most groups are whitened. The others stand for the
      // groups of a failed span, with a zero exponent and growth bound.
      group_irc[group]    = (irc && $urandom_range(0, 3) != 0) ? 1 : 0;
      group_b_exp[group]  = group_irc[group] ? $urandom_range(0, 16) - 8 : 0;
      group_b_norm[group] = group_irc[group] ? $urandom_range(0, 10) - 6 : 0;
      bdone_cycle[group]  = 0;
      group_exponent[group] = former_make_group(
          slot_of(group), seed * 64 + group, n, m, es, kind,
          group_irc[group] ? int'(WhitenedNoise) : int'(job_ctx.tmpl.noise), group_irc[group],
          group_b_exp[group], group_b_norm[group]);
    end
  endtask

  task automatic run_job(int n, int m, int groups, int es, int seed, bit pressure, int forced_kind,
                         int inv_share = 0, bit downlink = 1'b0, bit irc = 1'b0);
    int start;
    prepare_job(n, m, groups, es, seed, pressure, forced_kind, inv_share, downlink, irc);
    start = cycle;
    fork
      drive_h();
      drive_g();
      drive_l();
      drive_inv();
      drive_bdone();
    join_none
    while ((infos_seen < groups || gains_seen < groups * m) && cycle - start < Timeout) begin
      @(posedge clk_i);
    end
    if (infos_seen < groups || gains_seen < groups * m) begin
      $error("job N %0d M %0d timed out: %0d of %0d infos, %0d gain rows", n, m, infos_seen,
             groups, gains_seen);
      errors++;
      disable fork;
    end
    wait fork;
    clear_job();
  endtask

  // Reset in mid-traffic, then a clean job must still pass
  task automatic reset_job(int seed);
    prepare_job(32, MaxM, 4, 32768, seed, 1'b1, KindNormal, 2);
    fork
      drive_h();
      drive_g();
      drive_l();
      drive_inv();
    join_none
    repeat (200 + $urandom_range(0, 400)) @(posedge clk_i);
    disable fork;
    rst_ni      <= 1'b0;
    g_valid     <= 1'b0;
    l_valid     <= 1'b0;
    inv_valid   <= 1'b0;
    bdone_valid <= 1'b0;
    repeat (2) @(posedge clk_i);
    rst_ni <= 1'b1;
    clear_job();
  endtask

  // Clear in mid-traffic, then a clean job must still pass
  task automatic abort_job(int seed);
    prepare_job(64, clamp_layers(12), 4, 32768, seed, 1'b1, KindNormal, 2);
    fork
      drive_h();
      drive_g();
      drive_l();
      drive_inv();
    join_none
    repeat (300 + $urandom_range(0, 200)) @(posedge clk_i);
    disable fork;
    job_clear <= 1'b1;
    @(posedge clk_i);
    job_clear   <= 1'b0;
    g_valid     <= 1'b0;
    l_valid     <= 1'b0;
    inv_valid   <= 1'b0;
    bdone_valid <= 1'b0;
    repeat (2) @(posedge clk_i);
  endtask

  initial begin
    int seed;
    int tri_cycles;
    int product_cycles;
    int inv_claim_cycles;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("parameter MaxM=%0d", MaxM);
    errors           = 0;
    job_base         = 0;
    checked_double   = 0;
    worst_w_error    = 0.0;
    worst_k_error    = 0.0;
    worst_zero_error = 0.0;
    job_clear        = 1'b0;
    l_valid          = 1'b0;
    g_valid          = 1'b0;
    inv_valid        = 1'b0;
    inv_row          = '0;
    bdone_valid      = 1'b0;
    bdone            = '0;
    job_irc          = 1'b0;
    bdone_waits      = 0;
    shrink_checked   = 0;
    worst_noise_error = 0.0;
    job_downlink     = 1'b0;
    overtakes        = 0;
    inv_gap          = 0;
    backpressure     = 1'b0;
    job_ctx          = '0;
    repeat (4) @(posedge clk_i);
    rst_ni = 1'b1;
    clear_job();

    // Latency at N = 64, M = MaxM on one group without back-pressure
    run_job(64, MaxM, 1, 32768, seed, 1'b0, KindNormal);
    tri_cycles     = claim_cycle[0] - l_last_cycle[0];
    product_cycles = info_cycle[0] - claim_cycle[0];
    $display(
        "latency N 64 M %0d: triangular %0d cycles (last L row to bank claim), product %0d cycles (claim to filter information)",
        MaxM, tri_cycles, product_cycles);

    // Group interval at N = 64, M = MaxM with inputs always ready
    run_job(64, MaxM, 6, 32768, seed + 1, 1'b0, KindNormal);
    $display("group interval N 64 M %0d: %0d cycles between bank claims", MaxM,
             (claim_cycle[5] - claim_cycle[1]) / 4);

    // An uplink inverse group reaches the product stage right after row 7
    run_job(64, MaxM, 1, 32768, seed + 2, 1'b0, KindNormal, 4);
    inv_claim_cycles = claim_cycle[0] - inv_head_cycle[0];
    product_cycles   = info_cycle[0] - claim_cycle[0];
    $display(
        "latency N 64 M %0d: inverse group %0d cycles (row 7 to bank claim), %0d cycles (last row to bank claim), product %0d cycles",
        MaxM, inv_claim_cycles, claim_cycle[0] - inv_last_cycle[0], product_cycles);
    if (inv_claim_cycles > 1) begin
      $error("inverse group waited %0d cycles for the product stage", inv_claim_cycles);
      errors++;
    end

    // Rows of the second pass held back well beyond the first pass
    inv_gap = 100;
    run_job(64, MaxM, 4, 32768, seed + 15, 1'b0, KindNormal, 4);
    run_job(32, clamp_layers(12), 4, 32768, seed + 16, 1'b1, -1, 4);
    inv_gap = 0;

    // Cholesky and inverse groups mixed, the inverse ones overtaking
    for (int n = 16; n <= 64; n *= 2) begin
      for (int m = 1; m <= MaxM; m += 5) begin
        run_job(n, m, 8, 16384 + $urandom_range(0, 32768), seed * 2000 + n + m, 1'b1, -1, 2);
      end
    end
    run_job(64, MaxM, 8, 32768, seed + 3, 1'b0, KindNormal, 3);
    run_job(32, 6, 8, 32768, seed + 4, 1'b1, -1, 4);

    // Downlink groups share one exponent, from both sources
    run_job(64, 8, 6, 32768, seed + 5, 1'b1, -1, 0, 1'b1);
    run_job(64, MaxM, 6, 32768, seed + 6, 1'b1, -1, 2, 1'b1);
    run_job(16, 3, 4, 32768, seed + 14, 1'b1, KindZero, 2, 1'b1);

    // Sweep of N and M with back-pressure
    for (int n = 16; n <= 64; n *= 2) begin
      for (int m = 1; m <= MaxM; m++) begin
        run_job(n, m, (m % 3 == 0) ? 8 : 3, 16384 + $urandom_range(0, 32768), seed * 1000 + n + m,
                1'b1, -1);
      end
    end

    // Special groups
    run_job(32, 8, 4, 32768, seed + 7, 1'b1, KindFailed);
    run_job(64, MaxM, 4, 32768, seed + 8, 1'b1, KindRetry);
    run_job(64, 4, 4, 32768, seed + 9, 1'b1, KindZero);

    // IRC jobs, whitened groups among plain ones, from both sources
    run_job(64, MaxM, 6, 32768, seed + 20, 1'b0, KindNormal, 0, 1'b0, 1'b1);
    $display("IRC group interval N 64 M %0d: %0d cycles between bank claims", MaxM,
             (claim_cycle[5] - claim_cycle[1]) / 4);
    run_job(64, MaxM, 8, 32768, seed + 21, 1'b1, -1, 2, 1'b0, 1'b1);
    for (int n = 16; n <= 64; n *= 2) begin
      for (int m = 1; m <= MaxM; m += 3) begin
        run_job(n, m, 6, 16384 + $urandom_range(0, 32768), seed * 3000 + n + m, 1'b1, -1, 2, 1'b0,
                1'b1);
      end
    end
    run_job(32, 8, 4, 32768, seed + 22, 1'b1, KindFailed, 2, 1'b0, 1'b1);
    run_job(64, MaxM, 4, 32768, seed + 23, 1'b1, KindRetry, 0, 1'b0, 1'b1);
    run_job(64, 4, 4, 32768, seed + 24, 1'b1, KindZero, 2, 1'b0, 1'b1);
    $display("IRC: worst noise term error %g (limit %g), %0d cycles of groups waiting for a slot message",
             worst_noise_error, NoiseTolerance, bdone_waits);
    if (bdone_waits == 0) begin
      $error("no group waited for its slot message, so the wait was not exercised");
      errors++;
    end
    $display("IRC: %0d whitened groups with a negative growth bound checked in double precision",
             shrink_checked);
    if (shrink_checked == 0) begin
      $error("no whitened group with a negative growth bound was checked");
      errors++;
    end

    // Clear under traffic, then a clean job
    abort_job(seed + 10);
    run_job(32, MaxM, 3, 24576, seed + 11, 1'b1, -1);
    reset_job(seed + 12);
    run_job(16, 5, 4, 40000, seed + 13, 1'b1, -1);

    $display(
        "double-precision check on %0d groups: worst W row error %g, worst K error %g (limit %g), worst error with a zero column %g (limit %g)",
        checked_double, worst_w_error, worst_k_error, Tolerance, worst_zero_error, ZeroTolerance);
    $display("inverse groups complete before an older group started: %0d", overtakes);
    if (overtakes == 0) begin
      $error("no inverse group overtook an older group, so the ordering was not exercised");
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
