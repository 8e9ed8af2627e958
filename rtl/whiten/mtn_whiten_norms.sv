// =============================================================================
// mtn_whiten_norms.sv
// Norms of L^-1 and H~, exponent and norm shift of B
// =============================================================================

`include "mtn_assert.svh"

module mtn_whiten_norms
  import mtn_pkg::*;
  import mtn_round_pkg::*;
  import mtn_whiten_pkg::*;
#(
    parameter int unsigned MaxN = MaxAntennas
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            clear_i,
    // L^-1 entries of one TILDE issue, in the cycle after the read
    input  logic                            linv_valid_i,
    input  linv_mark_t                      linv_mark_i,
    input  logic        [        Terms-1:0] linv_mask_i,
    input  row18_t                          linv_i,
    // Rounded H~ rows
    input  logic                            tilde_valid_i,
    input  logic                            tilde_first_i,
    input  logic                            tilde_last_i,
    input  beat16_t                         tilde_i,
    input  logic signed [ExponentWidth-1:0] linv_exponent_i,
    output logic                            ready_o,
    output logic signed [  AmountWidth-1:0] shift_o,
    output logic signed [ExponentWidth-1:0] exponent_o,
    output logic signed [ExponentWidth-1:0] norm_shift_o
);

  localparam int unsigned Chunks = MaxN / Terms;
  localparam int unsigned Quarters = Terms / 4;
  localparam int unsigned ExpSum = ExpSumWidth;
  localparam int signed ExpMin = -(1 << (ExponentWidth - 1));
  localparam int signed ExpMax = (1 << (ExponentWidth - 1)) - 1;

  // ===========================================================================
  // Squares of the L^-1 entries
  // ===========================================================================

  row18_t                           entry_q;
  logic                             entry_valid_q;
  linv_mark_t                       entry_mark_q;
  logic signed [   SquareWidth-1:0] entry_re_q        [Terms];
  logic signed [   SquareWidth-1:0] entry_im_q        [Terms];
  logic                             square_valid_q;
  logic                             square_first_q;
  logic        [LinvChunkWidth-1:0] square_chunk_q;
  logic        [   SquareWidth-1:0] magnitude_q       [Terms];
  logic                             magnitude_valid_q;
  logic                             magnitude_first_q;
  logic        [LinvChunkWidth-1:0] magnitude_chunk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q     <= 1'b0;
      square_valid_q    <= 1'b0;
      magnitude_valid_q <= 1'b0;
    end else if (clear_i) begin
      entry_valid_q     <= 1'b0;
      square_valid_q    <= 1'b0;
      magnitude_valid_q <= 1'b0;
    end else begin
      entry_valid_q     <= linv_valid_i;
      square_valid_q    <= entry_valid_q;
      magnitude_valid_q <= square_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (linv_valid_i) begin
      for (int t = 0; t < Terms; t++) begin
        entry_q[t] <= linv_mask_i[t] ? linv_i[t] : '0;
      end
      entry_mark_q <= linv_mark_i;
    end
    if (entry_valid_q) begin
      for (int t = 0; t < Terms; t++) begin
        entry_re_q[t] <= entry_q[t].i * entry_q[t].i;
        entry_im_q[t] <= entry_q[t].q * entry_q[t].q;
      end
      square_first_q <= entry_mark_q.group_first;
      square_chunk_q <= entry_mark_q.chunk;
    end
    if (square_valid_q) begin
      for (int t = 0; t < Terms; t++) begin
        magnitude_q[t] <= SquareWidth
            '(select_add(SelectWidth'(entry_re_q[t]), SelectWidth'(entry_im_q[t]), 1'b0));
      end
      magnitude_first_q <= square_first_q;
      magnitude_chunk_q <= square_chunk_q;
    end
  end

  // ===========================================================================
  // Column norms C and Frobenius norm F
  // ===========================================================================

  logic [   ColumnWidth-1:0] column_q          [  Chunks] [Terms];
  logic [FrobeniusWidth-1:0] quarter_q         [Quarters];
  logic [FrobeniusWidth-1:0] chunk_sum_q;
  logic [FrobeniusWidth-1:0] frobenius_q;
  logic [    BoundWidth-1:0] frobenius_less_q;
  logic                      frobenius_zero_q;
  logic                      quarter_valid_q;
  logic                      quarter_first_q;
  logic                      chunk_valid_q;
  logic                      chunk_first_q;
  logic                      frobenius_valid_q;

  // The first issue of a group clears the columns of every other chunk
  always_ff @(posedge clk_i) begin
    if (magnitude_valid_q) begin
      for (int c = 0; c < Chunks; c++) begin
        for (int t = 0; t < Terms; t++) begin
          if (LinvChunkWidth'(c) == magnitude_chunk_q) begin
            column_q[c][t] <= ColumnWidth'(select_add(
                magnitude_first_q ? '0 : SelectWidth'(column_q[c][t]),
                SelectWidth'(magnitude_q[t]),
                1'b0
            ));
          end else if (magnitude_first_q) begin
            column_q[c][t] <= '0;
          end
        end
      end
      for (int node = 0; node < Quarters; node++) begin
        quarter_q[node] <= FrobeniusWidth'(select_add4(
            SelectWidth'(magnitude_q[4*node]),
            SelectWidth'(magnitude_q[4*node+1]),
            SelectWidth'(magnitude_q[4*node+2]),
            SelectWidth'(magnitude_q[4*node+3]),
            2'b00
        ));
      end
      quarter_first_q <= magnitude_first_q;
    end
    if (quarter_valid_q) begin
      chunk_sum_q <= FrobeniusWidth'(select_add4(
          SelectWidth'(quarter_q[0]),
          SelectWidth'(quarter_q[1]),
          SelectWidth'(quarter_q[2]),
          SelectWidth'(quarter_q[3]),
          2'b00
      ));
      chunk_first_q <= quarter_first_q;
    end
    if (chunk_valid_q) begin
      frobenius_q <= FrobeniusWidth'(select_add(chunk_first_q ? '0 : SelectWidth'(frobenius_q),
                                                SelectWidth'(chunk_sum_q), 1'b0));
    end
    if (frobenius_valid_q) begin
      frobenius_less_q <= BoundWidth'(select_add(SelectWidth'(frobenius_q), '1, 1'b0));
      frobenius_zero_q <= (frobenius_q == '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quarter_valid_q   <= 1'b0;
      chunk_valid_q     <= 1'b0;
      frobenius_valid_q <= 1'b0;
    end else if (clear_i) begin
      quarter_valid_q   <= 1'b0;
      chunk_valid_q     <= 1'b0;
      frobenius_valid_q <= 1'b0;
    end else begin
      quarter_valid_q   <= magnitude_valid_q;
      chunk_valid_q     <= quarter_valid_q;
      frobenius_valid_q <= chunk_valid_q;
    end
  end

  // ===========================================================================
  // Column and row sums of |Re| + |Im|
  // ===========================================================================

  logic                       sums_done;
  logic [NormLengthWidth-1:0] sums_length;

  mtn_whiten_bound #(
      .MaxN(MaxN)
  ) u_bound (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (clear_i),
      .valid_i (entry_valid_q),
      .mark_i  (entry_mark_q),
      .entry_i (entry_q),
      .done_o  (sums_done),
      .length_o(sums_length)
  );

  // ===========================================================================
  // Column norms D of H~
  // ===========================================================================

  logic signed [SampleSquareWidth-1:0] tilde_re_q           [MaxLayers];
  logic signed [SampleSquareWidth-1:0] tilde_im_q           [MaxLayers];
  logic        [  SampleSquareWidth:0] tilde_mag_q          [MaxLayers];
  logic        [   LayerNormWidth-1:0] layer_q              [MaxLayers];
  logic                                tilde_square_valid_q;
  logic                                tilde_square_first_q;
  logic                                tilde_square_last_q;
  logic                                tilde_mag_valid_q;
  logic                                tilde_mag_first_q;
  logic                                tilde_mag_last_q;
  logic                                layers_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tilde_square_valid_q <= 1'b0;
      tilde_mag_valid_q    <= 1'b0;
      layers_done_q        <= 1'b0;
    end else if (clear_i) begin
      tilde_square_valid_q <= 1'b0;
      tilde_mag_valid_q    <= 1'b0;
      layers_done_q        <= 1'b0;
    end else begin
      tilde_square_valid_q <= tilde_valid_i;
      tilde_mag_valid_q    <= tilde_square_valid_q;
      layers_done_q        <= tilde_mag_valid_q && tilde_mag_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tilde_valid_i) begin
      for (int l = 0; l < MaxLayers; l++) begin
        tilde_re_q[l] <= tilde_i[l].i * tilde_i[l].i;
        tilde_im_q[l] <= tilde_i[l].q * tilde_i[l].q;
      end
      tilde_square_first_q <= tilde_first_i;
      tilde_square_last_q  <= tilde_last_i;
    end
    if (tilde_square_valid_q) begin
      for (int l = 0; l < MaxLayers; l++) begin
        tilde_mag_q[l] <=
            (SampleSquareWidth + 1)'(select_add(SelectWidth'(unsigned'(tilde_re_q[l])),
                                                SelectWidth'(unsigned'(tilde_im_q[l])), 1'b0));
      end
      tilde_mag_first_q <= tilde_square_first_q;
      tilde_mag_last_q  <= tilde_square_last_q;
    end
    if (tilde_mag_valid_q) begin
      for (int l = 0; l < MaxLayers; l++) begin
        layer_q[l] <= LayerNormWidth'(select_add(tilde_mag_first_q ? '0 : SelectWidth'(layer_q[l]),
                                                 SelectWidth'(tilde_mag_q[l]), 1'b0));
      end
    end
  end

  // ===========================================================================
  // Exponent and norm shift
  // ===========================================================================

  logic        [    ColumnWidth-1:0] column_any;
  logic        [ LayerNormWidth-1:0] layer_any;
  logic        [NormLengthWidth-1:0] column_length_q;
  logic        [NormLengthWidth-1:0] layer_length_q;
  logic        [NormLengthWidth-1:0] frobenius_length;
  logic        [NormLengthWidth-1:0] bound_length_q;
  logic                              lengths_valid_q;
  logic signed [         ExpSum-1:0] half_length;
  logic signed [         ExpSum-1:0] shift;
  logic signed [         ExpSum-1:0] exponent;
  logic signed [         ExpSum-1:0] growth;

  // The largest bit length of a set of norms is that of their OR
  always_comb begin
    column_any = '0;
    for (int c = 0; c < Chunks; c++) begin
      for (int t = 0; t < Terms; t++) begin
        column_any = column_any | column_q[c][t];
      end
    end
    layer_any = '0;
    for (int l = 0; l < MaxLayers; l++) begin
      layer_any = layer_any | layer_q[l];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lengths_valid_q <= 1'b0;
      ready_o         <= 1'b0;
    end else if (clear_i) begin
      lengths_valid_q <= 1'b0;
      ready_o         <= 1'b0;
    end else begin
      lengths_valid_q <= layers_done_q;
      if (tilde_valid_i && tilde_first_i) begin
        ready_o <= 1'b0;
      end else if (lengths_valid_q) begin
        ready_o <= 1'b1;
      end
    end
  end

  assign frobenius_length = frobenius_zero_q ? '0 : norm_length(WideWidth'(frobenius_less_q));

  // clog2 of the smaller of F and G
  always_ff @(posedge clk_i) begin
    if (layers_done_q) begin
      column_length_q <= norm_length(WideWidth'(column_any));
      layer_length_q  <= norm_length(WideWidth'(layer_any));
      bound_length_q  <= (sums_length < frobenius_length) ? sums_length : frobenius_length;
    end
  end

  assign half_length = (ExpSum'(column_length_q) + ExpSum'(layer_length_q) + ExpSum'(1)) >>> 1;
  assign shift       = half_length - ExpSum'(BHeadroom);
  assign exponent    = shift + ExpSum'(linv_exponent_i) + ExpSum'(TildeScale);
  assign growth      = ((ExpSum'(bound_length_q) + ExpSum'(1)) >>> 1) - shift;

  always_ff @(posedge clk_i) begin
    if (lengths_valid_q) begin
      shift_o <= AmountWidth'(shift);
      if (exponent < ExpSum'(ExpMin)) begin
        exponent_o <= ExponentWidth'(ExpMin);
      end else if (exponent > ExpSum'(ExpMax)) begin
        exponent_o <= ExponentWidth'(ExpMax);
      end else begin
        exponent_o <= ExponentWidth'(exponent);
      end
      norm_shift_o <= ExponentWidth'(growth);
    end
  end

  `MTN_ASSERT_KNOWN(norms_ready_known, ready_o)
  `MTN_ASSERT(norms_result_known, ready_o |-> !$isunknown({shift_o, exponent_o, norm_shift_o}))
  `MTN_ASSERT(
      norms_growth_range,
      lengths_valid_q |-> growth >= ExpSum'(NormShiftMin) && growth <= ExpSum'(NormShiftMax))
  `MTN_ASSERT(
      norms_bound_order,
      layers_done_q |-> sums_done && !frobenius_valid_q && !chunk_valid_q && !quarter_valid_q)

endmodule
