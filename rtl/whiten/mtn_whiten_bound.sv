// =============================================================================
// mtn_whiten_bound.sv
// Column and row magnitude sums bounding the L^-1 norm
// =============================================================================

`include "mtn_assert.svh"

module mtn_whiten_bound
  import mtn_pkg::*;
  import mtn_round_pkg::*;
  import mtn_whiten_pkg::*;
#(
    parameter int unsigned MaxN = MaxAntennas
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             clear_i,
    // Masked L^-1 entries of one TILDE issue
    input  logic                             valid_i,
    input  linv_mark_t                       mark_i,
    input  row18_t                           entry_i,
    output logic                             done_o,
    output logic       [NormLengthWidth-1:0] length_o
);

  localparam int unsigned Chunks = MaxN / Terms;
  localparam int unsigned Quarters = Terms / 4;
  localparam int unsigned Columns = LinvChunks * Terms;
  localparam int unsigned RowStages = 5;
  localparam int unsigned LastStages = 8;
  localparam int unsigned HighWidth = AbsSumWidth - SplitWidth;

  // ===========================================================================
  // Stage control
  // ===========================================================================

  logic       [ RowStages:1] valid_q;
  linv_mark_t                mark_q  [RowStages:1];
  logic       [LastStages:1] last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      last_q  <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
      last_q  <= '0;
    end else begin
      valid_q <= {valid_q[RowStages-1:1], valid_i};
      last_q  <= {last_q[LastStages-1:1], valid_i && mark_i.group_last};
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      mark_q[1] <= mark_i;
    end
    for (int stage = 2; stage <= RowStages; stage++) begin
      if (valid_q[stage-1]) begin
        mark_q[stage] <= mark_q[stage-1];
      end
    end
  end

  // ===========================================================================
  // Entry magnitudes, |Re| + |Im|
  // ===========================================================================

  logic [ PartAbsWidth-1:0] part_re_q  [Terms];
  logic [ PartAbsWidth-1:0] part_im_q  [Terms];
  logic [EntryAbsWidth-1:0] entry_abs_q[Terms];

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      for (int t = 0; t < Terms; t++) begin
        part_re_q[t] <= PartAbsWidth'(entry_i[t].i[MantWidth-1] ? -entry_i[t].i : entry_i[t].i);
        part_im_q[t] <= PartAbsWidth'(entry_i[t].q[MantWidth-1] ? -entry_i[t].q : entry_i[t].q);
      end
    end
    if (valid_q[1]) begin
      for (int t = 0; t < Terms; t++) begin
        entry_abs_q[t] <= EntryAbsWidth'(part_re_q[t]) + EntryAbsWidth'(part_im_q[t]);
      end
    end
  end

  // ===========================================================================
  // Column sums U
  // ===========================================================================

  logic [AbsSumWidth-1:0] column_q[Chunks][Terms];

  // The first issue of a group clears the columns of every other chunk
  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      for (int c = 0; c < Chunks; c++) begin
        for (int t = 0; t < Terms; t++) begin
          if (LinvChunkWidth'(c) == mark_q[2].chunk) begin
            column_q[c][t] <= (mark_q[2].group_first ? '0 : column_q[c][t]) +
                AbsSumWidth'(entry_abs_q[t]);
          end else if (mark_q[2].group_first) begin
            column_q[c][t] <= '0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Row sums V and their largest value
  // ===========================================================================

  logic [AbsQuarterWidth-1:0] row_quarter_q [Quarters];
  logic [  AbsChunkWidth-1:0] row_chunk_q;
  logic [    AbsSumWidth-1:0] row_sum_q;
  logic [    AbsSumWidth-1:0] row_largest_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      for (int node = 0; node < Quarters; node++) begin
        row_quarter_q[node] <= AbsQuarterWidth'(select_add4(
            SelectWidth'(entry_abs_q[4*node]),
            SelectWidth'(entry_abs_q[4*node+1]),
            SelectWidth'(entry_abs_q[4*node+2]),
            SelectWidth'(entry_abs_q[4*node+3]),
            2'b00
        ));
      end
    end
    if (valid_q[3]) begin
      row_chunk_q <= AbsChunkWidth'(select_add4(
          SelectWidth'(row_quarter_q[0]),
          SelectWidth'(row_quarter_q[1]),
          SelectWidth'(row_quarter_q[2]),
          SelectWidth'(row_quarter_q[3]),
          2'b00
      ));
    end
    if (valid_q[4]) begin
      row_sum_q <= ((mark_q[4].chunk == '0) ? '0 : row_sum_q) + AbsSumWidth'(row_chunk_q);
    end
    if (valid_q[5] && mark_q[5].row_done) begin
      if (mark_q[5].group_first || (row_sum_q > row_largest_q)) begin
        row_largest_q <= row_sum_q;
      end
    end
  end

  // ===========================================================================
  // Largest column sum, four inputs per level
  // ===========================================================================

  logic [AbsSumWidth-1:0] column_all       [   Columns];
  logic [AbsSumWidth-1:0] column_first_q   [ Columns/4];
  logic [AbsSumWidth-1:0] column_second_q  [Columns/16];
  logic [AbsSumWidth-1:0] column_largest_q;

  // Chunks above MaxN read as zero
  always_comb begin
    for (int c = 0; c < LinvChunks; c++) begin
      for (int t = 0; t < Terms; t++) begin
        column_all[c*Terms+t] = (c < Chunks) ? column_q[c%Chunks][t] : '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (last_q[3]) begin
      for (int node = 0; node < Columns / 4; node++) begin
        column_first_q[node] <= largest4(column_all[4*node], column_all[4*node+1],
                                         column_all[4*node+2], column_all[4*node+3]);
      end
    end
    if (last_q[4]) begin
      for (int node = 0; node < Columns / 16; node++) begin
        column_second_q[node] <= largest4(
            column_first_q[4*node],
            column_first_q[4*node+1],
            column_first_q[4*node+2],
            column_first_q[4*node+3]
        );
      end
    end
    if (last_q[5]) begin
      column_largest_q <=
          largest4(column_second_q[0], column_second_q[1], column_second_q[2], column_second_q[3]);
    end
  end

  // ===========================================================================
  // G - 1 and its bit length
  // ===========================================================================

  logic [ AbsSumWidth+HighWidth-1:0] product_high_q;
  logic [AbsSumWidth+SplitWidth-1:0] product_low_q;
  logic                              product_zero_q;
  logic [            BoundWidth-1:0] bound_q;
  logic                              bound_zero_q;

  always_ff @(posedge clk_i) begin
    if (last_q[6]) begin
      product_high_q <= column_largest_q * row_largest_q[AbsSumWidth-1:SplitWidth];
      product_low_q  <= column_largest_q * row_largest_q[SplitWidth-1:0];
      product_zero_q <= (column_largest_q == '0) || (row_largest_q == '0);
    end
    // G - 1 < 2^48, so the sum may wrap modulo 2^48
    if (last_q[7]) begin
      bound_q <= BoundWidth'(select_add4(
          SelectWidth'({product_high_q, SplitWidth'(0)}), SelectWidth'(product_low_q), '1, '0, 2'b00
      ));
      bound_zero_q <= product_zero_q;
    end
    if (last_q[8]) begin
      length_o <= bound_zero_q ? '0 : norm_length(WideWidth'(bound_q));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o <= 1'b0;
    end else if (clear_i) begin
      done_o <= 1'b0;
    end else if (valid_i && mark_i.group_first) begin
      done_o <= 1'b0;
    end else if (last_q[8]) begin
      done_o <= 1'b1;
    end
  end

  `MTN_ASSERT_KNOWN(bound_done_known, done_o)
  `MTN_ASSERT(bound_length_known, done_o |-> !$isunknown(length_o))
  `MTN_ASSERT(bound_last_is_row_done, (valid_i && mark_i.group_last) |-> mark_i.row_done)
  `MTN_ASSERT(bound_one_group, (valid_i && mark_i.group_first) |-> (last_q == '0))

endmodule
