// =============================================================================
// mtn_apply_formal.sv
// Proof harness of the filter-bank ownership
// =============================================================================

module mtn_apply_formal
  import mtn_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  job_ctx_t                job_ctx_i,
  input  logic                    job_start_i,
  input  logic                    job_clear_i,
  input  logic                    smp_valid_i,
  input  logic [AxiDataWidth-1:0] smp_data_i,
  input  logic                    bank_claim_i,
  input  logic                    coef_write_valid_i,
  input  coef_write_t             coef_write_i,
  input  logic                    commit_valid_i,
  input  commit_t                 commit_i,
  input  logic                    bank_release_valid_i,
  input  logic [BankWidth-1:0]    bank_release_i,
  input  logic                    re_ready_i
);

  localparam int unsigned FormalN = 4;
  localparam int unsigned FormalM = 2;

  logic                 smp_ready;
  logic                 free_bank_valid;
  logic [BankWidth-1:0] free_bank;
  group_const_t         bank_const [FilterBanks];
  logic                 re_valid;
  re_out_t              re;
  logic [1:0]           re_block;
  logic                 re_last_block;
  pace_t                pace;

  mtn_apply #(
    .MaxN (FormalN),
    .MaxM (FormalM)
  ) u_apply (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .job_ctx_i            (job_ctx_i),
    .job_start_i          (job_start_i),
    .job_clear_i          (job_clear_i),
    .smp_valid_i          (smp_valid_i),
    .smp_data_i           (smp_data_i),
    .smp_ready_o          (smp_ready),
    .free_bank_valid_o    (free_bank_valid),
    .free_bank_o          (free_bank),
    .bank_claim_i         (bank_claim_i),
    .coef_write_valid_i   (coef_write_valid_i),
    .coef_write_i         (coef_write_i),
    .commit_valid_i       (commit_valid_i),
    .commit_i             (commit_i),
    .bank_const_o         (bank_const),
    .bank_release_valid_i (bank_release_valid_i),
    .bank_release_i       (bank_release_i),
    .re_valid_o           (re_valid),
    .re_o                 (re),
    .re_block_o           (re_block),
    .re_last_block_o      (re_last_block),
    .re_ready_i           (re_ready_i),
    .pace_o               (pace)
  );

  // ===========================================================================
  // Environment state
  // ===========================================================================

  logic                   first_cycle_q = 1'b1;
  logic                   running_q;
  logic [FilterBanks-1:0] former_owned_q;
  logic [FilterBanks-1:0] last_taken_q;
  logic [SeqWidth-1:0]    commits_q;
  logic                   bank_traffic;
  logic                   geometry_valid;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  // Job, former ownership and the demapper's pending releases
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q      <= 1'b0;
      former_owned_q <= '0;
      last_taken_q   <= '0;
      commits_q      <= '0;
    end else if (job_clear_i) begin
      running_q      <= 1'b0;
      former_owned_q <= '0;
      last_taken_q   <= '0;
      commits_q      <= '0;
    end else begin
      if (job_start_i) begin
        running_q <= 1'b1;
        commits_q <= '0;
      end
      if (bank_claim_i) begin
        former_owned_q[free_bank] <= 1'b1;
      end
      if (commit_valid_i) begin
        former_owned_q[commit_i.bank] <= 1'b0;
        commits_q                     <= commits_q + 1'b1;
      end
      if (re_valid && re_ready_i && re.tag.last_of_group && re_last_block) begin
        last_taken_q[re.tag.bank] <= 1'b1;
      end
      if (bank_release_valid_i) begin
        last_taken_q[bank_release_i] <= 1'b0;
      end
    end
  end

  assign bank_traffic = bank_claim_i || coef_write_valid_i || commit_valid_i ||
                        bank_release_valid_i;

  assign geometry_valid = job_ctx_i.tmpl.group_size != '0 && job_ctx_i.last_group_size != '0 &&
                          job_ctx_i.last_group_size <= job_ctx_i.tmpl.group_size &&
                          job_ctx_i.desc.symbol_count != '0 && job_ctx_i.group_count != '0;

  // ===========================================================================
  // Interface contract
  // ===========================================================================

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // One job between clears, with a valid geometry
  start_when_idle : assume property (@(posedge clk_i) !job_start_i || (!running_q && geometry_valid));

  // Bank traffic belongs to a running job
  traffic_in_job : assume property (@(posedge clk_i) !bank_traffic || running_q);

  // The former claims the published bank and writes and commits only its own
  claim_published : assume property (@(posedge clk_i) !bank_claim_i || free_bank_valid);
  write_owned     : assume property (@(posedge clk_i) !coef_write_valid_i ||
                                     (32'(coef_write_i.bank) < FilterBanks &&
                                      former_owned_q[coef_write_i.bank]));
  commit_owned    : assume property (@(posedge clk_i) !commit_valid_i ||
                                     (32'(commit_i.bank) < FilterBanks &&
                                      former_owned_q[commit_i.bank] &&
                                      commit_i.consts.seq == commits_q));
  commit_after_writes : assume property (@(posedge clk_i) !commit_valid_i || !coef_write_valid_i ||
                                         coef_write_i.bank != commit_i.bank);

  // The demapper or normalizer releases a bank after the last output of its
  // group's last RE, with any delay
  release_after_last : assume property (@(posedge clk_i) !bank_release_valid_i ||
                                        (32'(bank_release_i) < FilterBanks &&
                                         last_taken_q[bank_release_i]));

  // ===========================================================================
  // Properties
  // ===========================================================================

  pool_conserved : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                    u_apply.u_filter_banks.pool_conserved);
  states_match_ports : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                        u_apply.u_filter_banks.states_match_ports);
  published_bank_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                         u_apply.u_filter_banks.published_bank_free);
  free_bank_published : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                         u_apply.u_filter_banks.free_bank_published);
  write_into_claimed : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                        u_apply.u_filter_banks.write_into_claimed);
  slice_in_own_bank : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       u_apply.slice_in_own_bank);
  re_in_own_bank : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                    u_apply.re_in_own_bank);
  held_constants_kept : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                         u_apply.held_constants_kept);

  // ===========================================================================
  // Reachability
  // ===========================================================================

  // Every bank committed at once, then a bank reused for the fourth group
  all_banks_held : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                   &u_apply.u_filter_banks.port_held_q);
  bank_reclaimed : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                   bank_claim_i && commits_q == SeqWidth'(3));

  // A write lands while another bank feeds the array
  write_beside_read : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                      u_apply.u_filter_banks.write_valid_q &&
                                      u_apply.issue_meta.valid);

  // A release, and a clear with a bank in use
  bank_released : cover property (@(posedge clk_i) disable iff (!rst_ni) bank_release_valid_i);
  clear_in_use  : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                  job_clear_i && |u_apply.bank_in_use);

endmodule
