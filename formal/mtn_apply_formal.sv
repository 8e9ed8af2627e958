// =============================================================================
// mtn_apply_formal.sv
// Proof harness of the filter-bank ownership
// =============================================================================

module mtn_apply_formal
  import mtn_pkg::*;
  import mtn_apply_pkg::*;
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
  // Strengthening invariants
  // ===========================================================================

  // Induction assumes these in the steps before the one it checks, so each
  // is asserted and proved with the properties. Together they relate the
  // bank states to the commit queue and to every slice in flight.

  localparam int unsigned RingDepth  = 9;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned PipeStages = 5;
  localparam int unsigned Positions  = 1 + RingDepth + PipeStages + 1;

  typedef struct packed {
    logic [SliceWidth-1:0] block;
    logic                  last_block;
    re_out_t               re;
  } out_entry_t;

  typedef struct packed {
    logic                 valid;
    logic [BankWidth-1:0] bank;
    logic [SeqWidth-1:0]  seq;
    logic                 last_of_group;
    logic                 last_slice;
  } flight_t;

  flight_t             flight [Positions];
  out_entry_t          ring_entry;
  out_entry_t          head_entry;
  slice_meta_t         stage_meta;
  slice_meta_t         array_meta;
  logic [4:0]          ring_index;
  logic [1:0]          queue_index;
  logic [BankWidth-1:0] queue_bank [QueueDepth];
  int unsigned         queued_banks;

  logic inv_idle_empty;
  logic inv_geometry;
  logic inv_out_fifo;
  logic inv_commit_queue;
  logic inv_bank_flags;
  logic inv_queue_banks;
  logic inv_flight_banks;
  logic inv_flight_order;

  // Slices in flight, oldest first: output head, output ring, array stages
  // from the tap back, then the issue register
  always_comb begin
    head_entry = out_entry_t'(u_apply.u_out_fifo.head_q);
    flight[0].valid         = u_apply.u_out_fifo.head_valid_q;
    flight[0].bank          = head_entry.re.tag.bank;
    flight[0].seq           = head_entry.re.tag.seq;
    flight[0].last_of_group = head_entry.re.tag.last_of_group;
    flight[0].last_slice    = head_entry.last_block;

    for (int unsigned entry = 0; entry < RingDepth; entry++) begin
      ring_index = 5'(u_apply.u_out_fifo.read_ptr_q) + 5'(entry);
      if (ring_index >= 5'(RingDepth)) begin
        ring_index = ring_index - 5'(RingDepth);
      end
      ring_entry = out_entry_t'(u_apply.u_out_fifo.ring_q[ring_index]);
      flight[1+entry].valid         = 32'(u_apply.u_out_fifo.ring_count_q) > entry;
      flight[1+entry].bank          = ring_entry.re.tag.bank;
      flight[1+entry].seq           = ring_entry.re.tag.seq;
      flight[1+entry].last_of_group = ring_entry.re.tag.last_of_group;
      flight[1+entry].last_slice    = ring_entry.last_block;
    end

    for (int unsigned stage = 0; stage < PipeStages; stage++) begin
      stage_meta = u_apply.u_mac_array.meta_q[PipeStages-stage];
      flight[1+RingDepth+stage].valid         = stage_meta.valid;
      flight[1+RingDepth+stage].bank          = stage_meta.tag.bank;
      flight[1+RingDepth+stage].seq           = stage_meta.tag.seq;
      flight[1+RingDepth+stage].last_of_group = stage_meta.tag.last_of_group;
      flight[1+RingDepth+stage].last_slice    = stage_meta.last_slice;
    end

    flight[Positions-1].valid         = u_apply.u_re_assembly.busy_q;
    flight[Positions-1].bank          = u_apply.u_re_assembly.tag_q.bank;
    flight[Positions-1].seq           = u_apply.u_re_assembly.tag_q.seq;
    flight[Positions-1].last_of_group = u_apply.u_re_assembly.tag_q.last_of_group;
    flight[Positions-1].last_slice    = u_apply.u_re_assembly.slice_q ==
                                        u_apply.u_re_assembly.last_slice_q;
  end

  // Idle between jobs
  always_comb begin
    inv_idle_empty = !u_apply.u_re_assembly.active_q || running_q;
    if (!running_q) begin
      for (int unsigned bank = 0; bank < FilterBanks; bank++) begin
        if (u_apply.u_filter_banks.state_q[bank] != BANK_FREE || last_taken_q[bank]) begin
          inv_idle_empty = 1'b0;
        end
      end
      for (int unsigned position = 0; position < Positions; position++) begin
        if (flight[position].valid) begin
          inv_idle_empty = 1'b0;
        end
      end
      if (commits_q != '0 || u_apply.u_re_assembly.group_q != '0) begin
        inv_idle_empty = 1'b0;
      end
    end
  end

  // Slice geometry of the running job
  always_comb begin
    inv_geometry = u_apply.u_re_assembly.mode_q == '0 &&
                   u_apply.u_re_assembly.last_slice_q ==
                   SliceWidth'(u_apply.u_re_assembly.downlink_q) &&
                   (!u_apply.u_re_assembly.busy_q ||
                    u_apply.u_re_assembly.slice_q <= u_apply.u_re_assembly.last_slice_q);
    for (int unsigned stage = 1; stage <= PipeStages; stage++) begin
      array_meta = u_apply.u_mac_array.meta_q[stage];
      if (array_meta.valid &&
          (array_meta.slice > u_apply.u_re_assembly.last_slice_q ||
           array_meta.last_slice != (array_meta.slice == u_apply.u_re_assembly.last_slice_q))) begin
        inv_geometry = 1'b0;
      end
    end
  end

  // Output FIFO pointers
  logic [4:0] ring_end;

  assign ring_end = 5'(u_apply.u_out_fifo.read_ptr_q) + 5'(u_apply.u_out_fifo.ring_count_q);

  assign inv_out_fifo = u_apply.u_out_fifo.read_ptr_q < 4'(RingDepth) &&
                        u_apply.u_out_fifo.ring_count_q <= 4'(RingDepth) &&
                        5'(u_apply.u_out_fifo.write_ptr_q) ==
                        (ring_end >= 5'(RingDepth) ? ring_end - 5'(RingDepth) : ring_end) &&
                        (u_apply.u_out_fifo.ring_count_q == '0 ||
                         u_apply.u_out_fifo.head_valid_q);

  // Commit queue pointers and its count against the commits seen
  assign inv_commit_queue =
      32'(u_apply.u_filter_banks.u_commit_queue.count_q) < FilterBanks + 1 &&
      u_apply.u_filter_banks.u_commit_queue.write_ptr_q ==
      2'(u_apply.u_filter_banks.u_commit_queue.read_ptr_q +
         u_apply.u_filter_banks.u_commit_queue.count_q) &&
      commits_q == u_apply.u_re_assembly.group_q +
                   SeqWidth'(u_apply.u_filter_banks.u_commit_queue.count_q);

  // Bank states against the port records of both modules and the former
  always_comb begin
    inv_bank_flags = 1'b1;
    for (int unsigned bank = 0; bank < FilterBanks; bank++) begin
      if (u_apply.u_filter_banks.state_q[bank] > BANK_DRAINING ||
          former_owned_q[bank] != (u_apply.u_filter_banks.state_q[bank] == BANK_CLAIMED) ||
          u_apply.u_filter_banks.port_claimed_q[bank] != former_owned_q[bank] ||
          u_apply.u_filter_banks.port_held_q[bank] != u_apply.port_held_q[bank] ||
          u_apply.port_held_q[bank] !=
          (u_apply.u_filter_banks.state_q[bank] inside {BANK_COMMITTED, BANK_ACTIVE,
                                                      BANK_DRAINING}) ||
          (last_taken_q[bank] &&
           (u_apply.u_filter_banks.state_q[bank] != BANK_DRAINING || !u_apply.port_done_q[bank])) ||
          (u_apply.port_held_q[bank] && u_apply.port_done_q[bank] && !last_taken_q[bank]) ||
          (u_apply.u_filter_banks.state_q[bank] inside {BANK_COMMITTED, BANK_ACTIVE} &&
           u_apply.port_done_q[bank]) ||
          (u_apply.port_held_q[bank] &&
           u_apply.bank_const_o[bank].seq != u_apply.port_seq_q[bank])) begin
        inv_bank_flags = 1'b0;
      end
    end
  end

  // Queue entries are the committed banks in group order, only the oldest
  // of them active
  always_comb begin
    inv_queue_banks = 1'b1;
    queued_banks    = 0;
    for (int unsigned bank = 0; bank < FilterBanks; bank++) begin
      if (u_apply.u_filter_banks.state_q[bank] inside {BANK_COMMITTED, BANK_ACTIVE}) begin
        queued_banks++;
      end
    end
    if (32'(u_apply.u_filter_banks.u_commit_queue.count_q) != queued_banks) begin
      inv_queue_banks = 1'b0;
    end
    for (int unsigned entry = 0; entry < QueueDepth; entry++) begin
      queue_index       = 2'(u_apply.u_filter_banks.u_commit_queue.read_ptr_q + 2'(entry));
      queue_bank[entry] = u_apply.u_filter_banks.u_commit_queue.storage_q[queue_index];
    end
    for (int unsigned entry = 0; entry < QueueDepth; entry++) begin
      if (32'(u_apply.u_filter_banks.u_commit_queue.count_q) > entry) begin
        if (32'(queue_bank[entry]) >= FilterBanks ||
            u_apply.port_seq_q[queue_bank[entry]] !=
            u_apply.u_re_assembly.group_q + SeqWidth'(entry) ||
            !(u_apply.u_filter_banks.state_q[queue_bank[entry]] == BANK_COMMITTED ||
              (entry == 0 &&
               u_apply.u_filter_banks.state_q[queue_bank[entry]] == BANK_ACTIVE))) begin
          inv_queue_banks = 1'b0;
        end
        for (int unsigned other = 0; other < entry; other++) begin
          if (queue_bank[other] == queue_bank[entry]) begin
            inv_queue_banks = 1'b0;
          end
        end
      end
    end
  end

  // Every slice in flight belongs to an issued group whose bank is held
  always_comb begin
    inv_flight_banks = 1'b1;
    for (int unsigned position = 0; position < Positions; position++) begin
      if (flight[position].valid &&
          (32'(flight[position].bank) >= FilterBanks ||
           !(u_apply.u_filter_banks.state_q[flight[position].bank] inside {BANK_ACTIVE,
                                                                         BANK_DRAINING}) ||
           !u_apply.port_held_q[flight[position].bank] ||
           u_apply.port_done_q[flight[position].bank] ||
           u_apply.port_seq_q[flight[position].bank] != flight[position].seq ||
           (flight[position].last_of_group &&
            u_apply.u_filter_banks.state_q[flight[position].bank] != BANK_DRAINING))) begin
        inv_flight_banks = 1'b0;
      end
    end
  end

  // Behind a slice of a group's last RE comes only the rest of that RE,
  // and nothing of its bank follows the RE's last slice
  always_comb begin
    inv_flight_order = 1'b1;
    for (int unsigned older = 0; older < Positions; older++) begin
      for (int unsigned younger = older + 1; younger < Positions; younger++) begin
        if (flight[older].valid && flight[younger].valid &&
            flight[older].bank == flight[younger].bank && flight[older].last_of_group &&
            (flight[older].last_slice || !flight[younger].last_of_group)) begin
          inv_flight_order = 1'b0;
        end
      end
    end
  end

  idle_empty : assert property (@(posedge clk_i) disable iff (!rst_ni) inv_idle_empty);
  geometry : assert property (@(posedge clk_i) disable iff (!rst_ni) inv_geometry);
  out_fifo : assert property (@(posedge clk_i) disable iff (!rst_ni) inv_out_fifo);
  commit_queue : assert property (@(posedge clk_i) disable iff (!rst_ni) inv_commit_queue);
  bank_flags : assert property (@(posedge clk_i) disable iff (!rst_ni) inv_bank_flags);
  queue_banks : assert property (@(posedge clk_i) disable iff (!rst_ni) inv_queue_banks);
  flight_banks : assert property (@(posedge clk_i) disable iff (!rst_ni) inv_flight_banks);
  flight_order : assert property (@(posedge clk_i) disable iff (!rst_ni) inv_flight_order);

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
