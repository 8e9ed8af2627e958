// =============================================================================
// mtn_whiten_tree.sv
// Term sums, row sums and rounding of H~ rows
// =============================================================================

`include "mtn_assert.svh"

module mtn_whiten_tree
  import mtn_pkg::*;
  import mtn_round_pkg::*;
  import mtn_whiten_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           clear_i,
    input  issue_t                                         tag_i,
    input  cplx_combine_t [      Terms-1:0][MaxLayers-1:0] combine_i,
    input  logic signed   [AmountWidth-1:0]                shift_i,
    output logic                                           valid_o,
    output issue_t                                         tag_o,
    output beat16_t                                        row_o
);

  localparam int unsigned Quarters = Terms / 4;
  localparam int unsigned Stages = 2;

  typedef struct packed {
    logic signed [QuarterWidth-1:0] q;
    logic signed [QuarterWidth-1:0] i;
  } cplx_quarter_t;

  typedef struct packed {
    logic signed [ChunkSumWidth-1:0] q;
    logic signed [ChunkSumWidth-1:0] i;
  } cplx_chunk_t;

  // ===========================================================================
  // Tag pipeline
  // ===========================================================================

  logic   [Stages-1:0] valid_q;
  issue_t              tag_q   [Stages];
  logic                take;

  assign take = tag_i.valid && (tag_i.mode != ISSUE_BETA);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      valid_q[0] <= take;
      valid_q[1] <= valid_q[0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      tag_q[0] <= tag_i;
    end
    if (valid_q[0]) begin
      tag_q[1] <= tag_q[0];
    end
  end

  // ===========================================================================
  // Term sums, four addends per level
  // ===========================================================================

  // The low sum of a pair issue adds terms 0 to split, at most the first
  // seven
  logic [PairRows-1:0] low_mask;

  always_comb begin
    for (int t = 0; t < PairRows; t++) begin
      low_mask[t] = tag_i.pair && (PairSplitWidth'(t) <= tag_i.split);
    end
  end

  function automatic logic [SelectWidth-1:0] low_term(logic signed [CombineWidth-1:0] value,
                                                      logic use_term);
    return use_term ? SelectWidth'(value) : '0;
  endfunction

  cplx_quarter_t quarter_q    [ Quarters] [MaxLayers];
  cplx_quarter_t low_quarter_q[        2] [MaxLayers];
  cplx_chunk_t   chunk_q      [MaxLayers];
  cplx_chunk_t   low_q        [MaxLayers];

  always_ff @(posedge clk_i) begin
    if (take) begin
      for (int l = 0; l < MaxLayers; l++) begin
        for (int node = 0; node < Quarters; node++) begin
          quarter_q[node][l].i <= QuarterWidth'(select_add4(
              SelectWidth'(combine_i[4*node][l].i),
              SelectWidth'(combine_i[4*node+1][l].i),
              SelectWidth'(combine_i[4*node+2][l].i),
              SelectWidth'(combine_i[4*node+3][l].i),
              2'b00
          ));
          quarter_q[node][l].q <= QuarterWidth'(select_add4(
              SelectWidth'(combine_i[4*node][l].q),
              SelectWidth'(combine_i[4*node+1][l].q),
              SelectWidth'(combine_i[4*node+2][l].q),
              SelectWidth'(combine_i[4*node+3][l].q),
              2'b00
          ));
        end
        low_quarter_q[0][l].i <= QuarterWidth'(select_add4(
            low_term(
                combine_i[0][l].i, low_mask[0]
            ),
            low_term(
                combine_i[1][l].i, low_mask[1]
            ),
            low_term(
                combine_i[2][l].i, low_mask[2]
            ),
            low_term(
                combine_i[3][l].i, low_mask[3]
            ),
            2'b00
        ));
        low_quarter_q[0][l].q <= QuarterWidth'(select_add4(
            low_term(
                combine_i[0][l].q, low_mask[0]
            ),
            low_term(
                combine_i[1][l].q, low_mask[1]
            ),
            low_term(
                combine_i[2][l].q, low_mask[2]
            ),
            low_term(
                combine_i[3][l].q, low_mask[3]
            ),
            2'b00
        ));
        low_quarter_q[1][l].i <= QuarterWidth'(select_add4(
            low_term(
                combine_i[4][l].i, low_mask[4]
            ),
            low_term(
                combine_i[5][l].i, low_mask[5]
            ),
            low_term(
                combine_i[6][l].i, low_mask[6]
            ),
            '0,
            2'b00
        ));
        low_quarter_q[1][l].q <= QuarterWidth'(select_add4(
            low_term(
                combine_i[4][l].q, low_mask[4]
            ),
            low_term(
                combine_i[5][l].q, low_mask[5]
            ),
            low_term(
                combine_i[6][l].q, low_mask[6]
            ),
            '0,
            2'b00
        ));
      end
    end
    if (valid_q[0]) begin
      for (int l = 0; l < MaxLayers; l++) begin
        chunk_q[l].i <= ChunkSumWidth'(select_add4(
            SelectWidth'(quarter_q[0][l].i),
            SelectWidth'(quarter_q[1][l].i),
            SelectWidth'(quarter_q[2][l].i),
            SelectWidth'(quarter_q[3][l].i),
            2'b00
        ));
        chunk_q[l].q <= ChunkSumWidth'(select_add4(
            SelectWidth'(quarter_q[0][l].q),
            SelectWidth'(quarter_q[1][l].q),
            SelectWidth'(quarter_q[2][l].q),
            SelectWidth'(quarter_q[3][l].q),
            2'b00
        ));
        low_q[l].i <= ChunkSumWidth'(select_add(
            SelectWidth'(low_quarter_q[0][l].i), SelectWidth'(low_quarter_q[1][l].i), 1'b0
        ));
        low_q[l].q <= ChunkSumWidth'(select_add(
            SelectWidth'(low_quarter_q[0][l].q), SelectWidth'(low_quarter_q[1][l].q), 1'b0
        ));
      end
    end
  end

  // ===========================================================================
  // Row sums
  // ===========================================================================

  // Slot 0 holds the row of a single row or the shorter row of a pair, slot
  // 1 the longer row of a pair. A pair issue adds its low sum to slot 0 and
  // the rest to slot 1, and completes both rows. The longer one waits a
  // cycle in pending_q.
  cplx_sum_t slot_q          [    Slots] [MaxLayers];
  cplx_sum_t out_q           [MaxLayers];
  cplx_sum_t pending_q       [MaxLayers];
  issue_t    out_tag_q;
  issue_t    pending_tag_q;
  logic      out_valid_q;
  logic      pending_valid_q;
  logic      row_done;
  logic      low_slot;
  cplx_sum_t low_new         [MaxLayers];
  cplx_sum_t high_new        [MaxLayers];

  assign row_done = valid_q[1] && tag_q[1].done;
  assign low_slot = tag_q[1].pair || !tag_q[1].slot;

  always_comb begin
    for (int l = 0; l < MaxLayers; l++) begin
      if (tag_q[1].pair) begin
        low_new[l].i = SumWidth'(select_add(tag_q[1].first ? '0 : SelectWidth'(slot_q[0][l].i),
                                            SelectWidth'(low_q[l].i), 1'b0));
        low_new[l].q = SumWidth'(select_add(tag_q[1].first ? '0 : SelectWidth'(slot_q[0][l].q),
                                            SelectWidth'(low_q[l].q), 1'b0));
        high_new[l].i = SumWidth'(select_add4(
          tag_q[1].first ? '0 : SelectWidth'(slot_q[1][l].i),
          SelectWidth'(chunk_q[l].i),
          ~SelectWidth'(low_q[l].i),
          '0,
          2'b01
        ));
        high_new[l].q = SumWidth'(select_add4(
          tag_q[1].first ? '0 : SelectWidth'(slot_q[1][l].q),
          SelectWidth'(chunk_q[l].q),
          ~SelectWidth'(low_q[l].q),
          '0,
          2'b01
        ));
      end else begin
        low_new[l].i = SumWidth'(select_add(tag_q[1].first ? '0 : SelectWidth'(slot_q[0][l].i),
                                            SelectWidth'(chunk_q[l].i), 1'b0));
        low_new[l].q = SumWidth'(select_add(tag_q[1].first ? '0 : SelectWidth'(slot_q[0][l].q),
                                            SelectWidth'(chunk_q[l].q), 1'b0));
        high_new[l].i = SumWidth'(select_add(tag_q[1].first ? '0 : SelectWidth'(slot_q[1][l].i),
                                             SelectWidth'(chunk_q[l].i), 1'b0));
        high_new[l].q = SumWidth'(select_add(tag_q[1].first ? '0 : SelectWidth'(slot_q[1][l].q),
                                             SelectWidth'(chunk_q[l].q), 1'b0));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      for (int l = 0; l < MaxLayers; l++) begin
        if (low_slot) begin
          slot_q[0][l] <= low_new[l];
        end
        if (!low_slot || tag_q[1].pair) begin
          slot_q[1][l] <= high_new[l];
        end
      end
    end
    if (row_done) begin
      for (int l = 0; l < MaxLayers; l++) begin
        out_q[l] <= low_slot ? low_new[l] : high_new[l];
      end
      out_tag_q <= tag_q[1];
      if (tag_q[1].pair) begin
        out_tag_q.row             <= tag_q[1].pair_row;
        out_tag_q.group_last      <= 1'b0;
        pending_q                 <= high_new;
        pending_tag_q             <= tag_q[1];
        pending_tag_q.group_first <= 1'b0;
      end
    end else if (pending_valid_q) begin
      out_q     <= pending_q;
      out_tag_q <= pending_tag_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q     <= 1'b0;
      pending_valid_q <= 1'b0;
    end else if (clear_i) begin
      out_valid_q     <= 1'b0;
      pending_valid_q <= 1'b0;
    end else begin
      out_valid_q     <= row_done || pending_valid_q;
      pending_valid_q <= row_done && tag_q[1].pair;
    end
  end

  // ===========================================================================
  // Rounding, rnd(S, st) and clamp16
  // ===========================================================================

  logic signed [WideWidth-1:0] shifted_q       [MaxLayers][2];
  logic                        half_q;
  logic                        shifted_valid_q;
  issue_t                      shifted_tag_q;
  logic                        row_valid_q;
  issue_t                      row_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shifted_valid_q <= 1'b0;
      row_valid_q     <= 1'b0;
    end else if (clear_i) begin
      shifted_valid_q <= 1'b0;
      row_valid_q     <= 1'b0;
    end else begin
      shifted_valid_q <= out_valid_q;
      row_valid_q     <= shifted_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_valid_q) begin
      for (int l = 0; l < MaxLayers; l++) begin
        shifted_q[l][0] <= shift_operand(out_q[l].i, shift_i);
        shifted_q[l][1] <= shift_operand(out_q[l].q, shift_i);
      end
      half_q        <= (shift_i >= AmountWidth'(1));
      shifted_tag_q <= out_tag_q;
    end
    if (shifted_valid_q) begin
      for (int l = 0; l < MaxLayers; l++) begin
        row_o[l].i <= clamp16(round_half(shifted_q[l][0], half_q));
        row_o[l].q <= clamp16(round_half(shifted_q[l][1], half_q));
      end
      row_tag_q <= shifted_tag_q;
    end
  end

  assign valid_o = row_valid_q;
  assign tag_o   = row_tag_q;

  `MTN_ASSERT_KNOWN(tree_valid_known, valid_o)
  `MTN_ASSERT(
      tree_shift_range,
      out_valid_q |-> (shift_i >= AmountWidth'(AmountMin)) && (shift_i <= AmountWidth'(AmountMax)))
  `MTN_ASSERT(tree_row_known, valid_o |-> !$isunknown(row_o))
  // The issue behind a pair completes no row, so the pending row always
  // finds the rounding free
  `MTN_ASSERT(tree_pending_free, pending_valid_q |-> !row_done)
  `MTN_ASSERT(tree_pair_not_last, (valid_q[1] && tag_q[1].pair) |-> !tag_q[1].group_last)

endmodule
