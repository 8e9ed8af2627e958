// =============================================================================
// mtn_sinr.sv
// Per-group SINR, demapping constants, commit and report
// =============================================================================

`include "mtn_assert.svh"

module mtn_sinr
  import mtn_pkg::*;
  import mtn_demap_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Job constants
    input logic        [LayerCountWidth-1:0] layers_i,
    input modulation_e [      MaxLayers-1:0] modulation_i,
    input logic        [               15:0] es_i,
    input logic        [               31:0] noise_i,
    input logic        [               15:0] llr_scale_i,
    input logic        [               15:0] mu_min_i,
    input logic        [   AxiAddrWidth-1:0] report_base_i,

    // Gain rows and filter information
    input  logic         gain_valid_i,
    input  gain_row_t    gain_i,
    output logic         gain_ready_o,
    input  logic         info_valid_i,
    input  filter_info_t info_i,
    output logic         info_ready_o,

    // Commit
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

  localparam int unsigned Sets = 2;
  localparam int unsigned Half = FloatMant / 2;
  localparam int unsigned PartWidth = FloatMant + Half;

  // ===========================================================================
  // Job constants
  // ===========================================================================

  float_t                        es_norm_q;
  float_t                        noise_norm_q;
  float_t                        llr_scale_norm_q;
  logic   [3:0][  PartWidth-1:0] factor_high_q;
  logic   [3:0][  PartWidth-1:0] factor_low_q;
  logic   [3:0][2*FloatMant-1:0] factor_prod_q;
  float_t [3:0]                  llr_factor_q;
  float_t                        factor_norm      [4];

  // Job constants settle a few cycles after the job starts, long before its
  // first gain row reaches the stage that reads the LLR factors
  always_ff @(posedge clk_i) begin
    es_norm_q        <= nrm(NrmWidth'(es_i));
    noise_norm_q     <= nrm(NrmWidth'(noise_i));
    llr_scale_norm_q <= nrm(NrmWidth'(llr_scale_i));
  end

  for (genvar m = 0; m < 4; m++) begin : g_factor
    assign factor_norm[m] = nrm(NrmWidth'(factor_prod_q[m]));

    always_ff @(posedge clk_i) begin
      factor_high_q[m] <= d4_mant(modulation_e'(m)) * llr_scale_norm_q.mant[FloatMant-1:Half];
      factor_low_q[m] <= d4_mant(modulation_e'(m)) * llr_scale_norm_q.mant[Half-1:0];
      factor_prod_q[m] <= ((2 * FloatMant)'(factor_high_q[m]) << Half)
                          + (2 * FloatMant)'(factor_low_q[m]);
      llr_factor_q[m].zero <= llr_scale_norm_q.zero;
      llr_factor_q[m].exp <= factor_norm[m].exp + d4_exp(
          modulation_e'(m)
      ) + llr_scale_norm_q.exp - FloatExp'(signed'(25));
      llr_factor_q[m].mant <= factor_norm[m].mant;
    end
  end

  // ===========================================================================
  // Gain rows into two sets
  // ===========================================================================

  set_state_e [           Sets-1:0] set_state_q;
  logic                             write_set_q;
  logic                             read_set_q;
  logic                             gain_take;
  logic                             active_q;
  logic                             land_valid;
  logic       [LayerIndexWidth-1:0] land_index;
  logic                             land_set;
  logic                             land_last;
  layer_pre_t                       land_pre;
  layer_pre_t                       pre_q       [Sets][MaxLayers];
  logic                             info_take;

  // No row is taken while the unit is in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign gain_ready_o = active_q && ((set_state_q[write_set_q] == SET_FREE) ||
                                    (set_state_q[write_set_q] == SET_FILLING));
  assign gain_take = gain_valid_i && gain_ready_o;

  mtn_gain_sums u_gain_sums (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_i),
      .layers_i        (layers_i),
      .es_i            (es_norm_q),
      .llr_factor_i    (llr_factor_q),
      .mu_min_i        (mu_min_i),
      .row_valid_i     (gain_take),
      .row_k_i         (gain_i.k),
      .row_index_i     (gain_i.row),
      .row_set_i       (write_set_q),
      .row_last_i      (gain_i.last),
      .row_modulation_i(modulation_i[gain_i.row]),
      .out_valid_o     (land_valid),
      .out_index_o     (land_index),
      .out_set_o       (land_set),
      .out_last_o      (land_last),
      .out_pre_o       (land_pre)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_state_q <= {Sets{SET_FREE}};
      write_set_q <= 1'b0;
      read_set_q  <= 1'b0;
    end else if (clear_i) begin
      set_state_q <= {Sets{SET_FREE}};
      write_set_q <= 1'b0;
      read_set_q  <= 1'b0;
    end else begin
      if (gain_take) begin
        set_state_q[write_set_q] <= gain_i.last ? SET_CLOSED : SET_FILLING;
        if (gain_i.last) begin
          write_set_q <= !write_set_q;
        end
      end
      if (land_valid && land_last) begin
        set_state_q[land_set] <= SET_FULL;
      end
      if (info_take) begin
        set_state_q[read_set_q] <= SET_FREE;
        read_set_q              <= !read_set_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Sets; s++) begin
        for (int i = 0; i < MaxLayers; i++) begin
          pre_q[s][i] <= '0;
        end
      end
    end else begin
      if (land_valid) begin
        pre_q[land_set][land_index] <= land_pre;
      end
    end
  end

  // ===========================================================================
  // Filter information and lanes
  // ===========================================================================

  logic                                              busy_q;
  logic         [LaneAgeWidth-1:0]                   count_q;
  filter_info_t                                      info_q;
  layer_pre_t                                        held_q           [MaxLayers];
  logic                                              report_space;
  logic         [   MaxLayers-1:0][   MantWidth-1:0] lane_scale_mant;
  logic         [   MaxLayers-1:0][  ShiftWidth-1:0] lane_scale_shift;
  logic         [   MaxLayers-1:0][LlrMantWidth-1:0] lane_llr_mant;
  logic         [   MaxLayers-1:0][  ShiftWidth-1:0] lane_llr_shift;
  logic         [   MaxLayers-1:0][    SinrCode-1:0] lane_sinr;
  logic                                              lanes_done;

  assign info_ready_o = !busy_q && (set_state_q[read_set_q] == SET_FULL) && report_space;
  assign info_take    = info_valid_i && info_ready_o;
  assign lanes_done   = busy_q && (count_q == LaneAgeWidth'(LaneLatency));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      count_q <= '0;
    end else if (clear_i) begin
      busy_q  <= 1'b0;
      count_q <= '0;
    end else if (info_take) begin
      busy_q  <= 1'b1;
      count_q <= '0;
    end else if (lanes_done) begin
      busy_q <= 1'b0;
    end else if (busy_q) begin
      count_q <= count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (info_take) begin
      info_q <= info_i;
      for (int i = 0; i < MaxLayers; i++) begin
        held_q[i] <= pre_q[read_set_q][i];
      end
    end
  end

  for (genvar i = 0; i < MaxLayers; i++) begin : g_lane
    mtn_sinr_lane u_lane (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .hold_valid_i (busy_q),
        .hold_age_i   (count_q),
        .pre_i        (held_q[i]),
        .noise_i      (noise_norm_q),
        .w_norm_i     (info_q.w_norm[i]),
        .w_exp_i      (info_q.w_exp[i]),
        .irc_i        (info_q.tag.irc.irc),
        .irc_mant_i   (info_q.noise_mant[i]),
        .irc_exp_i    (info_q.noise_exp[i]),
        .scale_mant_o (lane_scale_mant[i]),
        .scale_shift_o(lane_scale_shift[i]),
        .llr_mant_o   (lane_llr_mant[i]),
        .llr_shift_o  (lane_llr_shift[i]),
        .sinr_code_o  (lane_sinr[i])
    );

    `MTN_ASSERT(
        sinr_den_normalized,
        lanes_done && (i < int'(layers_i)) && !u_lane.den_q.zero |-> u_lane.den_q.mant[FloatMant-1])
  end

  // ===========================================================================
  // Commit
  // ===========================================================================

  group_const_t                               consts;
  logic         [MaxLayers-1:0]               erase_mask;
  logic         [MaxLayers-1:0][SinrCode-1:0] sinr_masked;
  logic                                       commit_valid_q;
  commit_t                                    commit_q;
  logic                                       last_commit_q;

  always_comb begin
    consts            = '0;
    erase_mask        = '0;
    sinr_masked       = '0;
    consts.seq        = info_q.tag.seq;
    consts.last_group = info_q.tag.last_group;
    consts.w_exp      = info_q.w_exp;
    for (int i = 0; i < MaxLayers; i++) begin
      if (i < int'(layers_i)) begin
        erase_mask[i]               = held_q[i].low_mu || info_q.flags.failed;
        sinr_masked[i]              = lane_sinr[i];
        consts.layer[i].scale_mant  = lane_scale_mant[i];
        consts.layer[i].scale_shift = lane_scale_shift[i];
        consts.layer[i].llr_mant    = lane_llr_mant[i];
        consts.layer[i].llr_shift   = lane_llr_shift[i];
        consts.layer[i].erase       = erase_mask[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_valid_q <= 1'b0;
      last_commit_q  <= 1'b0;
      commit_q       <= '0;
    end else if (clear_i) begin
      commit_valid_q <= 1'b0;
      last_commit_q  <= 1'b0;
    end else begin
      commit_valid_q <= lanes_done;
      last_commit_q  <= lanes_done && info_q.tag.last_group;
      if (lanes_done) begin
        commit_q.bank   <= info_q.bank;
        commit_q.consts <= consts;
      end
    end
  end

  assign commit_valid_o      = commit_valid_q;
  assign commit_o            = commit_q;
  assign group_event_valid_o = commit_valid_q;
  always_comb begin
    group_event_flags_o             = info_q.flags;
    group_event_flags_o.erased      = |erase_mask;
    group_event_flags_o.cov_retried = (info_q.tag.irc.cov_retries != '0);
    group_event_flags_o.cov_failed  = info_q.tag.irc.cov_failed;
  end
  assign last_commit_o = last_commit_q;

  // ===========================================================================
  // Report
  // ===========================================================================

  mtn_report u_report (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .report_base_i (report_base_i),
      .push_i        (lanes_done && (report_base_i != '0)),
      .tag_i         (info_q.tag),
      .flags_i       (info_q.flags),
      .erase_mask_i  (erase_mask),
      .sinr_i        (sinr_masked),
      .space_o       (report_space),
      .wr_rep_valid_o(wr_rep_valid_o),
      .wr_rep_o      (wr_rep_o),
      .wr_rep_ready_i(wr_rep_ready_i),
      .last_done_o   (report_last_done_o)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================

  `MTN_ASSERT_HANDSHAKE(gain_in, gain_valid_i, gain_ready_o, gain_i)
  `MTN_ASSERT_HANDSHAKE(info_in, info_valid_i, info_ready_o, info_i)
`ifndef SYNTHESIS
  logic [SeqWidth-1:0] set_seq_q[Sets];

  always_ff @(posedge clk_i) begin
    if (gain_take) begin
      set_seq_q[write_set_q] <= gain_i.tag.seq;
    end
  end

  `MTN_ASSERT(sinr_info_matches_gain, info_take |-> info_i.tag.seq == set_seq_q[read_set_q])
`endif
  `MTN_ASSERT(sinr_held_stable, busy_q && !info_take |=> $stable(info_q))
  `MTN_ASSERT(
      sinr_landing_open,
      land_valid |-> set_state_q[land_set] == SET_CLOSED || set_state_q[land_set] == SET_FILLING)
  `MTN_ASSERT(sinr_row_in_range, gain_take |-> 32'(gain_i.row) < 32'(layers_i))
  `MTN_ASSERT_KNOWN(sinr_commit_known, commit_valid_o)
  `MTN_COVER(sinr_both_sets_full, set_state_q[0] == SET_FULL && set_state_q[1] == SET_FULL)

endmodule
