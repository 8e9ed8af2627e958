// =============================================================================
// mtn_filter_banks.sv
// Three filter banks, ownership states and operand select
// =============================================================================

`include "mtn_assert.svh"

module mtn_filter_banks
  import mtn_pkg::*;
  import mtn_apply_pkg::*;
#(
    parameter  int unsigned MaxN      = MaxAntennas,
    parameter  int unsigned MaxM      = MaxLayers,
    parameter  int unsigned LaneCount = Lanes,
    parameter  int unsigned MaxMode   = 2,
    localparam int unsigned MacCount  = MaxM * LaneCount
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Former side
    output logic                        free_bank_valid_o,
    output logic        [BankWidth-1:0] free_bank_o,
    input  logic                        bank_claim_i,
    input  logic                        coef_write_valid_i,
    input  coef_write_t                 coef_write_i,

    // Demapper side
    input  logic                         commit_valid_i,
    input  commit_t                      commit_i,
    output group_const_t                 bank_const_o        [FilterBanks],
    input  logic                         bank_release_valid_i,
    input  logic         [BankWidth-1:0] bank_release_i,

    // Oldest committed bank
    output logic                 head_valid_o,
    output logic [BankWidth-1:0] head_bank_o,
    input  logic                 issue_i,
    input  logic                 issue_last_of_group_i,

    // Operand read, one slice per cycle
    input  logic                     downlink_i,
    input  logic    [ LaneCount-1:0] lane_mask_i,
    input  logic    [ ModeWidth-1:0] mode_i,
    input  logic    [SliceWidth-1:0] read_slice_i,
    input  logic    [ BankWidth-1:0] read_bank_i,
    output cplx16_t                  coef_o      [MacCount],

    output logic [FilterBanks-1:0] bank_in_use_o
);

  localparam int unsigned BankSize = MaxM * MaxN;
  localparam int unsigned MaxNLog = $clog2(MaxN);
  localparam int unsigned MaxMLog = $clog2(MaxM);
  localparam int unsigned LaneLog = $clog2(LaneCount);
  localparam int unsigned DownlinkSlices = MaxN / MaxM;
  // A power of two, so the queue's read pointer never passes its last entry
  localparam int unsigned CommitSlots = 4;
  localparam int unsigned QueueCount = $clog2(CommitSlots + 1);

  bank_state_e                                  state_q       [FilterBanks];
  bank_state_e                                  state_d       [FilterBanks];
  cplx16_t      [FilterBanks-1:0][BankSize-1:0] coef_q;
  group_const_t                                 const_q       [FilterBanks];
  logic                                         write_valid_q;
  coef_write_t                                  write_q;
  cplx16_t                                      coef_select   [   MacCount];
  logic                                         queue_ready;
  logic                                         queue_pop;
  logic         [ QueueCount-1:0]               queue_count;

  // Coefficient c of a write is layer c / 64, antenna c mod 64
  function automatic int unsigned write_address(int unsigned layer, int unsigned antenna);
    return ((layer << AntennaIndexWidth) + antenna) >> $clog2(CoefPerWrite);
  endfunction

  function automatic int unsigned write_lane(int unsigned layer, int unsigned antenna);
    return ((layer << AntennaIndexWidth) + antenna) & (CoefPerWrite - 1);
  endfunction

  // Index of the coefficient that MAC mac reads in a slice
  function automatic int unsigned coef_index(int unsigned mode, int unsigned slice,
                                             int unsigned mac);
    int unsigned span_log;
    int unsigned layer;
    int unsigned antenna;
    span_log = LaneLog + mode;
    layer    = (slice << (MaxMLog - mode)) + (mac >> span_log);
    antenna  = mac & ((1 << span_log) - 1);
    return (layer << MaxNLog) + antenna;
  endfunction

  // In downlink, MAC p of slice b reads layer p mod LaneCount of antenna
  // b * MaxM + p / LaneCount, so each tree of LaneCount inputs sums over the
  // layers of one antenna
  function automatic int unsigned downlink_index(int unsigned slice, int unsigned mac);
    int unsigned layer;
    int unsigned antenna;
    layer   = mac & (LaneCount - 1);
    antenna = (slice << MaxMLog) + (mac >> LaneLog);
    return (layer << MaxNLog) + antenna;
  endfunction

  function automatic bit downlink_layer(int unsigned mac);
    return (mac & (LaneCount - 1)) < MaxM;
  endfunction

  // ===========================================================================
  // Bank states
  // ===========================================================================

  always_comb begin
    free_bank_valid_o = 1'b0;
    free_bank_o       = '0;
    for (int bank = FilterBanks - 1; bank >= 0; bank--) begin
      if (state_q[bank] == BANK_FREE) begin
        free_bank_valid_o = 1'b1;
        free_bank_o       = BankWidth'(bank);
      end
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < FilterBanks; bank++) begin
      state_d[bank] = state_q[bank];
      if (bank_claim_i && free_bank_valid_o && free_bank_o == BankWidth'(bank)) begin
        state_d[bank] = BANK_CLAIMED;
      end
      if (commit_valid_i && commit_i.bank == BankWidth'(bank)) begin
        state_d[bank] = BANK_COMMITTED;
      end
      if (issue_i && head_bank_o == BankWidth'(bank)) begin
        state_d[bank] = issue_last_of_group_i ? BANK_DRAINING : BANK_ACTIVE;
      end
      if (bank_release_valid_i && bank_release_i == BankWidth'(bank)) begin
        state_d[bank] = BANK_FREE;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned bank = 0; bank < FilterBanks; bank++) begin
        state_q[bank] <= BANK_FREE;
      end
    end else if (clear_i) begin
      for (int unsigned bank = 0; bank < FilterBanks; bank++) begin
        state_q[bank] <= BANK_FREE;
      end
    end else begin
      state_q <= state_d;
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < FilterBanks; bank++) begin
      bank_in_use_o[bank] = (state_q[bank] == BANK_ACTIVE) || (state_q[bank] == BANK_DRAINING);
    end
  end

  // ===========================================================================
  // Commit order
  // ===========================================================================

  assign queue_pop = issue_i && issue_last_of_group_i;

  mtn_fifo #(
      .Width(BankWidth),
      .Depth(CommitSlots)
  ) u_commit_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (commit_valid_i),
      .in_ready_o (queue_ready),
      .in_data_i  (commit_i.bank),
      .out_valid_o(head_valid_o),
      .out_ready_i(queue_pop),
      .out_data_o (head_bank_o),
      .count_o    (queue_count)
  );

  // ===========================================================================
  // Coefficient and constant storage
  // ===========================================================================

  // Writes are registered once because they fan out to every bank flop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= coef_write_valid_i && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (coef_write_valid_i) begin
      write_q <= coef_write_i;
    end
  end

  // Packed storage with a decode per coefficient keeps the banks in flops
  always_ff @(posedge clk_i) begin
    if (write_valid_q) begin
      for (int unsigned bank = 0; bank < FilterBanks; bank++) begin
        for (int unsigned layer = 0; layer < MaxM; layer++) begin
          for (int unsigned antenna = 0; antenna < MaxN; antenna++) begin
            if (write_q.bank == BankWidth'(bank) && write_q.addr == CoefAddrWidth'(write_address(
                    layer, antenna
                ))) begin
              coef_q[bank][(layer<<MaxNLog)+antenna] <= write_q.data[write_lane(layer, antenna)];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned bank = 0; bank < FilterBanks; bank++) begin
      if (commit_valid_i && commit_i.bank == BankWidth'(bank)) begin
        const_q[bank] <= commit_i.consts;
      end
    end
  end

  assign bank_const_o = const_q;

  // ===========================================================================
  // Operand select
  // ===========================================================================

  always_comb begin
    for (int unsigned mac = 0; mac < MacCount; mac++) begin
      coef_select[mac] = '0;
      for (int unsigned mode = 0; mode <= MaxMode; mode++) begin
        for (int unsigned slice = 0; slice < (1 << mode); slice++) begin
          for (int unsigned bank = 0; bank < FilterBanks; bank++) begin
            if (!downlink_i && mode_i == ModeWidth'(mode) && read_slice_i == SliceWidth'(slice) &&
                read_bank_i == BankWidth'(bank)) begin
              coef_select[mac] = coef_q[bank][coef_index(mode, slice, mac)];
            end
          end
        end
      end
      if (downlink_layer(mac) && lane_mask_i[mac&(LaneCount-1)]) begin
        for (int unsigned slice = 0; slice < DownlinkSlices; slice++) begin
          for (int unsigned bank = 0; bank < FilterBanks; bank++) begin
            if (downlink_i && read_slice_i == SliceWidth'(slice) &&
                read_bank_i == BankWidth'(bank)) begin
              coef_select[mac] = coef_q[bank][downlink_index(slice, mac)];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    coef_o <= coef_select;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  bank_state_e write_state;
  bank_state_e commit_state;
  bank_state_e release_state;
  bank_state_e head_state;
  logic        write_collides;
  logic        write_in_use;

  assign write_state    = state_q[coef_write_i.bank];
  assign commit_state   = state_q[commit_i.bank];
  assign release_state  = state_q[bank_release_i];
  assign head_state     = state_q[head_bank_o];
  assign write_collides = coef_write_valid_i && coef_write_i.bank == commit_i.bank;
  assign write_in_use   = write_state inside {BANK_COMMITTED, BANK_ACTIVE, BANK_DRAINING};
`endif

  `MTN_ASSERT(claim_needs_free, bank_claim_i |-> free_bank_valid_o)
  `MTN_ASSERT(write_needs_claim, coef_write_valid_i |-> write_state == BANK_CLAIMED)
  `MTN_ASSERT(commit_needs_claim, commit_valid_i |-> commit_state == BANK_CLAIMED)
  `MTN_ASSERT(commit_after_writes, commit_valid_i |-> !write_collides)
  `MTN_ASSERT(release_needs_drain, bank_release_valid_i |-> release_state == BANK_DRAINING)
  `MTN_ASSERT(issue_needs_head, issue_i |-> head_valid_o)
  `MTN_ASSERT(queue_never_full, commit_valid_i |-> queue_ready)
  `MTN_ASSERT(head_is_committed, head_valid_o |-> head_state inside {BANK_COMMITTED, BANK_ACTIVE})
  `MTN_ASSERT(registered_write_claimed, write_valid_q |-> state_q[write_q.bank] == BANK_CLAIMED)
  `MTN_ASSERT_KNOWN(free_bank_known, {free_bank_valid_o, free_bank_o})

  // A committed or in-use bank is never written
  `MTN_ASSERT(bank_write_invariant, coef_write_valid_i |-> !write_in_use)

`ifndef SYNTHESIS
  int unsigned queued_banks;
  always_comb begin
    queued_banks = 0;
    for (int unsigned bank = 0; bank < FilterBanks; bank++) begin
      if (state_q[bank] inside {BANK_COMMITTED, BANK_ACTIVE}) begin
        queued_banks++;
      end
    end
  end
  `MTN_ASSERT(queue_matches_states, 32'(queue_count) == queued_banks)
`endif

  `MTN_COVER(cover_all_claimed, !free_bank_valid_o)
  `MTN_COVER(cover_commit_while_active, commit_valid_i && |bank_in_use_o)

  // ===========================================================================
  // Ownership seen at the ports
  // ===========================================================================

  // The formal proof asserts these flags as they are, so each check stays a
  // single expression without sequence operators.
`ifndef SYNTHESIS
  logic        [FilterBanks-1:0] port_claimed_q;
  logic        [FilterBanks-1:0] port_held_q;
  logic        [FilterBanks-1:0] port_free;
  int unsigned                   pool_count;
  logic                          states_match_ports;
  logic                          published_bank_free;
  logic                          free_bank_published;
  logic                          write_into_claimed;
  logic                          pool_conserved;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_claimed_q <= '0;
      port_held_q    <= '0;
    end else if (clear_i) begin
      port_claimed_q <= '0;
      port_held_q    <= '0;
    end else begin
      if (bank_claim_i && free_bank_valid_o) begin
        port_claimed_q[free_bank_o] <= 1'b1;
      end
      if (commit_valid_i) begin
        port_claimed_q[commit_i.bank] <= 1'b0;
        port_held_q[commit_i.bank]    <= 1'b1;
      end
      if (bank_release_valid_i) begin
        port_held_q[bank_release_i] <= 1'b0;
      end
    end
  end

  always_comb begin
    pool_count         = 32'(queue_count);
    states_match_ports = 1'b1;
    for (int unsigned bank = 0; bank < FilterBanks; bank++) begin
      port_free[bank] = !port_claimed_q[bank] && !port_held_q[bank];
      if (state_q[bank] inside {BANK_FREE, BANK_CLAIMED, BANK_DRAINING}) begin
        pool_count++;
      end
      if ((state_q[bank] == BANK_FREE) != port_free[bank] ||
          (state_q[bank] == BANK_CLAIMED) != port_claimed_q[bank] ||
          (state_q[bank] inside {BANK_COMMITTED, BANK_ACTIVE, BANK_DRAINING}) !=
          port_held_q[bank]) begin
        states_match_ports = 1'b0;
      end
    end
  end

  assign published_bank_free = !free_bank_valid_o ||
                               (32'(free_bank_o) < FilterBanks && port_free[free_bank_o]);
  assign free_bank_published = free_bank_valid_o || !(|port_free);
  assign write_into_claimed  = !write_valid_q ||
                               (32'(write_q.bank) < FilterBanks && port_claimed_q[write_q.bank]);
  assign pool_conserved = (pool_count == FilterBanks);
`endif

  // Free, claimed, queued and draining banks add up to all banks
  `MTN_ASSERT(bank_pool_conserved, pool_conserved)
  `MTN_ASSERT(bank_states_match_ports, states_match_ports)

  // Only a free bank is published, and a free bank is always published
  `MTN_ASSERT(bank_published_free, published_bank_free)
  `MTN_ASSERT(bank_free_published, free_bank_published)

  // Coefficients land only in a bank that the former holds
  `MTN_ASSERT(bank_write_into_claimed, write_into_claimed)

endmodule
