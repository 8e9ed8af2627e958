// =============================================================================
// mtn_norm_scale.sv
// Per-group precoder power, scale, commit and report
// =============================================================================

`include "mtn_assert.svh"

module mtn_norm_scale
  import mtn_pkg::*;
  import mtn_chol_pkg::AccWidth;
  import mtn_chol_pkg::RootShiftWidth;
  import mtn_chol_pkg::RootStages;
  import mtn_norm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic start_i,

    // Job constants, read at start_i
    input logic [LayerCountWidth-1:0] layers_i,
    input logic [    TargetWidth-1:0] power_target_i,
    input logic [   AxiAddrWidth-1:0] report_base_i,

    // Filter information from the former
    input  logic         info_valid_i,
    input  filter_info_t info_i,
    output logic         info_ready_o,

    // Commit and group events
    output logic         commit_valid_o,
    output commit_t      commit_o,
    output logic         group_event_valid_o,
    output group_flags_t group_event_flags_o,
    output logic         last_commit_o,

    // Report
    output logic     wr_rep_valid_o,
    output wr_beat_t wr_rep_o,
    input  logic     wr_rep_ready_i,
    output logic     report_last_done_o
);

  localparam int unsigned SettleCycles = 12;
  localparam int unsigned SettleWidth = $clog2(SettleCycles + 1);
  localparam int unsigned IndexWidth = LayerIndexWidth;
  localparam int unsigned LowAccWidth = PowerLowBits + LayerIndexWidth;
  localparam int unsigned HighAccWidth = PowerWidth - PowerLowBits;
  localparam int unsigned ExpWidth = 8;
  localparam int unsigned ReportCount = $clog2(ReportDepth + 1);

  // Side information of a group on its way to the commit
  typedef struct packed {
    logic                       valid;
    logic                       zero;
    logic                       power_zero;
    logic [MaxLayers-1:0]       erased;
    logic                       erased_any;
    group_tag_t                 tag;
    group_flags_t               flags;
    logic [BankWidth-1:0]       bank;
    logic [ShiftWidth-1:0]      layer_exp;
    logic signed [ExpWidth-1:0] half_exp;
    logic [ReportMant-1:0]      power_mant;
    logic [4:0]                 power_shift;
  } side_t;

  // ===========================================================================
  // Job constant
  // ===========================================================================

  logic        [    TargetWidth-1:0] target_q;
  logic        [    SettleWidth-1:0] settle_q;
  logic                              recip_start_q;
  logic        [      MantWidth-1:0] target_mant_q;
  logic signed [       ExpWidth-1:0] target_exp_q;
  logic                              target_zero_q;
  logic        [      MantWidth-1:0] target_recip;
  logic        [LayerCountWidth-1:0] layers_q;
  logic                              report_enable_q;
  logic        [      TargetMsb-1:0] target_top;
  logic        [      TargetMsb-1:0] target_top_q;
  logic        [                1:0] recip_delay_q;
  logic        [      MaxLayers-1:0] layer_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_q        <= '0;
      layers_q        <= '0;
      report_enable_q <= 1'b0;
      settle_q        <= '0;
      recip_start_q   <= 1'b0;
      recip_delay_q   <= '0;
    end else begin
      recip_delay_q <= {recip_delay_q[0], start_i};
      recip_start_q <= recip_delay_q[1];
      if (start_i) begin
        target_q        <= power_target_i;
        layers_q        <= layers_i;
        report_enable_q <= (report_base_i != '0);
        settle_q        <= SettleWidth'(SettleCycles);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      layer_mask_q <= '0;
    end else begin
      for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
        layer_mask_q[layer] <= (LayerCountWidth'(layer) < layers_q);
      end
    end
  end

  always_comb begin
    target_top = '0;
    for (int unsigned b = 0; b < TargetWidth; b++) begin
      if (target_q[b]) begin
        target_top = TargetMsb'(b);
      end
    end
  end

  // nrm(T), truncating, over two stages
  always_ff @(posedge clk_i) begin
    target_zero_q <= (target_q == '0);
    target_top_q  <= target_top;
    target_exp_q  <= ExpWidth'(target_top_q) - ExpWidth'(17);
    if (target_top_q >= TargetMsb'(17)) begin
      target_mant_q <= MantWidth'(target_q >> (target_top_q - TargetMsb'(17)));
    end else begin
      target_mant_q <= MantWidth'(target_q << (TargetMsb'(17) - target_top_q));
    end
  end

  // The target mantissa is stable from three cycles after the start, long
  // before the settle count lets the first group in
  mtn_recip u_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(recip_start_q && (target_q != '0)),
      .x_i    (target_mant_q),
      .y_o    (target_recip)
  );

  // ===========================================================================
  // Layer norm sum
  // ===========================================================================

  logic                            info_take;
  logic                            sum_busy_q;
  logic                            sum_done_q;
  logic         [  IndexWidth-1:0] sum_index_q;
  logic         [ LowAccWidth-1:0] low_acc_q;
  logic         [HighAccWidth-1:0] high_acc_q;
  filter_info_t                    info_q;
  logic         [  WnormWidth-1:0] norm_pick;
  logic         [ ReportCount-1:0] reserved_q;
  logic         [   MaxLayers-1:0] norm_zero_q;
  logic                            report_pop;
  logic                            settled;

  assign settled      = (settle_q == '0);
  assign info_ready_o = settled && !sum_busy_q && (reserved_q < ReportCount'(ReportDepth));
  assign info_take    = info_valid_i && info_ready_o;
  assign norm_pick    = info_q.w_norm[sum_index_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_busy_q  <= 1'b0;
      sum_done_q  <= 1'b0;
      sum_index_q <= '0;
    end else if (clear_i) begin
      sum_busy_q  <= 1'b0;
      sum_done_q  <= 1'b0;
      sum_index_q <= '0;
    end else begin
      sum_done_q <= sum_busy_q && (LayerCountWidth'(sum_index_q) == layers_q - 1'b1);
      if (info_take) begin
        sum_busy_q  <= 1'b1;
        sum_index_q <= '0;
      end else if (sum_busy_q) begin
        sum_busy_q  <= (LayerCountWidth'(sum_index_q) != layers_q - 1'b1);
        sum_index_q <= sum_index_q + 1'b1;
      end
    end
  end

  // The low and high parts are summed apart so no carry crosses bit 21
  always_ff @(posedge clk_i) begin
    if (info_take) begin
      info_q     <= info_i;
      low_acc_q  <= '0;
      high_acc_q <= '0;
    end else if (sum_busy_q) begin
      low_acc_q  <= low_acc_q + LowAccWidth'(norm_pick[PowerLowBits-1:0]);
      high_acc_q <= high_acc_q + HighAccWidth'(norm_pick[WnormWidth-1:PowerLowBits]);
    end
  end

  // Zero layer norms
  always_ff @(posedge clk_i) begin
    for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
      norm_zero_q[layer] <= (info_q.w_norm[layer] == '0);
    end
  end

  // ===========================================================================
  // Power and its mantissa
  // ===========================================================================

  side_t                        side1_q;
  side_t                        side2_q;
  side_t                        side3_q;
  side_t                        side4_q;
  side_t                        side5_q;
  logic        [PowerWidth-1:0] power1_q;
  logic        [PowerWidth-1:0] power2_q;
  logic        [  PowerMsb-1:0] top2_q;
  logic        [ MantWidth-1:0] power_mant3_q;
  logic signed [  ExpWidth-1:0] power_exp3_q;
  logic        [           8:0] recip_low;
  logic        [ MantWidth+8:0] prod_high_q;
  logic        [ MantWidth+8:0] prod_low_q;
  logic signed [  ExpWidth-1:0] half_d;
  logic signed [  ExpWidth-1:0] d4_q;
  logic        [ZProdWidth-1:0] z_product;
  logic        [  AccWidth-1:0] pivot5_q;
  logic                         root_valid5_q;

  assign recip_low = target_recip[8:0];

  // F = high * 2^21 + low, stage 1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side1_q <= '0;
      side2_q <= '0;
      side3_q <= '0;
      side4_q <= '0;
      side5_q <= '0;
    end else if (clear_i) begin
      side1_q <= '0;
      side2_q <= '0;
      side3_q <= '0;
      side4_q <= '0;
      side5_q <= '0;
    end else begin
      side1_q.valid <= sum_done_q;
      side1_q.zero <= info_q.flags.failed || target_zero_q;
      side1_q.power_zero <= 1'b0;
      side1_q.erased <= norm_zero_q & layer_mask_q;
      side1_q.erased_any <= 1'b0;
      side1_q.tag <= info_q.tag;
      side1_q.flags <= info_q.flags;
      side1_q.bank <= info_q.bank;
      side1_q.layer_exp <= info_q.w_exp[0];
      side1_q.half_exp <= '0;
      side1_q.power_mant <= '0;
      side1_q.power_shift <= '0;
      side2_q <= side1_q;
      side2_q.power_zero <= (power1_q == '0);
      side2_q.zero <= side1_q.zero || (power1_q == '0);
      side3_q <= side2_q;
      side3_q.erased <= (side2_q.flags.failed || side2_q.power_zero) ? layer_mask_q :
                                                                         side2_q.erased;
      side3_q.power_shift <= (top2_q > PowerMsb'(ReportMant - 1)) ?
          5'(top2_q - PowerMsb'(ReportMant - 1)) : '0;
      side3_q.power_mant <= (top2_q > PowerMsb'(ReportMant - 1)) ?
          ReportMant'(power2_q >> (top2_q - PowerMsb'(ReportMant - 1))) :
          ReportMant'(power2_q);
      side4_q <= side3_q;
      side4_q.erased_any <= (side3_q.erased != '0);
      side5_q <= side4_q;
      side5_q.half_exp <= half_d;
    end
  end

  always_ff @(posedge clk_i) begin
    power1_q <= {
      HighAccWidth'(high_acc_q + HighAccWidth'(low_acc_q[LowAccWidth-1:PowerLowBits])),
      low_acc_q[PowerLowBits-1:0]
    };
  end

  // Stage 2, top bit
  always_ff @(posedge clk_i) begin
    power2_q <= power1_q;
    top2_q   <= power_msb(power1_q);
  end

  // Stage 3, nrm(F)
  always_ff @(posedge clk_i) begin
    power_exp3_q <= ExpWidth'(top2_q) - ExpWidth'(17);
    if (top2_q >= PowerMsb'(17)) begin
      power_mant3_q <= MantWidth'(power2_q >> (top2_q - PowerMsb'(17)));
    end else begin
      power_mant3_q <= MantWidth'(power2_q << (PowerMsb'(17) - top2_q));
    end
  end

  // Stage 4, fm * R in two partial products
  always_ff @(posedge clk_i) begin
    prod_high_q <= (MantWidth + 9)'(power_mant3_q * target_recip[MantWidth-1:9]);
    prod_low_q  <= (MantWidth + 9)'(power_mant3_q * recip_low);
    d4_q        <= power_exp3_q - target_exp_q - ExpWidth'(34);
  end

  // Stage 5, Z and the even pivot
  assign z_product = (ZProdWidth'(prod_high_q) << 9) + ZProdWidth'(prod_low_q);
  assign half_d    = d4_q >>> 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_valid5_q <= 1'b0;
    end else if (clear_i) begin
      root_valid5_q <= 1'b0;
    end else begin
      root_valid5_q <= side4_q.valid && !side4_q.zero;
    end
  end

  always_ff @(posedge clk_i) begin
    pivot5_q <= d4_q[0] ? (AccWidth'(z_product) << 1) : AccWidth'(z_product);
  end

  // ===========================================================================
  // Inverse square root
  // ===========================================================================

  logic        [RootShiftWidth-1:0] root_shift;
  logic                             root_valid;
  logic        [     MantWidth-1:0] root_sqrt;
  logic        [     RinvWidth-1:0] root_rsqrt;
  logic signed [    ShiftWidth-1:0] root_exp;
  side_t                            root_side_q[RootStages];

  mtn_chol_root u_root (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .valid_i    (root_valid5_q),
      .pivot_i    (pivot5_q),
      .shift_o    (root_shift),
      .valid_o    (root_valid),
      .sqrt_o     (root_sqrt),
      .rsqrt_o    (root_rsqrt),
      .rsqrt_exp_o(root_exp)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 0; stage < RootStages; stage++) begin
        root_side_q[stage] <= '0;
      end
    end else if (clear_i) begin
      for (int unsigned stage = 0; stage < RootStages; stage++) begin
        root_side_q[stage] <= '0;
      end
    end else begin
      root_side_q[0] <= side5_q;
      for (int unsigned stage = 1; stage < RootStages; stage++) begin
        root_side_q[stage] <= root_side_q[stage-1];
      end
    end
  end

  // ===========================================================================
  // Commit
  // ===========================================================================

  side_t                         done_side;
  logic         [ BetaWidth-1:0] beta_mant;
  logic signed  [ShiftWidth-1:0] beta_shift;
  group_const_t                  consts;
  group_flags_t                  flags;
  logic                          commit_valid_q;
  commit_t                       commit_q;
  group_flags_t                  flags_q;
  logic                          last_commit_q;

  assign done_side = root_side_q[RootStages-1];

  // beta_shift = 12 + k + h, with k = 8 - rsqrt_exp
  always_comb begin
    if (done_side.zero) begin
      beta_mant  = '0;
      beta_shift = '0;
    end else begin
      beta_mant  = (root_rsqrt > RinvWidth'(BetaMax)) ? BetaMax : BetaWidth'(root_rsqrt);
      beta_shift = ShiftWidth'(7'sd20 - root_exp + ShiftWidth'(done_side.half_exp));
    end
  end

  always_comb begin
    consts            = '0;
    consts.seq        = done_side.tag.seq;
    consts.last_group = done_side.tag.last_group;
    consts.beta_mant  = MantWidth'(beta_mant);
    consts.beta_shift = beta_shift;
    for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
      if (LayerCountWidth'(layer) < layers_q) begin
        consts.w_exp[layer] = done_side.layer_exp;
      end
    end
    flags        = done_side.flags;
    flags.failed = done_side.flags.failed || done_side.power_zero;
    flags.erased = done_side.erased_any;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_valid_q <= 1'b0;
      last_commit_q  <= 1'b0;
      commit_q       <= '0;
      flags_q        <= '0;
    end else if (clear_i) begin
      commit_valid_q <= 1'b0;
      last_commit_q  <= 1'b0;
    end else begin
      commit_valid_q <= done_side.valid;
      last_commit_q  <= done_side.valid && done_side.tag.last_group;
      if (done_side.valid) begin
        commit_q.bank   <= done_side.bank;
        commit_q.consts <= consts;
        flags_q         <= flags;
      end
    end
  end

  assign commit_valid_o      = commit_valid_q;
  assign commit_o            = commit_q;
  assign group_event_valid_o = commit_valid_q;
  assign group_event_flags_o = flags_q;
  assign last_commit_o       = last_commit_q;

  // ===========================================================================
  // Report
  // ===========================================================================

  wr_beat_t                    beat;
  logic     [AxiDataWidth-1:0] data;
  logic     [ ReportCount-1:0] queue_count;
  logic                        queue_ready;
  logic     [AxiAddrWidth-1:0] report_base_q;
  logic                        report_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_base_q <= '0;
    end else if (start_i) begin
      report_base_q <= report_base_i;
    end
  end

  always_comb begin
    data          = '0;
    data[15:0]    = 16'(done_side.tag.seq);
    data[18:16]   = done_side.flags.mode;
    data[19]      = done_side.flags.fallback;
    data[21:20]   = done_side.flags.retries;
    data[22]      = flags.failed;
    data[23]      = done_side.flags.divergent;
    data[31:24]   = done_side.tag.exponent;
    data[47:32]   = done_side.erased;
    data[63:48]   = done_side.tag.phi;
    data[80:64]   = beta_mant;
    data[87:81]   = done_side.layer_exp;
    data[95:88]   = 8'(beta_shift);
    data[122:96]  = done_side.power_mant;
    data[127:123] = done_side.power_shift;
  end

  assign beat.addr   = report_base_q + AxiAddrWidth'({done_side.tag.seq, 6'b0});
  assign beat.data   = data;
  assign beat.strb   = '1;
  assign beat.flush  = 1'b1;
  assign beat.last   = done_side.tag.last_group;
  assign report_push = done_side.valid && report_enable_q;
  assign report_pop  = wr_rep_valid_o && wr_rep_ready_i;

  mtn_fifo #(
      .Width($bits(wr_beat_t)),
      .Depth(ReportDepth)
  ) u_report_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (report_push),
      .in_ready_o (queue_ready),
      .in_data_i  (beat),
      .out_valid_o(wr_rep_valid_o),
      .out_ready_i(wr_rep_ready_i),
      .out_data_o (wr_rep_o),
      .count_o    (queue_count)
  );

  // A group reserves its report entry as it enters, so the commit never waits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else if (clear_i) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + ReportCount'(info_take && report_enable_q) -
                    ReportCount'(report_pop);
    end
  end

  assign report_last_done_o = report_pop && wr_rep_o.last;

  // ===========================================================================
  // Checks
  // ===========================================================================

  // The hold checks excuse a clear, which drops pending rows and reports
  `MTN_ASSERT(norm_info_hold, info_valid_i && !info_ready_o && !clear_i |=> (info_valid_i && $stable
                              (info_i)) || clear_i)
  `MTN_ASSERT(norm_report_hold,
              wr_rep_valid_o && !wr_rep_ready_i && !clear_i |=> (wr_rep_valid_o && $stable
              (wr_rep_o)) || clear_i)
  `MTN_ASSERT(norm_report_no_overflow, report_push |-> queue_ready)
  `MTN_ASSERT(norm_report_reserved, 32'(queue_count) <= 32'(reserved_q))
  `MTN_ASSERT(norm_root_aligned, root_valid |-> done_side.valid && !done_side.zero)
  `MTN_ASSERT(norm_root_present, done_side.valid && !done_side.zero |-> root_valid)
  `MTN_ASSERT(norm_pivot_range, root_valid5_q |-> pivot5_q[AccWidth-1:ZProdWidth+1] == '0)
  `MTN_ASSERT(norm_rsqrt_range,
              root_valid |-> root_rsqrt >= RinvWidth'(65534) && root_rsqrt <= RinvWidth'(131074))
  `MTN_ASSERT(norm_layers_known, info_take |-> layers_q != '0)
  `MTN_ASSERT(norm_common_exponent, info_take |-> common_exponent(info_i.w_exp, layers_q))
  `MTN_ASSERT(norm_zero_aligned, sum_done_q |-> norm_zero_q == zero_norms(info_q.w_norm))
  `MTN_ASSERT(norm_erased_in_layers, done_side.valid |-> (done_side.erased & ~layer_mask_q) == '0)
  `MTN_ASSERT(norm_failed_erases_all,
              done_side.valid && flags.failed |-> done_side.erased == layer_mask_q)
  `MTN_ASSERT(norm_erased_any, done_side.valid |-> done_side.erased_any == (done_side.erased != '0))
  `MTN_ASSERT_KNOWN(norm_commit_known, commit_valid_o)
  `MTN_COVER(norm_zero_power, done_side.valid && done_side.power_zero && !done_side.flags.failed)
  `MTN_COVER(norm_back_to_back, info_take && sum_done_q)
  `MTN_COVER(norm_layer_erased, done_side.valid && done_side.erased_any && !flags.failed)

  function automatic logic common_exponent(logic [MaxLayers-1:0][ShiftWidth-1:0] w_exp,
                                           logic [LayerCountWidth-1:0] layers);
    for (int unsigned layer = 1; layer < MaxLayers; layer++) begin
      if (LayerCountWidth'(layer) < layers && w_exp[layer] != w_exp[0]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic [MaxLayers-1:0] zero_norms(logic [MaxLayers-1:0][WnormWidth-1:0] w_norm);
    logic [MaxLayers-1:0] zero;
    for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
      zero[layer] = (w_norm[layer] == '0);
    end
    return zero;
  endfunction

endmodule
